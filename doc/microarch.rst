Sinope-RX microarchitecture
===========================

This page fixes what passes between the units, who owns each RAM, and the
arithmetic of the front end, the FFT and the grid, exactly enough for a
bit-exact model. The estimation, equalization, reference-signal and
sequencing units have their own pages (:doc:`rs`, :doc:`chest`, :doc:`eq`,
:doc:`seq`), and the block ports and registers are in :doc:`interface`.

Notation
--------

All values are two's complement integers. Complex values are written
``(re, im)``.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Operator
     - Meaning
   * - ``x >> k``
     - Arithmetic shift right (floor).
   * - ``rnd(x, k)``
     - ``(x + 2^(k-1)) >> k`` for ``k >= 1`` and ``x`` for ``k = 0``, which
       rounds half up.
   * - ``rne(x, k)``
     - ``x / 2^k`` rounded to the nearest integer with ties to even. With
       ``q = x >> k`` and ``r = x - q 2^k`` it is ``q + 1`` when
       ``r > 2^(k-1)``, or when ``r = 2^(k-1)`` and ``q`` is odd, and ``q``
       otherwise. It is ``x`` for ``k = 0``.
   * - ``sat(x, w)``
     - ``x`` clamped to ``-2^(w-1)`` and ``2^(w-1) - 1``.

Clocks, resets and gating
-------------------------

Every unit has a ``clk`` port, which is its gated clock from
``snp_clk_gate``, an ``rst_n`` port from the one reset synchronizer in the
top, and a ``seq_srst`` input. The energy of the block is set by the
register bits that are clocked and the macro accesses that are made. A
flip-flop costs about 31 fJ per clock edge whether or not its value changes
(about 2.4 uW at 76.8 MHz), and an SRAM macro access costs 10 to 155 pJ by
size and nothing while its enable is low. The rules below therefore apply
to every unit.

Unit gates
~~~~~~~~~~

The gate of a unit follows its work, not its job. snp_seq opens the gate in
the cycle in which an item reaches the unit (a request, a symbol-written
event, a valid input, a push or an APB access) and closes it once the unit
drives ``<unit>_idle`` high. A unit drives ``<unit>_idle`` high when no item
is in flight in its pipeline and no request to it is pending. Contents held
in a RAM, a register array or a configuration register do not count as
items, so a unit that waits for the next symbol of an open job is idle and
has its clock off. Idle must be low from the cycle after the unit accepts
an item until the work it started is done, with no gap in between.

Two events that are not items also open gates. The soft reset opens every
gate until it has completed, and a boundary commit opens, in its cycle, the
gates of the units and groups that it loads, also during DRX sleep.
``GATE_CFG.GATING`` can change at any time, and while it is clear every
unit gate is open. The proofs in ``dv/formal`` state the gating invariant
as follows: no unit gate closes while an item is in flight in that unit or
a request to it is pending.

Register groups
~~~~~~~~~~~~~~~

Inside a unit, every register group wider than about 16 bits loads through
its own ``snp_clk_gate`` and is clocked only in the cycles in which it
loads. A narrower group stays on the unit clock with a load enable.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Group
     - Gate enable
   * - Pipeline stage
     - The valid of the stage that writes it.
   * - Configuration, shadow and staging registers
     - The write decode or the commit.
   * - Job context, item metadata, tables
     - The item load or the table write.
   * - Loop state wider than 16 bits
     - The update strobe of the loop.

The enable comes from registered signals or a short decode of them, so the
gate latch sees a stable enable early in the cycle. The gate is the load
enable of its group, so a group may be written without a load condition of
its own (``always @(posedge group_clk) q <= d``). A group that a proof in
``dv/formal`` covers also keeps its load condition inside its process,
because the single-clock proofs replace the gate with a wire. The instance
is ``u_gate_<group>``, its enable ``<prefix>_<group>_load`` and its clock
``<prefix>_<group>_clk``, where ``<prefix>`` is the unit prefix (``eq``,
``chest``).

Every module that contains a gate, or a module that does, has an input
``test_en`` beside ``clk`` and ``rst_n``, and every ``snp_clk_gate`` takes it,
so the port ``test_en`` holds every gate of the block open. ``make elab``
flattens ``snp_top`` around its gates and fails unless the ``test_en`` pin of
each one is driven by that port.

A register array (a FIFO, a table, a flop RAM behind ``snp_ram_1p`` or
``snp_ram_2p``, a short delay line) clocks only the word that is written,
through one gate per word, or per row where a row is written as a whole. A
value carried unchanged through more than eight registers, such as an SDF
feedback line, is an array of gated words with read and write pointers, not
a shift register. The stages of an arithmetic pipeline are not delay lines.

A multiplier or wide adder that is idle for at least half of the busy
period of its unit is shared with another use, and the operand registers of
an idle multiplier hold their value.

Macros
~~~~~~

