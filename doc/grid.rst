Resource grid (snp_grid)
========================

snp_grid keeps the 300 active subcarriers of every transformed symbol in one
of two banks, compensates the AGC gain, the carrier phase and the drift of
the sample clock within the slot on the way in, and serves three readers.
The arithmetic and the bank layout are defined in the grid section of
:doc:`microarch`.

Structure
---------

``snp_grid_write`` takes the FFT output, keeps bins -150 to 149 (-120 to
119 of a search window) and multiplies each by the compensation factor of
its symbol. The factor is computed for every bin, and every bin is delayed
by the seven cycles that the factor takes (carrier phase and ramp products,
table, gain mantissa product), so each factor reaches the multipliers with
its bin. Antenna 0 of a bin is held until antenna 1 arrives, and the pair is
written as one word. Inverse outputs are not written, but their
``fft_out_last`` still marks the next output as a first one.

``snp_grid_read`` arbitrates the readers and returns their data.
``snp_grid`` holds the ten ``snp_ram_1p`` macros, the bank sleep control,
the written and overrun flags and the exponents. ``snp_grid_ramp`` holds the
delay ramp ``tau`` of every bank and symbol, one word of 22 bits each,
written by snp_seq when it queues the FFT request of the symbol and read by
the write pipeline and by snp_trk.

Ports
-----

The handshake rules are given in the Internal interfaces section of
:doc:`microarch`.

.. list-table::
   :header-rows: 1
   :widths: 24 6 6 64

   * - Port
     - Dir
     - Width
     - Function
   * - ``clk``, ``rst_n``, ``seq_srst``
     - in
     - 1
     - Gated clock, reset, soft reset.
   * - ``cfg_carrier_inc``
     - in
     - 32
     - ``CARRIER_INC``.
   * - ``seq_gating``
     - in
     - 1
     - 1 lets a released bank sleep.
   * - ``seq_ram_sleep_grid``
     - in
     - 1
     - DRX sleep of every grid macro, ORed into each sleep pin.
   * - ``fft_out_*``
     - in
     -
     - FFT output (see :doc:`fft`). With ``fft_out_search`` high the bin
       belongs to a search window and ``fft_out_sym`` is its search slot.
   * - ``seq_bank_alloc``, ``seq_bank_alloc_id``, ``seq_bank_release``,
       ``seq_bank_release_id``
     - in
     - 1 each
     - Bank allocation and release pulses.
   * - ``seq_grid_ramp_valid``, ``seq_grid_ramp_bank``,
       ``seq_grid_ramp_sym``, ``seq_grid_ramp_delay``
     - in
     - 1, 1, 4, 22
     - Ramp write of one bank and symbol. It must come at least one cycle
       before the first bin of the symbol on ``fft_out_valid``.
   * - ``chest_trk_bank``, ``chest_trk_sym``, ``grid_trk_ramp``
     - in, in, out
     - 1, 4, 22
     - Ramp read for snp_trk, combinational.
   * - ``grid_written``, ``grid_overrun``
     - out
     - 28 each
     - Bit ``14 b + l`` for bank ``b`` and symbol ``l``.
   * - ``grid_search_written``
     - out
     - 32
     - Bit ``16 b + s`` is set when search slot ``s`` of bank ``b`` is
       written.
   * - ``grid_idle``
     - out
     - 1
     - No bin, half pair or read inside.
   * - ``<r>_grid_req``, ``<r>_grid_bank``, ``<r>_grid_sym``, ``<r>_grid_sc``
     - in
     - 1, 1, 4, 9
     - Read request of reader ``chest``, ``sss`` or ``eq``.
   * - ``sss_grid_search``
     - in
     - 1
     - With ``sss_grid_req``, read of search slot ``sss_grid_sym`` at
       subcarrier ``sss_grid_sc`` (0 to 239).
   * - ``grid_<r>_gnt``
     - out
     - 1
     - Grant, in the request cycle.
   * - ``grid_<r>_rvalid``, ``grid_<r>_rdata``, ``grid_<r>_rexp0``,
       ``grid_<r>_rexp1``, ``grid_<r>_rflag``
     - out
     - 1, 64, 6, 6, 1
     - Read data three cycles after the grant, with both exponents and the
       overrun flag of the symbol.

Compensation
------------

The factor of bin ``f`` (-150 to 149) of symbol ``l`` is the one given in
:doc:`microarch` with the carrier phase replaced by

.. code-block:: text

   theta = (CARRIER_INC * (offset(l) + CP(l)) + f * tau * 2^7) mod 2^32

