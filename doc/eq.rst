Equalizer and LLR unit (snp_eq)
===============================

snp_eq reads the data REs of every dispatched job from the grid, equalizes
them with the channel estimates of snp_chest and sends one AXI4-Stream beat
per RE and layer. A two-layer RE goes through a 2x2 MMSE solve and a
one-layer RE through maximum-ratio combining regularized by the noise
variance. Both run on the same per-layer datapath, so a one-layer RE gives
the same numbers either way. Each beat holds max-log LLRs scaled by the
post-equalization SINR, or the equalized symbol itself. The notation (``>>``,
``rnd``, ``sat``) is that of :doc:`microarch`, and every value is an integer.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 30 8 8 54

   * - Port
     - Dir
     - Width
     - Function
   * - ``clk``, ``rst_n``, ``seq_srst``
     - in
     - 1
     - Clock, reset and soft reset.
   * - ``seq_job_valid``, ``seq_job_ctx``, ``seq_job_bank``,
       ``seq_job_late``, ``seq_job_desc``
     - in
     - 1, 3, 1, 1, 192
     - Job dispatch.
   * - ``grid_written``
     - in
     - 28
     - Written flags, bit ``14 b + l``.
   * - ``eq_grid_req``, ``eq_grid_bank``, ``eq_grid_sym``, ``eq_grid_sc``,
       ``grid_eq_gnt``
     - out, in
     - 1, 1, 4, 9, 1
     - Grid read request and grant.
   * - ``grid_eq_rvalid``, ``grid_eq_rdata``, ``grid_eq_rexp0``,
       ``grid_eq_rexp1``, ``grid_eq_rflag``
     - in
     - 1, 64, 6, 6, 1
     - Grid read data, three cycles after the grant.
   * - ``eq_rs_start``, ``eq_rs_desc``, ``eq_rs_sym``
     - out
     - 1, 192, 4
     - Data-RE list request to snp_rs.
   * - ``rs_data_valid``, ``eq_rs_ready``, ``rs_data_sc``,
       ``rs_data_last``, ``rs_data_empty``
     - in, out
     - 1, 1, 9, 1, 1
     - Data-RE list.
   * - ``chest_est_ready``, ``chest_ctx_exp``
     - in
     - 84, 36
     - Estimate ready flags and reference exponents.
   * - ``chest_est_early``, ``chest_est_fill``
     - in
     - 84, 9
     - Symbols of the estimate being written, and the carrier subcarrier
       below which it can be read.
   * - ``eq_est_req``, ``eq_est_ctx``, ``eq_est_sym``, ``eq_est_sc``
     - out
     - 1, 3, 4, 9
     - Estimate read.
   * - ``chest_est_rvalid``, ``chest_est_rdata``, ``chest_est_noise``
     - in
     - 1, 128, 24
     - Estimate data, five cycles after the request.
   * - ``eq_sym_done``, ``eq_sym_done_ctx``, ``eq_sym_done_sym``
     - out
     - 1, 3, 4
     - Every RE of a (job, symbol) read.
   * - ``eq_job_done``, ``eq_job_done_ctx``, ``eq_job_done_flagged``
     - out
     - 1, 3, 1
     - Job finished.
   * - ``eq_closing``
     - out
     - 1
     - Closing beats pending after the soft reset.
   * - ``cfg_llr_scale``
     - in
     - 8
     - ``EQ_CFG.LLR_SCALE``.
   * - ``axis_*``
     - out, in
     - 
     - AXI4-Stream output, see :doc:`interface`.
   * - ``eq_idle``
     - out
     - 1
     - No job, no RE in flight, no beat held, no completion pending and
       ``eq_closing`` low.

Scanning
--------

snp_eq keeps the dispatched PDSCH, PDCCH and SSB jobs in dispatch order and
ignores SEARCH dispatches. It serves the oldest slot first, within a slot the
symbols in increasing order, and within a symbol the jobs that contain it in
dispatch order. A late PDSCH is served as its own backlog, interleaved with
the other jobs per (job, symbol), and a backlog symbol that is ready goes
first.

