SSS and PBCH DMRS detection (snp_sss)
=====================================

snp_sss reads the four symbols of an SS/PBCH block from the grid, detects
the SSS identity of each search candidate, tests the eight PBCH DMRS
hypotheses, and measures CFO, RSRP and SINR. It serves the search candidates
that snp_seq hands over with ``seq_sss_start`` and the SSB jobs of a known
cell. The notation ``rnd``, ``sat`` and ``>>`` is the one of
:doc:`microarch`, and ``L(x)`` is the logarithm of the record section of
:doc:`interface`.

Work items
----------

A work item is one SSB in the grid, described by a bank, the grid symbol
``p`` of its PSS and the grid subcarrier ``o`` of SSB subcarrier 0. SSB
symbols 0 to 3 (PSS, PBCH, SSS, PBCH) are grid symbols ``p`` to ``p + 3`` and
SSB subcarrier ``k`` is grid subcarrier ``o + k``.

A search candidate lies in the packed search layout of the grid: its four
symbols are the slots ``seq_sss_slot`` to ``seq_sss_slot + 3`` of bank
``seq_sss_bank`` (``seq_sss_slot`` is ``4 c`` for candidate ``c``), and each
slot holds the 240 SSB subcarriers only, grid subcarriers 30 to 269. A read
of a search item raises ``sss_grid_search`` and addresses slot and SSB
subcarrier, ``sss_grid_sym`` 0 to 15 and ``sss_grid_sc`` 0 to 239. The
formulas below use grid subcarriers with ``o = 30``. A PBCH DMRS read that
a shift of -1 or +1 moves to grid subcarrier 29 or 270 lies outside the slot:
the unit presents SSB subcarrier 0 and uses zero for the value returned.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Item
     - Search candidate
     - SSB job
   * - Request
     - ``seq_sss_start``
     - ``seq_job_valid`` with ``TYPE`` SSB
   * - Bank, ``p``
     - ``seq_sss_bank``, ``seq_sss_slot`` (packed slot)
     - ``seq_job_bank``, ``START_SYM``
   * - ``o``
     - 30 (SSB subcarrier 0 of the packed slot)
     - ``12 RB_START + K_SSB``
   * - ``N_ID2``
     - ``seq_sss_root``
     - ``cfg_cell_id mod 3``
   * - ``N_ID1`` tested
     - 0 to 335, with shifts ``s`` of -1, 0 and +1
     - ``cfg_cell_id div 3``, shift 0
   * - Starts
     - at once (snp_seq starts it once the symbols are written)
     - once ``grid_written`` shows all four symbols

An SSB job must place its block inside the carrier
(``o + 239 <= 299``). ``cfg_cell_id`` is sampled when the job starts.

Requests are queued and served one at a time: SSB jobs first, in arrival
order (two are held), then pending candidates, lowest candidate number first.
Each candidate holds one pending start. snp_seq must not start a candidate
again before its ``sss_cand_done``, and a checker asserts this.

A work item runs these steps in order: energy reads, product reads,
correlation, measurement, PBCH DMRS reads, done. The product reads start
once the energy is known, and the correlation once the last product is
written. The grid reads are in the order given below, and each read is held
on ``sss_grid_req`` until ``grid_sss_gnt``.

Energy and reference exponent
-----------------------------

The energy reads are, for ``n`` = 0 to 126, PSS then SSS at SSB subcarrier
``56 + n``, 254 reads in all. The exponents of the PSS symbol (``EP0``,
``EP1``) are taken from the first return and those of the SSS symbol
(``ES0``, ``ES1``) from the second. The reference exponent is
``E = max(EP0, EP1, ES0, ES1)``.

For each of the four pairs of symbol and antenna, the unsigned 40-bit sum
``e`` of ``re^2 + im^2`` of the stored values is kept. With ``d = E - E_x``
for the exponent ``E_x`` of that symbol and antenna, the energy sum is::

    P = sum over the four of rnd(e, 2 d)      (0 when 2 d >= 40)

``P`` is unsigned, 42 bits. The normalization shift is ``r = max(lp - 13,
0)``, where ``lp`` is the bit position of the leading one of ``P`` (``r = 0``
for ``P = 0``).

Alignment
  A value ``v`` of a symbol and antenna with exponent ``E_x`` is aligned to
  ``E`` as in the grid section of :doc:`microarch`: ``rnd(v, E - E_x)`` when
  ``E_x <= E``, zero for a shift of 16 or more, and ``sat(v << (E_x - E),
  16)`` when ``E_x > E`` (this case only arises for the PBCH symbols).

Products
--------

