Resource grid (snp_grid)
========================

snp_grid keeps the 300 active subcarriers of every transformed symbol in one
of two banks, compensates the AGC gain, the carrier phase and the drift of
the sample clock within the slot on the way in, and serves three readers. The arithmetic and the bank layout are the ones in
the grid section of :doc:`microarch`.

Structure
---------

``snp_grid_write`` takes the FFT output, keeps bins -150 to 149 (-120 to
119 of a search window) and multiplies each by the symbol's compensation
factor. It holds antenna 0 of a
bin until antenna 1 arrives and then writes one word. ``snp_grid_read``
arbitrates the readers and returns their data. ``snp_grid`` holds the ten
``snp_ram_1p`` macros, the bank sleep control, the written and overrun flags
and the exponents.

The factor is computed for every bin. Every bin is delayed by the seven
cycles that the factor takes (carrier phase and ramp products, table, gain
mantissa product), so each factor is loaded exactly when its bin reaches the
multipliers. Inverse outputs are not written, but their ``fft_out_last``
still marks the next output as a first one.

``snp_grid_ramp`` holds the delay ramp ``tau`` of every bank and symbol, one
word of 22 bits each, written by snp_seq when it queues the symbol's FFT
request and read by the write pipeline and by snp_trk.

Clocks
------

snp_seq opens the unit clock for FFT output, a reader's request, an
allocation, a release or a ramp write, and keeps it open while
``grid_idle`` is low. Inside the unit the write side and the read side run
on clocks of their own, so the read side sleeps while a symbol is written
and between symbols, and the write side sleeps while the readers work.
Every register group wider than about 16 bits loads through its own
``snp_clk_gate``.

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
     - ``grid_read_load``: a request, a read inside, ``seq_srst``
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

The bank allocation and sleep bits stay on the unit clock. In the
full-allocation power schedule (``top_power_full``) the gates are open for
these fractions of the 76,800 cycles of the slot:

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Gate
     - Open
   * - Unit clock of snp_grid
     - 31.6 %
   * - ``u_gate_write``
     - 20.2 %
   * - ``u_gate_hold``, ``u_gate_store``
     - 9.3 %
   * - ``u_gate_read``
     - 12.4 %
   * - Request, delay and return gates of snp_eq
     - 4.7 %
   * - Request, delay and return gates of snp_chest
     - 0.4 %
   * - Request, delay and return gates of snp_sss
     - 0 %
   * - ``u_gate_flags``
     - 0.04 %
   * - ``u_gate_exp``, all slots together
     - 0.02 %

Before these gates, every register of the unit was clocked with the unit
clock.

Compensation
------------

The factor of bin ``f`` (-150 to 149) of symbol ``l`` is the one given in
:doc:`microarch` with the carrier phase replaced by

.. code-block:: text

   theta = (CARRIER_INC * (offset(l) + CP(l)) + f * tau * 2^7) mod 2^32

where ``tau`` is the symbol's ramp in 2^-16 samples (see the timing reference
in :doc:`interface`). The second term is ``f tau / 512`` of a turn, which
undoes the phase slope of a delay of ``tau`` samples, so a symbol received
``tau`` samples late on a flat channel is stored with the same phase on every
subcarrier. The phase still goes through ``p = rnd(theta, 22) mod 1024``
and the one table, and a ramp of zero gives the factor of the carrier phase
alone.

Search slots
------------

A search uses one bank. Its 16 symbol slots (slot ``s = 4 c + l`` for
candidate ``c`` and SSB symbol ``l``) each hold the 240 SSB subcarriers
``k`` = 0 to 239, which are FFT bins ``k - 120`` (grid subcarrier ``30 + k``
of the normal layout). A transform with ``fft_out_search`` high keeps bins
-120 to 119 and writes subcarrier ``k`` of slot ``s`` at logical word
``240 s + k`` of the bank, which is row ``240 (s div 5) + k`` of macro
``s mod 5``. The slots are spread over the five macros as symbols are, so a
search slot can be read while another one is written.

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
of a half frame at 15 kHz (all four symbols have the short cyclic prefix).
The factor and the multiplies per RE are those of the normal layout.

The search slots keep their own flags, ``grid_search_written`` and an
overrun flag for each, at bit ``16 b + s`` for bank ``b``, under the same
rules as ``grid_written``: allocation of the bank and the soft reset clear
them, the first bin of a new transform of the slot re-arms its flag, and the
transform's last word sets it. The normal flags ``grid_written`` and
``grid_overrun`` are never set by a search transform. The exponents of the
16 search slots are kept once, for the bank of the running search, because
a search writes one bank.

snp_sss reads a search slot with ``sss_grid_search`` high, the slot on
``sss_grid_sym`` and ``k`` on ``sss_grid_sc``, and gets the word, the slot's
exponents and its overrun flag three cycles after the grant, as for any
read. The arbitration is unchanged, with the macro of a search read taken as
``s mod 5``.

Timing
------