A (job, symbol) starts when the symbol's written flag is set and the job's
``chest_est_ready`` or ``chest_est_early`` bit is set. snp_eq then asks snp_rs
for the data REs of the symbol and reads each once from the grid, in
increasing subcarrier order, with its estimate and noise variance. While the
ready bit is low, an RE is issued only if its subcarrier lies below
``chest_est_fill`` (registered, one cycle late), so the symbol follows the
estimate stage of snp_chest, which writes one subcarrier every two cycles
for two layers. The first data symbols of a job therefore leave while their
estimate is still filtered. When
``rs_data_empty`` answers, the symbol has no beats. ``eq_sym_done`` pulses
after the estimate of the last RE has returned, or on the empty answer.

A symbol is empty exactly when it is a DMRS symbol (a bit of ``DMRS_POS``, or
the symbol after it with ``DOUBLE``) of a PDSCH job whose ``CDM_NODATA``
covers every CDM group of its type (2 or 3 for type 1, 3 for type 2). snp_eq
uses this rule to place ``axis_tlast``, because the last data symbol of a job
can come before an empty symbol.

The data REs of an SSB job are the PBCH REs that snp_rs lists, so SSB symbol
0 is empty. The job is treated as one layer of QPSK whatever its ``MOD`` and
``LAYERS`` fields hold, and ``FORMAT`` applies as for any job.

One RE is issued every cycle for a one-layer job and every other cycle for a
two-layer job. An RE is issued only while at most 62 beats are reserved in
the pipeline and the 64-beat output FIFO, so the pipeline never stalls.

Arithmetic
----------

Inputs
~~~~~~

The grid word gives ``y0`` and ``y1`` (antennas 0 and 1). Each component is
aligned to the job's ``E_ref`` (``chest_ctx_exp``) by the rule of
:doc:`microarch`, with ``grid_eq_rexp0`` for antenna 0 and ``grid_eq_rexp1``
for antenna 1. The estimate word gives ``h00``, ``h01`` (layer 0 on antennas
0 and 1) and ``h10``, ``h11`` (layer 1), already in ``E_ref``, and ``h10``
and ``h11`` are zero for a one-layer job. The noise variance is
``v = max(chest_est_noise, 1)``. The symbol is taken as a unit-power data
symbol on the estimated channel.

Floating values
~~~~~~~~~~~~~~~

Intermediate results are kept as a mantissa and an exponent. ``msb(v)`` is
the bit position of the leading one of ``v > 0``.

A real value ``(m, e)`` stands for ``m * 2^e``, with ``m`` zero or
``2^15 <= m < 2^16``. It is formed from an integer ``v >= 0`` and exponent
``e`` by

* ``N(0, e) = (0, 0)``
* ``N(v, e) = (v >> (n - 15), e + n - 15)`` for ``n = msb(v) >= 15``
* ``N(v, e) = (v << (15 - n), e + n - 15)`` for ``n < 15``

so the mantissa is truncated. The two real operations are

* ``fmul(a, b) = N(a.m * b.m, a.e + b.e)``
* ``fadd(a, b)``: ``b`` if ``a.m = 0``, ``a`` if ``b.m = 0``, otherwise, with
  ``a.e >= b.e`` (swap the operands if not), ``N(a.m + (b.m >> min(a.e - b.e,
  31)), a.e)``.

A complex value ``(r, i, e)`` stands for ``(r, i) * 2^e``, with 16-bit
signed ``r`` and ``i``. It is formed from integers ``(vr, vi)`` by
``C(0, 0, e) = (0, 0, 0)`` and otherwise, with ``n = msb(|vr| OR |vi|)``, by
``(vr >> (n - 14), vi >> (n - 14), e + n - 14)`` for ``n >= 14`` and
``(vr << (14 - n), vi << (14 - n), e + n - 14)`` for ``n < 14``. The shift
right is arithmetic.

Reciprocal
~~~~~~~~~~