The sequences are those of TS 38.211, 7.4.2.2 and 7.4.2.3: ``x_p`` with
``x_p(i + 7) = x_p(i + 4) + x_p(i)`` and initial ``x_p(0..6)`` =
0, 1, 1, 0, 1, 1, 1, ``x_0`` with ``x_0(i + 7) = x_0(i + 4) + x_0(i)``,
``x_1`` with ``x_1(i + 7) = x_1(i + 1) + x_1(i)``, both with initial
1, 0, 0, 0, 0, 0, 0, all modulo 2 and of period 127.

There is one product pass per shift ``s``, in the order -1, 0, +1 (SSB jobs
have the pass ``s = 0`` only). Index ``m`` of the PSS and SSS lies at SSB
subcarrier ``56 + s + m``. A pass runs ``t`` = 0 to 129 and, for each
``t``, reads the PSS at ``m = t`` when ``t <= 126``, then the SSS at
``m = t - 3`` when ``t >= 3``, 254 reads per pass.

Each PSS value is aligned and multiplied by its sequence sign, per antenna
and as 17-bit values::

    p(m) = (1 - 2 x_p((m + 43 N_ID2) mod 127)) (pr, pi)

The channel estimate of index ``n`` is the sum of ``p(m)`` over ``m`` from
``max(0, n - 3)`` to ``min(126, n + 3)``, that is seven subcarriers or
fewer at the edges, 20 bits per component. With the estimate ``(hr, hi)``
and the aligned SSS ``(sr, si)`` on antenna ``a``::

    q_re = sum over a of (hr sr + hi si)
    q_im = sum over a of (hr si - hi sr)
    Z_s(n) = (sat(rnd(q_re, r), 16), sat(rnd(q_im, r), 16))

The products are exact (38 bits). The 381 values are kept in a 381 x 32
buffer, ``Z_re`` in bits 15:0, at address ``127 (s + 1) + n`` for a search
and ``n`` for an SSB job.

Correlation
-----------

For identity ``N_ID1`` with ``m0 = 15 (N_ID1 div 112) + 5 N_ID2`` and
``m1 = N_ID1 mod 112``, the SSS sign bit of index ``n`` is::

    b(n) = x_0((n + m0) mod 127) xor x_1((n + m1) mod 127)

and for shift ``s`` the sums over ``n`` = 0 to 126 are::

    A_re = sum of (-1)^b(n) Z_re(s, n)
    A_im = sum of (-1)^b(n) Z_im(s, n)

They are 23 bits and exact. The burst term of the hypothesis is
``T = (rnd(A_re, 5), rnd(A_im, 5))``, 18 bits per part. The window of
seven subcarriers and the Cauchy-Schwarz inequality bound ``|A|`` by
``3.5 P 2^-r``, which the energy shift keeps below ``3.5 2^14``, so ``|T|``
stays below 1,800 and the 14 SSS bursts that ``SEARCH_CFG.BURSTS`` allows
cannot saturate the 16-bit sums of the metric store. The PSS estimate
carries the channel of each burst, so the phase of ``T`` for the right
hypothesis is the CFO rotation from the PSS to the SSS alone, which the frozen
CFO of the candidate keeps the same from burst to burst. The terms of
successive bursts therefore add coherently.

Hypotheses run in the order ``N_ID1`` = 0 to 335 and, for each, ``s`` = -1,
0, +1, one ``n`` per cycle, 128,016 cycles per candidate. The hypothesis
number is ``h = 3 N_ID1 + s + 1``.

An SSB job computes ``A_re`` and ``A_im`` for its one hypothesis and does
not touch the metric store.

Metric store
------------

