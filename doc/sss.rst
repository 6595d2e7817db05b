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
     - ``seq_sss_bank``, ``seq_sss_slot``
     - ``seq_job_bank``, ``START_SYM``
   * - ``o``
     - ``30 + seq_sss_shift``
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

They are 23 bits and exact. The burst metric is the magnitude of the sum,
approximated as the larger part plus 3/8 of the smaller::

    a = max(|A_re|, |A_im|),  b = min(|A_re|, |A_im|)
    u = min(rnd(a + ((3 b) >> 3), 4), 32767)

The approximation lies within 6.8 % of the true magnitude. A residual CFO turns the PSS-to-SSS phase of every hypothesis
alike, so the metric does not depend on it, and a residual up to the range
of the fine CFO estimate (about 0.23 subcarrier spacings) costs only the
small loss of the subcarrier offset itself. Hypotheses run in the order ``N_ID1`` = 0 to 335 and, for each,
``s`` = -1, 0, +1, one ``n`` per cycle, 128,016 cycles per candidate. The
hypothesis number is ``h = 3 N_ID1 + s + 1``.

An SSB job computes ``A_re`` and ``A_im`` for its one hypothesis and does
not touch the metric store.

Metric store
------------

The store is one 4096 x 16 single-port RAM, address ``1024 c + h`` for
candidate ``c``. Its sleep input is high while ``seq_search_run`` is low and
no candidate start is pending or served, so its contents are lost between
searches. A search that ends, with ``seq_search_run`` falling, before its
last candidates are served keeps the store awake for them. Each hypothesis
of a candidate is read once and written once per burst::

    M = sat(M_old + u, 16)

where ``M_old`` is the stored value, or zero in the candidate's first burst
of its generation. A candidate is in its first burst when it has not been
served since the SEARCH job was dispatched, or when ``seq_sss_gen`` differs
from the generation it was last served with. This is how work of a stale
generation is dropped: the new generation writes every hypothesis fresh,
with no clearing pass.

While the metrics are written, the two largest values of the candidate are
kept, ``M1`` with its hypothesis ``h1`` and ``M2``. The first hypothesis
(``h = 0``) sets ``M1 = M``, ``h1 = 0`` and ``M2 = -32768``. For each later
``M`` in hypothesis order: if ``M > M1``, then ``M2 = M1`` and ``M1 = M``,
``h1 = h``; otherwise if ``M > M2``, ``M2 = M``. Whenever ``M1`` is set,
the pair ``(A_re, A_im)`` of this hypothesis in this burst is kept as
``C``. Ties therefore go to the lower hypothesis. The best identity of
the candidate is ``N_ID1 = h1 div 3``, its shift ``s1 = (h1 mod 3) - 1``,
and its cell identity ``3 N_ID1 + N_ID2``. For an SSB job ``C`` is the pair
of its one hypothesis.

Found bit
  The sum ``S`` of the ``M`` written for the candidate in this burst, all
  1,008 of them, is kept beside ``M1``. Nearly all of them are noise, so
  ``S / 1008`` is the noise level of the metrics. The candidate also counts
  the bursts ``B`` summed in its metrics (1 in a first burst, then one more
  per burst, at most 7). The identity counts as found when ``M1 > 0`` and
  ``8064 M1 >= K(B) S``, computed exactly, that is when ``M1`` is at least
  ``K(B) / 8`` times the mean metric.

  .. list-table::
     :header-rows: 1

     * - ``B``
       - 1
       - 2
       - 3
       - 4
       - 5 to 7
     * - ``K(B)``
       - 33
       - 26
       - 23
       - 21
       - 20

  A sum over more bursts spreads less about its mean, so the factor falls
  with ``B``. The factors were set from the statistics of the metric alone
  (a simulation of 1,008 noise metrics per candidate) so that with noise
  alone the largest metric passes in about one candidate in 1,000. ``S``
  needs 25 bits, and the comparison is registered twice because it is read
  only when the item is done.

Early end
  After each candidate, ``m1`` is the largest ``M1`` over the candidates
  served in this search, and ``m2`` is the second largest value of the set
  of their ``M1`` and ``M2`` (equal to ``m1`` when two candidates share the
  largest ``M1``). ``sss_lead`` is high when ``cfg_search_margin`` is not
  zero, ``m1 > 0`` and ``16 m1 >= (16 + cfg_search_margin) m2``, computed
  exactly. It takes its new value in the cycle of ``sss_cand_done`` and is
  low from the dispatch of a SEARCH job until the first candidate is done.
  Note that ``m2`` is usually the ``M1`` of another candidate, so with two
  real cells of similar strength the lead stays low.

Measurement
-----------

