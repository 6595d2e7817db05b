Channel estimator (snp_chest)
=============================

snp_chest turns the DMRS REs of each PDSCH and PDCCH job into a channel
estimate for every subcarrier, layer and antenna of the job, with a noise
variance, and serves them to snp_eq through the time rule. It does the same
for the PBCH symbols of SSB jobs, from the PBCH DMRS.

The measurement stage starts on a DMRS symbol as soon as its written flag is
set and never waits on snp_eq. It forms the least-squares (LS) values of the
symbol, rotates them by the known delay, despreads the CDM group, writes one
LS page and measures the noise variance. It also sends snp_trk a tracking
record per DMRS symbol of every PDSCH job and streams each PDSCH job's first
LS values to the inverse FFT. The estimate stage takes each complete LS page
once its estimate buffer is free, filters it across frequency two streams at
a time and writes one of three data estimate buffers, which snp_eq reads
through the time rule.

The notation (``rnd``, ``sat``, ``>>``) is that of :doc:`microarch`.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 26 6 6 62

   * - Port
     - Dir
     - Width
     - Function
   * - ``clk``, ``rst_n``, ``seq_srst``
     - in
     - 1 each
     - Gated clock, reset and soft reset.
   * - ``seq_ram_sleep_chest``
     - in
     - 1
     - Sleep request from snp_seq, ORed into the sleep pin of every buffer.
   * - ``seq_job_valid``, ``seq_job_ctx``, ``seq_job_bank``,
       ``seq_job_late``, ``seq_job_desc``
     - in
     - 1, 3, 1, 1, 192
     - Job dispatch. PDSCH, PDCCH and SSB jobs are kept and SEARCH jobs are
       ignored.
   * - ``seq_slot_adv``
     - in
     - 12
     - Window advance ``A`` of each bank's slot.
   * - ``grid_written``
     - in
     - 28
     - Written flags, bit ``14 b + l``.
   * - ``chest_grid_req``, ``chest_grid_bank``, ``chest_grid_sym``,
       ``chest_grid_sc``
     - out
     - 1, 1, 4, 9
     - Grid read request.
   * - ``grid_chest_gnt``
     - in
     - 1
     - Grant in the request cycle.
   * - ``grid_chest_rvalid``, ``grid_chest_rdata``, ``grid_chest_rexp0``,
       ``grid_chest_rexp1``, ``grid_chest_rflag``
     - in
     - 1, 64, 6, 6, 1
     - Read data, three cycles after the grant.
   * - ``chest_rs_start``, ``chest_rs_desc``, ``chest_rs_sym``,
       ``chest_rs_second``
     - out
     - 1, 192, 4, 1
     - Start of the DMRS RE stream of one symbol.
   * - ``rs_dmrs_valid``, ``chest_rs_ready``, ``rs_dmrs_sc``,
       ``rs_dmrs_ref``, ``rs_dmrs_kprime``, ``rs_dmrs_last``
     - in, out, in, in, in, in
     - 1, 1, 9, 2, 1, 1
     - DMRS RE stream.
   * - ``eq_est_req``, ``eq_est_ctx``, ``eq_est_sym``, ``eq_est_sc``
     - in
     - 1, 3, 4, 9
     - Estimate read, one per cycle, never refused.
   * - ``chest_est_rvalid``, ``chest_est_rdata``, ``chest_est_noise``
     - out
     - 1, 128, 24
     - Estimate word and noise variance, five cycles after the read.
   * - ``chest_est_ready``, ``chest_ctx_exp``
     - out
     - 84, 36
     - Ready flags per context and symbol, and ``E_ref`` per context.
   * - ``chest_est_early``, ``chest_est_fill``
     - out
     - 84, 9
     - Symbols of the estimate being written, and the carrier subcarrier
       below which its words are final.
   * - ``eq_sym_done``, ``eq_sym_done_ctx``, ``eq_sym_done_sym``
     - in
     - 1, 3, 4
     - snp_eq has read every RE of that job symbol. It pulses for every
       symbol up to the job's last data symbol, also for a symbol without
       data REs.
   * - ``eq_job_done``, ``eq_job_done_ctx``
     - in
     - 1, 3
     - The job has finished. This also releases its later symbols.
   * - ``cfg_ds_class``, ``cfg_snr_class``
     - in
     - 2 each
     - Default delay-spread and SNR classes (``CHEST_CFG``).
   * - ``cfg_cell_id``
     - in
     - 10
     - Physical cell identity. Only ``cfg_cell_id mod 4``, the PBCH DMRS
       offset, is used.
   * - ``cfg_trk_ds_enable``, ``trk_ds_class``
     - in
     - 1, 2
     - Take the delay-spread class from snp_trk, and that class.
   * - ``chest_ifft_valid``, ``fft_ifft_ready``, ``chest_ifft_data``,
       ``chest_ifft_last``
     - out, in, out, out
     - 1, 1, 64, 1
     - LS stream to the inverse FFT.
   * - ``chest_trk_valid``, ``chest_trk_bank``, ``chest_trk_sym``,
       ``chest_trk_exp``
     - out
     - 1, 1, 4, 6
     - Tracking record pulse, its symbol and ``E_ref``.
   * - ``chest_trk_freq_re``, ``chest_trk_freq_im``, ``chest_trk_freq_delta``
     - out
     - 32, 32, 4
     - Frequency sum and its subcarrier spacing.
   * - ``chest_trk_time_re``, ``chest_trk_time_im``, ``chest_trk_time_valid``,
       ``chest_trk_time_dist``
     - out
     - 32, 32, 1, 4
     - Time sum against the previous DMRS symbol of the job, and the symbol
       distance.
   * - ``chest_trk_noise``
     - out
     - 24
     - Noise variance of the symbol.
   * - ``chest_idle``
     - out
     - 1
     - No item in flight and no request pending (see Clock gating).