The store is one 4096 x 32 single-port RAM (the RAM wrapper tiles it onto
the PDK's SRAM macros). Word ``1024 c + h`` holds the summed pair of
hypothesis ``h`` of candidate ``c``, the real part in bits 15:0 and the
imaginary part in bits 31:16, 4,032 words in all. Its sleep input is high
while ``seq_search_run`` is low and no candidate start is pending or served,
so its contents are lost between searches. A search that ends, with
``seq_search_run`` falling, before its last candidates are served keeps the
store awake for them. Each hypothesis of a candidate is read once and
written once per burst::

    S = (sat(S_re_old + T_re, 16), sat(S_im_old + T_im, 16))

where ``S_old`` is the stored pair, or zero in the candidate's first burst
of its generation. A candidate is in its first burst when it has not been
served since the SEARCH job was dispatched, or when ``seq_sss_gen`` differs
from the generation it was last served with. This is how work of a stale
generation is dropped: the new generation writes every hypothesis fresh,
with no clearing pass. An SSB job uses ``S = T`` and leaves the store alone.

The metric of the hypothesis is the magnitude of the sum, approximated as
the larger part plus 3/8 of the smaller::

    a = max(|S_re|, |S_im|),  b = min(|S_re|, |S_im|)
    M = min(a + ((3 b) >> 3), 32767)

The approximation lies within 6.8 % of the true magnitude. A residual CFO
turns the PSS-to-SSS phase of every hypothesis alike, so the metric does not
depend on it, and a residual up to the range of the fine CFO estimate (about
0.23 subcarrier spacings) costs only the small loss of the subcarrier offset
itself. Because the sum is coherent, noise grows as the square root of the
bursts and the true identity in proportion to them, so an identity that a
wrong one beat in one burst can lead after the next (the ``sss_q1`` test).

Leaders
  While the metrics are written, the four hypotheses with the largest ``M``
  are kept in falling order, a tie keeping the lower hypothesis ahead. These
  are the leaders ``L0`` to ``L3`` of the burst. ``M1`` and ``h1`` are the
  metric and hypothesis of ``L0``, ``M2`` the metric of ``L1``. ``C`` is the
  pair ``(A_re, A_im)`` of ``h1`` in this burst and ``S1`` its summed pair.
  The best identity of the candidate is ``N_ID1 = h1 div 3``, its shift
  ``s1 = (h1 mod 3) - 1``, and its cell identity ``3 N_ID1 + N_ID2``. For an
  SSB job ``C`` is the pair of its one hypothesis and ``S1 = C``.

Found bit
  The sum ``S_M`` of the 1,008 metrics ``M`` of the candidate is kept beside
  ``M1``. Nearly all of them are noise, so ``S_M / 1008`` is the noise level
  of the metrics. The identity counts as found when ``M1 > 0`` and
  ``8064 M1 >= 33 S_M``, computed exactly, that is when ``M1`` is at least
  33/8 times the mean metric. A coherent sum of noise has the same spread
  about its mean after any number of bursts, so the factor does not depend
  on them. ``S_M`` needs 25 bits, and the comparison is registered twice
  because it is read only when the item is done.

Early end
  After each candidate, ``m1`` is the largest ``M1`` over the candidates
  served in this search (the lowest candidate on a tie), and ``m2`` is the
  largest of that candidate's ``M2`` and the ``M1`` of the others.
  ``sss_lead`` is high when ``cfg_search_margin`` is not zero, ``m1 > 0``,
  ``16 m1 >= (16 + cfg_search_margin) m2`` and the PBCH hypothesis of that
  candidate leads too: ``16 D1 >= (16 + cfg_search_margin) D2``, where
  ``D1`` and ``D2`` are the largest and second largest PBCH sums of its
  leading identity (see PBCH DMRS), computed exactly. It takes its new value
  in the cycle of ``sss_cand_done`` and is low from the dispatch of a SEARCH
  job until the first candidate is done. Note that ``m2`` is usually the
  ``M1`` of another candidate, so with two real cells of similar strength
  the lead stays low.

Measurement
-----------

Phase and magnitude
  A CORDIC in vectoring mode takes ``(x, y)``. If ``x < 0``,
  ``(x, y) = (-x, -y)`` and ``z = -32768``, else ``z = 0``. Then for ``i`` =
  0 to 13: if ``y >= 0``, ``x' = x + (y >> i)``, ``y' = y - (x >> i)``,
  ``z' = z + T(i)``, else ``x' = x - (y >> i)``, ``y' = y + (x >> i)``,
  ``z' = z - T(i)``. ``x`` and ``y`` are 30 bits and never overflow. ``z``
  is taken modulo 2^16 as a signed value, in 2^-16 turns.
  ``T(i) = round(65536 atan(2^-i) / (2 pi))``, that is 8192, 4836, 2555,
  1297, 651, 326, 163, 81, 41, 20, 10, 5, 3, 1. The phase ``phi`` is the
  final ``z`` of a run on ``S1``, the pair of the best identity summed over
  the candidate's bursts (``C`` for an SSB job). A second run on ``C`` gives
  the scaled magnitude ``g = rnd(x 11526, 16)`` with its final ``x``. The
  constant removes the CORDIC gain and the estimate's weight: the window
  weights add up to 877 over the 127 SSS REs, and ``P`` counts 254 REs, so
  11526 is ``round(65536 / 1.64676 x 254 / 877)``.

Fine CFO
  The SSS is 1,096 samples after the PSS, so
  ``f0 = rnd(phi 1914, 16)``, in 2^-12 subcarrier spacings, signed. This
  covers about 0.23 subcarrier spacings either way, and the phase between
  the PBCH DMRS of consecutive symbols (see PBCH DMRS) decides which turn
  it belongs to: ``f = f0 + 1914 w``. For a search both phases come from
  sums over the bursts of the final identity, so ``f`` improves with every
  burst in which that identity led.

CFO field
  Search: ``sat(seq_sss_cfo + 4096 s1 + f, 16)``, where ``seq_sss_cfo`` is
  the candidate's frozen CFO, in 2^-12 subcarrier spacings, at which its
  windows were derotated, so that the SSB appears centered at grid
  subcarrier ``o + 120``. SSB: ``sat(f, 16)``.

RSRP
  ``P_mean = rnd(P 129, 16)``, about ``P / 508``, the mean energy per RE and
  antenna. The field is ``sat(L(P_mean) + 32 E, 16)``, signed.

SINR
  With ``G = g 2^r``, the signal energy of the PSS and SSS REs, and
  ``N = P - G`` when ``P > G``, else ``N = 0``, the field is
  ``sat(L(G) - L(N), 16)``, signed, with ``L(G) = L(g) + 16 r`` for
  ``g >= 1`` and 0 for ``g = 0``. ``g`` comes from ``C``, so RSRP and SINR
  are those of the last burst alone.

PBCH DMRS
---------

The eight hypotheses ``ibar`` = 0 to 7 (SSB index ``ibar mod 4``,
half-frame ``ibar div 4``, L = 4) are tested for each leader of a search
item, ``L0`` to ``L3`` in turn, and for the known identity of an SSB job.
For a leader of identity ``N_ID`` and shift ``s`` (``s = 0`` for an SSB job),
with ``v = N_ID mod 4``, the DMRS REs of each hypothesis are read in
increasing ``m`` (144 reads, 1,152 per leader): ``m`` = 0 to 59 in SSB
symbol 1 at SSB subcarrier ``4 m + v``, ``m`` = 60 to 71 in symbol 2 at
``4 (m - 60) + v``, ``m`` = 72 to 83 in symbol 2 at ``192 + 4 (m - 72) + v``
and ``m`` = 84 to 143 in symbol 3 at ``4 (m - 84) + v``, each at the
subcarrier shifted by ``s`` (``o + s + k``). The reference is the sequence
of TS 38.211, 7.4.1.4.1, with
``c_init = 2^11 (ibar + 1) (N_ID div 4 + 1) + 2^6 (ibar + 1) + v`` and bits
``c0 = c(2 m)``, ``c1 = c(2 m + 1)``.

Each RE of antenna ``a`` is aligned to ``E`` as ``(yr, yi)`` (zero outside a
packed slot) and despread without the 1/sqrt(2)::

    t_re = (1 - 2 c0) yr + (1 - 2 c1) yi
    t_im = (1 - 2 c0) yi - (1 - 2 c1) yr

The REs form twelve blocks of twelve (``m div 12``). Per block and antenna
``B`` is the sum of ``t``, and the metric is::

    D(ibar) = sum over blocks and antennas of |B_re| + |B_im|

27 bits, exact. Symbols 1 and 2, and 2 and 3, are 548 samples apart, and the
DMRS of symbol 2 lies on the same subcarriers as that of its neighbours. The
pair sum of the hypothesis is::

    Q(ibar) = sum over a, i = 0 to 11 and the four pairs (later, earlier) of
              t(later + i) conj(t(earlier + i))

with the pairs ``(60, 0)``, ``(72, 48)``, ``(84, 60)`` and ``(132, 72)`` in
``m``. ``Q`` is exact in 42 bits. Its phase is the CFO rotation over 548
samples, whatever the channel, so it adds coherently over bursts.

SSB jobs
  The best hypothesis has the largest ``D``, the lowest ``ibar`` on a tie,
  and its ``Q`` gives the wrap. The DMRS field of the SSB record is
  ``min(D >> 6, 65535)``.

Search items
  The sums are kept by identity in a table of eight entries per candidate,
  each tagged with a hypothesis ``h`` and holding, for every ``ibar``, the
  PBCH sum ``D_sum`` (20 bits, unsigned) and the pair sum ``Q_sum``
  (20 bits per part, signed). They lie in a 256 x 64 single-port RAM, word
  ``64 c + 8 e + ibar`` for entry ``e``, ``Q_sum`` real in bits 19:0,
  imaginary in 39:20 and ``D_sum`` in 59:40, and share the sleep of the
  metric store. The candidate counts its bursts ``b`` (1 in its first burst,
  then one more per burst, at most 15). In a first burst every entry is
  emptied. After the correlation, each leader that an entry already holds
  keeps that entry, and its stamp becomes ``b``. Then each other leader, in
  leader order, takes the lowest empty entry, else the entry not taken in
  this burst with the smallest stamp (the lowest on a tie), which starts
  from zero. Each hypothesis then updates its word::

      D_sum = min(D_sum + min(rnd(D, (r >> 1) + 1), 65535), 2^20 - 1)
      Q_sum = sat(Q_sum + sat(rnd(Q, r + 2), 16), 20)   per part

  The shifts normalize by the energy of the burst (``r`` of Energy), so
  every burst weighs alike whatever its gain. The unit rounds in two steps,
  a shift by one bit less and then ``(x + 1) >> 1``, which gives the same
  value. The best hypothesis is the
  largest ``D_sum`` of the entry of ``L0``, the lowest ``ibar`` on a tie,
  ``D1`` is its sum and ``D2`` the second largest of the eight (equal to
  ``D1`` on a tie), and its ``Q_sum`` gives the wrap. The final identity of
  a candidate therefore has PBCH sums over every burst since it last
  entered the leaders.

The CORDIC of Measurement, run on the pair that gives the wrap, gives
``phi_d``, and ``c = rnd(phi_d 3827, 16)`` is a CFO estimate that is
unambiguous to about 0.47 spacings either way. The wrap is ``w = 1`` if
``c - f0 > 957``, ``w = -1`` if ``c - f0 < -957``, and ``w = 0`` otherwise.

Records
-------

The record layout is the one of :doc:`interface`. For search records:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Field
     - Value
   * - Tag
     - ``TAG`` of the SEARCH job
   * - Cell identity
     - ``3 (h1 div 3) + N_ID2`` of the candidate's last burst
   * - SSB index, half-frame
     - Best PBCH DMRS hypothesis of the sums of the last burst's ``L0``
   * - Candidate, generation
     - ``c``, generation of the last burst
   * - Identity found
     - Found bit of the last burst (``8064 M1 >= 33 S_M``)
   * - Word 1
     - ``seq_sss_timing`` of the last burst
   * - CFO, RSRP, SINR
     - Measurement of the last burst
   * - Word 3, bits 31:16
     - ``M1`` of the last burst

SSB records carry the job's tag, ``cfg_cell_id``, the best hypothesis, the
match bit (best ``ibar`` equals ``SSB_INDEX + 4 HALF_FRAME`` of the
descriptor), bits 31:0 of ``T``, ``f``, RSRP, SINR and the DMRS field. Bit
30 of word 0 and the bits not named are zero.

At ``seq_search_end`` the unit finishes any item in progress and any
pending start, then writes one search record per candidate served in this
search, in candidate order, one per cycle, and pulses ``sss_job_done`` with
the SEARCH job's context in the cycle after the last record (at once if
there is none). An SSB job writes its record and pulses ``sss_job_done`` in
the next cycle.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 30 6 6 58

   * - Port
     - Dir
     - Width
     - Function
   * - ``clk``, ``rst_n``, ``seq_srst``
     - in
     - 1
     - Gated clock, reset, soft reset.
   * - ``seq_job_valid``, ``seq_job_ctx``, ``seq_job_bank``,
       ``seq_job_desc``
     - in
     - 1, 3, 1, 192
     - Dispatch. SEARCH and SSB jobs are taken, others ignored.
   * - ``seq_search_run``, ``seq_search_end``
     - in
     - 1
     - Search level and end pulse. The metric store sleeps while
       ``seq_search_run`` is low and no candidate work remains.
   * - ``seq_sss_start``, ``seq_sss_cand``, ``seq_sss_gen``,
       ``seq_sss_root``, ``seq_sss_bank``, ``seq_sss_slot``,
       ``seq_sss_timing``, ``seq_sss_cfo``
     - in
     - 1, 2, 4, 2, 1, 4, 32, 16
     - Candidate start, with the first packed slot ``4 c`` and the frozen
       CFO.
   * - ``cfg_cell_id``, ``cfg_search_margin``
     - in
     - 10, 8
     - Serving cell, ``SEARCH_CFG.MARGIN``.
   * - ``grid_written``
     - in
     - 28
     - Written flags of the grid.
   * - ``sss_grid_req``, ``sss_grid_search``, ``sss_grid_bank``,
       ``sss_grid_sym``, ``sss_grid_sc``
     - out
     - 1, 1, 1, 4, 9
     - Grid read request. With ``sss_grid_search`` high the address is a
       packed search slot and an SSB subcarrier, otherwise a grid symbol and
       subcarrier.
   * - ``grid_sss_gnt``, ``grid_sss_rvalid``, ``grid_sss_rdata``,
       ``grid_sss_rexp0``, ``grid_sss_rexp1``, ``grid_sss_rflag``
     - in
     - 1, 1, 64, 6, 6, 1
     - Grant and read data. The overrun flag is not used.
   * - ``sss_cand_done``, ``sss_cand_done_cand``, ``sss_lead``
     - out
     - 1, 2, 1
     - A candidate's grid reads are done.
   * - ``sss_meas_valid``, ``sss_meas_data``
     - out
     - 1, 128
     - Record, one cycle each.
   * - ``sss_job_done``, ``sss_job_done_ctx``
     - out
     - 1, 3
     - Job finished.
   * - ``sss_idle``
     - out
     - 1
     - No request pending, no item, record or job end outstanding.