Phase and magnitude
  The phase of ``C`` is the CFO rotation from the PSS to the SSS, whatever
  the channel, so pairs of several bursts add coherently. Each candidate
  keeps ``C_acc`` (27 bits per component) and the ``(N_ID1, s1)`` it
  belongs to. For a search candidate that is not in its first burst and
  whose best ``(N_ID1, s1)`` is the one kept, ``C_acc = C_acc + C``,
  otherwise ``C_acc = C``. An SSB job uses ``C_acc = C``. Fifteen bursts
  at most cannot overflow 27 bits.

  A CORDIC in vectoring mode takes ``(x, y)``. If ``x < 0``,
  ``(x, y) = (-x, -y)`` and ``z = -32768``, else ``z = 0``. Then for ``i`` =
  0 to 13: if ``y >= 0``, ``x' = x + (y >> i)``, ``y' = y - (x >> i)``,
  ``z' = z + T(i)``, else ``x' = x - (y >> i)``, ``y' = y + (x >> i)``,
  ``z' = z - T(i)``. ``x`` and ``y`` are 30 bits and never overflow. ``z``
  is taken modulo 2^16 as a signed value, in 2^-16 turns.
  ``T(i) = round(65536 atan(2^-i) / (2 pi))``, that is 8192, 4836, 2555,
  1297, 651, 326, 163, 81, 41, 20, 10, 5, 3, 1. The phase ``phi`` is the
  final ``z`` of a run on ``C_acc``. A second run on ``C`` gives the
  scaled magnitude ``g = rnd(x 11526, 16)`` with its final ``x``. The
  constant removes the CORDIC gain and the estimate's weight: the window
  weights add up to 877 over the 127 SSS REs, and ``P`` counts 254 REs, so
  11526 is ``round(65536 / 1.64676 x 254 / 877)``.

Fine CFO
  The SSS is 1,096 samples after the PSS, so
  ``f0 = rnd(phi 1914, 16)``, in 2^-12 subcarrier spacings, signed. This
  covers about 0.23 subcarrier spacings either way, and the phase between
  the PBCH DMRS of consecutive symbols (see PBCH DMRS) decides which turn
  it belongs to: ``f = f0 + 1914 w``.

CFO field
  Search: ``sat(seq_sss_cfo + 4096 s1 + f, 16)``, where ``seq_sss_cfo`` is
  the CFO, in 2^-12 subcarrier spacings, at which the candidate's SSB
  appears centered at grid subcarrier ``o + 120``, that is the NCO's CFO plus
  4096 ``seq_sss_shift``. SSB: ``sat(f, 16)``.

RSRP
  ``P_mean = rnd(P 129, 16)``, about ``P / 508``, the mean energy per RE and
  antenna. The field is ``sat(L(P_mean) + 32 E, 16)``, signed.

SINR
  With ``S = g 2^r``, the signal energy of the PSS and SSS REs, and
  ``N = P - S`` when ``P > S``, else ``N = 0``, the field is
  ``sat(L(S) - L(N), 16)``, signed, with ``L(S) = L(g) + 16 r`` for
  ``g >= 1`` and 0 for ``g = 0``.

PBCH DMRS
---------

The eight hypotheses ``ibar`` = 0 to 7 (SSB index ``ibar mod 4``,
half-frame ``ibar div 4``, L = 4) are tested for the best cell identity
``N_ID`` of the item, with ``v = N_ID mod 4``. For each hypothesis in turn
the DMRS REs are read in increasing ``m`` (144 reads, 1,152 in all):
``m`` = 0 to 59 in SSB symbol 1 at SSB subcarrier ``4 m + v``, ``m`` = 60 to
71 in symbol 2 at ``4 (m - 60) + v``, ``m`` = 72 to 83 in symbol 2 at
``192 + 4 (m - 72) + v`` and ``m`` = 84 to 143 in symbol 3 at
``4 (m - 84) + v``, each at the subcarrier shifted by ``s1``
(``o + s1 + k``). The reference is the sequence of TS 38.211, 7.4.1.4.1,
with ``c_init = 2^11 (ibar + 1) (N_ID div 4 + 1) + 2^6 (ibar + 1) + v``
and bits ``c0 = c(2 m)``, ``c1 = c(2 m + 1)``.

Each RE of antenna ``a`` is aligned to ``E`` as ``(yr, yi)`` and
despread without the 1/sqrt(2)::

    t_re = (1 - 2 c0) yr + (1 - 2 c1) yi
    t_im = (1 - 2 c0) yi - (1 - 2 c1) yr

The REs form twelve blocks of twelve (``m div 12``). Per block and antenna
``B`` is the sum of ``t``, and the metric is::

    D(ibar) = sum over blocks and antennas of |B_re| + |B_im|

27 bits, exact. The best hypothesis has the largest ``D``, the lowest
``ibar`` on a tie. The DMRS field of the SSB record is
``min(D >> 6, 65535)``.

Symbols 1 and 2, and 2 and 3, are 548 samples apart, and the DMRS of
symbol 2 lies on the same subcarriers as that of its neighbours. The
despread values of the best hypothesis give the pair sum::

    Q = sum over a, i = 0 to 11 and the four pairs (later, earlier) of
        t(later + i) conj(t(earlier + i))