Jobs and DMRS symbols
---------------------

A job is kept from its dispatch until ``eq_job_done`` for its context. Its
symbols are ``START_SYM`` to ``START_SYM + NUM_SYM - 1`` and its subcarriers
are ``12 RB_START`` to ``12 (RB_START + RB_NUM) - 1``.

The estimate symbols ``D_1 < D_2 < ...`` of a PDSCH job are the bits of
``DMRS_POS`` that lie inside the job's symbols. With ``DOUBLE`` each marks
the first symbol of a pair, and the pair gives one estimate. Every symbol of
a PDCCH job is an estimate symbol, with one layer and no OCC.

The filter classes of a job are chosen as below. Every source except the
PDSCH measurement is sampled at dispatch.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Class
     - Source, first that applies
   * - Delay spread
     - ``DS_CLASS`` of the descriptor when its override bit is set,
       ``trk_ds_class`` while ``cfg_trk_ds_enable`` is high, and
       ``cfg_ds_class`` otherwise.
   * - SNR
     - ``SNR_CLASS`` of the descriptor when its override bit is set. A PDSCH
       job otherwise measures it on its first estimate (see SNR class)
       before that estimate is filtered, and a PDCCH or SSB job takes
       ``cfg_snr_class``.

The reference exponent ``E_ref`` of a job is the larger of the two exponents
returned with the first RE read of the job's first DMRS symbol. Every RE of
the job's DMRS symbols is aligned to it as :doc:`microarch` defines.

Measurement
-----------

The measurement stage handles one DMRS symbol at a time. It starts a symbol
when the symbol's written flag is set and a free LS page exists (the second
symbol of a pair reuses the page of the first). Among the pending DMRS
symbols of all jobs whose written flags are set, it picks the oldest slot, then
the lowest symbol, then the job dispatched first, which is the order in which
snp_eq reads the slot. An unwritten symbol is never picked, so it cannot hold
back a written one. A late PDSCH counts as a job of its PDCCH's slot, also when
no other job of that slot is still open, so its written symbols go ahead of
those of the next slot. The scanner visits one context per cycle and launches
its choice in the cycle after the last context.

snp_rs streams the REs of the job's CDM group in increasing subcarrier order
(see :doc:`rs`), with the Gold bits ``c0`` and ``c1`` in bits 0 and 1 of
``rs_dmrs_ref``. Grid reads are issued back to back, because nothing behind
the read port stalls, and a refused grant only repeats the request.

LS value and delay rotation
~~~~~~~~~~~~~~~~~~~~~~~~~~~

With ``y`` the aligned RE of one antenna and ``q = (1 - 2 c0, 1 - 2 c1)``,
the LS value is ``y`` times the conjugate of ``q`` (``sqrt(2)`` times ``y``
times the conjugate of the unit-power reference):

``v_re = q_re y_re + q_im y_im`` and ``v_im = q_re y_im - q_im y_re``.

``v`` has 18 bits, because a full-scale RE times ``(-1, -1)`` reaches 65536.
It is then rotated by ``exp(+2 pi j p / 512)`` with the phase
index ``p = (k A) mod 512``, where ``A`` is the window advance of the job's
bank and ``k`` the RE's subcarrier (0 to 299):

``z_re = rnd(v_re C(p) - v_im S(p), 14)`` and
``z_im = rnd(v_re S(p) + v_im C(p), 14)`` (18 bits, not saturated).

The table holds ``T(r) = floor(16384 cos(2 pi r / 512) + 0.5)`` for ``r`` = 0
to 128. With ``r = p mod 128`` and the quadrant ``p >> 7``, ``C`` and ``S``
are taken as below.

.. list-table::
   :header-rows: 1

   * - Quadrant
     - ``C(p)``
     - ``S(p)``
   * - 0
     - ``T(r)``
     - ``T(128 - r)``
   * - 1
     - ``-T(128 - r)``
     - ``T(r)``
   * - 2
     - ``-T(r)``
     - ``-T(128 - r)``
   * - 3
     - ``T(128 - r)``
     - ``-T(r)``

The timing loop aims the first path at the start of the useful part (see
:doc:`trk`), so the rotation moves that path to zero delay.

Despreading and scaling
~~~~~~~~~~~~~~~~~~~~~~~

For PDSCH, with ``z0`` and ``z1`` the rotated values of the ``k' = 0`` and
``k' = 1`` REs of one pair on one antenna, the layer sums are
``u0 = z0 + z1`` for an even ``PORT`` and ``u0 = z0 - z1`` for an odd one,
and ``u1 = z0 - z1`` (layer 1, port ``PORT + 1``, two layers only).