The requests are ``seq_sss_start``, ``seq_job_valid`` with ``TYPE`` SSB and
``seq_search_end``. ``sss_idle`` is low from the cycle after any of them
until the work it started is done, and also while ``sss_cand_done``,
``sss_meas_valid`` or ``sss_job_done`` is high, so that a gated clock never
holds a pulse. A SEARCH dispatch only records the job's context and tag and
clears the candidate state, in the cycle it arrives. ``sss_cand_done``
pulses exactly once for each start that is served. ``seq_srst`` and
``rst_n`` drop every pending request, item and record, and clear the
candidate state, so the next burst of every candidate is a first burst.

Timing
------

``sss_cand_done`` pulses about 40 cycles after the read data of the last
DMRS read returns, once the PBCH sums, the wrap and the margin test are
complete. A search item makes 254 energy reads, 762 product reads and
4,608 DMRS reads (four leaders), and its correlation takes 128,016 cycles,
so a candidate holds its grid slots for about 138,000 cycles (1.8 ms) plus
the time it waits behind other candidates. Four candidates took 551,744
cycles (7.2 ms) in the ``sss_ident`` test (``make test TESTS=sss_ident``, commit
424312c), with 70 % of the grid requests granted, within the 20 ms
burst period.

Multiplies and clock gating
---------------------------