The reciprocal of ``q = (m, e)`` uses a 128-entry seed table and one
Newton-Raphson step:

#. ``s = SEED(m[14:8])`` with ``SEED(j) = round(2^32 / (2^15 + 256 j + 128))``,
   17 bits unsigned, from 130562 for ``j = 0`` down to 65664 for
   ``j = 127``. The table ``rtl/snp_eq/snp_eq_seed.v`` is generated by
   ``scripts/gen_eq_seed.py``.
#. ``t = m * s`` and ``f = (2^33 - t) >> 16``.
#. ``r = (s * f) >> 16``.
#. The result is ``N(r, -e - 32)``.

For every normalized ``m``, ``|m * r - 2^32| < 2^-14 * 2^32``, so the
relative error is below ``2^-14`` before the final truncation. A zero
mantissa gives a finite result, which is only ever multiplied by zero.

Solve of one layer
~~~~~~~~~~~~~~~~~~

Layer ``k`` uses its own estimates ``hk0``, ``hk1`` and those of the other
layer, ``ho0``, ``ho1`` (``k = 0, o = 1`` or ``k = 1, o = 0``). A one-layer
job solves layer 0 only. Complex products are exact.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Value
     - Definition
   * - ``Pk``, ``Po``
     - ``|hk0|^2 + |hk1|^2`` and ``|ho0|^2 + |ho1|^2``
   * - ``Dt``
     - ``hk0 * ho1 - ho0 * hk1``
   * - ``U``
     - ``ho1 * y0 - ho0 * y1``
   * - ``Z``
     - ``conj(hk0) * y0 + conj(hk1) * y1``
   * - ``fv``, ``fp``, ``fw``
     - ``N(v, 0)``, ``N(Pk, 0)``, ``N(Po + v, 0)``
   * - ``cd``, ``cu``, ``cz``
     - ``C(Dt, 0)``, ``C(U, 0)``, ``C(Z, 0)``
   * - ``G``
     - ``N(cd.r^2 + cd.i^2, 2 cd.e)``
   * - ``D``
     - ``fadd(G, fmul(fv, fp))``
   * - ``S``
     - ``fmul(fv, fw)``
   * - ``A1``, ``e1``
     - ``(cd.r cu.r + cd.i cu.i, cd.r cu.i - cd.i cu.r)``, ``cd.e + cu.e``
   * - ``A2``, ``e2``
     - ``(fv.m cz.r, fv.m cz.i)``, ``fv.e + cz.e``
   * - ``A``
     - ``C(A2, e2)`` if ``A1`` is zero, ``C(A1, e1)`` if ``A2`` is zero,
       otherwise ``C(A1 + (A2 >> min(e1 - e2, 40)), e1)`` for ``e1 >= e2``
       and ``C((A1 >> min(e2 - e1, 40)) + A2, e2)`` for ``e1 < e2``
   * - ``R``
     - reciprocal of ``fmul(D, S)``
   * - ``T``, ``B``
     - ``fmul(S, R)``, ``fmul(D, R)``
   * - ``SINR``
     - ``fmul(B, D)``
   * - ``x``
     - ``(X(A.r * T.m, A.e + T.e), X(A.i * T.m, A.e + T.e))``

``X(p, e)`` places ``p * 2^e`` at 2048 for 1.0. With ``k = -(e + 11)`` it is
``sat(rnd(p, min(k, 48)), 16)`` for ``k >= 1`` and ``sat(p * 2^(-k), 16)``
for ``k <= 0``.

In exact arithmetic ``x = A / D`` is the unbiased MMSE estimate of the layer
and ``D / S`` is the post-equalization SINR
``1 / (v [(H^H H + v I)^-1]_kk) - 1``. The regularized estimate
``[(H^H H + v I)^-1 H^H y]_k`` equals ``x * SINR / (1 + SINR)``. With one
layer the table gives ``x = h^H y / |h|^2`` and ``SINR = |h|^2 / v``.

LLRs
~~~~