The constant ``K = round(2^15 / sqrt(2 g))`` undoes the ``sqrt(2)`` of the LS
value and the DMRS power boost of TS 38.214 Table 4.1-1, which depends only
on the number ``g`` of CDM groups without data (``CDM_NODATA``). ``K`` is
23170, 16384 and 13377 for ``g`` = 1, 2 and 3 (0, 3 and 4.77 dB).

The stored LS value per component is given below. ``w_t`` is -1 for
``PORT`` 4 to 7 of type 1 and 6 to 11 of type 2, and +1 otherwise, and both
layers share it.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - LS value
   * - Single-symbol pair
     - ``ls = sat(rnd(u K, 16), 16)``
   * - Double-symbol pair
     - The first symbol stores ``t = sat(rnd(u K, 17), 16)``, and the second
       symbol, with its own sum ``u'``, stores
       ``ls = sat(t + w_t rnd(u' K, 17), 16)``.
   * - PDCCH and PBCH
     - Every RE is its own LS value, ``ls = sat(rnd(z 23170, 15), 16)``, for
       layer 0.

LS page
~~~~~~~

The LS buffer holds eight pages of 75 words of 128 bits in the estimate word
layout. Word ``i`` holds LS position ``i`` of all four streams, with the
fields of a missing layer zero. Positions ``x_i`` are counted in subcarriers
from the job's first subcarrier. The CDM group ``d`` is ``(PORT >> 1) mod 2``
for type 1 and ``(PORT mod 6) >> 1`` for type 2.

.. list-table::
   :header-rows: 1

   * - Pattern
     - LS count ``N``
     - ``2 x_i``
     - Spacing ``s``
   * - Type 1, group ``d``
     - ``3 RB_NUM``
     - ``8 i + 2 + 2 d``
     - 4
   * - Type 2, group ``d``
     - ``2 RB_NUM``
     - ``12 i + 1 + 4 d``
     - 6
   * - PDCCH
     - ``3 RB_NUM``
     - ``8 i + 2``
     - 4

Noise variance
~~~~~~~~~~~~~~

The residual of an interior LS position ``i`` (1 to ``N - 2``) of one
stream is ``r = ls(i) - rnd(ls(i-1) + ls(i+1), 1)`` per component (17 bits),
taken on the final values of a double-symbol pair. Type 2 with one RB has
``N = 2`` and no interior position, so its one residual per stream is
``r = ls(0) - ls(1)``. ``Q`` is the sum of ``r_re^2 + r_im^2`` over the ``M``
residual positions (``N - 2``, or 1 when ``N = 2``) and the ``T`` active
streams (two per layer).

With ``n`` the number of REs in one LS value (1 for PDCCH, 2 for a
single-symbol pair, 4 for a double-symbol pair, and ``g = 1`` for PDCCH), the
noise variance of the symbol in squared units of ``E_ref`` is

``P = rnd(Q R, 24)`` with ``R = R(M) = round(2^24 / M)``, and
``R = 12,582,912`` (3/4) when ``N = 2``, because the difference of two LS
values carries 4/3 of the noise of an interior residual,

``n_sym = min(rnd(P G, 14), 2^24 - 1)`` with
``G = round(2^14 * 2 n g / (3 T))``.

SNR class
~~~~~~~~~

A PDSCH job without the SNR override compares the power of its first DMRS
symbol with the noise variance of its first estimate (the first pair with
double-symbol DMRS). ``P`` is the sum of ``t_re^2 + t_im^2`` of the tracking
values ``t`` of the first DMRS symbol (see Tracking record) over its ``C``
REs and both antennas, and ``X = C n_sym`` of the first estimate. The class
is the number of the conditions ``P >= X``, ``P >= 4 X`` and ``P >= 16 X``
that hold.

Because ``|t|^2`` is ``|y|^2 / 8``, the boundaries lie at a ratio of mean
RE power (DMRS boost and noise included) to noise variance of 4, 16 and 64
(6.0, 12.0 and 18.1 dB).

Frequency filter
----------------

The estimate stage produces the estimate of subcarrier ``12 RB_START + j``
for ``j`` = 0 to ``12 RB_NUM - 1``. For each ``j`` it issues the active
streams in pairs, at most one pair per cycle: both antennas of layer 0, then
both antennas of layer 1. One layer and PBCH therefore take one issue per
subcarrier, and two layers take two.

Two lanes filter the two streams of a pair. Because both work on the same
subcarrier, they share one coefficient ROM read and one restore phase. Each
lane has eight tap, four restore and two running-mean multipliers, 28 of the
80 ``snp_mul`` instances of snp_chest. The pair is written to the estimate
buffer as one access, with the fields of the other layer masked.

``i0`` is the largest ``i`` with ``x_i <= j``, or 0 when ``j < x_0``. The
window is ``w_t = ls(i0 - 1 + t)`` for ``t`` = 0 to 3, and positions outside
0 to ``N - 1`` read as zero. The edge code ``e`` is 1 when ``i0 = 0``, 3 when
``i0 = N - 1``, 2 when ``i0 = N - 2`` and 0 otherwise, tested in that order.
The position code is ``pos = 2 (j - x_i0) + 12`` (5 bits, 3 to 23).

The coefficients ``c_t`` (16 bits, 14 fractional) are read from the ROM at
``{ds_class, snr_class, pattern, e, pos}``, with pattern 0 for type 1, 1 for
type 2, 2 for PDCCH and 3 for PBCH. The filtered value per component is

``f = rnd(c_0 w_0 + c_1 w_1 + c_2 w_2 + c_3 w_3, 14)`` (not saturated),

and the rotation is restored with the ``p`` of the output subcarrier:

``e_re = sat(rnd(f_re C(p) + f_im S(p), 14), 16)`` and
``e_im = sat(rnd(f_im C(p) - f_re S(p), 14), 16)``.

Coefficient sets
~~~~~~~~~~~~~~~~

Each of the 16 class pairs holds its own Wiener set, generated by
``scripts/gen_chest_rom.py``. The script also writes the same table as
``dv/model/snp_model_chest_taps.h`` for the reference model, and the test
``chest_rom_tables`` checks that both committed tables equal a fresh run.

.. list-table::
   :header-rows: 1

   * - Class
     - 0
     - 1
     - 2
     - 3
   * - RMS delay spread ``tau`` of ``DS_CLASS``
     - 50 ns
     - 150 ns
     - 400 ns
     - 1,000 ns
   * - SNR per RE of ``SNR_CLASS``
     - 2 dB
     - 8 dB
     - 15 dB
     - 24 dB

The channel model is a uniform delay profile centred on zero delay after the
rotation, ``W = sqrt(12) tau + 2 M`` samples wide with a timing margin
``M`` of 8 samples. Its correlation across ``d`` subcarriers is
``rho(d) = sinc(W d / 512)``. The margin covers the timing loop's hysteresis
of up to 7 samples and a software ``TIMING`` offset. Each LS value carries
noise ``sigma^2`` of ``1 / (2 SNR)`` of the channel power.

An edge code uses the taps that exist: all four for code 0, taps 1 to 3 for
code 1 (taps 1 and 2 for type 2 with one RB, which has two LS positions),
taps 0 to 2 for code 2, and taps 0 and 1 for code 3. With the tap offsets
``o_t = (t - 1) s`` from ``x_i0`` and the output offset ``u = j - x_i0``,
the set solves ``(R + sigma^2 I) c = g`` with ``R(a, b) = rho(o_a - o_b)``
and ``g(a) = rho(o_a - u)``. It is scaled to a sum of exactly 1, so a flat
channel passes unchanged, and each tap is stored as ``round(16384 c)``. Where
a far extrapolation at the band edge would leave the 16-bit range, the
generator doubles ``sigma^2`` for that entry until every tap fits.

Time rule
---------

Estimate symbol ``m`` gives the estimate ``e_m`` and noise ``n_m``. For a data
symbol ``l``, ``m(l)`` is the number of estimate symbols at or before ``l``,
and 1 when there are none (the symbol waits for the first estimate).
``chest_est_ready`` is set for ``l`` once estimate ``m(l)`` is in its buffer.
A double-symbol pair counts as one estimate at its first symbol.

In class AVERAGE buffer ``m`` holds a running mean, and a read of symbol
``l`` returns ``a_m(l)`` with noise ``b_m(l)``:

``a_1 = e_1`` and ``a_m = sat(rnd(V_p a_(m-1) + V_n e_m, 14), 16)``,

``b_1 = n_1`` and ``b_m = min(rnd(V_p b_(m-1) + V_n n_m, 14), 2^24 - 1)``,

with ``V_n = round(16384 / m)`` and ``V_p = 16384 - V_n``.

In class INTERPOLATE each ``e_m`` is kept as it is. A read of symbol ``l``
uses the newest estimate ``e_new = e_m(l)`` at ``D_new`` and, when
``m(l) >= 2`` and ``l > D_new``, the one before it, ``e_old`` at ``D_old``.
With ``H = round(16384 (l - D_new) / (D_new - D_old))`` the weights are
``W_new = 16384 + H`` and ``W_old = -H``, and otherwise 16384 and 0. The
second symbol of a pair therefore extrapolates with ``l - D_new = 1``.

Both classes are read through the same formula per component, so an AVERAGE
read returns the buffer word itself:

``h = sat(rnd(W_new e_new + W_old e_old, 14), 16)``.

The noise is ``(n_new + n_old + 1) >> 1`` when both estimates are used and
``n_new`` otherwise.

Estimate port
-------------

``chest_est_rvalid`` is high exactly five cycles after ``eq_est_req``, with
the estimate word and the noise of ``(eq_est_ctx, eq_est_sym, eq_est_sc)``,
where ``eq_est_sc`` is the carrier subcarrier. Fields of a missing layer are
zero. A read of a symbol whose ready bit is low returns undefined data, so you
must wait for the bit, with one exception. While the estimate stage writes a
PDSCH or PDCCH estimate, ``chest_est_early`` flags the symbols that the
estimate will make ready, and every word of a carrier subcarrier below
``chest_est_fill`` is final. You can read such a subcarrier at once. The flags
rise once the noise of the estimate is known, before its first word is
written, and fall in the cycle in which the ready bits rise.
``chest_est_fill`` only grows while the flags are up. In every cycle each
symbol of the estimate is therefore either ready or open up to the fill, and
a read that you decide on the flags of an earlier cycle stays covered. PBCH
estimates are not opened early. ``chest_ctx_exp`` holds ``E_ref`` of each
context from the first read of its first DMRS symbol until the context is
reused.

Tracking record
---------------

For every DMRS symbol of a PDSCH job the measurement stage sends one record
to snp_trk in the cycle after it finishes the symbol. The record is built
from the LS values ``v`` before the delay rotation, so that the frequency sum
contains the true delay. For the second symbol of a double-symbol pair with
``w_t = -1`` the value is negated first. Each component is scaled to
``t = sat(rnd(w_t v, 2), 16)`` for every RE of the CDM group in stream order
(``r`` = 0 to ``C - 1``) and both antennas. The sums below are exact.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Field
     - Value
   * - ``chest_trk_freq``
     - ``sat(rnd(F, 8), 32)`` per component, with ``F`` the sum over both
       antennas and ``r >= 2`` of ``conj(t(r - 2)) t(r)``. The RE two places
       back has the same ``k'`` and so the same OCC weight.
   * - ``chest_trk_freq_delta``
     - Spacing of those two REs, 4 subcarriers for type 1 and 6 for type 2.
   * - ``chest_trk_time``
     - ``sat(rnd(T, 8), 32)`` per component, with ``T`` the sum over both
       antennas and all ``r`` of ``conj(t_prev(r)) t(r)``, where ``t_prev``
       belongs to the previous DMRS symbol of the same job. It is zero, with
       ``chest_trk_time_valid`` low, for the job's first DMRS symbol.
   * - ``chest_trk_time_dist``
     - Symbol number minus that of the previous DMRS symbol, or zero.
   * - ``chest_trk_noise``
     - ``n_sym`` of the symbol. The first symbol of a double-symbol pair
       carries zero, because the pair's noise is measured with its second
       symbol.
   * - ``chest_trk_exp``
     - ``E_ref`` of the job, in which every value above is counted.

The previous symbol is kept per grid bank, because a slot holds at most one
PDSCH job. PDCCH and SSB jobs send no records.

LS stream to the inverse FFT
----------------------------

The LS values of the first estimate of each PDSCH job (its first DMRS symbol
or first pair) are copied into a 75-word stream buffer as they are written to
the LS page. A copy starts only while the buffer is free, so a slot whose
first DMRS symbol is measured while the previous stream still waits on
``fft_ifft_ready`` has no stream. A slot without a PDSCH job has none either.
The copy never stalls the measurement stage.

The stream is 512 pair words, bins 0 to 511 in order, and
``chest_ifft_last`` marks the last. LS position ``i`` sits at carrier
subcarrier ``k_i = 12 RB_START + x_i`` rounded down (``4 i + 1 + d`` for
type 1 and ``6 i + 2 d`` for type 2) and goes to bin ``(k_i - 150) mod 512``.
A bin's word holds the layer 0 values of antenna 0 in bits 31:0 and antenna 1
in bits 63:32, the low half of the LS page word, in ``E_ref``. Every other
bin is zero. The stream carries no exponent, and ``E_ref`` is
``chest_trk_exp`` of the record of the same symbol. Note that snp_fft
saturates its input to 15 bits, so LS values beyond 16,383 in magnitude are
clipped in the transform.

The profile repeats every 128 or 85.3 samples (spacing 4 or 6), and snp_trk
searches the one period chosen by ``chest_trk_freq_delta`` (see :doc:`trk`).
A path at ``A`` plus the timing target from the start of the FFT window
appears at sample 0.

PBCH estimates
--------------

An SSB job gives one estimate for each PBCH symbol, SSB symbols 1 to 3 with
one layer on both antennas. Each PBCH symbol uses only its own estimate and
noise, and ``DOPPLER`` is ignored. ``E_ref`` is the larger of the two
exponents of SSB symbol 1, and the classes are chosen as for a PDCCH job. The
LS values are formed as for PDCCH with no boost, because PBCH DMRS has the
power of the PBCH data REs.

With ``f = 12 RB_START + K_SSB`` the first subcarrier of the SSB and
``v = cfg_cell_id mod 4``, the LS values of a symbol form one or two spans.
LS position ``i`` of a span lies at ``x_i = 4 i + v`` from the span's first
subcarrier, and the span's outputs are ``j = 0`` to ``width - 1`` from that
subcarrier.

.. list-table::
   :header-rows: 1

   * - SSB symbol
     - Span first subcarrier
     - LS count ``N``
     - Outputs
     - ``M``
     - ``R(M)``
   * - 1 and 3
     - ``f``
     - 60
     - 240
     - 58
     - 289,262
   * - 2
     - ``f`` and ``f + 192``
     - 12 each
     - 48 each
     - 20
     - 838,861

Each span is filtered like a job of its own, and the LS positions of the
other span read as zero. Pattern 3 of the ROM is the Wiener design of
pattern 2 with ``pos`` from 6 to 18, because ``v`` can be 3. The noise
variance is that of a PDCCH symbol with the residuals taken on the interior
positions of each span alone, and ``G`` is 5,461 (``n = 1``, ``g = 1``,
``T = 2``). SSB symbol 2 reads only PBCH REs, so it skips the SSS
subcarriers.

Estimates are written into the PBCH estimate buffer of 240 words of 64 bits,
word ``j`` for SSB subcarrier ``j``, with antenna 0 in bits 31:0 and
antenna 1 in bits 63:32. An SSB job never takes a data estimate buffer. The
buffer holds one PBCH symbol, so a PBCH estimate is written only after
``eq_sym_done`` for the PBCH symbol before it. A read for an SSB context
subtracts the SSB's first subcarrier from ``eq_est_sc`` and returns the
buffer word with the layer 1 fields zero and the noise of the symbol. SSB
symbols give no tracking record, no SNR measurement and no LS stream. The
ready flag of SSB symbol 0, which has no data RE, is set at dispatch.

Buffers and deadlock freedom
----------------------------

The estimate stage takes a free data buffer for each PDSCH or PDCCH page. A
data buffer is freed when both of the following hold:

* snp_eq has reported ``eq_sym_done`` for a symbol at or after the last
  reader of the buffer, or ``eq_job_done`` for the job.
* In class AVERAGE, the next running mean of the job has been written, if
  the job has another estimate symbol.

The last reader of estimate ``m`` is the symbol before ``D_(m+1)`` in class
AVERAGE. In class INTERPOLATE it is the symbol before ``D_(m+2)`` when a
symbol lies strictly between ``D_(m+1)`` and ``D_(m+2)``, and the symbol
before ``D_(m+1)`` otherwise. A missing ``D`` stands for the symbol after the
job's last symbol. A PBCH page takes the PBCH buffer, which is freed by
``eq_sym_done`` for its PBCH symbol or by ``eq_job_done``.

An estimate whose job closes while it is filtered is finished and then
discarded. It sets no ready bit and leaves its buffer free, also when
``eq_job_done`` comes in the cycle in which the estimate opens or ends.

The eight LS pages are taken out of order. The estimate stage takes the
oldest page that can start now, which is either a page of a closed job,
dropped as soon as no measurement writes it, or a complete page with no
older page of its job still queued and a free buffer of its kind. A page
that waits for a buffer therefore never holds back a page of another job,
and every page is estimated once, after the last symbol of its pair.

The stage and snp_eq cannot deadlock for any set of jobs that the PUSH
checks accept, that is, at most one SSB, one PDCCH and one PDSCH job per
slot, with the PDCCH and PDSCH jobs sharing no symbol. Pages are written in
the order of slot, symbol and dispatch, and snp_eq serves the oldest slot
first and its symbols in increasing order. The argument has three parts:

* A data page waits only while all three data buffers are held. Data
  estimates are written in the order in which snp_eq reads them, so while
  snp_eq waits for estimate ``m(l)`` of job ``J``, only ``J``'s estimate
  ``m(l) - 1`` can still be held and needed, and the third buffer lets the
  estimate stage run one estimate ahead.
* A PBCH page waits only while the PBCH buffer holds an earlier PBCH
  symbol, of its own job or of an older slot. snp_eq reads a PBCH estimate
  only at its own symbol, so it frees the buffer before it needs the waiting
  page.
* While snp_eq waits for a page that is not yet written, at most the two
  later PBCH pages of its slot wait for a buffer, and every other queued page
  is taken without further progress of snp_eq. The measurement stage, which
  waits for a free page only when all eight are queued, therefore always
  gets a page for the symbol that snp_eq needs.

Power
-----

The LS buffer, the tracking history, the three data estimate buffers and
the PBCH buffer sleep once no job context is open and every stage that can
access them has finished. That is, no measurement command is issued, the
measurement stage and the tracking products are idle, the estimate stage is
idle as defined for ``chest_idle`` below, and no estimate read or buffer
release is in flight. Because a closed job's estimate is finished, the
buffers stay awake until its last word is written. They also sleep while
``seq_ram_sleep_chest`` is high. The LS stream buffer sleeps while no stream
is armed or ``seq_ram_sleep_chest`` is high. A sleeping buffer loses its
contents, which is harmless because a job writes every word before it reads
it.

The unit clock and the buffer sleep are separate. A unit that waits for the
next DMRS symbol of an open job has its clock stopped and its buffers awake.
snp_seq raises ``seq_ram_sleep_chest`` only while no slot, search or job
context is open and ``chest_idle`` is high (see :doc:`seq`).

The unit gate in snp_seq opens for a job dispatch, an estimate read, an
``eq_sym_done`` or ``eq_job_done`` pulse, the soft reset with the cycle after
it, or ``chest_idle`` low. ``chest_idle`` is high, also while a job waits for
its next DMRS symbol, unless one of the following holds (stored pages and
estimates do not count):

* An open job has a pending DMRS symbol whose written flag is set, so the
  unit wakes in the cycle the flag rises.
* The symbol scanner is not parked at its first context with no candidate.
* A measurement command is issued, the measurement stage is busy, or a page
  that the estimate stage can take has not reached the page head (a page
  that waits for an estimate buffer does not count).
* The estimate stage runs a page, sends a done pulse or writes an estimate,
  or a page is at the page head.
* An estimate read is in its five cycles, or a buffer whose readers are done
  has not been released.
* A tracking product, the class step or the tracking record is in flight.
* The LS stream runs or drains (not while it waits for the second symbol of
  a pair).

Every register group wider than about 16 bits loads through its own
``snp_clk_gate`` with the enable below, and each multiplier clock is gated
with its operand stage.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Group
     - Gate enable
   * - Job context, one gate per context (``u_ctl.g_ctx``)
     - Dispatch of a kept job to that context
   * - Measurement command (``u_ctl.u_gate_cmd``)
     - Launch of a symbol by the scanner
   * - LS page entry and page noise, one gate each per page
     - Page push, and the end of the page's measurement
   * - Page head (``u_ctl.u_gate_head``)
     - The cycle before the head turns ready
   * - Command fields of the measurement stage
     - ``chest_cmd_valid``
   * - Measurement, rotation, taps, restore, running-mean and estimate port
       stages
     - The valid of the stage that writes them
   * - Residual sum and noise scaling
     - Residual valid, and the steps of the noise scaling
   * - Filter page fields, set-up, window words and output stage
     - Page start, the set-up state, the shift of each window word, and each
       issued output
   * - Filter side fields, ten words (``u_filt.u_taps.g_side``)
     - The write of that word
   * - Tracking values, history, operands, sums and record
     - The take valid of the stage, the class step, and the end of the
       measurement of a PDSCH symbol

Feed-forward registers have no reset. Valid bits, counters, pointers, state
machines, buffer ownership bits, the running sums and the SNR class are reset.

Soft reset
----------

While ``seq_srst`` is high, snp_chest closes every job context, frees every
LS page, empties the DMRS RE queue, stops both stages and holds
``chest_rs_ready`` low. It also drops the LS stream and the stream buffer
(snp_fft clears its inverse input under the same soft reset) and forgets the
previous DMRS symbol of every bank, so the next record of a job has
``chest_trk_time_valid`` low. An estimate read whose answer falls after the
first cycle of ``seq_srst`` is not answered. A job dispatched in the first
cycle after ``seq_srst`` falls runs normally.

Timing
------

.. list-table::
   :header-rows: 1

   * - Step
     - Cycles per DMRS symbol
   * - Measurement, type 1, 25 RB
     - 150 reads plus about 40 of pipeline and noise scaling
   * - Estimate stage, two layers, 25 RB
     - 600 issues plus about 30 of set-up, window fill and pipeline
   * - Estimate stage, one layer, 25 RB
     - 300 issues plus about 30 of set-up, window fill and pipeline
   * - First word below ``chest_est_fill`` after ``chest_est_early`` rises
     - about 25

Synthesis
---------

``make synth DESIGN=snp_chest NUM_CORES=2`` at a period of 13.02 ns on
``498b362``, with both filter lanes, gave the figures below. Synthesis slack
includes mapping buffers that the flow removes at floorplan, so it is a poor
guide to placed timing.

.. list-table::
   :header-rows: 1

   * - Cells
     - Synthesis buffers
     - Registers
     - Macros
     - Area (mm²)
     - WNS slow (ns)
     - TNS slow (ns)
     - WNS fast (ns)
     - TNS fast (ns)
   * - 466,343
     - 238,656
     - 17,987
     - 22
     - 8.326
     - -8.823
     - -3,274.7
     - 0.000
     - 0

The same run on ``cbd7a11``, with one lane, gave 401,558 cells (205,622
synthesis buffers), 15,916 registers and 7.675 mm², so the second lane
costs about 31,800 cells without buffers and 0.65 mm². The worst
slow-corner paths start at ``best_ctx``, whose bit 0 drives 634 inputs as
one unbuffered net. Hold fails only at SRAM pins, which the flow repairs
after placement.

Unit tests
----------

The testbench (``dv/tb/chest``) stands in for snp_grid, snp_rs, snp_eq and
the inverse FFT. The grid refuses one grant in five, the DMRS stream pauses at
random, ``fft_ifft_ready`` is low one cycle in four, and each job symbol is
read the way snp_eq reads it, from its ``chest_est_early`` flag on and below
``chest_est_fill``. The bound checker asserts that every estimate read names a
ready symbol or an open one below the fill, and that a readable buffer is
written only above the fill. The unit is clocked through a ``snp_clk_gate``
with the enable of snp_seq, and the bound checker asserts that ``chest_idle``
is low while any pipeline holds an item. The cases are made by
``chest_cases.py`` from a channel and py3gpp DMRS sequences.

Every estimate word must lie within the case's error limit of the channel
through the time rule. Every noise variance must equal the definition above,
computed from the same grid, and with AWGN lie within five standard deviations
of the AWGN power (one symbol's deviation over 400 draws, divided by the
square root of the number of estimates a read combines). Tracking records, LS
streams and classes are compared with the case script. Each case runs as the
test ``chest_<case>``, and the ``chest_model_<case>`` tests (``+model``) also
compare every estimate word, noise variance and ``E_ref`` with the reference
model, bit for bit.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Case
     - Contents
   * - ``flat``, ``delay``
     - Flat channel and a 4-sample delay, type 1, one DMRS symbol.
   * - ``leak18``, ``leak36``
     - Window advance of 18 and 36 samples.
   * - ``type2``, ``double``
     - Type 2, and type 1 double-symbol DMRS with a negative time weight.
   * - ``rule_avg``, ``rule_int``
     - DMRS in symbols 2, 7 and 11 with a drifting channel, both classes.
   * - ``dead_avg``, ``dead_int``
     - A PDCCH job ahead of a PDSCH job in one slot, with snp_eq stalling up
       to 3,000 cycles per symbol.
   * - ``noise_avg``
     - AWGN at 45,000 squared units per RE, two layers, AVERAGE over three
       DMRS symbols. One symbol's estimate has a standard deviation of 8.4 %.
   * - ``noise_int``
     - The same AWGN, one layer on an odd port, double-symbol DMRS,
       INTERPOLATE. One symbol's estimate has a standard deviation of 11.6 %.
   * - ``srst``
     - Soft reset while the estimate stage runs and estimates are read, then
       the same job dispatched in the first cycle after it.
   * - ``late``
     - A PDSCH dispatched with ``seq_job_late`` after its slot's PDCCH job
       has finished and symbol 8 is written, leaving a backlog of two DMRS
       symbols.
   * - ``class_trk``, ``class_ovr``
     - A PDCCH and a PDSCH job with ``trk_ds_class`` enabled, without and
       with descriptor overrides of both classes.
   * - ``snr_low``, ``snr_mid``, ``snr_high``
     - AWGN that gives measured SNR classes 0, 1 and 2, the middle one with
       double-symbol DMRS.
   * - ``ifft_twice``, ``ifft_hold``
     - Type 2 on 24 RB from RB 1, the slot run twice. In ``ifft_hold``
       ``fft_ifft_ready`` stays low until the second run has measured its
       first DMRS symbol, so its stream is skipped.
   * - ``pdcch_only``
     - One PDCCH job and no PDSCH job, so there is no tracking record and no
       LS stream, and the classes come from ``CHEST_CFG``.
   * - ``wiener00`` to ``wiener33``
     - Every coefficient set, chosen by the descriptor, at a window advance
       of 36 samples with a 1-sample delay, limit -20 dB.
   * - ``align``
     - Mixed and negative exponents in DMRS symbols 2, 7 and 11 against
       ``E_ref = -1``, run with ``+model`` only.
   * - ``noise_one_rb``
     - Type 2 on one RB with two layers and AWGN, DMRS in symbols 2 and 11,
       so the noise variance comes from the difference residual.
   * - ``clip``
     - One RB of type 1 double-symbol DMRS at full scale, so antenna 0 REs
       of (-32768, -32768) meet ``q = (-1, -1)`` and the LS value reaches
       65536. There is no AWGN, so the noise variance is zero.
   * - ``pbch``
     - An SSB job with ``K_SSB`` 6 on cell 737 (PBCH DMRS offset 1), window
       advance 18 and a 1-sample delay, with no tracking record and no LS
       stream allowed.
   * - ``pbch_pdsch``
     - An SSB job with ``K_SSB`` 11 at the top of the carrier on cell 1003
       (offset 3) beside a 4-RB PDSCH with DMRS in symbols 2 and 9, AWGN and
       snp_eq stalling up to 1,000 cycles per symbol.
   * - ``pbch_twice``
     - The ``pbch`` slot run twice, so the second SSB job needs the PBCH
       buffer that the first one left.
   * - ``nodata``
     - A PDCCH job in symbol 0, then a one-RB PDSCH in symbol 1 (type 2,
       two layers, ``CDM_NODATA`` 3) without data REs. The PDSCH ends on its
       open flag while its estimate is filtered and no other job is open.

Two plusargs change the way the snp_eq stand-in reads. With
``+lagged_reads`` each read is decided on the flags of the previous cycle, as
snp_eq decides it, and a symbol is started only once its open estimate is
within 16 subcarriers of its end, so that the reads run across the close of
every estimate. The test fails unless such a read is made. With
``+close_on_estimate`` the last job of the case ends without reading its last
symbol, in the cycle in which the estimate stage samples whether the job is
still open for the estimate of that symbol. ``chest_lagged_reads`` runs
``rule_int`` with ``+lagged_reads``, and ``chest_close_open`` and
``chest_close_pbch`` run ``nodata`` and ``pbch_twice`` with
``+close_on_estimate``.

Limits
------

* Type 2 with one RB has one residual per stream and symbol, the difference
  of two LS values 6 subcarriers apart, so a channel that changes across them
  raises its noise variance.
* The buffer use of a late PDSCH is outside the deadlock argument above.
* While all eight LS pages are taken and a written DMRS symbol waits for
  one, ``chest_idle`` stays low, so the unit stays clocked until a page is
  freed, also when the estimate stage itself waits for an estimate buffer.
* A channel more than 8 samples off the rotation point, or wider than its
  class, loses the band edges.
* The reference model computes neither the tracking record nor the LS
  stream, which the unit tests check against the case script.