The correlation and the metric store need no multiplier: the SSS sequence
is a sign and the metric a sum of shifted parts. The multiplies are listed
below per item of their rate.

.. list-table::
   :header-rows: 1
   :widths: 34 20 18 28

   * - Multiply
     - Operands (bits)
     - Per
     - Count
   * - Energy, ``re^2`` and ``im^2``
     - 20 x 16
     - energy read (RE pair)
     - 4, 254 reads per item
   * - SSS product, ``h s``
     - 20 x 16
     - product read of the SSS
     - 8, over two cycles, 381 per search item, 127 per SSB job
   * - DMRS pair, ``t conj(t)``
     - 17 x 17
     - DMRS RE of a later symbol
     - 8, 48 per hypothesis, 32 hypotheses per search item, 8 per SSB job
   * - CFO, gain, mean energy
     - 16 x 12, 30 x 17, 43 x 9
     - item
     - 1 each
   * - Coarse CFO
     - 16 x 13
     - item
     - 1
   * - PBCH lead, ``(16 + MARGIN) D2``
     - 10 x 21
     - search item
     - 1
   * - Identity margin, ``(16 + MARGIN) m2``
     - 10 x 16
     - search item
     - 1
   * - ``N_ID1`` of an SSB job, ``683 N_ID``
     - 11 x 11
     - SSB job
     - 1

