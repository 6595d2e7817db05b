Channel estimator (snp_chest)
=============================

snp_chest turns the DMRS REs of each PDSCH and PDCCH job into a channel
estimate for every subcarrier, layer and antenna of the job, together with a
noise variance, and serves them to snp_eq through the time rule. It does the
same for the PBCH symbols of SSB jobs, from the PBCH DMRS. It has two
stages joined by the LS buffer.

The measurement stage starts on a DMRS symbol as soon as its written flag is
set and never waits on snp_eq. It asks snp_rs for the symbol's DMRS REs, reads
each RE once through the chest grid read port, aligns it to the job's
reference exponent, forms the least-squares (LS) value, rotates it by the
known delay, despreads the two ports of the CDM group and writes one LS page.
It also sums the residuals for the noise variance.

The estimate stage takes LS pages in the order they were written. For each
page it runs a 4-tap frequency filter whose coefficients come from the
coefficient ROM, restores the rotation, applies the running mean of class
AVERAGE and writes the result into one of three data estimate buffers. snp_eq
reads the buffers through the estimate port, which applies the time rule.

Beside the estimates, the measurement stage sends snp_trk one record per DMRS
symbol of every PDSCH job, with the phase steps across subcarriers and across
DMRS symbols, and streams the layer 0 LS values of each PDSCH job's first
estimate to the inverse FFT for the delay profile.

Notation follows the :doc:`microarch` page: ``rnd(x, k)`` rounds half up,
``sat(x, w)`` clamps to ``w`` signed bits, and ``>>`` is an arithmetic shift.
Complex products are written out per component.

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
   * - ``seq_job_valid``, ``seq_job_ctx``, ``seq_job_bank``,
       ``seq_job_late``, ``seq_job_desc``
     - in
     - 1, 3, 1, 1, 192
     - Job dispatch. snp_chest keeps PDSCH, PDCCH and SSB jobs and ignores
       SEARCH jobs.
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
     - Ready flags per context and symbol, ``E_ref`` per context.
   * - ``eq_sym_done``, ``eq_sym_done_ctx``, ``eq_sym_done_sym``
     - in
     - 1, 3, 4
     - snp_eq has read every RE of that job symbol. It pulses for every
       symbol up to the job's last data symbol, also for a symbol without
       data REs. Later symbols are released by ``eq_job_done``.
   * - ``eq_job_done``, ``eq_job_done_ctx``
     - in
     - 1, 3
     - The job has finished.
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
     - Tracking record pulse, the symbol and ``E_ref``.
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

A job is kept from its dispatch until ``eq_job_done`` for its context. The
job's symbols are ``START_SYM`` to ``START_SYM + NUM_SYM - 1`` and its
subcarriers are ``12 RB_START`` to ``12 (RB_START + RB_NUM) - 1``.

For a PDSCH job the estimate symbols ``D_1 < D_2 < ...`` are the bits of
``DMRS_POS`` that lie inside the job's symbols. With ``DOUBLE`` each marks
the first symbol of a pair, and the pair gives one estimate. For a PDCCH job
every symbol of the job is an estimate symbol, with one layer and no OCC.

The delay-spread class is ``DS_CLASS`` of the descriptor when its override
bit is set, otherwise ``trk_ds_class`` while ``cfg_trk_ds_enable`` is high,
and ``cfg_ds_class`` otherwise, sampled at dispatch. The SNR class is
``SNR_CLASS`` of the descriptor when its override bit is set. Otherwise a
PDSCH job measures it on its first estimate (see SNR class below) before that
estimate is filtered, and a PDCCH job takes ``cfg_snr_class`` at dispatch.

The reference exponent ``E_ref`` of a job is the larger of the two exponents
that the grid returns with the first RE read of the job's first DMRS symbol.
Every RE of every DMRS symbol of the job is aligned to it as the
:doc:`microarch` page defines.

Measurement
-----------

The measurement stage handles one DMRS symbol at a time. It starts a symbol
when the symbol's written flag is set and a free LS page exists (the second
symbol of a pair reuses the page of the first). Among the pending DMRS
symbols of all jobs it picks the oldest slot, then the lowest symbol, then
the job dispatched first, which is the order in which snp_eq reads the slot.

The scanner visits one context per cycle and launches its choice in the
cycle after the last context. It registers the chosen context and symbol
both as indices and as one-hot copies. The launch condition and the context
and page updates that follow it select through the one-hot copies, and only
the wide command fields are read through the indices.

snp_rs streams the REs of the job's CDM group in the job's RBs in increasing
subcarrier order. ``rs_dmrs_ref`` holds the Gold bits ``c0 = c(2m)`` in bit 0
and ``c1 = c(2m+1)`` in bit 1, without the OCC weights, and the two REs of one ``k'`` pair
follow each other. Each RE is read from the grid in the cycle it is granted.
Nothing behind the read port stalls, so reads are issued back to back and a
refused grant only repeats the request.

LS value
~~~~~~~~

Let ``y`` be the aligned RE of one antenna and ``q = (1 - 2 c0, 1 - 2 c1)``.
The LS value is ``y`` times the conjugate of ``q``, which is ``sqrt(2)``
times ``y`` times the conjugate of the unit-power reference:

``v_re = q_re y_re + q_im y_im`` and ``v_im = q_re y_im - q_im y_re``
(18 bits, because a full-scale RE times ``(-1, -1)`` reaches 65536).