A store that is read or written on most cycles of a busy period is a gated
register array, not a macro. Examples are the SDF delay lines of snp_fft
and the output FIFO of snp_eq. Macros hold the large stores that are
touched once per item, namely the FFT input buffer, the grid banks, the
estimate and PBCH buffers, and the metric and profile stores. A store made
of several macros enables only the macro it accesses. The enable of a macro
is high only in its access cycles, its mask pins change only on masked
writes, and no macro is read speculatively. The RAM wrappers stop the clock
of a macro in every cycle without an access. A sleeping macro keeps no
contents, because the IHP SG13G2 macros have no power-down pin and sleep
holds the enable low with the clock stopped.

Resets
~~~~~~

Registers fall into two kinds, and each always block holds only one kind.

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Kind
     - Examples
     - Reset
   * - Feedback path
     - Valid bits, counters, pointers, state machines, packet state,
       handshake flags, loop state (DC estimate, IQ and AGC estimators and
       gain, loop integrators, accumulators, running maxima)
     - Hardware reset (``rst_n``), and the soft reset where the
       specification lists it
   * - Feed-forward
     - Pipeline data stages, item metadata, storage words that every item
       writes before it reads them
     - None

A feed-forward register is written ``always @(posedge clk)`` with no reset
branch. Nothing may read it before an item has written it, so the block
leaves reset with every control output known although its data registers
start from X. The tests start every register from a random value, and the
gate-level reset check starts the netlist from X.

``seq_srst`` is the soft reset. snp_seq drives one registered copy to each
unit, high for two cycles, and forces every gate open from the cycle before
it rises until the cycle after it falls. The soft reset reaches only the
feedback registers that the specification lists as cleared. A unit in which
it would reach more than about 300 flops registers a copy of its own per
submodule, which clears one cycle later. The open window covers that cycle,
because the gate enable of a cycle lets through the edge that ends it.

Only the strobe capture, the gate enables and the ``apb_psel`` detection
run on the free clock. The sample counter, the boundary generator, the
drift accumulator, the wake comparator and the DRX control form the
strobe-clocked group in snp_seq, whose gate opens in the cycle after each
accepted strobe and for a boundary commit. The rest of snp_seq (queue,
dispatch, slots and search sequencing) has its own gate, ``seq_gate_core``,
opened by its work, by ``apb_psel`` and by the wake (see :doc:`seq`).

``make power`` at commit 5be8435 measures 5,617 register bits clocked per
cycle on average over the full-allocation slot, and 66.1 mW with the
clock-tree estimate, against the budget of 20 mW. The input buffer, snp_rs,
snp_pss with snp_sss and the strobe-clocked group are within their rows of
the budget. The arithmetic of snp_eq and snp_fft takes most of the rest.
``syn/README.rst`` gives every row with the commit of its netlist.

Data formats
------------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Item
     - Format
   * - ADC sample
     - 12-bit I and Q per antenna.
   * - Sample pair word (64 bits)
     - Antenna 0 I in 15:0, antenna 0 Q in 31:16, antenna 1 I in 47:32,
       antenna 1 Q in 63:48, each 16 bits. This is the front-end output and
       the FFT input buffer word.
   * - Grid RE word (64 bits)
     - The same layout for one subcarrier of one symbol, both antennas.
   * - Exponent
     - 6-bit signed, one per symbol and antenna. The true value of a grid
       RE is the stored value times ``2^E``.
   * - Estimate word (128 bits)
     - Layer 0 antenna 0 in 31:0, layer 0 antenna 1 in 63:32, layer 1
       antenna 0 in 95:64, layer 1 antenna 1 in 127:96, each as 16-bit I
       below 16-bit Q, in the job's reference exponent.
   * - Noise variance
     - 24-bit unsigned, one value per job and data symbol for both antennas,
       in squared units of the job's reference exponent.

Front end (snp_fe)
------------------

The front end processes each accepted sample ``n`` of each antenna in this
order: scaling, DC removal, IQ correction, the tap to the search path, the
NCO, then the peak detector and the FFT input buffer write. Power for the AGC
is measured after IQ correction.

Scaling
  ``x = adc * 16`` (16 bits).