Each layer gives one beat. The LLRs use ``(xr, xi) = x`` and the level unit
``L`` and weight ``K`` of the modulation. The distance terms follow the Gray
mapping of TS 38.211, 5.1, with ``c = xr`` for the even bits and ``c = xi``
for the odd bits. They are the max-log LLRs in piecewise-linear form, exact
wherever the nearest points with the bit at 0 and at 1 are neighbouring
levels.

.. list-table::
   :header-rows: 1

   * - ``MOD``
     - ``Qm``
     - ``L = round(2048 / sqrt(n))``
     - ``K = round(2^15 / sqrt(n))``
   * - QPSK (``n = 2``)
     - 2
     - 1448
     - 23170
   * - 16QAM (``n = 10``)
     - 4
     - 648
     - 10362
   * - 64QAM (``n = 42``)
     - 6
     - 316
     - 5056
   * - 256QAM (``n = 170``)
     - 8
     - 157
     - 2513

The distance terms follow the Gray mapping of TS 38.211, 5.1, where the even
bits ``b(0)``, ``b(2)``, ... select the real level and the odd bits the
imaginary level. For a component ``c`` (``xr`` for even bits, ``xi`` for odd
bits):

.. list-table::
   :header-rows: 1

   * - Bits
     - QPSK
     - 16QAM
     - 64QAM
     - 256QAM
   * - ``b(0)``, ``b(1)``
     - ``c``
     - ``c``
     - ``c``
     - ``c``
   * - ``b(2)``, ``b(3)``
     -
     - ``2L - |c|``
     - ``4L - |c|``
     - ``8L - |c|``
   * - ``b(4)``, ``b(5)``
     -
     -
     - ``2L - |4L - |c||``
     - ``4L - |8L - |c||``
   * - ``b(6)``, ``b(7)``
     -
     -
     -
     - ``2L - |4L - |8L - |c|||``

With ``SC = EQ_CFG.LLR_SCALE`` the weight is
``g = N(SINR.m * SC * K, SINR.e)``. Each distance term ``d`` gives the byte
``clamp(w, -127, 127)``, where ``w = 0`` if ``g.m = 0`` and otherwise, with
``k = 28 - g.e``, ``w = rnd(d * g.m, min(k, 48))`` for ``k >= 1`` and
``w = d * g.m * 2^(-k)`` for ``k <= 0``. The byte is ``SC / 16`` times the LLR
in nats. Note that ``LLR_SCALE`` resets to zero, so every LLR is zero until
you set it.

Equalized symbols
~~~~~~~~~~~~~~~~~

With ``FORMAT`` 1 the beat carries ``xr`` in bits 15:0, ``xi`` in bits 31:16
and the SINR in bits 47:32, unsigned with 6 fractional bits (1.0 is 64),
truncated and saturated to 65535. From ``SINR = (m, e)`` and ``k = e + 6`` it
is 0 for ``m = 0``, ``min(m * 2^k, 65535)`` for ``k >= 0`` and
``m >> min(-k, 16)`` for ``k < 0``. 

Output stage
------------

Beats leave in scan order, with ``axis_tuser`` and ``axis_tkeep`` as
:doc:`interface` defines. ``axis_tlast`` is set on the last layer of the
last RE of the job's last non-empty symbol. ``eq_job_done`` pulses when the
``axis_tlast`` beat is accepted, and ``eq_job_done_flagged`` is set when any
beat of the job carried the error flag. A job with no data RE sends no beat,
and ``eq_job_done`` pulses after its last symbol.

The output FIFO holds ``SNP_OUT_FIFO_DEPTH`` (64) beats in gated flop words
ahead of the output register.

.. list-table::
   :header-rows: 1

   * - Step
     - Cycles
   * - Grid grant to estimate
     - 6
   * - Pass register, solve, LLR stage
     - 1, 29, 10
   * - Grid grant to layer 0 beat in the FIFO
     - 46, and 47 for layer 1
   * - FIFO to output register
     - 1 at the earliest