An item keeps the unit busy for about 138,000 cycles, almost all of them in
the correlation, and the multipliers work only in the short read phases
before and after it. The energy and product stage of ``snp_sss_front``
therefore has four ``snp_mul`` rather than eight. An energy read squares the
four components of its RE pair. An SSS product read gives the direct
products ``hr sr`` and ``hi si`` of both antennas in the first cycle after
the return and the cross products ``hr si`` and ``hi sr`` in the second,
with the channel operands held and the data operands swapped within each
antenna. The PSS and SSS reads of a pass alternate, so the cycle after an
SSS return never brings another product read. ``q_re`` is summed from the
direct products, and ``q_im`` is added as the cross products leave the
multipliers, so each value reaches the product buffer in the same cycle as
before.

Every multiplier of the unit is clocked only from its operand cycle to its
product, and its operands hold their value while it is idle. The coarse-CFO
multiplier takes the final CORDIC angle from a register of its own, loaded
once the rotation ends, so its inputs stay still while the CORDIC turns. The
groups below have gates of their own, named after the group
(``sss_<group>_load``, ``sss_<group>_clk``).

.. list-table::
   :header-rows: 1
   :widths: 30 22 48

   * - Group
     - Gate
     - Opened when
   * - Channel operands (4 x 20 bits)
     - ``u_front.u_gate_op_a``
     - An energy read or an SSS product read returns.
   * - Data operands (4 x 16 bits)
     - ``u_front.u_gate_op_b``
     - As above, and in the cycle after an SSS product read, for the swap.
   * - Energy and product multipliers
     - ``u_front.u_gate_mul``
     - Stage 1 or 2 holds an energy, direct or cross product.
   * - PSS window (7 taps x 4 x 17 bits)
     - ``u_front.u_gate_window``
     - A PSS product read returns, or an SSS read that retires a tap.
   * - DMRS pair multipliers (8)
     - ``u_dmrs.u_gate_pair_mul``
     - A DMRS RE of the pair range is in stage 2, or its product is in
       stage 3.
   * - Record multipliers (3)
     - ``u_meas.u_gate_product``
     - The record state machine waits for its products.
   * - Coarse-CFO multiplier
     - ``u_wrap.u_gate_scale``
     - The two cycles after the CORDIC angle is held.
   * - PBCH lead multiplier
     - ``u_pbch.u_gate_margin``
     - The lead state after the last PBCH sum of an item.
   * - PBCH table word (a flag pair, 11-bit hypothesis, 4-bit stamp)
     - ``u_pbch.g_entry[i].u_gate_entry``
     - The word is cleared, kept by a leader or taken by a new one, or a
       soft reset.
   * - PBCH shifted values (27 and 2 x 42 bits)
     - ``u_pbch.u_gate_shift``
     - A hypothesis ends.
   * - PBCH terms (3 x 16 bits)
     - ``u_pbch.u_gate_term``
     - The cycle after the shift.
   * - PBCH stored word (60 bits)
     - ``u_pbch.u_gate_word``
     - The stored word of a hypothesis returns.
   * - PBCH sums (3 x 20 bits)
     - ``u_pbch.u_gate_sum``
     - The cycle after the stored word.
   * - Best PBCH hypothesis (two sums, a pair sum)
     - ``u_pbch.u_gate_best``
     - A sum of the first leader is written.
   * - Identity margin multiplier
     - ``u_ctl.u_gate_margin``
     - The margin test after a candidate.
   * - ``N_ID1`` multiplier
     - ``u_ctl.u_gate_third``
     - An SSB job waits for its identity.