DC removal
  The shift is ``k = min(DC_SHIFT, max(6, b(m)))``, where ``m`` is the
  number of samples taken since reset with ``DC_SHIFT`` above zero (cleared
  by a sample with ``DC_SHIFT`` at zero, stopping at 2^14) and ``b(m)`` its
  number of bits (``b(0) = 0``). Then ``y(n) = sat(x(n) - rnd(acc(n), 12), 16)`` and
  ``acc(n+1) = acc(n) + ((x(n) * 4096 - acc(n)) >> k)``, with ``acc`` a
  32-bit signed value per component and antenna, reset to zero. ``k = 0``
  bypasses the stage and holds ``acc`` at zero. When a gain change of
  ``d = 4q + r`` steps (``0 <= r <= 3``) lands on sample ``n``, every ``acc``
  is scaled after the update of sample ``n`` as
  ``acc(n+1) = sat(rnd(acc' * F(r), 14 - q), 32)``, where ``acc'`` is the
  updated value and ``F`` is 16384, 19484, 23170, 27554 (that is
  ``round(16384 * 2^(r/4))``). The DC offset of the transceiver enters ahead
  of its gain, so the estimate follows the gain step at once. Sample ``n`` itself is corrected with
  the estimate from before the step.

IQ correction
  ``z = y + w * conj(y)`` with ``w16 = (wr >> 15, wi >> 15)``, that is
  ``z_re = sat(y_re + rnd(w16_re * y_re + w16_im * y_im, 15), 16)`` and
  ``z_im = sat(y_im + rnd(w16_im * y_re - w16_re * y_im, 15), 16)``.
  Each antenna has its own 32-bit accumulators ``wr`` and ``wi`` (Q30),
  which update as ``w = clamp(w - (p >> IQ_STEP), -2^29, 2^29)`` with
  ``p = (z_re^2 - z_im^2, 2 z_re z_im)`` computed in 33 bits. The product of sample ``n``
  updates the coefficient used from sample ``n + 2`` on. ``IQ_FREEZE`` holds ``w``. ``IQ_ENABLE = 0`` forces
  ``w`` to zero, so ``z = y``.

NCO
  The phase ``phi`` is 32 bits, reset to zero. ``phi(n+1) = phi(n) + inc``,
  where ``inc`` is the ``NCO_INC`` committed at the latest boundary at or
  before sample ``n``. The increment committed at boundary sample ``b``
  therefore first makes the step from ``b`` to ``b + 1``, and the phase is
  continuous. The other front-end fields committed at ``b`` apply from
  sample ``b + 1`` on. With ``p = (rnd(phi, 22)) mod 1024``, ``c = COS(p)`` and
  ``s = SIN(p)`` from the generated table ``rtl/common/snp_sincos.v``
  (``round(32767 cos(2 pi p / 1024))`` and the same for sine), the output is
  ``v_re = sat(rnd(z_re c + z_im s, 15), 16)`` and
  ``v_im = sat(rnd(z_im c - z_re s, 15), 16)``.

Peak and shift
  For each symbol (from one symbol tick to the next) and antenna the peak is
  ``max(min(|v_re|, 32767), min(|v_im|, 32767))``. Symbol 13 ends at the next
  boundary, which a change of ``D`` can bring to fewer than 548 samples after
  its start, while its FFT window still ends 548 - ``A`` samples after that
  start. A symbol shorter than 548 samples therefore takes its peak over the
  548 samples from its start, on into the next slot, and it has no level and
  makes no AGC decision. The FFT input shift code is ``u = 15`` for a zero
  peak and otherwise ``u = 14 - m``, where ``m`` is the bit position of the
  peak's leading one (0 to 14). The FFT scales the antenna by ``2^u``, so
  every peak other than zero is raised into ``2^14`` to ``2^15 - 1``.

AGC
  The level of a symbol is measured over all its samples as
  ``P = sum over both antennas of (z_re >> 8)^2 + (z_im >> 8)^2``. The level
  is ``L = 2m + b``, where ``m`` is the position of the leading one of ``P``
  and ``b`` the bit below it, and ``L = 0`` for ``P < 2``. A symbol is used for a decision only if no gain change is pending at its
  last sample, that is, decided but not yet landed. For a used symbol
  ``l`` with ``e = TARGET - L`` and ``|e| > HYST``, the new gain is
  ``clamp(g + e, MIN, MAX)``. If it differs from ``g`` it is driven so that
  it lands on the first sample of symbol ``l + 2``. With
  ``AGC_CFG.ENABLE`` low, the decision at the end of every symbol with no
  change pending is the ``MANUAL`` value, which lands the same way. A change
  never lands on the start that ends a symbol shorter than 548 samples,
  because the FFT window of that symbol reaches past its end. It lands on
  the next start instead, so a change decided on symbol 12 before a
  boundary brought early lands on symbol 1 of the next slot. Around the SSS
  bursts of a search, snp_seq holds the drive in the same way (see
  :doc:`seq`), so no change lands inside a search window. The gain tag of a
  symbol is the gain in effect at the ADC for it.

Symbol record
  After the last sample of every symbol (the 548th for a symbol shorter than
  548 samples), snp_fe reports the symbol's gain tag and the two shifts to
  snp_seq, which copies them into the symbol's FFT request.

FFT (snp_fft)
-------------

Input buffer and scheduler
  snp_fe writes sample ``n`` at address ``n mod 2048`` of the 2048 x 64
  input buffer, two 1024 x 64 macros (1P) selected by address bit 10. A
  write takes the buffer port whenever it comes, and the FFT reads use the
  other cycles. Data and SSB windows wait in a queue of four and search
  windows in a queue of eight, each in arrival order. A request starts once
  its window is complete, and a complete data or SSB window starts ahead of
  a search window (see :doc:`fft`). A request whose first sample is more
  than 1,536 samples older than the counter when its read starts is an
  overrun, and so is a search window that snp_seq requests that late or
  has no full symbol record of. No buffer read is made for it, and the
  symbol is transformed as all zero and marked overrun.

Input
  Each buffer word gives one sample of both antennas. Antenna ``a`` enters
  as ``clamp(x << u_a, -32767, 32767)`` per component, with its shift code
  ``u_a`` from the request. Inverse transforms use ``u = 0``, which passes
  the input unchanged. The clamp is symmetric so that the halved difference
  of two inputs still fits in 16 bits. The two antennas are interleaved
  sample by sample through the pipeline, so one transform takes 1,024 input
  cycles.

Transform
  The transform is the radix-2^2 decimation-in-frequency flow graph of 512
  points: four stage pairs with block sizes ``M`` of 512, 128, 32 and 8, then
  one radix-2 stage with ``M = 2``. Internal values are 21 bits per
  component, and no internal value can overflow for any input (see
  :doc:`fft`).

  In the first stage of a pair, for every block of ``M`` values and
  ``0 <= i < M/2``: ``a' = rnd(a + b, 1)`` and ``b' = rnd(a - b, 1)`` for
  ``a = x(i)``, ``b = x(i + M/2)``.

  In the second stage of a pair, within each half of the block and for
  ``0 <= i < M/4``: ``a' = a + b`` and ``b' = a - b`` for ``a = x(i)`` and
  ``b = x(i + M/4)``, where ``b`` is first multiplied by ``-j`` (forward) or
  ``+j`` (inverse) in the second half. The second stage does not scale.

  After each pair, the value at position ``i`` of quarter ``q`` of the block
  (``0 <= i < M/4``) is multiplied by ``W_M^(i r)``, with ``r`` equal to
  0, 2, 1, 3 for quarters 0, 1, 2, 3 and ``W_M = exp(-2 pi j / M)`` (forward)
  or its conjugate (inverse). Twiddles are 16-bit, 14 fractional bits,
  ``round(16384 cos)`` and ``round(16384 sin)`` from the generated table
  ``rtl/snp_fft/snp_fft_twiddle.v``. The product is
  ``(rnd(ar wr - ai wi, 14), rnd(ar wi + ai wr, 14))``. A twiddle of exactly
  1 (``i r = 0``) is passed without the multiply.

  The last stage, for every pair of neighbours: ``a' = rnd(a + b, 1)``,
  ``b' = rnd(a - b, 1)``.

Output
  Output position ``p`` holds bin ``bitrev9(p)``, so bins leave in
  bit-reversed order, antenna 0 then antenna 1 for each bin. After the last
  input the pipeline is flushed at once unless the next request is ready.

  While the 512 inputs ``x`` of antenna ``a`` enter the transform (after the
  shift and clamp above), the unit accumulates the bound

  .. code-block:: text

     B_a = sum over n of  2 max(|x_re(n)|, |x_im(n)|) + min(|x_re(n)|, |x_im(n)|)

  The output shift ``s_a`` is the smallest ``s`` in 0 to 5 with
  ``B_a < 511 * 2^(12 + s)``. Each component of the transform result ``v``
  leaves as ``sat(rne(v, s_a), 16)``, and the exponent of antenna ``a`` is
  ``5 - u_a + s_a``, so the true DFT of the buffer samples is the output
  times ``2^(5 - u_a + s_a)``. The complex magnitude of every output is
  below 32,743, so ``sat`` never acts and the grid rotation cannot saturate
  either. An inverse frame has ``u = 0`` and exponent ``5 + s``. An overrun
  frame has ``B = 0``, so ``s = 0`` and its exponent is ``5 - u_a``.

Grid (snp_grid)
---------------

Bins and subcarriers
  Bin ``f`` (``f`` for ``f < 256``, ``f - 512`` otherwise) is kept when it
  lies in -150 to 149, and is stored as subcarrier ``k = f + 150``. Other
  bins are dropped. A search window keeps bins -120 to 119 in the packed
  search slots of :doc:`grid`.

Compensation
  Each symbol ``l`` has a complex factor ``c`` (16 bits, 14 fractional).
  With gain tag ``g``, ``GM(g mod 4)`` from 16384, 13777, 11585, 9742 (that
  is ``round(16384 * 2^(-r/4))``), the carrier phase
  ``theta = CARRIER_INC * (offset(l) + CP(l)) mod 2^32`` (plus the delay
  ramp term of :doc:`grid`) and ``p = rnd(theta, 22) mod 1024``, the factor
  is
  ``c = (rnd(GM COS(p), 15), rnd(GM SIN(p), 15))``. Each bin ``x`` is stored
  as ``(sat(rnd(xr cr - xi ci, 14), 16), sat(rnd(xr ci + xi cr, 14), 16))``,
  and the exponent as ``E_a - (g >> 2)``, with ``E_a`` the FFT exponent. The rotation undoes the per-symbol
  phase that the NR upconversion leaves on each symbol (TS 38.211, 5.4).

Banks
  Each bank holds 14 symbols of 300 REs on five 1024 x 64 macros. Symbol
  ``l`` is placed on macro ``l mod 5`` at row ``(l div 5) * 300 + k``. A
  bank is woken and its written flags cleared when snp_seq allocates it, and
  it sleeps, losing its contents, when snp_seq releases it. The exponents,
  written flags and overrun flags sit in flops beside the banks.

Arbitration
  FFT writes have priority on a macro. Readers are served in the fixed order
  estimation, search, equalization, one grant per macro per cycle. Read data
  returns exactly three cycles after the grant, with both exponents and the
  overrun flag of the symbol.

Exponent alignment
  Estimation and equalization of a job work in one reference exponent
  ``E_ref``, the larger of the two antennas' exponents in the job's first
  DMRS symbol. A value ``v`` with exponent ``E`` is aligned as
  ``sat(v << (E - E_ref), 16)`` when ``E > E_ref`` and
  ``rnd(v, E_ref - E)`` otherwise. Shifts above 15 give the saturated
  value or zero.

Internal interfaces
-------------------

Every valid and ready pair follows the AXI4-Stream rules. A transfer
happens in a cycle where both are high, and the payload is stable while
valid waits. Pulses are one cycle. Net names are the same at both ends. The
widths of the ports of snp_fe, snp_fft and snp_grid are in the Ports tables
of :doc:`fe`, :doc:`fft` and :doc:`grid`, and this section gives only the
rules between the units.

Samples and symbols (snp_seq to snp_fe)
  ``seq_smp_valid`` pulses once per accepted strobe, one cycle after it.
  ``seq_smp_data`` holds antenna 0 I in 11:0, antenna 0 Q in 23:12,
  antenna 1 I in 35:24 and antenna 1 Q in 47:36. ``seq_smp_sym_start``
  marks the first sample of a symbol, and ``seq_smp_sym_len`` is the number
  of samples until the next symbol start, including any boundary shift at
  symbol 13. ``seq_smp_boundary`` marks a slot boundary sample, and the
  shadow commit (``seq_commit``) happens in that cycle.

Symbol records (snp_fe to snp_seq)
  ``fe_sym_valid`` pulses within 32 cycles of the last sample that the
  symbol's peak is taken over. ``fe_gain`` drives the ``trx_gain`` port.

Input buffer writes and search tap (snp_fe to snp_fft and snp_pss)
  snp_fe makes at most one buffer write per sample period. The input buffer
  and its write port run on their own gated clock ``clk_buf``
  (``seq_gate_buf``), which runs while snp_fe runs or any FFT request still
  needs the buffer, and ``seq_buf_sleep`` puts the buffer to sleep
  otherwise. The search tap ``fe_pss_data`` is taken after IQ correction and
  before the NCO.

FFT requests (snp_seq to snp_fft)
  snp_seq issues a request only after the symbol record, so every window it
  names is complete or completes within the 36-sample advance of the
  request. A search window has ``seq_fft_req_search`` high and its search
  slot on ``seq_fft_req_sym``, and ``seq_fft_req_late`` high if snp_seq
  requests it more than 1,536 samples after its first sample or has no full
  symbol record of it.
  ``fft_done_valid`` pulses after the last output of the request.

Inverse requests (snp_chest to snp_fft)
  The first transfer starts an inverse transform, served between forward
  requests, and the output goes to snp_trk with ``fft_out_inverse`` set.
  snp_chest sends one stream for the first estimate of each PDSCH job, so at
  most one per slot, and a slot without a PDSCH job has none. The 512 words
  are bins 0 to 511 in order, with the layer 0 LS value of carrier
  subcarrier ``k`` in bin ``(k - 150) mod 512`` and zeros elsewhere, in the
  ``E_ref`` of the job. The stream waits as long as ``fft_ifft_ready`` is
  low, and the stream of a later slot that finds it still waiting is
  skipped.

FFT output (snp_fft to snp_grid and snp_trk)
  ``fft_out_valid`` has no back-pressure and can be high in every cycle.
  Antenna 1 of a bin follows antenna 0 of the same bin in the next valid
  cycle.

Bank control (snp_seq and snp_csr to snp_grid)
  A released bank sleeps only while ``seq_gating`` is high.
  ``cfg_carrier_inc`` comes from snp_csr.

Grid reads (readers ``chest``, ``sss`` and ``eq``)
  ``grid_<r>_gnt`` grants in the request cycle, and ``grid_<r>_rvalid``
  returns the data exactly three cycles after a grant. A reader must only
  read symbols whose written flag is set.

Job dispatch (snp_seq to snp_rs, snp_chest, snp_eq)
  ``seq_job_valid`` pulse with ``seq_job_ctx`` (3, job context 0 to 5),
  ``seq_job_bank``, ``seq_job_late`` (a late PDSCH joining an open capture)
  and ``seq_job_desc`` (192 bits, descriptor word ``i`` in bits
  ``32 i + 31 : 32 i``). Dispatch pulses come in queue order. The window
  advance of each bank's slot, latched at its boundary, is
  ``seq_slot_adv`` (12 bits, bank ``b`` in ``6 b + 5 : 6 b``), valid once
  the slot has started.

Reference signals (snp_chest and snp_eq to snp_rs)
  On the DMRS channel a ``chest_rs_start`` pulse with ``chest_rs_desc`` (192),
  ``chest_rs_sym`` (4) and ``chest_rs_second`` (the second symbol of a
  double-symbol pair). snp_rs then streams ``rs_dmrs_valid`` and
  ``chest_rs_ready`` with ``rs_dmrs_sc`` (9), ``rs_dmrs_ref`` (2, bit 0 is ``c(2m)`` and bit 1 is ``c(2m+1)`` of the
  RE's QPSK reference, without OCC weights),
  ``rs_dmrs_kprime`` and ``rs_dmrs_last``, in increasing subcarrier order.
  On the data channel ``eq_rs_start`` with ``eq_rs_desc`` and ``eq_rs_sym``,
  answered by a stream ``rs_data_valid`` and ``eq_rs_ready`` with
  ``rs_data_sc`` (9) and ``rs_data_last``, or by one ``rs_data_empty`` pulse
  when the symbol has no data RE. A start is allowed only when the
  channel's previous stream has ended. The first RE follows 18 cycles after
  a DMRS start and 2 cycles after a data start. ``cfg_cell_id`` (10) and
  ``cfg_crb_offset`` (9) come from snp_csr.

Estimates (snp_chest to snp_eq)
  ``chest_est_ready`` (84 bits, bit ``14 c + l`` for context ``c`` and
  symbol ``l``) tells snp_eq that the estimate of a data symbol can be read.
  ``chest_est_early`` (84 bits, same layout) marks the symbols of the one
  estimate that is being written, and ``chest_est_fill`` (9) is the carrier
  subcarrier below which its words are final. snp_eq may read such a symbol
  below the fill before its ready bit is set, so it can equalize the first
  subcarriers of a symbol while the estimate stage is still filtering the rest.
  ``chest_ctx_exp`` (36 bits, 6 per context) is each context's ``E_ref``,
  valid once any of its symbols is ready. Reads are ``eq_est_req`` with
  ``eq_est_ctx``, ``eq_est_sym`` and ``eq_est_sc``, one per cycle, never
  refused, answered exactly five cycles later by ``chest_est_rvalid`` with
  ``chest_est_rdata`` (128) and ``chest_est_noise`` (24). ``eq_sym_done`` with ``eq_sym_done_ctx`` and ``eq_sym_done_sym`` tells
  snp_chest that every RE of that symbol of that job has been read, so it
  can free estimate buffers. It pulses for every symbol of the job up to
  the job's last symbol with a data RE, also for a symbol with no data RE
  before it. The job ends with its last beat, so symbols after that one get
  no pulse and are released by ``eq_job_done``.

  No path between units may be combinational from a multiplier or a macro
  output. Every unit output that leaves a multiplier or a macro passes
  through a register first. The SRAM macros deliver their data late in the
  cycle and a product arrives after its adder tree, so neither leaves time
  for the wire to the next unit and the logic there. This is why the
  estimate port takes five cycles.

Tracking measurements (snp_chest to snp_trk)
  ``chest_trk_valid`` pulses once for every DMRS symbol of every PDSCH job,
  in measurement order, with ``chest_trk_bank``, ``chest_trk_sym`` (4),
  ``chest_trk_exp`` (6, the job's ``E_ref``), ``chest_trk_freq_re`` and
  ``chest_trk_freq_im`` (32 each, signed), ``chest_trk_freq_delta`` (4),
  ``chest_trk_time_re`` and ``chest_trk_time_im`` (32 each, signed),
  ``chest_trk_time_valid``, ``chest_trk_time_dist`` (4) and
  ``chest_trk_noise`` (24). The angle of the frequency sum is the phase step
  across ``chest_trk_freq_delta`` subcarriers and the angle of the time sum
  the phase step across ``chest_trk_time_dist`` symbols. The
  :doc:`chest` page defines the arithmetic. There is no back-pressure.
  ``trk_ds_class`` (2) from snp_trk is the delay-spread class of the slot,
  which snp_chest samples at dispatch while ``cfg_trk_ds_enable`` is high.

Job completion (snp_eq to snp_seq)
  ``eq_job_done`` pulse with ``eq_job_done_ctx`` and ``eq_job_done_flagged``
  when the job's last beat is accepted. ``eq_closing`` is high from the soft
  reset until the last closing beat is accepted.

Push (snp_csr to snp_seq)
  ``csr_push_req`` pulse with ``csr_push_desc`` (192), answered in the next
  cycle by ``seq_push_ack`` with ``seq_push_status`` (2 bits, 0 queued,
  1 full, 2 malformed, 3 order). snp_csr completes the APB access on the
  answer.

Control and status (snp_csr and snp_seq)
  snp_csr drives ``csr_enable``, ``csr_srst_req`` (pulse) and the active
  configuration as ``cfg_<field>`` nets named after the register fields.
  snp_seq drives ``seq_commit``, ``seq_count``, ``seq_busy``,
  ``seq_queue_count``, ``seq_ctx_used``, ``seq_slots``, the event record
  (``seq_event_valid``, ``seq_event_code``, ``seq_event_tag``,
  ``seq_event_irq``) and ``seq_status_set`` (one pulse bit per ``STATUS``
  bit that snp_seq or the units raise).

Search candidates (snp_seq and snp_pss)
  snp_seq drives ``seq_search_run`` (level, from dispatch of a SEARCH job
  to its end), ``seq_search_burst`` (pulse on the first sample of every
  burst period, the first one included) with ``seq_search_burst_num`` (4, 0
  for the first period) and ``seq_search_end`` (pulse).
  ``seq_search_burst`` is high in the cycle of ``seq_smp_valid`` of the
  first sample of the burst, and snp_pss takes the search tap 10 cycles
  later (the tap latency of snp_fe) as that sample.

  snp_pss keeps four candidate entries and drives entry ``c`` in bits
  ``[w c + w - 1 : w c]`` of ``pss_cand_valid`` (4 x 1), ``pss_cand_timing``
  (4 x 21, the sample offset from the burst start of the first sample after
  the PSS cyclic prefix, 7.68 Msps), ``pss_cand_root`` (4 x 2, ``N_ID2``),
  ``pss_cand_cfo`` (4 x 16, signed total CFO in 2^-12 subcarrier spacings,
  integer hypothesis and fraction), ``pss_cand_metric`` (4 x 16) and
  ``pss_cand_gen`` (4 x 4), with ``pss_best`` (2). ``pss_period_done``
  pulses when the table of a period is final, within 2,000 cycles of the
  burst that ends the period, and the table then stays stable until the
  next period ends. ``seq_cand_lock`` (4) is high for candidate ``c`` from
  the first FFT request of its burst until snp_sss reports it read, and
  snp_pss changes no field of a locked entry. ``pss_idle`` follows the usual
  rule.

Search reads (snp_seq and snp_sss)
  For each candidate and burst, once its four search slots are written,
  snp_seq pulses ``seq_sss_start`` with ``seq_sss_cand`` (2),
  ``seq_sss_gen`` (4), ``seq_sss_root`` (2), ``seq_sss_bank``,
  ``seq_sss_slot`` (4, the first packed search slot ``4 c``),
  ``seq_sss_timing`` (32, word 1 of the record), ``seq_sss_cfo`` (16,
  the frozen CFO of the candidate in 2^-12 subcarrier spacings, at which its
  windows were derotated) and ``seq_sss_adv`` (6, the window advance of the
  take). For an SSB job snp_sss takes the advance from ``seq_slot_adv``.
  snp_sss answers with a ``sss_cand_done`` pulse and ``sss_cand_done_cand``
  (2) when it has read the grid, reports
  ``sss_lead`` (the margin test of :doc:`interface`, valid after each
  ``sss_cand_done``) and writes records on ``sss_meas_valid`` with
  ``sss_meas_data`` (128, word ``i`` in bits ``32 i + 31 : 32 i``) after
  ``seq_search_end``. ``cfg_search_margin`` (8) and
  ``cfg_search_threshold`` (8) come from snp_csr. snp_sss has the third
  grid read port (``sss_grid_*``), reads ``grid_written`` and holds its
  metric store asleep while ``seq_search_run`` is low and no candidate work
  remains.

SSB jobs (snp_seq to snp_sss)
  snp_sss takes SSB jobs from ``seq_job_valid`` like the other units, reads
  the job's four symbols once ``grid_written`` shows them, writes its record
  on ``sss_meas_valid`` and pulses ``sss_job_done`` with
  ``sss_job_done_ctx`` (3). For a search, ``sss_job_done`` pulses after the
  last record with the search's context.

Tracking (snp_fft, snp_chest, snp_trk, snp_seq)
  snp_trk takes the cyclic-prefix correlation (``fft_cp_*``), the inverse
  FFT output (``fft_out_*`` with ``fft_out_inverse``), the DMRS measurement
  records of snp_chest (``chest_trk_*``, see :doc:`chest`) and the slot marks
  ``seq_smp_boundary`` with ``seq_slot_count`` (14, slot count of the slot
  that starts at that boundary) and ``seq_smp_restart`` (the first boundary
  after ``CTRL.ENABLE`` is set). Once per slot ``n`` it pulses
  ``trk_meas_valid`` with ``trk_meas_slot`` (14, ``n``), the presence bits
  ``trk_meas_freq``, ``trk_meas_sco`` and ``trk_meas_timing``, and the new
  loop outputs ``trk_freq`` (32, ``F``), ``trk_sco`` (32, the drift rate),
  ``trk_timing_step`` (8, signed whole samples to step ``D``) and
  ``trk_ds_class`` (2). snp_seq applies them at the boundary that starts
  slot ``n + 2`` and drives the active values ``seq_nco_inc`` (32, to
  snp_fe), ``seq_timing_d`` (16) and ``seq_ds_class`` (2, to snp_chest).
  Tracking records go to snp_csr on ``trk_rec_valid`` with ``trk_rec_data``
  (128). ``cfg_trk_*`` nets carry ``TRK_CFG``.

Measurement FIFO (snp_csr)
  snp_csr takes ``sss_meas_valid`` and ``trk_rec_valid``, at most one of each
  per cycle. When both come in one cycle, the snp_sss record is written first
  and the tracking record one cycle later.

DRX (snp_seq)
  ``seq_asleep`` is high during DRX sleep. ``seq_ram_sleep`` (7 bits, one per
  RAM group: bit 0 input buffer, 1 grid banks, 2 chest, 3 eq, 4 pss, 5 sss,
  6 trk) holds each group's SRAMs asleep, registered, with the rules of the
  :doc:`seq` page. Bit 0 is also ``seq_buf_sleep``, and bits 1, 2, 3, 5
  and 6 reach their units as ``seq_ram_sleep_grid``,
  ``seq_ram_sleep_chest``, ``seq_ram_sleep_eq``, ``seq_ram_sleep_sss`` and
  ``seq_ram_sleep_trk``. Each unit ORs its bit into the sleep pin of every
  RAM it owns. snp_pss has no RAM, so bit 4 has no load. The measurement
  FIFO of snp_csr is built in flops and keeps its records through sleep, so
  it has no bit.

RAM ownership
-------------

.. list-table::
   :header-rows: 1

   * - RAM
     - Owner
     - Writers and readers
   * - Input buffer, 2 x 1024 x 64, 1P
     - snp_fft
     - written by snp_fe, read by the scheduler
   * - SDF delay lines, gated flop arrays
     - snp_fft
     - the pipeline only
   * - Grid banks, 2 x 5 x 1024 x 64, 1P
     - snp_grid
     - written from the FFT output, read by the three readers
   * - LS buffer and estimate buffers
     - snp_chest
     - read by snp_eq through the estimate port
   * - Output FIFO
     - snp_eq
     - the AXI4-Stream output
   * - Job queue
     - snp_seq
     - pushed from snp_csr
   * - Metric store, 4096 x 16, 1P
     - snp_sss
     - snp_sss only, asleep outside search
   * - Delay-profile buffer, 512 x 16
     - snp_trk
     - written from the inverse FFT output
   * - Decimated-sample FIFO and PSS histories
     - snp_pss
     - snp_pss only
   * - Measurement FIFO, 32 records of 128 bits
     - snp_csr
     - written by snp_sss and snp_trk, read over APB

Area of snp_eq and snp_chest
----------------------------

snp_eq is mostly multipliers. The two layers of an RE share the per-layer
solve, the reciprocal and the LLR stage, one layer per cycle, and the two
passes of an RE share the exact-term stage (see :doc:`eq`). At one beat per
cycle and one decoder stall in four, every multiplier is busy in three
cycles of four of a busy period, so none of the 47 ``snp_mul`` is idle half
the time and none is shared further. Each delay-line tap is registered
before it reaches a multiplier.

The figures below are synthesis figures at the 13.021 ns clock, before
placement. The flow removes the mapping buffers at floorplan and buffers the
nets again during placement.

.. list-table::
   :header-rows: 1

   * - Figure
     - ``make synth DESIGN=snp_eq NUM_CORES=2``
     - ``make synth DESIGN=snp_chest NUM_CORES=2``, commit 498b362
   * - Cells (mapping buffers)
     - 301,218 (156,327)
     - 466,343 (238,656)
   * - Flip-flops
     - 19,186
     - 17,987
   * - Clock gate latches
     - 212
     - 109
   * - ``snp_mul`` instances
     - 47
     - 80
   * - Area
     - 3.446 mm²
     - 8.326 mm²

snp_eq has no SRAM macro. In snp_eq every register-to-register path meets the clock at the slow
corner. The only endpoints at zero slack are the enable latches of the FIFO
word gates and of the first issue stage, which borrow time in the low phase
of the clock from the soft reset input. snp_chest has not been placed since
its clock gating.