The two passes of a two-layer RE share the exact terms. Each pass forms the
products of its own layer (the four squares of ``Pk``, ``hk0 * ho1``, ``U``
and ``Z``, 19 multipliers) and takes ``Po`` and the second product of ``Dt``
from the other pass, because ``ho0 * hk1`` of one layer is ``hk0 * ho1`` of
the other. The layer 0 pass therefore waits one cycle for the layer 1 pass. A
one-layer RE has no other pass (``Po`` and ``Dt`` are zero), so it keeps the
rate of one RE per cycle.

At one beat per cycle a 25-RB data symbol with two layers (600 beats) takes
about 800 cycles with the decoder stalling one cycle in four.

No output is combinational from a multiplier or a macro, as traced on the
netlist of ``make synth DESIGN=snp_eq``. The AXI4-Stream outputs come from the
output register, and the estimate read, the data-RE request and every
completion are registered. ``eq_grid_req``, ``eq_rs_ready``, ``eq_grid_sc``,
``eq_closing`` and ``eq_idle`` are combinational from inputs
(``rs_data_valid``, ``grid_eq_gnt``, ``rs_data_sc``, ``seq_srst``,
``grid_written``, ``chest_est_ready``, ``chest_est_early``) and control
registers.

Soft reset
----------

``seq_srst`` clears the scan, the pipeline and the output FIFO, and keeps the
output register and the open-packet flag of each tag. A beat in the output
register stays until it is accepted. Each tag with an open packet then gets,
in ascending tag order, one closing beat with ``axis_tlast`` set and
``axis_tkeep``, ``axis_tdata`` and the ``axis_tuser`` fields zero except the
error flag. ``eq_closing`` is high from the first cycle of ``seq_srst`` until
the cycle after the last closing beat is accepted, or until ``seq_srst``
falls when there is nothing to close. ``eq_job_done`` does not pulse for a
beat accepted while ``eq_closing`` is high. An estimate answer to a read
issued before the soft reset is ignored.

Idle and clock gating
---------------------

``eq_idle`` is high when no RE or beat is inside the unit, the scanner waits
with no symbol open and no estimate read outstanding, no ``eq_sym_done`` or
``eq_job_done`` waits, no beat was accepted in the cycle before, and
``eq_closing`` is low. Open jobs that wait for their next symbol do not
count. ``eq_idle`` falls in the cycle in which the written flag and the
``chest_est_ready`` or ``chest_est_early`` bit of the next (job, symbol) in
scan order are both set,
and stays low without a gap until the symbol's last beat is accepted.
snp_seq opens the unit gate on ``!eq_idle``, ``seq_job_valid`` and the soft
reset.

Every register group wider than about 16 bits loads through its own
``snp_clk_gate``, opened by the valid or write of the stage that loads it,
and the unit clock reaches only the valids, counters, pointers, scanner state
and packet state (293 flops). Values that travel with an item for more than
eight stages sit in gated word arrays (``snp_eq_line``) with one read pointer
per tap: the beat metadata (39 words), ``S`` (11), ``D`` (13, two taps),
``A`` (11) and the LLR payload and controls (8).

Power
-----

``make power DESIGN=snp_eq`` on the full-allocation slot gives 16.60 mW on
``6db6451`` at the typical corner, without the clock-tree estimate, against
the 3.5 mW that the power plan gives the unit. The flop arrays with their taps
and 146 gates take 0.20 mW, and all mux and AND-OR cells of the unit together
take 0.7 mW.

.. list-table::
   :header-rows: 1

   * - Group
     - Cells
     - mW
   * - Combinational logic, mostly multiplier and term adders
     - 125,493
     - 12.06
   * - Multiplier registers
     - 4,209
     - 3.03
   * - Other pipeline registers
     - 6,299
     - 1.32
   * - Output FIFO words and their gates
     - 5,824
     - 0.05
   * - Delay line words, taps and their gates
     - 3,000
     - 0.15
   * - Stage and other clock gates
     - 66
     - 0.03