with the pairs ``(60, 0)``, ``(72, 48)``, ``(84, 60)`` and ``(132, 72)`` in
``m``. ``Q`` is exact in 42 bits. The unit forms ``Q`` for every hypothesis
as it reads it, keeping the 24 edge values of symbols 1 and 2 in a buffer,
and keeps the sum of the best. The CORDIC of Measurement, run on ``Q``,
gives ``phi_d``, and ``c = rnd(phi_d 3827, 16)`` is a CFO estimate that is
unambiguous to about 0.47 spacings either way. The wrap is ``w = 1`` if
``c - f0 > 957``, ``w = -1`` if ``c - f0 < -957``, and ``w = 0`` otherwise.
At -6 dB per antenna the error of ``c`` stays well inside the 0.23 spacings
that the decision allows, so one burst is enough and ``Q`` is not summed
over bursts.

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
     - Best PBCH DMRS hypothesis of the last burst
   * - Candidate, generation
     - ``c``, generation of the last burst
   * - Identity found
     - Found bit of the last burst (``8064 M1 >= K(B) S``)
   * - Word 1
     - ``seq_sss_timing`` of the last burst
   * - CFO, RSRP, SINR
     - Measurement of the last burst
   * - Word 3, bits 31:16
     - ``M1``, signed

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
       ``seq_sss_root``, ``seq_sss_shift``, ``seq_sss_bank``,
       ``seq_sss_slot``, ``seq_sss_timing``, ``seq_sss_cfo``
     - in
     - 1, 2, 4, 2, 3, 1, 4, 32, 16
     - Candidate start.
   * - ``cfg_cell_id``, ``cfg_search_margin``
     - in
     - 10, 8
     - Serving cell, ``SEARCH_CFG.MARGIN``.
   * - ``grid_written``
     - in
     - 28
     - Written flags of the grid.
   * - ``sss_grid_req``, ``sss_grid_bank``, ``sss_grid_sym``,
       ``sss_grid_sc``
     - out
     - 1, 1, 4, 9
     - Grid read request.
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

``sss_cand_done`` pulses about 15 cycles after the read data of the last
DMRS read returns, once the DMRS metrics and the margin test are complete.
A candidate therefore holds its grid slots for about 132,000 cycles
(1.7 ms) plus the time it waits behind other candidates. Four candidates
took 526,500 cycles (6.9 ms) in the ``sss_ident`` test (``make test``),
with 70 % of the grid requests granted, within the 20 ms burst period.

Multipliers and clock gating
----------------------------

An item keeps the unit busy for about 132,000 cycles, almost all of them in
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

Every multiplier of the unit except the two of ``snp_sss_ctl`` and the one
of ``snp_sss_wrap`` is clocked only from its operand cycle to its product,
and its operands hold their value while it is idle. The groups below have
gates of their own, named after the group (``sss_<group>_load``,
``sss_<group>_clk``).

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

The PSS window has no reset, because the first product read of every pass
clears it before any product uses it.

With these changes the unit has 18 ``snp_mul`` instead of 22. Unit
synthesis (``make synth DESIGN=snp_sss``, before placement) gives the
figures below. The worst setup paths at both corners stay in the DMRS pair
multipliers and are not changed by the sharing.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Figure
     - Eight front multipliers
     - Four front multipliers
   * - ``snp_mul`` instances
     - 22
     - 18
   * - Registers
     - 8,813
     - 8,229
   * - Area (mm2)
     - 2.314
     - 2.094

In the SSB-only power schedule (``top_power_ssb``) the unit clock is open
in 4.33 % of the cycles, and the new gates in 0.0003 % (record
multipliers) to 0.055 % (front multipliers and data operands).

Structure
---------

``snp_sss_ctl`` holds the requests, the candidate state and the records.
``snp_sss_read`` runs the steps of an item, issues the grid reads and keeps
the PBCH DMRS generator (an ``snp_rs_gold``). ``snp_sss_front`` computes
the energies, the reference exponent and the products (four ``snp_mul``), ``snp_sss_dmrs``
the DMRS metrics and the pair sum ``Q`` (eight ``snp_mul`` and a buffer of
24 gated words), ``snp_sss_corr`` the sequences, the correlation and the
metric store, ``snp_sss_meas`` the CORDIC and the record fields, and
``snp_sss_wrap`` the CORDIC of ``Q`` and the wrap of the CFO field. The
item ends about 20 cycles after the DMRS metrics, once the wrap is known. The
sequence and CORDIC constants are in ``rtl/include/snp_sss_tables.vh``,
generated by ``scripts/gen_sss_tables.py``.

Verification
------------

The unit testbench ``dv/tb/sss`` puts SS/PBCH blocks made by
``dv/tb/sss/sss_cases.py`` into a model of the grid read port, which grants
a random share of the requests and returns data three cycles after the
grant. The blocks come from py3gpp sequences through ``dv/stim``, with a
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
   * - ``sss_reset``, ``sss_hard_reset``
     - Soft reset (the first with 40 % of the reads granted) or ``rst_n``
       in mid-candidate, then a clean search whose SEARCH job comes in the
       first cycle after the reset.