where ``tau`` is the ramp of the symbol in 2^-16 samples (see the timing
reference in :doc:`interface`). The second term is ``f tau / 512`` of a
turn, which undoes the phase slope of a delay of ``tau`` samples, so a
symbol received ``tau`` samples late on a flat channel is stored with the
same phase on every subcarrier. The phase still goes through
``p = rnd(theta, 22) mod 1024`` and the one table, and a ramp of zero gives
the factor of the carrier phase alone. The stored exponent is
``fft_out_exp - (g >> 2)`` in 6 bits.

Timing
------

.. list-table::
   :header-rows: 1

   * - Event
     - Cycle
   * - Antenna 1 of a bin on ``fft_out_valid``
     - 0
   * - Macro write of the word of the bin
     - 13
   * - ``grid_written`` bit set, after the last output of the transform
     - 14
   * - Reader grant
     - G
   * - Macro read
     - G + 1
   * - ``grid_<r>_rvalid`` with data, exponents and overrun flag
     - G + 3

Writes come first on a macro, then the readers in the order ``chest``,
``sss``, ``eq``, with one grant per macro per cycle. The write is announced
to the arbiter one cycle ahead, and grants are combinational from the
requests. A reader whose macro is written in the cycle after its request,
or whose macro a higher reader also requests, is not granted and must hold
its request.

Banks and flags
---------------

Allocation clears the written and overrun flags of the bank. A bank is
awake from the cycle after its allocation, so the FFT may send the first bin
in the allocation cycle. A released bank sleeps from the next cycle while
``seq_gating`` is 1, and its macros lose their contents. Bins sent to a
bank that is asleep are not written. The exponents and flags of a symbol
are stored when the last word of its transform is written.

A symbol slot can be transformed again without a new allocation, as the
search does in every burst. The written flag is cleared when the first bin
of the new forward transform reaches the last pipeline stage, one cycle
before its first write, and it is set again when the last word of the new
transform is written, so readers never see the old flag while new data is
written. Inverse transforms leave every flag alone.

Two events can meet in one cycle:

.. list-table::
   :header-rows: 1

   * - Events in one cycle
     - Written flag
   * - Last write of a transform and the first bin of the next transform of
       the same slot
     - Cleared
   * - Allocation and the last write of a symbol of the same bank
     - Set

A read of a symbol whose written flag is clear returns undefined data, and
the checker in ``dv/sva`` flags it.

Search slots
------------

A search uses one bank. Its 16 slots (slot ``s = 4 c + l`` for candidate
``c`` and SSB symbol ``l``) each hold the 240 SSB subcarriers ``k`` = 0 to
239, which are FFT bins ``k - 120`` (grid subcarrier ``30 + k`` of the
normal layout). A transform with ``fft_out_search`` high keeps bins -120 to
119 and writes subcarrier ``k`` of slot ``s`` at logical word ``240 s + k``
of the bank, which is row ``240 (s div 5) + k`` of macro ``s mod 5``. The
slots are spread over the five macros as symbols are, so a search slot can
be read while another is written.

.. list-table::
   :header-rows: 1

   * - Macro
     - Slots
     - Rows used
   * - 0
     - 0, 5, 10, 15
     - 0 to 959
   * - 1 to 4
     - ``m``, ``m + 5``, ``m + 10``
     - 0 to 719

A search slot is compensated as symbol ``2 + (s mod 4)`` of a slot, with a
delay ramp of zero whatever the ramp table holds, so snp_seq writes no ramp
for a search window. The four SSB symbols of a candidate therefore keep the
carrier phase steps of symbols 2 to 5, which are those of every SSB position
of a half frame at 15 kHz (all four have the short cyclic prefix).

Each search slot has its own written flag in ``grid_search_written`` and
its own overrun flag, at bit ``16 b + s`` for bank ``b``, under the rules of
``grid_written``. Allocation and the soft reset clear them, the first bin
of a new transform of the slot re-arms its flag, and the last word of the
transform sets it. A search transform never sets ``grid_written`` or
``grid_overrun``. The exponents of the 16 search slots are kept once, for
the bank of the running search.

snp_sss reads a search slot like any other read, with the macro taken as
``s mod 5`` in the arbitration.

Resets
------

The soft reset clears the allocations, so the banks sleep when gating is
on. It also clears the written and overrun flags, the write pipeline, the
held antenna 0 and every read in flight. No grant is given while
``seq_srst`` is high. Hardware reset does the same and also clears the
exponents.

The ramp words have no reset, because the ramp of every transform is
written before its first bin. The write word, the held antenna 0, the
captured read fields and the returned words have no reset either, because
each is loaded by the item that uses it and is read only with its valid.

Clock gating
------------