Verification
------------

The testbench ``tb_eq`` (``dv/tb/eq``) clocks the unit through a gate that
opens as snp_seq opens it, and stands in for its neighbours. The grid grants
at random and answers three cycles after a grant, the data-RE list follows
:doc:`interface` with random gaps, and the estimate port answers five cycles
after each request, with ready flags that follow the written flags after a
random delay. With ``+early_percent`` it also opens one written symbol at a
time through ``chest_est_early``, with a fill that rises by one subcarrier
every four cycles on average before the ready bit is set. The estimates of each random slot come from the reference
model's estimator.

Every accepted beat is compared with the reference model, and beats of jobs
other than a late PDSCH must come in scan order. The testbench also checks
the completions, that every read names a written symbol and a ready one or
an open one below the fill, that a
waiting beat is held, the closing beats and ``eq_closing`` cycle by cycle, and
``eq_idle`` at the end. The bound checker ``dv/sva/snp_eq_sva.sv`` is on in
every run. It checks the port rules, that ``eq_idle`` is low while any RE or
beat is inside, that the grid and pass stages open only with their data, and
that each delay-line tap reads only written words. The simulation forms of the
output-stage properties of ``dv/formal`` run with it (their proofs use a
four-word FIFO).

.. list-table::
   :header-rows: 1

   * - Test
     - Content
   * - ``eq_recip``, ``eq_mrc_flat``, ``eq_mmse_flat``, ``eq_mixed_flat``
     - The reciprocal against exact division and the SINR of every layer
       against the closed form (``tb_eq_arith``), with one-layer and
       two-layer channels back to back in ``eq_mixed_flat``.
   * - ``eq_pdsch_one``, ``eq_pdsch_two``
     - Random PDSCH jobs with one and two layers, all four modulations and
       both formats, with random DMRS patterns and two slots in flight.
   * - ``eq_open_two``, ``eq_open_pdcch``
     - ``eq_pdsch_two`` and ``eq_pdcch`` with every symbol opened early, so
       that reads follow a rising fill.
   * - ``eq_pdcch``
     - PDCCH jobs alone and sharing a slot with a PDSCH job before and after
       it.
   * - ``eq_pbch``
     - SSB jobs on every PBCH DMRS offset, ``K_SSB`` of 0, 5, 6 and 11, a
       nonzero ``MOD`` field, both formats, alone and beside PDSCH jobs.
   * - ``eq_empty``
     - Double-symbol DMRS with no data, an overrun symbol (flagged beats and
       ``eq_job_done_flagged``), and a job with no data RE.
   * - ``eq_llr``
     - LLRs of all four modulations bit-exact at ``LLR_SCALE`` 1, 4, 16, 40,
       120 and 255, at low and high noise.
   * - ``eq_flat``
     - ``FORMAT`` 1 on flat channels, also against the closed-form MMSE value
       in double precision. ``x`` must lie within ``2 + (|x| + 2048) / 512``
       LSB and the SINR field within ``1 + SINR / 512``.
   * - ``eq_backpressure``
     - Long decoder holds (100 to 1,500 cycles), exactly one stall in four,
       and random stalls, with slow and fast symbol writes.
   * - ``eq_srst``
     - Soft reset with two tags open and a beat waiting (a late PDSCH
       interleaved with a later slot), the closing beats in tag order, and a
       new job in the first cycle after ``seq_srst`` falls.
   * - ``eq_srst_read``
     - Soft reset one to five cycles after a grid grant, while the estimate
       port still answers the cancelled reads, then ``eq_idle`` and a new
       job.
   * - ``eq_srst_idle``
     - Two soft resets with no job, ``eq_idle`` low in every cycle that
       ``eq_closing`` is high, then a job.
   * - ``eq_trailing``
     - A PDSCH whose last symbols are an empty DMRS pair written after its
       last beat is accepted, followed by a new slot in the same bank.
   * - ``eq_reset``
     - Hardware reset in mid-job and a new job after it.