.. list-table::
   :header-rows: 1

   * - Event
     - Cycle
   * - Antenna 1 of a bin on ``fft_out_valid``
     - 0
   * - Macro write of the bin's word
     - 13
   * - ``grid_written`` bit set, after the transform's last output
     - 14
   * - Reader grant
     - G
   * - Macro read
     - G + 1
   * - ``grid_<r>_rvalid`` with data, exponents and overrun flag
     - G + 3

The write is announced to the arbiter one cycle ahead. A reader whose macro
is written in the cycle after its request, or whose macro a higher reader
also requests, is not granted and must hold its request. The order is writes,
then ``chest``, ``sss``, ``eq``, with one grant per macro per cycle. Grants are
combinational from the requests.

Ports
-----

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
   * - ``fft_out_*``
     - in
     - 
     - FFT output as in :doc:`microarch`.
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
       before the symbol's first bin on ``fft_out_valid``.
   * - ``chest_trk_bank``, ``chest_trk_sym``, ``grid_trk_ramp``
     - in, in, out
     - 1, 4, 22
     - Ramp read for snp_trk, combinational.
   * - ``grid_written``, ``grid_overrun``
     - out
     - 28 each
     - Bit ``14 b + l`` for bank ``b`` and symbol ``l``.
   * - ``fft_out_search``
     - in
     - 1
     - With ``fft_out_valid``: the bin belongs to a search window, and
       ``fft_out_sym`` is its search slot.
   * - ``grid_search_written``
     - out
     - 32
     - Bit ``16 b + s``: search slot ``s`` of bank ``b`` is written.
   * - ``sss_grid_search``
     - in
     - 1
     - With ``sss_grid_req``: read of search slot ``sss_grid_sym``,
       subcarrier ``sss_grid_sc`` (0 to 239).
   * - ``grid_idle``
     - out
     - 1
     - No bin, half pair or read inside.
   * - ``<r>_grid_req``, ``<r>_grid_bank``, ``<r>_grid_sym``, ``<r>_grid_sc``
     - in
     - 1, 1, 4, 9
     - Read request of reader ``chest``, ``sss`` or ``eq``.
   * - ``grid_<r>_gnt``
     - out
     - 1
     - Grant, in the request cycle.
   * - ``grid_<r>_rvalid``, ``grid_<r>_rdata``, ``grid_<r>_rexp0``,
       ``grid_<r>_rexp1``, ``grid_<r>_rflag``
     - out
     - 1, 64, 6, 6, 1
     - Read data three cycles after the grant.

Banks, flags and sleep
----------------------

Allocation clears the bank's written and overrun flags. A released bank
sleeps from the next cycle while ``seq_gating`` is 1, and its macros lose
their contents. A bank is awake from the cycle after its allocation, so the
FFT may send the first bin in the allocation cycle. The exponents and flags
are stored when the transform's last word is written. The stored exponent is
``fft_out_exp - (g >> 2)`` in 6 bits.

A symbol slot can be transformed again without a new allocation, as the
search does in every burst. The written flag of that bank and symbol is
cleared when the first bin of the new forward transform reaches the last
pipeline stage, one cycle before its first write, and it is set again when
the new transform's last word is written. Readers therefore never see the
old flag while the new data is being written. If the last write of the
previous transform of the same slot meets that first bin in one cycle, the
flag is cleared. Inverse transforms leave every flag alone.

If an allocation and the last write of a symbol of the same bank meet in one
cycle, the written flag is set. A read of a symbol whose written flag is clear
returns undefined data, and the checker in ``dv/sva`` flags it. Bins sent to a
bank that is asleep are not written.

Resets
------

The ramp words have no reset, because every transform's ramp is written
before its first bin. The write word, the held antenna 0, the captured read
fields and the returned words have no reset either, because each is loaded
by the item that reads it and is used only with that item's valid. The soft reset clears the allocations, so the banks sleep when gating is on,
and clears the written and overrun flags, the write pipeline, the held
antenna 0 and every read in flight. No grant is given while ``seq_srst`` is
high. Hardware reset does the same and also clears the exponents.

Verification
------------

The testbench in ``dv/tb/grid`` computes the factor and every stored RE from
the text of :doc:`microarch` with its own table, checks both against the
reference model through DPI, and compares every read with them. It checks the
grant rules each cycle, using the write announcement inside the unit to tell
a write from a free macro, and the three-cycle latency of every read. It looks
into the RAM wrapper's array to see that a sleeping bank loses its words and
that a released bank with gating off keeps them. The checker in
``dv/sva/snp_grid_sva.sv`` also asserts that snp_sss reads only written
search slots and subcarriers below 240, and that the search flag does not
change inside a transform. The read-gate checker
``dv/formal/snp_grid_read_gate_sva.sv`` is bound in every run, and the
formal harness ``grid_read`` proves its properties on ``snp_grid_read``
alone: the read gate is open for every request and every read inside, and
no read register changes in a cycle in which its gate is closed.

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
       back to back: no write of the new data while the flag is set, flag
       set again after the last write, inverse transform between them.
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
       checked at its packed macro and row, against the reference model's
       ``snp_model_grid_search_symbol``, and through the snp_sss reader while
       the other bank is read and written. Then a rewrite re-arms a search
       flag, and allocation of the other bank leaves the search flags alone.