snp_seq opens the unit clock for FFT output, a read request, an allocation,
a release or a ramp write, and keeps it open while ``grid_idle`` is low.
Inside the unit the write side and the read side run on their own clocks,
so each sleeps while the other works. Every register group wider than about
16 bits loads through its own ``snp_clk_gate``. The bank allocation and
sleep bits stay on the unit clock.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Gate
     - Registers
     - Enable
   * - ``u_gate_write``
     - The write pipeline (``snp_grid_write``) and its multipliers
     - ``fft_out_valid``, a bin or a held antenna 0 inside, ``seq_srst``
   * - ``u_gate_stage`` (one per stage)
     - The 61-bit payload of the stage
     - Valid of the stage before it
   * - ``u_gate_factor``, ``u_gate_sum``, ``u_gate_result``
     - Factor, product sums, rounded results
     - Valid of stages 7, 10 and 11
   * - ``u_gate_hold``
     - Antenna 0 of a bin and its exponent
     - Antenna 0 leaves stage 12
   * - ``u_gate_store``
     - The RAM word, row and completion fields
     - Antenna 1 leaves stage 12
   * - ``u_gate_read``
     - The read side (``snp_grid_read``)
     - ``grid_read_load`` (a request, a read inside or ``seq_srst``)
   * - ``u_gate_request`` (one per reader)
     - Captured macro, row, exponents and overrun flag
     - Grant of the reader
   * - ``u_gate_delay`` (one per reader)
     - The same fields one cycle later
     - Valid of the first read stage
   * - ``u_gate_chest_return``, ``u_gate_sss_return``, ``u_gate_eq_return``
     - Returned word, exponents and flag
     - Valid of the second read stage
   * - ``u_gate_flags``
     - Written and overrun flags
     - Allocation, completion, re-arm, ``seq_srst``
   * - ``u_gate_exp`` (one per symbol slot)
     - The exponent pair of the slot
     - Completion of that slot
   * - ``u_gate_search_flags``
     - Written and overrun flags of the search slots
     - Allocation, completion or re-arm of a search slot, ``seq_srst``
   * - ``u_gate_exp`` in ``g_search_exp`` (one per search slot)
     - The exponent pair of the search slot
     - Completion of that search slot
   * - ``u_gate_word`` in ``snp_grid_ramp`` (one per word)
     - The ramp of a bank and symbol
     - Its write

Verification
------------

The testbench in ``dv/tb/grid`` computes the factor and every stored RE
from the arithmetic of :doc:`microarch` with its own table, checks both
against the reference model through DPI, and compares every read with them.
It checks the grant rules every cycle, using the write announcement inside
the unit to tell a write from a free macro, and the three-cycle latency of
every read. It looks into the array of the RAM wrapper to see that a
sleeping bank loses its words and that a released bank with gating off
keeps them.

The checker in ``dv/sva/snp_grid_sva.sv`` also asserts that snp_sss reads
only written search slots and subcarriers below 240, and that the search
flag does not change inside a transform. The read-gate checker
``dv/formal/snp_grid_read_gate_sva.sv`` is bound in every run, and the
formal harness ``grid_read`` proves on ``snp_grid_read`` alone that the
read gate is open for every request and every read inside, and that no read
register changes in a cycle in which its gate is closed.

.. list-table::
   :header-rows: 1

   * - Test
     - Content
   * - ``grid_random``, ``grid_random_seed2``
     - 28 transforms over both banks with random gains, shifts and overrun
       flags, inverse transforms in between, output gaps, three readers
       running during the writes, then every RE read.
   * - ``grid_rotation``
     - A quarter-turn carrier phase (stored value ``j x``) and a zero phase.
   * - ``grid_sleep``
     - Release with gating on and off, flags cleared on allocation, new data
       after reallocation.
   * - ``grid_resets``
     - Soft reset and hardware reset in mid-transform, allocation and a new
       transform in the first cycle after each.
   * - ``grid_rearm``
     - A symbol transformed a second time, and two transforms of one symbol
       back to back, with an inverse transform between them. No new data may
       be written while the flag is set, and the flag must be set again
       after the last write.
   * - ``grid_ramp``
     - Flat channels delayed by 0.37, 1.02, -0.38, 1.49 and -1.49 samples
       with the matching ramp, and the pair 0.9 and -0.1 of a window before
       and after a ``D`` step of one sample. Every stored RE must lie within
       0.01 rad of zero phase. A delay of 1.02 with the wrapped ramp 0.02
       must leave more than 1.5 rad at the band edge. Then random bins
       with random ramps, the extremes among them, written ahead in
       another order, and the snp_trk read port.
   * - ``grid_search``
     - All 16 search slots of one bank, in random order with random gains,
       shifts and overrun flags, beside slot transforms with random ramps in
       the other bank and the three readers running. Every search word is
       checked at its packed macro and row, against
       ``snp_model_grid_search_symbol`` of the reference model, and through
       the snp_sss reader while the other bank is read and written. Then a
       rewrite re-arms a search flag, and allocation of the other bank
       leaves the search flags alone.