The PSS window has no reset, because the first product read of every pass
clears it before any product uses it. The PBCH entry table (32 entries of a
hypothesis, a stamp and two flags) is control state and is reset.

Unit synthesis (``make synth DESIGN=snp_sss``, before placement, commit
9ac42bb) gives the figures below beside those of the second design at
d013c29. The metric store now takes two 4096 x 16 macros and the PBCH sums a
256 x 64 macro. The worst setup path at both corners is still the unbuffered
``sss_m_s2`` net of the DMRS pair multipliers (413 loads, one stage of
16.7 ns at the slow corner), and the new paths of ``snp_sss_pbch`` fail only
behind unbuffered nets of the same kind (``sss_cand_q``, ``sss_norm_shift``).
The worst hold paths end at SRAM data pins. The unit has not been placed in
this design.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Figure
     - Second design (d013c29)
     - Third design (9ac42bb)
   * - Cells (buffers)
     - 164,809 (85,661)
     - 176,446 (92,023)
   * - Registers
     - not recorded
     - 9,377
   * - Area (mm2)
     - 2.094
     - 2.601
   * - Setup WNS slow, fast (ns)
     - -19.865, -0.848
     - -19.184, -0.587
   * - Hold WNS slow, fast (ns)
     - -0.590, -0.221
     - -0.728, -0.273

Structure
---------

``snp_sss_ctl`` holds the requests, the candidate state and the records.
``snp_sss_read`` runs the steps of an item, issues the grid reads, loops
over the leaders and keeps the PBCH DMRS generator (an ``snp_rs_gold``).
``snp_sss_front`` computes the energies, the reference exponent and the
products (four ``snp_mul``), ``snp_sss_dmrs`` the DMRS metrics and the pair
sums ``Q`` of every hypothesis (eight ``snp_mul`` and a buffer of 24 gated
words), ``snp_sss_corr`` the sequences, the correlation, the metric store
and the leaders, ``snp_sss_pbch`` the PBCH entry table, its store and the
PBCH lead, ``snp_sss_meas`` the CORDIC and the record fields, and
``snp_sss_wrap`` the CORDIC of the pair that gives the wrap and the wrap of
the CFO field. The sequence and CORDIC constants are in
``rtl/include/snp_sss_tables.vh``, generated by
``scripts/gen_sss_tables.py``.