Delay rotation
~~~~~~~~~~~~~~

Every LS value is rotated by the known delay before despreading. With ``A``
the window advance of the job's bank and ``k`` the RE's subcarrier (0 to
299), the phase index is ``p = (k A) mod 512``. The rotation is
``exp(+2 pi j p / 512)``:

``z_re = rnd(v_re C(p) - v_im S(p), 14)`` and
``z_im = rnd(v_re S(p) + v_im C(p), 14)`` (18 bits, not saturated).

The table holds ``T(r) = round(16384 cos(2 pi r / 512))`` for ``r`` = 0 to
128. With ``r = p mod 128`` and the quadrant ``p >> 7``:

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

``round`` is ``floor(x + 0.5)``. The timing loop aims the first path at the
start of the useful part, which is its target position of zero (see
:doc:`trk`), so the rotation by ``A`` moves that point to zero delay.

Despreading and scaling
~~~~~~~~~~~~~~~~~~~~~~~

For PDSCH, let ``z0`` and ``z1`` be the rotated values of the ``k' = 0`` and
``k' = 1`` REs of one pair on one antenna. The layer sums are

``u0 = z0 + z1`` when ``PORT`` is even and ``u0 = z0 - z1`` when it is odd,
``u1 = z0 - z1`` (layer 1, port ``PORT + 1``, two layers only).

The constant ``K`` undoes the ``sqrt(2)`` of the LS value and the DMRS power
boost of TS 38.214 Table 4.1-1, which depends only on the number of CDM groups
without data ``g`` (``CDM_NODATA``): ``K = round(2^15 / sqrt(2 g))``.

.. list-table::
   :header-rows: 1

   * - ``g``
     - Boost
     - ``K``
   * - 1
     - 0 dB
     - 23170
   * - 2
     - 3 dB
     - 16384
   * - 3
     - 4.77 dB
     - 13377