Verification
------------

The unit testbench ``dv/tb/sss`` puts SS/PBCH blocks made by
``dv/tb/sss/sss_cases.py`` into a model of the grid read port, which grants
a random share of the requests and returns data three cycles after the
grant. Search candidates are written into the packed slots of bank 1 and SSB
jobs into the normal layout. The blocks come from py3gpp sequences through ``dv/stim``, with a
flat channel per antenna, a small delay, a residual CFO and AWGN, and an
exponent per symbol and antenna between -1 and +1. The tests check the
records against the truth of the stimulus (cell identity, SSB index,
half-frame, integer shift, candidate, generation, timing, the fine CFO of a
search record within 82 units, that is 2 % of a subcarrier spacing, and, for
SSB jobs, the match bit and the residual CFO within 200 units), the job ends, the
gating rule and the checker in ``dv/sva/snp_sss_sva.sv``. The found bit of a
candidate of noise alone must be clear. With ``+model=1`` the testbench also
runs each work item through ``snp_sss_run`` of the
reference model (``dv/tb/sss/tb_sss_model.c`` calls it over DPI) and
compares every record bit for bit.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Test
     - Case
   * - ``sss_ident``
     - Four cells at 10 dB, one burst.
   * - ``sss_lead``
     - One cell at 3 dB and three candidates of noise alone, margin 8, the
       lead must be high. The search ends, and ``seq_search_run`` falls,
       before the candidates are served.
   * - ``sss_lead_pbch``, ``sss_lead_pbch_model``
     - The case of ``sss_lead`` with data in place of the cell's PBCH DMRS:
       the identity leads by the margin, but no PBCH hypothesis does, so the
       lead must stay low. The SSB index and CFO of that record are not
       checked. The second also runs bit for bit against the model.
   * - ``sss_shift``
     - Integer shifts of -1, 0 and +1, margin 0, the lead must stay low.
   * - ``sss_pbch``
     - Eight cells covering every SSB index and half-frame, two bursts with
       a new generation each.
   * - ``sss_stale``
     - A cell at 15 dB, then a different cell at 0 dB under a new
       generation, which must be reported.
   * - ``sss_ssb``
     - Four SSB jobs, one dispatched before its symbols are written and one
       with the wrong expected hypothesis.
   * - ``sss_accum``, ``sss_accum_seed2``
     - Four candidates over four bursts at -6 dB per antenna with residual
       CFOs up to 0.03 subcarrier spacings, the second with 50 % of the
       reads granted.
   * - ``sss_residual``, ``sss_residual_model``
     - Four candidates over two bursts at 3 dB with residual CFOs of 0.13,
       -0.16, 0.2 and -0.2 subcarrier spacings, the second also bit for bit
       against the reference model.
   * - ``sss_wrap``, ``sss_wrap_model``
     - Four candidates over two bursts at 3 dB with residual CFOs of 0.3,
       -0.3, 0.45 and -0.45 subcarrier spacings, past the wrap of the
       PSS-to-SSS phase, read within 82 units. The second also runs bit for
       bit against the model.
   * - ``sss_found``, ``sss_found_model``
     - Two cells at 0 dB and two candidates of noise alone over three
       bursts. The cells must carry the found bit and the noise candidates
       must not. The second also runs bit for bit against the model.
   * - ``sss_ssb_model``, ``sss_ident_model``, ``sss_accum_model``
     - The cases of ``sss_ssb``, ``sss_ident`` and ``sss_accum``, bit for bit
       against the reference model.
   * - ``sss_q1``, ``sss_q1_model``
     - Two candidates over three bursts at 3 dB and 0 dB. In the first burst
       of candidate 0 a cell of the same root at twice the amplitude lies on
       the true cell, and the testbench checks that this cell ranks first.
       The true cell alone follows in the later bursts, and the records must
       give its identity, SSB index and CFO within 82 units. The second also
       runs bit for bit against the model.
   * - ``sss_reset``, ``sss_hard_reset``
     - Soft reset (the first with 40 % of the reads granted) or ``rst_n``
       in mid-candidate, then a clean search whose SEARCH job comes in the
       first cycle after the reset.

The model self-test ``model_search_sequences`` (``make test``) runs the same
case on a hand-built grid over three bursts: the other cell ranks first in
the first burst, and the true identity, SSB index and a CFO within 82 units
must follow. With the other cell at twice the amplitude and in the same
timing, the channel estimate of the first burst is that of both cells, so
the true identity's term of that burst carries a phase error into the sum:
the fine CFO is 351 against 410 sent, an error of 59 units (1.4 % of a
spacing).