A single-symbol pair gives ``ls = sat(rnd(u K, 16), 16)`` per component. For
a double-symbol pair the first symbol stores ``t = sat(rnd(u K, 17), 16)``
and the second symbol, with its own sum ``u'``, stores
``ls = sat(t + w_t rnd(u' K, 17), 16)``. ``w_t`` is -1 for ``PORT`` 4 to 7
of type 1 and 6 to 11 of type 2, and +1 otherwise. Both layers share it.

For PDCCH every RE is its own LS value, ``ls = sat(rnd(z 23170, 15), 16)``,
for layer 0.

LS page
~~~~~~~

The LS buffer holds eight pages of 75 words of 128 bits, in the estimate
word layout. Word ``i`` of a page holds LS position ``i`` of all four
streams. Fields of a missing layer are zero. The page also keeps the job's
context, the estimate symbol, the noise variance of the symbol and the
parameters the filter needs. Positions ``x_i`` are counted in subcarriers
from the job's first subcarrier. The CDM group of type 1 is
``(PORT >> 1) mod 2`` and of type 2 ``(PORT mod 6) >> 1``.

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

The residual of an interior LS position ``i`` (1 to ``N - 2``) on one stream
is its difference from the mean of its two neighbours,
``r = ls(i) - rnd(ls(i-1) + ls(i+1), 1)`` per component (17 bits). For a
double-symbol pair it is taken on the final values after the second symbol.
The sum ``Q`` runs over the interior positions and the active streams (two
per layer) of ``r_re^2 + r_im^2``.

The LS values of one symbol carry ``1 / (n g)`` of the per-RE noise
variance, where ``n`` is the number of REs in one LS value (1 for PDCCH, 2
for a single-symbol pair, 4 for a double-symbol pair, with ``g = 1`` for
PDCCH). The residual carries 3/2 of the LS noise. With ``M = N - 2``
interior positions and ``T`` active streams, the noise variance of the
symbol, in squared units of ``E_ref``, is

``P = rnd(Q R(M), 24)`` with ``R(M) = round(2^24 / M)`` and ``R(0) = 0``,
``n_sym = min(rnd(P G, 14), 2^24 - 1)`` with
``G = round(2^14 * 2 n g / (3 T))``.

SNR class
~~~~~~~~~

The SNR class of a PDSCH job compares the power of the LS values of its
first DMRS symbol with the noise variance of its first estimate (the first
pair with double-symbol DMRS). With ``t`` the tracking values of the first
DMRS symbol (see Tracking record), ``P`` the sum of ``t_re^2 + t_im^2`` over
its ``C`` REs and both antennas, and ``n`` the noise variance ``n_sym`` of
the first estimate, ``X = C n`` and the class is the number of the three
conditions ``P >= X``, ``P >= 4 X`` and ``P >= 16 X`` that hold.

Because ``|t|^2`` is ``|y|^2 / 8``, ``4 P / X`` is the ratio ``r`` of the mean
RE power to the noise variance, DMRS boost included. The class boundaries
are therefore ``r`` = 4, 16 and 64 (6.0, 12.0 and 18.1 dB). ``r`` contains the
noise, so the SNR of the DMRS REs is ``r - 1``.

Frequency filter
----------------

The estimate stage produces the estimate of subcarrier ``12 RB_START + j``
for ``j`` = 0 to ``12 RB_NUM - 1``, and for each ``j`` the active streams in
the order layer 0 antenna 0, layer 0 antenna 1, layer 1 antenna 0, layer 1
antenna 1.

For each ``j``, ``i0`` is the largest ``i`` with ``x_i <= j``, or 0 when
``j < x_0``. The window is ``w_t = ls(i0 - 1 + t)`` for ``t`` = 0 to 3, with
positions outside 0 to ``N - 1`` read as zero. The edge code ``e`` is 1 when
``i0 = 0``, otherwise 3 when ``i0 = N - 1``, 2 when ``i0 = N - 2`` and 0
else. The position code is ``pos = 2 (j - x_i0) + 12`` (5 bits, 3 to 23).

The coefficients ``c_t`` (16 bits, 14 fractional) come from the coefficient
ROM at ``{ds_class, snr_class, pattern, e, pos}`` with pattern 0 for type 1,
1 for type 2 and 2 for PDCCH. The filtered value per component is

``f = rnd(c_0 w_0 + c_1 w_1 + c_2 w_2 + c_3 w_3, 14)`` (not saturated).

Each of the 16 class pairs holds its own Wiener set, generated by
``scripts/gen_chest_rom.py``, which also writes the same table as
``dv/model/snp_model_chest_taps.h`` for the reference model. The channel model
is a uniform delay profile centered on zero delay after the rotation, of width
``W = sqrt(12) tau + 2 M`` samples for an RMS delay spread ``tau`` and a timing
margin ``M`` of 8 samples. Its frequency correlation across ``d`` subcarriers
is ``rho(d) = sinc(W d / 512)``. Each LS value carries noise of ``1 / (2 SNR)``
of the channel power, because a single-symbol LS value sums two REs.

The margin lets every set take a channel whose paths lie up to ``M`` samples
on either side of the rotation point. This happens because the timing loop
aims the first path, not the center of the profile, at that point, because
its hysteresis leaves up to 7 samples of error, and because software can
place the windows off the path with ``TIMING``. Without the margin the class 0
set assumes a profile 1.3 samples wide, and a path 6 samples off loses the
band edges, where the taps extrapolate.

.. list-table::
   :header-rows: 1

   * - Class
     - 0
     - 1
     - 2
     - 3
   * - RMS delay spread of ``DS_CLASS``
     - 50 ns
     - 150 ns
     - 400 ns
     - 1,000 ns
   * - SNR per RE of ``SNR_CLASS``
     - 2 dB
     - 8 dB
     - 15 dB
     - 24 dB

The taps that exist for an edge code are used: all four for code 0, taps 1
to 3 for code 1 (taps 1 and 2 for type 2, which has only two LS positions
with one RB), taps 0 to 2 for code 2 and taps 0 and 1 for code 3. With the
tap offsets ``o_t = (t - 1) s`` from ``x_i0`` and the output offset
``u = j - x_i0``, the set solves ``(R + sigma^2 I) c = g`` with
``R(a, b) = rho(o_a - o_b)`` and ``g(a) = rho(o_a - u)``, and is scaled to a
sum of exactly 1, so a flat channel passes unchanged. Each tap is stored as
``round(16384 c)``. Where a far extrapolation at the band edge would leave
the 16-bit range, the generator doubles ``sigma^2`` for that entry until
every tap fits.

The rotation is then restored with the ``p`` of the output subcarrier:

``e_re = sat(rnd(f_re C(p) + f_im S(p), 14), 16)`` and
``e_im = sat(rnd(f_im C(p) - f_re S(p), 14), 16)``.

Tracking record
---------------

For every DMRS symbol of a PDSCH job the measurement stage sends one record
to snp_trk, in the cycle after it finishes the symbol. The record is built
from the LS values ``v`` of the LS value section, before the delay rotation,
so that the frequency sum contains the true delay. For the second symbol of
a double-symbol pair with ``w_t = -1`` the value is negated first. Each
component is then scaled to 16 bits, ``t = sat(rnd(w_t v, 2), 16)``, for
every RE of the CDM group in stream order (``r`` = 0 to ``C - 1``) and both
antennas. All sums below are exact.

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
     - The spacing of those two REs, 4 subcarriers for type 1 and 6 for
       type 2.
   * - ``chest_trk_time``
     - ``sat(rnd(T, 8), 32)`` per component, with ``T`` the sum over both
       antennas and all ``r`` of ``conj(t_prev(r)) t(r)``, where ``t_prev`` are
       the values of the previous DMRS symbol of the same job. Zero, with
       ``chest_trk_time_valid`` low, for the job's first DMRS symbol.
   * - ``chest_trk_time_dist``
     - The symbol number minus that of the previous DMRS symbol, zero when
       there is none.
   * - ``chest_trk_noise``
     - ``n_sym`` of the symbol. The first symbol of a double-symbol pair
       carries zero, because the pair's noise is measured with its second
       symbol.
   * - ``chest_trk_exp``
     - ``E_ref`` of the job, in which every value above is counted.

The previous symbol of a job is kept per grid bank, because a slot holds at
most one PDSCH job. PDCCH jobs send no records.

LS stream to the inverse FFT
----------------------------

The LS values of the first estimate of each PDSCH job (its first DMRS
symbol, or its first pair) are copied into a 75-word stream buffer as they
are written to the LS page. A copy starts only while the buffer is free, so
if the previous stream still waits on ``fft_ifft_ready`` when the next PDSCH
job's first DMRS symbol is measured, that slot has no stream. A slot without
a PDSCH job has none either. The copy never stalls the measurement stage.

The stream is 512 pair words, bins 0 to 511 in order, and
``chest_ifft_last`` marks the last. LS position ``i`` of the job sits at
carrier subcarrier ``k_i = 12 RB_START + x_i`` rounded down (``4 i + 1 + d``
for type 1 and ``6 i + 2 d`` for type 2, with ``d`` the CDM group) and goes
to bin ``(k_i - 150) mod 512``. A bin's word holds the layer 0 values of
antenna 0 in bits 31:0 and antenna 1 in bits 63:32, which is the low half
of the LS page word, in ``E_ref``. Every other bin is zero. The stream
carries no exponent of its own, and ``E_ref`` is ``chest_trk_exp`` of the
record of the same symbol. Note that snp_fft saturates its input to 15 bits,
so LS values beyond 16,383 in magnitude are clipped in the transform.

The subcarriers between LS positions are left at zero rather than
interpolated, because interpolation would add its own ripple to the profile.
The LS positions form a comb with a spacing of 4 or 6 subcarriers, so the
profile repeats every 128 or 85.3 samples. snp_trk searches one period only,
chosen by the ``chest_trk_freq_delta`` of the record (see :doc:`trk`). The LS
page values are despread, scaled by ``K`` and rotated by the known delay. A
path at ``A`` plus the timing target from the start of the FFT window
therefore appears at sample 0 of the inverse transform.

Time rule
---------

Every estimate symbol of a job gives one estimate ``e_m`` and one noise
variance ``n_m``. For a data symbol ``l`` of the job, ``m(l)`` is the number
of estimate symbols at or before ``l``, and 1 when there are none (the
symbol waits for the first estimate). ``chest_est_ready`` is set for ``l``
once estimate ``m(l)`` is in its buffer.

Class AVERAGE keeps a running mean. Buffer ``m`` holds

``a_1 = e_1`` and ``a_m = sat(rnd(V_p a_(m-1) + V_n e_m, 14), 16)``,
``b_1 = n_1`` and ``b_m = min(rnd(V_p b_(m-1) + V_n n_m, 14), 2^24 - 1)``,

with ``V_n = round(16384 / m)`` and ``V_p = 16384 - V_n``. A read of symbol
``l`` returns ``a_m(l)`` with noise ``b_m(l)``.

Class INTERPOLATE keeps each ``e_m``. A read of symbol ``l`` uses the
newest estimate ``e_m(l)`` at ``D_new`` and, when ``m(l) >= 2`` and
``l > D_new``, the one before it at ``D_old``. With
``H = round(16384 (l - D_new) / (D_new - D_old))`` the weights are
``W_new = 16384 + H`` and ``W_old = -H``, otherwise 16384 and 0. A read
returns per component

``h = sat(rnd(W_new e_new + W_old e_old, 14), 16)``

with noise ``(n_new + n_old + 1) >> 1`` when both are used and ``n_new``
otherwise. Both classes go through this formula, so an AVERAGE read is the
buffer word itself.

A double-symbol pair counts as one estimate at its first symbol, so its
second symbol extrapolates with ``l - D_new = 1`` in class INTERPOLATE.

Estimate port
-------------

``chest_est_rvalid`` is high exactly five cycles after ``eq_est_req``, with
the estimate word and the noise of ``(eq_est_ctx, eq_est_sym, eq_est_sc)``.
``eq_est_sc`` is the carrier subcarrier. Fields of a missing layer are zero.
A read of a symbol whose ready bit is low returns undefined data.

``chest_ctx_exp`` holds ``E_ref`` of each context from the first read of its
first DMRS symbol until the context is reused.

PBCH estimates
--------------

An SSB job gives one estimate for each of its PBCH symbols, SSB symbols 1 to
3 (``START_SYM + 1`` to ``START_SYM + 3``), with one layer on both antennas.
Each PBCH symbol uses only its own estimate and noise variance, so there is no
time rule and no running mean, and the ``DOPPLER`` bit is ignored. ``E_ref``
of the job is the larger of the two exponents of SSB symbol 1. The classes are
chosen as for a PDCCH job.

The LS values are formed exactly as for PDCCH: the LS value of the PBCH DMRS
RE, the delay rotation with ``p = (k A) mod 512`` for carrier subcarrier
``k``, and ``ls = sat(rnd(z 23170, 15), 16)`` per component. PBCH DMRS has
the power of the PBCH data REs, so no boost enters.

With ``f = 12 RB_START + K_SSB`` the first subcarrier of the SSB and
``v = cfg_cell_id mod 4``, the LS values of a symbol form one or two spans.
Within a span, LS position ``i`` lies at ``x_i = 4 i + v`` subcarriers from
the span's first subcarrier, and the span's outputs are ``j = 0`` to
``width - 1`` from that subcarrier.

.. list-table::
   :header-rows: 1

   * - SSB symbol
     - Span first subcarrier
     - LS count ``N``
     - Outputs
   * - 1 and 3
     - ``f``
     - 60
     - 240
   * - 2
     - ``f`` and ``f + 192``
     - 12 each
     - 48 each

Each span is filtered like a job of its own with the formula of the frequency
filter: ``i0``, the window, the edge code and ``pos = 2 (j - x_i0) + 12`` are
taken within the span, and LS positions of the other span read as zero. The
coefficients come from pattern 3 of the coefficient ROM. Pattern 3 is the
Wiener design of pattern 2 (spacing 4), with ``2 (j - x_0)`` reaching down to
-6 at edge code 1, because ``v`` can be 3. ``pos`` therefore runs from 6 to
18. The rotation is restored with the ``p`` of each output subcarrier.

The noise variance of a PBCH symbol is that of a PDCCH symbol, with the
residuals taken on the interior positions of each span alone. ``M`` is 58 for
SSB symbols 1 and 3 and 20 for SSB symbol 2, so ``R(M)`` is 289,262 and
838,861, and ``G`` is 5,461 (``n = 1``, ``g = 1``, ``T = 2``).

Estimates are written into the PBCH estimate buffer of 240 words of 64 bits,
word ``j`` for SSB subcarrier ``j``, with layer 0 antenna 0 in bits 31:0 and
antenna 1 in bits 63:32. It sits behind the RAM wrapper with its own sleep
input, and an SSB job never takes a data estimate buffer. The buffer holds one
PBCH symbol, so the estimate of a PBCH symbol is written only after
``eq_sym_done`` for the one before it. A read of the estimate port for an SSB
context returns the buffer word with the layer 1 fields zero, and the noise
variance of the symbol.

PBCH symbols go through the measurement and estimate stages between the
symbols of the other jobs, in the same order, so no multiplier is added. The
additions are the PBCH RAM, its state (context, last reader, noise and the
SSB's first subcarrier) and the span control. snp_chest_ctl opens an SSB
context with pattern 3, one layer and no running mean. snp_chest_meas forms
single-RE LS values as for PDCCH and leaves out the two residuals across the
SSS. snp_chest_filt runs SSB symbol 2 as two spans and writes PBCH pages to
the PBCH buffer at SSB subcarrier addresses. snp_chest_buf subtracts the
SSB's first subcarrier from ``eq_est_sc`` for a PBCH read. An SSB command
reaches snp_chest_trk as a PDCCH command, so it gives no tracking record and
no SNR measurement. The ready flag of SSB symbol 0, which has no data RE, is
set at dispatch, so snp_eq passes that symbol, and the jobs behind the SSB
job in it, without waiting for a PBCH estimate.

Buffers and deadlock freedom
----------------------------

The estimate stage takes a free data buffer for each page. A buffer is freed
when both of the following hold:

* snp_eq has reported ``eq_sym_done`` for a symbol at or after the last
  symbol of the job that reads the buffer, or ``eq_job_done`` for the job.
* In class AVERAGE, the next running mean of the job, if the job has another
  estimate symbol, has been written.

The last reader of estimate ``m`` is the symbol before ``D_(m+1)`` in class
AVERAGE. In class INTERPOLATE it is the symbol before ``D_(m+2)`` when a
symbol lies strictly between ``D_(m+1)`` and ``D_(m+2)``, and the symbol
before ``D_(m+1)`` otherwise. A missing ``D`` stands for the symbol after the last symbol of the job.

Three buffers are always enough when every slot holds at most one PDSCH and
one PDCCH job that share no symbol, because the estimate stage writes
estimates in the order in which snp_eq reads them. Suppose snp_eq waits at
data symbol ``l`` of job ``J`` for estimate ``m(l)``. Every symbol read
before ``l`` is done. The other job of the slot lies entirely before or after
``l``, so it holds no buffer that a symbol after ``l`` needs before
``e_m(l)``, and the older slot is finished. Of ``J``'s own earlier
estimates only ``m(l) - 1`` can still be needed, by ``l`` itself in class
INTERPOLATE or by the running mean in class AVERAGE. At most one buffer is
held and one is needed, so the estimate stage always finds a free buffer.
The third buffer lets the estimate stage run one estimate ahead of snp_eq.
The unit test covers DMRS in symbols 2, 7 and 11 in both classes and a
PDCCH job ahead of a PDSCH job in one slot.

The PBCH buffer is freed once snp_eq has reported ``eq_sym_done`` for its
PBCH symbol, or ``eq_job_done``. A PBCH page that finds it busy waits at the
head of the page queue. This cannot deadlock, because every page that snp_eq
needs before it finishes the previous PBCH symbol belongs to an older slot or
to a lower symbol, and the measurement stage has queued it earlier.

The measurement stage waits for a free LS page only when eight pages await
the estimate stage. Two slots of a PDSCH with three estimate symbols and a
PDCCH with two symbols leave at most seven pages waiting when snp_eq is
stalled, so that case never makes the measurement stage wait.

Buffer sleep
------------

The LS buffer, the three data estimate buffers and the PBCH buffer sleep while no job context
is open, that is, after ``eq_job_done`` or the soft reset has closed the last
one. They lose their contents, which does no harm because a new job writes
every LS word and every estimate word before it is read. A job that is
dispatched opens its context in the next cycle, long before its first write.

Clock gating
------------

snp_chest is clocked only while it works. ``chest_idle`` is high whenever no
item is in flight and no request is pending, also while a job is open and
waits for its next DMRS symbol. The unit gate in snp_seq then opens only for
a job dispatch, an estimate read, an ``eq_sym_done`` or ``eq_job_done``
pulse, the soft reset, or ``chest_idle`` falling. Contents held in the LS
page queue, the LS buffer and the estimate buffers are not items.

``chest_idle`` is low in any of these cases:

* An open job has a pending DMRS symbol whose written flag is set. The flags
  come straight from snp_grid, so the symbol-written event wakes the unit in
  the cycle in which the flag rises.
* The symbol scanner is not parked at its first context with no candidate.
  A woken scan therefore always covers every context.
* A measurement command is issued, the measurement stage is busy, or a
  finished page has not yet reached the page head.
* The estimate stage runs a page, sends one of its done pulses or writes an
  estimate, or the head page can start or must be dropped. A head page that
  waits for a free estimate buffer is not work, because only
  ``eq_sym_done`` or ``eq_job_done`` can free one.
* An estimate read is in its five cycles, or a buffer whose readers are done
  has not yet been released.
* A tracking product, the class step or the tracking record is in flight.
* The LS stream to the inverse FFT runs or drains. An armed stream that
  waits for the second symbol of a pair is not work.

Inside the unit, every register group wider than about 16 bits loads through
its own ``snp_clk_gate``. The table lists the groups and their enables.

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
     - The cycle before the head turns ready, so once per page
   * - Command fields of the measurement stage
     - ``chest_cmd_valid``
   * - Measurement and rotation pipeline stages
     - The valid of the stage that writes them
   * - Residual sum and noise scaling
     - Residual valid, and the steps of the noise scaling
   * - Filter page fields, set-up, window words and output stage
     - Page start, the set-up state, the shift of each window word, and each
       issued output
   * - Filter side fields, ten words (``u_filt.u_taps.g_side``)
     - The write of that word
   * - Filter taps, restore and running-mean stages
     - The valid of the stage that writes them
   * - Estimate port stages
     - The read valid of the stage that writes them
   * - Tracking values, history, operands, sums and record
     - The take valid of the stage, the class step, and the end of the
       measurement of a PDSCH symbol

The clock of each multiplier is gated with its operand stage, so that its
operands and partial products hold while it is idle. The side fields of a
filter output (restore phase, stream, address and previous mean) travel as
one word of a ten-word array with a write pointer and three read pointers,
at stages 5, 8 and 10, instead of through ten shift registers. The fields of
stage 11 are registered from the array at stage 10, so that no array select
sits in front of the running-mean adders. Ten words are enough, because an
output leaves the array at stage 10, nine cycles after it was issued.

Feed-forward registers have no reset. Valid bits, counters, pointers, state
machines, the buffer ownership bits, the running sums and the SNR class keep
the hardware reset. The side pointers return to zero under the soft reset
together with the stage valids.

Soft reset
----------

While ``seq_srst`` is high, snp_chest closes every job context, empties the
LS page queue and the DMRS RE queue, stops the measurement and estimate
stages and holds ``chest_rs_ready`` low. It also drops the LS stream and the
stream buffer, so a stream cut by the soft reset is not finished (snp_fft
clears its inverse input under the same soft reset), and forgets the
previous DMRS symbol of every bank, so the next record of a job has
``chest_trk_time_valid`` low. A read of the estimate port whose
answer falls after the first cycle of ``seq_srst`` is not answered. The configuration inputs are not
stored, so nothing else needs clearing. A job dispatched in the first cycle
after ``seq_srst`` falls is accepted and runs normally.

Timing
------

.. list-table::
   :header-rows: 1

   * - Step
     - Cycles per DMRS symbol
   * - Measurement, type 1, 25 RB
     - 150 reads plus about 40 of pipeline and noise scaling
   * - Estimate stage, two layers, 25 RB
     - 1,200 outputs plus about 20 of pipeline and window fill
   * - Estimate read
     - 5 cycles from request to data, one per cycle

Implementation
--------------

The unit is split into the modules below. Every multiply sits on
``snp_mul``, with its operands taken from registers or from a short decode
of them.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``snp_chest_ctl``
     - Job contexts, the symbol scanner, measurement commands and the LS
       page queue, whose oldest page is registered before the estimate
       stage sees it
   * - ``snp_chest_meas``
     - DMRS RE queue, grid reads, exponent alignment and LS values
   * - ``snp_chest_noise``
     - Residuals, their squares and sum, and the noise variance
   * - ``snp_chest_rotate``
     - Delay rotation, despreading, boost scaling and the LS write
   * - ``snp_chest_filt``
     - Page start, window sweep and LS prefetch of the estimate stage
   * - ``snp_chest_taps``
     - Filter taps, rotation restore and the running mean
   * - ``snp_chest_buf``
     - Data estimate buffers, buffer release and the estimate port
   * - ``snp_chest_trk``
     - Tracking values, the previous-symbol store, the frequency and time
       sums, the tracking record and the SNR class
   * - ``snp_chest_ifft``
     - Stream buffer and the LS stream to the inverse FFT

The measurement stage registers the grid word and the two exponent
differences, aligns in the next cycle and forms the LS value in the one
after. The boost factor ``K``, the noise gain ``G`` and the mode bits are
decoded once per command, when ``chest_cmd_valid`` is high, and the
reciprocal ``R(M)`` is registered before its multiplier. The estimate stage
registers the running-mean weight and the previous noise in the set-up of each
page.

Registers that feed many multipliers are kept in one copy per multiplier or
per lane, marked ``keep`` so that synthesis does not merge them: the boost
factor and the mode bits of the LS word (four copies), the rotation phase
(one per multiplier), the weight of the running mean (one per multiplier),
the time weights of the estimate port (one per lane) and the operands of the
tracking products (one pair per multiplier). The boost factor copies load
with each LS word, and the weight copies with each output at stage 8. The
filter window of the estimate stage has one gate per word, and each gate
takes its enable from its own copy of the sweep state, so that no single net
reaches all four gates and the 512 window flops behind them.

Multipliers are shared where the throughput leaves them idle. A two-layer
PDSCH word needs two DMRS REs, so LS words of two layers are at least two
cycles apart. The boost scaling and the residual squares therefore run
layer 0 in the cycle of the word and layer 1 in the next one, on four
multipliers each instead of eight. PDCCH and one-layer words have no layer 1
and use one cycle. Multipliers used once per DMRS symbol or page run their
products one after the other on one multiplier. The noise scaling forms the
mean power in step 6 and multiplies it by the gain ``G`` in step 9 on the
same multiplier, and the page set-up of the estimate stage forms the phase
of the first subcarrier from the operands of its cycle 1 and the noise step
from those of cycle 3. The running means of the estimates and of the noise use
one multiply per lane, from the identity
``V_n a + V_p b = 16384 b + V_n (a - b)``, because their weights sum to
16384. The results are the same integers as the formulas above. The time
interpolation of the estimate port keeps two multipliers per lane, because
the subtraction would not fit behind the macro access in its cycle.

The estimate port takes five cycles as follows.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Work
   * - 0
     - Find the newest and the older buffer of the request, read both
       macros, register the one-hot selects and the symbol numbers
   * - 1
     - Macro access, select the two words, look up ``H`` and register the
       words and the weights ``W_new`` and ``W_old``
   * - 2, 3
     - The two multiplier stages
   * - 4
     - Add, round, saturate and drop a missing layer, into the output
       register
   * - 5
     - ``chest_est_rvalid``, ``chest_est_rdata`` and ``chest_est_noise``
       leave from registers

The request reaches the macro enables late, after the 3.9 ns input budget.
To keep that path short, each buffer carries registered decodes of its
fields (a one-hot context, the thermometers ``sym <= l`` and ``sym < l``
over the 16 symbol codes, and a one-hot previous buffer), which are written
together with the fields. ``eq_est_ctx`` and ``eq_est_sym`` then only index
these decodes.

Synthesis figures
-----------------

The figures below were measured with ``make synth DESIGN=snp_chest`` at a
period of 13.02 ns, on the commits named in the first column. Slack is given
at the slow and fast corners. Synthesis slack carries the mapping buffers of
nets with many loads, which the flow removes at floorplan, so it is a poor
guide to placed timing (see the synthesis notes in ``syn``). With the
estimate port registered, the estimate-port paths and the boost-factor fanout
no longer fail, and on ``41b8b9d`` setup is met at both corners at
synthesis. Hold fails only at SRAM data and address pins,
which the flow repairs after placement. The run on ``7a3ceb2`` (with
``NUM_CORES=2``) also carries the other changes to snp_chest since
``41b8b9d``. Against that run it has two more macros, which hold the PBCH
RAM as two 256 x 32 macros, and 113 more registers. Its worst setup path at
the slow corner is the input-to-output path ``seq_srst`` to
``chest_rs_ready``, which the PBCH work does not touch.

The gated run on ``e081051`` has 349 fewer registers than ``7a3ceb2``
(15,494 flip-flops and 95 clock-gate latches). It fails setup at the slow
corner, at synthesis, in the launch decode of the symbol scanner, from
``best_ctx`` (238 loads) through the page and context bookkeeping to the
command and page gates. Its other failing paths, the array select before
the running mean and the operand select of the set-up multiplier, were
registered afterwards.

The run on ``bf92608`` carries those registered paths and the one-hot launch
decode. No path from the launch decode to the page and context gates is
listed any more. The worst setup paths now start at ``best_ctx`` itself,
whose bit 0 drives 622 inputs as one unbuffered net (a single stage of
15.9 ns) into the command fields and the page entry fields. These are plain
register-to-register selects of four to ten levels, so the figure shows that
the net is left unbuffered at synthesis rather than a deep path. The
noise-variance scale multiplier (``noise_step`` to the first stage of
``u_scale_mul``, -2.151 ns) and the input-to-output path ``seq_srst`` to
``chest_rs_ready`` (-0.251 ns) also fail at the slow corner. Hold fails only
at SRAM data and address pins.

.. list-table::
   :header-rows: 1

   * - Tree
     - Cells
     - Synthesis buffers
     - Registers
     - Macros
     - Area (mm²)
     - WNS slow (ns)
     - TNS slow (ns)
     - WNS fast (ns)
     - TNS fast (ns)
   * - Before the register stages
     - 315,137
     - 162,337
     - 11,613
     - 16
     - 6.099
     - -19.901
     - -12,122.6
     - -1.563
     - -81.9
   * - With the register stages
     - 338,790
     - 174,370
     - 12,284
     - 16
     - 6.326
     - -8.312
     - -1,220.6
     - 3.468
     - 0
   * - Estimate port registered, fanout copies (``6ad141c``)
     - 344,821
     - 177,344
     - 12,926
     - 16
     - 6.397
     - -2.038
     - -40.2
     - 3.934
     - 0
   * - Tracking outputs, Wiener sets, shared multipliers (``41b8b9d``)
     - 409,543
     - 210,627
     - 15,869
     - 20
     - 7.561
     - 0.551
     - 0
     - 3.234
     - 0
   * - PBCH estimates and buffer (``7a3ceb2``)
     - 408,381
     - 210,232
     - 15,982
     - 22
     - 7.746
     - 0.128
     - 0
     - 3.045
     - 0
   * - Clock gating, three multipliers shared (``e081051``)
     - 393,231
     - 201,255
     - 15,633
     - 22
     - 7.592
     - -3.056
     - -488.0
     - 0.000
     - 0
   * - One-hot launch decode (``bf92608``)
     - 393,354
     - 201,373
     - 15,750
     - 22
     - 7.602
     - -7.642
     - -2,295.7
     - 0.000
     - 0

Unit tests
----------

The testbench (``dv/tb/chest``) stands in for snp_grid, snp_rs and snp_eq.
Its grid port refuses one grant in five, its DMRS stream pauses at random,
and it reads each job symbol the way snp_eq does, with no estimate read but
an ``eq_sym_done`` pulse for a symbol without data REs. Every case is made
by ``chest_cases.py`` from a channel and py3gpp DMRS sequences.

The testbench clocks snp_chest through a ``snp_clk_gate`` with the enable that
snp_seq uses (``chest_idle`` low, a dispatch, an estimate read, an
``eq_sym_done`` or ``eq_job_done`` pulse, and the soft reset with the cycle
after it), so every case runs with the unit gated, and it prints the number
of cycles in which the clock ran. A unit that fell asleep with work in hand
would leave estimates or records missing, and the bound checker asserts that
``chest_idle`` is low while any pipeline of the unit holds an item.

Every estimate word is compared with the channel of the case through the
time rule, and the error power relative to the channel must stay below the
case limit. Every noise variance must equal the value of the definition
above, computed in the case script from the same grid, and in cases with
AWGN it must also lie within five standard deviations of the AWGN power.
The standard deviation is that of one symbol's estimate over 400 noise draws
of the same pattern, divided by the square root of the number of estimate
symbols that the read combines.

In every case the testbench also checks each tracking record field by field,
every word and the last flag of each LS stream, the number of streams, and
the classes with which the filter runs each estimate, all against values that
the case script computes from the same grid with the definitions above. The
inverse FFT stand-in holds ``fft_ifft_ready`` low one cycle in four.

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
       has finished and symbol 8 is written, so two DMRS symbols are a
       backlog.
   * - ``class_trk``, ``class_ovr``
     - A PDCCH job and a PDSCH job with ``trk_ds_class`` enabled, without and
       with descriptor overrides of both classes.
   * - ``snr_low``, ``snr_mid``, ``snr_high``
     - AWGN that gives measured SNR classes 0, 1 and 2, the middle one with
       double-symbol DMRS.
   * - ``ifft_twice``, ``ifft_hold``
     - Type 2 on 24 RB from RB 1, the slot run twice. In ``ifft_hold``
       ``fft_ifft_ready`` stays low until the second run has measured its first
       DMRS symbol, so the second stream is skipped.
   * - ``pdcch_only``
     - A slot with one PDCCH job and no PDSCH job, so there is no tracking
       record and no LS stream, and the classes come from ``CHEST_CFG``.
   * - ``wiener00`` to ``wiener33``
     - Every coefficient set, chosen by the descriptor, at a window advance
       of 36 samples with a 1-sample delay, limit -20 dB.
   * - ``clip``
     - One RB of type 1 double-symbol DMRS at full scale, so that antenna 0
       REs of (-32768, -32768) meet ``q = (-1, -1)`` and the LS value reaches
       65536. There is no AWGN, so the noise variance is zero.
   * - ``pbch``
     - An SSB job with ``K_SSB`` 6 on cell 737 (PBCH DMRS offset 1), window
       advance 18 and a 1-sample delay. Only PBCH REs are read, so SSB symbol
       2 skips the SSS subcarriers. No tracking record and no LS stream may
       come.
   * - ``pbch_pdsch``
     - An SSB job with ``K_SSB`` 11 at the top of the carrier on cell 1003
       (offset 3) beside a 4-RB PDSCH with DMRS in symbols 2 and 9, AWGN and
       snp_eq stalling up to 1,000 cycles per symbol.

Limits
------

* Type 2 with one RB has no interior LS position, so its noise variance is
  zero.
* A late PDSCH is measured as a backlog in dispatch order. Its buffer use is
  outside the argument above.
* While all eight LS pages are taken and a written DMRS symbol waits for one,
  ``chest_idle`` stays low, so the unit stays clocked until the estimate
  stage frees a page, also when that stage itself waits for an estimate
  buffer.
* The delay rotation uses ``A`` alone, with the timing target at zero. The
  timing margin of the Wiener sets covers a channel up to 8 samples off the
  rotation point. A channel further off, or wider than its class, loses
  the band edges.
* The reference model computes neither the tracking record nor the LS
  stream, and it still filters with linear interpolation. The unit tests
  check the record and the stream against the case script.
