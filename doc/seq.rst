Sequencer and register file
===========================

snp_seq owns the timing reference, the job queue, dispatch, the two slot
banks, the FFT requests, the cell search, the tracking loops, DRX sleep and
the clock gates. snp_csr is the APB4 register file in front of it. Both
follow the rules of the :doc:`interface` page, and this page gives what they
decide where that page is silent. Internal nets keep the names of the
:doc:`microarch` page.

snp_seq runs on two clocks. snp_seq_time (strobe capture, counter,
boundaries, symbol starts), snp_seq_track (loop outputs, drift accumulator,
delay ramp), snp_seq_drx (DRX timer), snp_seq_srst (soft reset) and
snp_seq_gate (gate enables, RAM sleep) take ``clk``, and their
strobe-clocked registers load through gates of their own (see `Register
groups`_). snp_seq_queue (queue, push checks), snp_seq_slot and
snp_seq_ctx (dispatch, banks, job contexts, events), snp_seq_request (slot
FFT requests) and snp_seq_search, snp_seq_search_cand and snp_seq_window
(cell search) take ``clk_core``, which the top level gates with
``seq_gate_core``. In snp_csr, snp_csr_apb (access phase, wait state,
``apb_pslverr``, push request), snp_csr_event (event FIFO), snp_csr_meas
(measurement FIFO), ``STATUS``, ``IRQ_STATUS``, ``irq`` and the
``COUNT_HI`` snapshot take ``clk``. snp_csr_regs (read-write registers,
descriptor staging) and snp_csr_shadow (pending and active copy of a
shadowed register) take ``csr_gclk``, gated by ``seq_gate_csr``.

Timing reference
----------------

The strobe capture counts the cycles since the last accepted strobe,
saturating at 8, and accepts a strobe when the count reads 8. The count
resets to 8, so a strobe in the first cycle after reset is accepted. An
accepted strobe is registered with its index, so ``seq_smp_valid`` follows
the strobe by one cycle and ``seq_count`` then reads one more.

The boundary generator keeps the next nominal start ``S`` and the next
boundary ``b = S + D`` in registers. Setting ``ENABLE`` loads
``S = ORIGIN`` and ``b = ORIGIN + D`` and then steps both by 7,680 once per
cycle while ``b`` has passed, counting a sample accepted in that cycle. From
then on a boundary is marked on the first accepted sample whose index is
``b`` or more. ``S`` then steps by one slot and ``b`` is recomputed from the
new ``S`` and the ``D`` that the boundary commits. There is one boundary per
nominal slot whatever ``D`` does, and a step of ``D`` that puts the next
boundary in the past emits it on the next sample. The first boundary after
``ENABLE`` is set comes with ``seq_smp_restart``. Sample times are compared
as signed numbers, so a first boundary ``ORIGIN + D`` below zero is stepped
like any other that has passed, and a ``b - LEAD`` below zero has passed.

Symbol starts come from a slot-relative sample position that restarts at
each boundary and is compared with the symbol offsets. The length given with
symbol 13 is the low ten bits of ``b(n + 1)`` minus its first sample. A
change of ``D`` at one boundary lengthens or shortens that symbol, so it
must stay within -547 to +475 samples to keep the symbol between 1 and
1,023 samples long (the width of ``seq_smp_sym_len``). The timing loop moves
``D`` by at most 128 samples a slot, the drift by one sample a slot at rates
below 2^32 / 7,680, and their sum with a software change of ``TIMING`` must
respect the same limit. There are no symbol ticks before the first boundary
or while ``ENABLE`` is low.

Queue and push checks
---------------------

The queue holds eight descriptors in flops with head and tail pointers.
``csr_push_req`` is asserted in the first access cycle of a ``PUSH`` write,
and snp_seq answers in the next cycle, in which ``apb_pready`` is high. The
checks that need only the descriptor are registered from the staging
registers every cycle, because a push always follows the last staging write
by at least one cycle. The head descriptor is kept in a register beside the
entries. A pop loads the next entry, and a push into a queue that is empty
after that cycle's pop loads the pushed descriptor, so the dispatch compares
start from a register.

The order reference is the ``T`` of the last queued job. Because ``T``
never decreases, every job with the same ``T`` has been pushed since the
last change of ``T``, so the same-type and shared-symbol checks compare the
new job with this group alone (its types and the symbols of its PDCCH and
PDSCH jobs). Rejected pushes leave the reference alone.

The port, CDM group, DMRS position and double-symbol checks apply to PDSCH
descriptors only, because a PDCCH job ignores those fields. A double-symbol
pair leaves the job's symbols when exactly one of its two symbols is inside
them, and a pair marked at symbol 13 always does.

A PDSCH push is a late join when a slot in flight has the same ``T``, holds
a capture (a PDCCH job with a non-zero ``CAPTURE``), has not passed its
deadline in the push cycle, and the PDSCH symbols lie inside the capture
mask. Its outcomes are given under PUSH checks in :doc:`interface`. An
accepted join waits in one register and goes out on the dispatch bus with
``seq_job_late`` set in the first cycle in which the queue does not
dispatch.

Dispatch and slots
------------------

The head of the queue is compared with ``S``, the counter with
``b - LEAD`` and ``T`` with the slot of each bank, and the results are
registered. A decision is taken in the next cycle, unless the head, the
counter or the boundary changed in between. Decisions wait four cycles
after a boundary for ``b`` and ``b - LEAD`` to settle. In DRX sleep an
access runs ``clk_core`` for a few cycles only, so the registered results
can be older than the cycle before. A decision is therefore taken only in a
cycle that began with a ``clk_core`` edge and ends with one
(``seq_core_steady``), and a pop keeps the core clock running for its
three-cycle tail, so that a rejection's event reaches snp_csr. The jobs of one slot
leave two cycles apart.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Head
     - Action
   * - ``T < S``, or ``T = S`` and the counter past ``b - LEAD``
     - Rejected late (code 2)
   * - ``T = S``, counter equal to ``b - LEAD``, a slot with this ``T``
     - Joins that slot's bank
   * - Same, the first job of the slot, a bank free
     - Takes the lowest free bank, ``seq_bank_alloc``
   * - Same, no bank free, or the slot's first job was refused a bank
     - Rejected with no bank (code 3)
   * - ``T`` above ``S``, or the counter before ``b - LEAD``
     - Waits

Every dispatched job takes the lowest free of the six job contexts, and a
job that finds none is rejected with no bank. ``eq_job_done`` frees the
context. Each bank keeps the slot's ``T``, the low 16 bits of its boundary,
its deadline ``b + DEADLINE``, the union of its jobs' symbols and capture
mask, the capture mask itself, the PDCCH symbols, a PDSCH flag, the number
of open jobs, the symbols requested and the number of FFT requests
outstanding. A slot starts at the next boundary, and the window advance
committed there is latched one cycle later into ``seq_slot_adv``.

SSB jobs
^^^^^^^^

An SSB job is checked, queued and dispatched like a PDCCH or PDSCH job. It
takes a job context, joins or allocates the bank of its slot, and its four
symbols join the union that is transformed. It has two completions, its
record (``sss_job_done`` with the context) and its last PBCH beat
(``eq_job_done``). They can come in either order, and the job finishes with
the later one. Per context, ``seq_ctx_half`` marks the first completion and
``seq_ctx_flagged`` keeps the flag of an ``eq_job_done`` that came first.
The second completion frees the context and writes the event, code 1 when
``eq_job_done_flagged`` was set and code 0 otherwise. When both completions
come in one cycle, the snp_eq one is taken first and the snp_sss one is held
one cycle in ``seq_sss_done_q``.

Events
^^^^^^

One event record can be written per cycle. A finished job has priority,
and a rejection waits one cycle when ``eq_job_done`` arrives in the same
cycle. ``seq_event_irq`` is set for a finished job whose ``IRQ`` bit is
set, for a flagged job and for every rejection.

FFT requests
^^^^^^^^^^^^

The slot that owns the symbols being received is set at each boundary. A
symbol record for symbol 13 can arrive after the next boundary, so the owner
of symbol 13 is latched separately when that symbol starts. A record makes a
request when the owning slot has started and the symbol is in its union and
has not been requested. The window start is the low 16 bits of
``b + offset(l) + CP(l) - A``. Requests wait in a four-entry FIFO, which
cannot fill because there is at most one record per symbol period. Every
slot request also writes the delay ramp of its bank and symbol to snp_grid
(``seq_grid_ramp_*``) by the rule of the timing reference in
:doc:`interface`. snp_seq_track keeps the ramps of the last two windows,
because the next window can open before the record that requests the one
before it, and gives zero for any other symbol.

Bank release
^^^^^^^^^^^^

A bank is released when its slot has started, the counter is past its
deadline, no job of the slot is open or waiting to join, no FFT request is
outstanding and every requested symbol has its flag set in
``grid_written``. The flag is checked as well as ``fft_done_valid``, because
the grid writes the last REs a few cycles after the FFT reports completion.
One bank is released per cycle.

Cell search
-----------

snp_seq_search sequences a SEARCH job, snp_seq_search_cand holds the bursts
of the four candidates, and snp_seq_window places their FFT windows. The
dispatcher starts a search at ``T + D - LEAD`` when one bank is free, no
other search runs and a context is free, and rejects it with no bank
otherwise. The search takes the lower free bank with its dispatch pulse and
keeps it to the end. The other bank stays with the dispatcher, so slot jobs
behind the search are dispatched, joined and released as usual. A search
never loads or steps the NCO.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Phase
     - Action
   * - Markers
     - ``seq_search_run`` rises with the dispatch. ``seq_search_burst``
       marks the sample ``T + D`` and every ``SEARCH_PERIOD`` samples after
       it. ``seq_search_burst_num`` counts the markers from 0 and stops at
       15. snp_pss publishes its table at every marker after the first and
       pulses ``pss_period_done``.
   * - Takes
     - Markers 1 to ``L`` take a burst, with ``L = BURSTS - 1`` and at least
       1. One cycle after ``pss_period_done`` every valid candidate ``c`` is
       taken. Its generation, root, frozen CFO, ``pss_first = m + timing``
       (``m`` the marker sample), the window advance ``A`` and the
       increment ``seq_nco_inc`` in force are kept for all four windows of
       the burst. With no valid candidate at marker 1 the search ends with
       no record.
   * - Windows
     - Window ``s`` of the burst starts at ``pss_first + 548 s - A`` and
       goes to search slot ``4 c + s`` of the search bank. It is requested
       once the symbol record that covers its last sample has arrived, one
       request per cycle, lowest slot first, with at most eight search
       windows in snp_fft. No window of ``c`` is requested from its
       ``seq_sss_start`` to its ``sss_cand_done``. A window requested when
       ``seq_count - first > 1536``, with ``first`` its first sample,
       carries ``seq_fft_req_late``, and snp_fft transforms it as an
       overrun. The age is formed from the 32-bit window start and the low
       32 bits of ``seq_count``. A window that no record can cover any
       more is ready at once and carries ``seq_fft_req_late`` whatever its
       age, because snp_seq has no record of some of its samples. That is
       the case when its first sample lies before the first sample of the
       last record at its load, so that an earlier record holds part of it
       (a held take loaded after its windows have begun), or when a record
       that starts after its last sample arrives while it waits. A window waits only until snp_sss has read its
       candidate's burst before, behind at most the other candidates and
       the SSB jobs (see :doc:`sss`). That takes milliseconds, far less than
       the 2^31 samples within which the 32-bit comparisons of snp_seq are
       exact.
   * - Derotation
     - A search request carries ``seq_fft_req_search``,
       ``seq_fft_req_rot_inc = (cfo << 11) - increment`` of the take, modulo
       2^32, and ``seq_fft_req_rot_offset = 548 s``. Slot requests carry
       zeros.
   * - snp_sss start
     - Once the four windows of ``c`` are complete and their flags are set
       in ``grid_search_written``, ``seq_sss_start`` carries the candidate,
       generation, root, ``pss_first``, the frozen CFO, the search bank and
       ``seq_sss_slot = 4 c``.
   * - End
     - When marker ``L`` has been taken (or ``sss_lead`` is high) and no
       candidate has a burst loaded, held or being read, ``seq_search_end``
       pulses and ``seq_search_run`` falls.
   * - Release
     - After ``sss_job_done`` with the search's context, and with no search
       window left in snp_fft, the search bank is released and the job
       finishes with event code 0, its tag and the ``IRQ`` rule of other
       jobs.

The shifts and gain tag of a search request come from the symbol records of
snp_fe whose symbols overlap the window. Each shift is the smaller of the
overlapping records' shifts, and the gain tag is the later record's. Every
record that a window overlaps has the same gain tag, because no gain change
lands inside a burst (see `Gain hold`_). A window that is late for want of
records takes them only from the last record at its load and the records
that arrived while it waited, and it has shifts of 15 and a gain tag of 0 if
none of these overlaps it. snp_seq_window keeps
the start and length of every symbol of the current slot to give each
record its sample range, and the last record, so that a window that starts
before its take still sees the symbol it starts in. Windows are compared in
the low 32 bits of the sample index.

NCO increment hold
^^^^^^^^^^^^^^^^^^

The increment is held while a burst needs it. At a boundary at sample ``b``
the applied increment ``seq_nco_inc`` keeps its value, so a pending
``NCO_INC`` commit or a frequency-loop step waits, when any of these holds:

- the next marker ``m`` takes a burst and ``b >= m - 64``,
- ``b`` is at or before the last sample of the latest burst taken, over all
  candidates (``m + timing - A + 2,155``),
- a marker that takes a burst has passed and its table is not yet taken.

A take that is dropped because it would start too soon after its
candidate's burst before (see Crossing bursts and held takes) is not taken
and does not extend the hold. The first boundary at which none holds applies the increment. ``NCO_INC``
reads back the written value at once. The hold covers the stretch from
``m - 64`` to the end of the latest burst of that marker, the gaps between
candidates included, so the increment never changes inside the four windows
of a burst and the take knows the increment the windows were written with.

Gain hold
^^^^^^^^^

``seq_gain_hold`` goes to snp_fe with every sample it passes. snp_fe does
not drive a gain change at a drive sample that comes with the hold high and
keeps the change armed, as at a drive sample that is not taken. The hold is
high for sample ``n`` when any of these holds:

- the next marker ``m`` takes a burst and ``n >= m - 320``,
- ``n`` is at or before the last sample of the latest burst taken,
- a marker that takes a burst has passed and its table is not yet taken.

The lead of 320 samples is the 64 of the NCO hold plus 256
(``SNP_GAIN_DRIVE_LEAD``), the longest time from a drive to its landing, at
an ``AGC_LIMITS.LATENCY`` of 255. A change driven before the hold has
therefore landed when the NCO hold begins, and no change lands from
``m - 64`` to the end of the latest burst of ``m``. Like the NCO hold, the
gain hold is low while no search runs, and a soft reset drops it with the
search.

Crossing bursts and held takes
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

A burst is complete once its four windows are written, even when it crosses
the next marker. A candidate whose last burst has not yet started snp_sss
keeps its next take in a second register set and loads it when that start
goes out. A take whose first window would begin less than 2,048 samples
after the end of the candidate's last burst is dropped. The search ends only
after the bursts of marker ``L`` have been read, so a burst that crosses the
end of the last period still counts.

A request that waits for a read keeps its samples only while the input
buffer holds them, up to 1,536 samples after the window's first sample.
With the default ``SEARCH_PERIOD`` of 153,600 samples a candidate's bursts
are a period apart and no request waits. A held take whose windows begin
before snp_sss has finished reading the burst before waits past that limit,
and its windows are then transformed as overruns (see Search). The
:doc:`known_issues` page lists the search periods at which this happens.

A search that finds no candidate ends the same way as one with records, so
snp_sss must answer the end pulse even when it writes no record. A soft
reset in mid-search drops ``seq_search_run`` and the candidates without an
end pulse and writes no event, and the search bank returns with the rest of
the grid.

Tracking loops
--------------

snp_seq_track applies the outputs of snp_trk. ``seq_slot_count`` is the
14-bit count of the slot that starts at the next boundary, so in the
boundary cycle it names the slot starting there. It counts every boundary
from hardware reset and wraps.

snp_seq holds the newest ``trk_meas_valid`` record. The boundary that
starts slot ``m`` uses the held record if it is the record of slot
``m - 2`` and then empties the hold. An older record is dropped, and a
record that arrives in the boundary cycle is held for the next boundary.
Each enabled loop whose presence bit is set takes its value, ``F =
trk_freq``, the drift rate ``= trk_sco``, ``G = G + trk_timing_step`` and
the class ``= trk_ds_class`` (presence bit ``trk_meas_timing``). A loop that
is disabled or not present holds its value. ``STATUS.MEAS_MISSING`` follows
the rule of :doc:`interface`, where a slot expects a measurement only if it
started at its boundary with its jobs, so a late PDSCH that joins after the
boundary does not make the slot expect one, but a measurement that arrives
for it is applied.

The active values are ``seq_nco_inc = cfg_nco_inc + F`` to snp_fe,
``seq_timing_d = cfg_timing_d + G`` to the boundary generator and every
comparison that uses ``D``, and ``seq_ds_class``, which is the tracked
class once one has been applied with ``TRK_CFG.DS_CLASS`` set and the
``CHEST_CFG`` default otherwise. ``seq_nco_inc`` is loaded in the boundary
cycle with the ``F`` that the boundary commits, because snp_fe makes the NCO
step out of the boundary sample in the next cycle (see :doc:`fe`). snp_csr
likewise drives ``cfg_nco_inc`` from the pending copy of ``NCO_INC`` in the
commit cycle. Both a tracked ``F`` and an ``NCO_INC`` committed at boundary
``b`` therefore take the step from ``b`` to ``b + 1``. Where the search
holds the increment, ``seq_nco_inc`` keeps its value until a later
boundary. ``seq_timing_d`` reaches its sum one cycle after its commit, which
is never seen, because the first sample after a boundary is at least eight
cycles later.

The drift accumulator (48 bits, 32 fractional) adds the active rate in
2^-32 samples per sample on every accepted sample while ``CTRL.ENABLE`` is
set. It holds while ``ENABLE`` is low. At each boundary the integer part
(rounded down) is added to ``G`` and removed from the accumulator, so
``D = TIMING + G`` always holds and ``TRK_TIMING`` shows the drift too.

A write of 1 to ``TRK_CFG.CLEAR`` zeroes ``F``, ``G``, the rate and the
accumulator when the Tracking section of :doc:`interface` gives. It waits in
``seq_clear_pending`` so that ``D`` and the NCO increment still change only
at a boundary. The soft reset keeps the loop state.

Register file
-------------

Every access completes in its second access cycle. Read data and read side
effects (the ``EVENT`` pop, the ``COUNT_HI`` snapshot) are taken in the
first access cycle, and writes take effect at the end of the second. The
word address is registered at the end of the setup cycle, in which
``apb_psel`` already opens ``csr_gclk``, so the address decode and the read
multiplexer start from a register. A status set meets a read when it lands
in the read's first access cycle, and an event record meets an ``EVENT``
read in that cycle too. The event FIFO has nine entries and counts as full
at eight, so a record that arrives in the cycle a read frees a place is
kept.

``apb_pstrb`` selects the bytes of every read-write register. ``CTRL``,
``IRQ_MASK`` and ``GATE_CFG`` change only with byte 0 strobed, and so does
the start of a soft reset. Bits outside the listed fields are not stored.
``WINDOW`` clamps bits 5:0 to 36. ``CTRL.BUSY`` is ``seq_busy`` (a job
queued, a job context in use or a late join waiting) or ``eq_closing``. A
slot held only for its capture deadline is not busy, and it appears in
``QUEUE_STATUS`` as a slot in flight.

Measurement FIFO
^^^^^^^^^^^^^^^^

The measurement FIFO holds 32 records of 128 bits in flops, each record
behind its own gate, with a read pointer, a write pointer and a fill count.
It runs on ``clk``, so records are taken while the register file is gated,
and it keeps its records through DRX sleep. A macro would need four
256 x 32 tiles for one record per cycle, or a writer that splits each record
over four cycles and a buffer for back-to-back records, whose rate the
interface does not bound.

A record from snp_sss is written in the cycle it arrives. A tracking record
that meets a snp_sss record, or finds a tracking record already held, waits
in a holding register and is written in the next cycle without a snp_sss
record, so nothing is lost and the order of each source is kept. A record
that finds 32 stored and no pop in the same cycle is dropped.

``MEAS0`` to ``MEAS3`` show a record from the cycle after it is written,
and ``MEAS_STATUS`` counts it from the cycle it is written. A ``MEAS3`` read
pops the record only if the record was shown in the read's first access
cycle, so a read that meets the first record into an empty FIFO returns
zero and leaves the record in place. A pop frees its entry in its own cycle,
so a record arriving then is kept. ``DROPPED`` counts dropped records up to
255. A write of 1 to ``STATUS.MEAS_OVERFLOW`` clears it, and a drop in the
same cycle leaves it at 1. ``TRK_TIMING`` bits 31:16 are taken from word 3
of the last tracking record, so they change only with ``TRK_CFG.RECORD``
set.

Clock gates
-----------

While ``GATE_CFG.GATING`` is 0, or from the cycle before the soft reset to
the cycle after it, every enable is high. Otherwise each enable is high
while its unit is not idle or a request for it is present in that cycle. A
unit is gated only with no item in flight and no request pending. Contents
held in its RAMs, arrays and registers do not count.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Enable
     - Opened by
   * - ``seq_gate_fe``
     - ``seq_smp_valid``, ``!fe_idle``
   * - ``seq_gate_fft``
     - ``seq_fft_req_valid``, ``chest_ifft_valid``, ``!fft_idle``, its DRX
       wake lead
   * - ``seq_gate_buf``
     - ``seq_gate_fft``, ``fe_buf_we``
   * - ``seq_gate_grid``
     - ``fft_out_valid``, ``chest_grid_req``, ``eq_grid_req``,
       ``sss_grid_req``, bank allocation and release, ramp write,
       ``!grid_idle``
   * - ``seq_gate_rs``
     - ``chest_rs_start``, ``eq_rs_start``, ``!rs_idle``
   * - ``seq_gate_chest``
     - ``seq_job_valid``, ``eq_est_req``, ``eq_sym_done``, ``eq_job_done``,
       ``!chest_idle``
   * - ``seq_gate_eq``
     - ``seq_job_valid``, ``!eq_idle``
   * - ``seq_gate_csr``
     - ``apb_psel``, ``seq_commit``
   * - ``seq_gate_pss``
     - ``seq_search_run`` (every cycle of a search), ``seq_search_end``,
       ``fe_pss_valid`` unless DRX holds snp_pss, ``!pss_idle``
   * - ``seq_gate_sss``
     - ``seq_job_valid``, ``seq_sss_start``, ``seq_search_end``,
       ``!sss_idle``
   * - ``seq_gate_trk``
     - ``seq_smp_boundary`` unless DRX holds snp_trk, ``fft_cp_valid``,
       ``fft_out_valid`` with ``fft_out_inverse``, ``chest_trk_valid``,
       ``csr_trk_clear``, ``!trk_idle``
   * - ``seq_gate_core``
     - ``apb_psel``, a job context in use, a late join waiting, a slot in
       flight, an FFT request pending, a search, a queued job unless
       asleep, ``eq_job_done``, ``sss_job_done``, a queue pop, and three
       cycles after the last of these

``chest_trk_valid`` stands for the valid of the DMRS measurement records of
snp_chest. Every grid read request opens the grid gate in its own cycle.
snp_grid grants a read combinationally and registers it on its gated clock,
so a request granted while that clock is stopped would be lost and its
reader would wait forever.

A boundary commit opens, in its cycle, the gates of everything that it
loads, also during DRX sleep: ``seq_gate_csr`` for the shadow registers and
the gate of snp_seq_track for the loop outputs (``a_gate_commit_loops``). A
loop report from snp_trk opens the same gate in its cycle
(``a_gate_report_loops``), so a report that arrives while the block drains
or sleeps is held, and a loop update due at a boundary in sleep takes effect
at that boundary.

The core gate closes only with the queue empty and nothing in flight, or
with the block asleep. The boundaries, symbol starts and records it then
misses do no harm, because its slot owner registers are cleared with the
last bank release, and after a wake the registered dispatch compares
restart from "wait". The three-cycle tail lets the registered event, status
and push answers of the last work reach snp_csr. ``csr_push_req`` is not a
term of the enable, because snp_csr raises it only once the enable is high
(``apb_psel`` covers it), which would otherwise close a combinational loop.

The wake lead is the dispatch itself, which opens snp_chest and snp_eq, and
the first FFT request opens snp_fft. ``seq_buf_sleep`` is high while gating
is on, no slot or search is in flight, no FFT request is queued or
outstanding and ``fft_idle`` is high. snp_fe keeps writing samples, so
snp_fft must drop buffer writes while the buffer sleeps. A slot is in
flight from its dispatch at ``b - LEAD``, and its first window starts at
``b + 40 - A``, after ``b`` because ``A`` is at most 36, so the buffer is
awake for every sample that a request of the slot reads, also for a slot of
SSB jobs alone.

RAM sleep
^^^^^^^^^

``seq_ram_sleep`` carries one registered sleep request per RAM group. Every
bit is low while gating is off or around the soft reset.

.. list-table::
   :header-rows: 1
   :widths: 8 18 74

   * - Bit
     - Group
     - Asleep while
   * - 0
     - Input buffer
     - ``seq_buf_sleep`` (above)
   * - 1
     - Grid banks
     - no slot or search and ``grid_idle``
   * - 2
     - snp_chest
     - no slot or search, no job context and ``chest_idle``
   * - 3
     - snp_eq
     - no slot or search, no job context and ``eq_idle``
   * - 4
     - snp_pss
     - no search and ``pss_idle``
   * - 5
     - snp_sss
     - no slot or search, no job context and ``sss_idle``
   * - 6
     - snp_trk
     - no slot or search and ``trk_idle``

Bit 0 reaches snp_fft as ``seq_buf_sleep``, and the other bits reach
their units as ``seq_ram_sleep_grid``, ``seq_ram_sleep_chest``,
``seq_ram_sleep_eq``, ``seq_ram_sleep_sss`` and ``seq_ram_sleep_trk``.
snp_pss keeps everything in flops, so bit 4 has no load. Each unit ORs its
bit into the sleep pin of every RAM wrapper it owns, next to the rule of its
own page. The snp_eq output FIFO and the snp_sss product buffer have no rule
of their own.

A group bit falls one cycle after the dispatch or search start, and no unit
accesses one of these RAMs within hundreds of cycles of that, so no access
meets a RAM in the cycle it wakes. The wrapper checkers
(``a_no_access_asleep``, ``a_no_write_asleep``, ``a_no_read_asleep``) fire
on any access to a sleeping RAM.

Register groups
^^^^^^^^^^^^^^^

Every register group of snp_seq and snp_csr wider than about 16 bits loads
through its own ``snp_clk_gate``, opened only in the cycles in which the
group can change. The counter, sample index and sample data load on the
accepted strobe (``trx_strobe`` with the strobe age at 8). Note that the
enable of the counter gate therefore starts at the ``trx_strobe`` port, so
the input delay of ``trx_strobe`` must leave the latch of the gate its
setup time before the rising edge. The boundary generator, the loop state
and the DRX times load on the strobe as well and stay open for the cycles in
which they settle after a boundary, a push, a pop or a register access.
Each queue entry loads only on a push to it (``a_queue_gate_open``), and the
symbol starts and lengths of the search only on ``seq_smp_sym_start``
(``a_search_sym_gate``).

On the free clock stay only the strobe age, ``seq_smp_valid``, the
strobe-gap flag, the boundary and symbol pulses, the restart flag, the DRX
state with its settle count and compare flags, the soft reset sequence and
its copies, the core tail, the sleep requests and the access tail. The slot
tables, the search window offsets and the search candidate table (about
2,000 bits) load on most cycles of a slot or a search and stay on the core
clock. The descriptor registers, the slot context and ``T`` of the last job
have no reset, because nothing reads them before their valid bit is set.

In snp_csr every 32-bit register, staging word and shadow copy loads through
its own gate, opened by its write decode, the commit (active copy) or the
soft reset (staging), and each measurement FIFO record word has its own
gate. The event FIFO gate opens on a record, an ``EVENT`` read and every
cycle while ``GATE_CFG.GATING`` is clear, which covers the hardware reset.
Registers of one to four bits stay on ``csr_gclk`` with a load enable.

DRX sleep
---------

snp_seq_drx decides when the block sleeps. Its states are awake, draining,
asleep and waking, and ``seq_asleep`` (``DRX_STATUS.ASLEEP``) is high in
the asleep state only.

A three-stage pipeline follows the head job. It registers the head time
``H = T + D - LEAD`` (``D`` the active value with ``G``, a negative result
counting as 0), the largest of the four unit leads and the counter plus
``DRX_SLEEP.LEAD``. It then forms the wake time ``W = H - max lead`` and
each unit's open time ``H - lead``, stopping at 0. Its last stage compares
these with the counter. The wake is due once the counter is ``W`` or more,
a unit is due once the counter reaches its open time and its lead is not
zero, and the head is far when ``H`` is above the counter plus
``DRX_SLEEP.LEAD``. An empty queue counts as far and never due.

Sleep is ready when all of these hold:

- ``DRX_CFG.ENABLE`` and ``GATE_CFG.GATING`` are set,
- no soft reset runs, no push is requested, and no push or pop has happened
  in the last five cycles,
- snp_fft, snp_grid, snp_rs, snp_chest, snp_eq, snp_sss and snp_trk are
  idle (``seq_job_units_idle``),
- no job context is in use, no late join waits, no slot is in flight, no
  FFT request is pending and no search runs,
- the head is far and its wake is not due.

snp_fe and snp_pss are left out of this test, because a sample reaches
snp_fe every 10 cycles and its pipeline is 13 stages deep, so ``fe_idle``
is never high while samples flow.

.. list-table::
   :header-rows: 1
   :widths: 14 44 42

   * - State
     - Leaves on
     - To
   * - Awake
     - Sleep ready, snp_fe and snp_pss idle
     - Asleep
   * - Awake
     - Sleep ready otherwise
     - Draining
   * - Draining
     - Every unit idle
     - Asleep
   * - Draining
     - Sleep no longer ready, or a boundary
     - Awake
   * - Asleep
     - ``DRX_CFG.ENABLE`` or ``GATE_CFG.GATING`` cleared, soft reset
     - Awake
   * - Asleep
     - A push
     - Draining
   * - Asleep
     - Wake due
     - Waking
   * - Waking
     - Head dispatched or rejected, counter past ``H``, queue empty, or an
       event that ends the asleep state
     - Awake

The slot, search and DRX logic inside snp_seq see every sample in every
state. A boundary ends the drain and its sample goes to the units with it,
and the drain starts again in the next cycle. Draining after a push keeps
the feed stopped while the new head passes the pipeline, and it ends in
asleep if the head is far or in awake if not. ``seq_asleep`` rises in the
cycle after the decision and falls two cycles after the counter reaches
``W``, within the sample period in which the counter reads ``W``.

While draining or asleep, and while waking until a unit's own lead has come,
the unit is held by its DRX hold. Samples are not passed to snp_fe
(``seq_smp_valid`` is the accepted sample gated by the snp_fe hold), search
taps (``fe_pss_valid``) are no request for snp_pss and boundaries are no
request for snp_trk. snp_fe therefore takes its first sample with index ``H
- lead``, and snp_pss and snp_trk follow from their open times. snp_fft has
no such request, so its gate is held open from its open time. A unit with a
zero lead is held until the block is awake, which is the dispatch, and opens
on its first request. While asleep the core gate opens only for an APB
access and its three-cycle tail, and the register file gate only for an
access and the commit at each boundary.

The top level opens the snp_trk gate at its close time
(``trk_close_due``) and at every boundary, so snp_trk closes a slot and
reports in sleep as it does awake, and the report is applied at the boundary
of slot ``n + 2`` (see `Clock gates`_).

Skipped samples
^^^^^^^^^^^^^^^

Every accepted sample that snp_fe does not take is counted in
``seq_smp_skip``, which stops at 1,023, and its increment is added to
``seq_smp_skip_phase``. The increment is ``seq_nco_inc`` in the cycle after
the sample, the value snp_fe would have stepped by, so an increment
committed at a boundary during sleep counts from that boundary sample on.
Both go to snp_fe with the next sample passed on and restart from zero in
the same cycle. Only hardware reset clears them, so the soft reset keeps the
sum of a sleep it ends, as it keeps the phase. snp_fe adds the sum to its
phase in the cycle of ``seq_smp_valid``, one cycle before the step of the
sample (see :doc:`fe`). ``DRX_SLEPT`` counts the samples accepted while
``seq_asleep`` is high, stops at 2^32 - 1 and is cleared only by hardware
reset.

Contents and access in sleep
^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Every RAM group bit is high through a sleep, because the block falls asleep
only with no slot, search or job context and every unit idle. RAMs lose
their contents and flops keep theirs, as the DRX section of
:doc:`interface` lists. The snp_sss PBCH sums are lost with its metric
store. Note that the RAM simulation model clears an array to X only on a
clock edge with sleep high, so a unit whose gate closes before its group bit
rises keeps its array in simulation until its clock runs again.

An access does not wake the block. ``apb_psel`` opens ``seq_gate_csr`` and
``seq_gate_core`` in the setup cycle, and snp_csr starts an access only in a
cycle in which both enables are high, so ``apb_pready`` cannot rise before
the clocks run. A push is answered by the core while it is clocked for the
access, and it wakes the block, which can fall asleep again five cycles
later if the new head is far. snp_fe, snp_pss and snp_trk stay held over
those cycles.

Awake time
^^^^^^^^^^

In an SSB-only schedule the block is awake for each SSB occasion from its
wake at ``W`` to the end of the drain. The top-level testbench prints this
span with every sleep (``drx: asleep from sample ...``). The SSB-only tests
(``make test TESTS='<name>'``) give the figures below, with one SSB job per
occasion, against at most 1 ms (7,680 samples) in the plan.
``top_ssb_awake_time`` fails a run in which an occasion is awake for longer.

.. list-table::
   :header-rows: 1
   :widths: 30 20 25 25

   * - Test
     - SSB symbols
     - Wake lead
     - Awake per occasion
   * - ``top_drx_schedule``
     - 8 to 11
     - 1,356 samples
     - 8,409 samples (1.10 ms)
   * - ``top_drx_schedule``
     - 2 to 5
     - 1,356 samples
     - 5,117 samples (0.67 ms)
   * - ``top_ssb_awake_time``
     - 2 to 5
     - 1,356 samples
     - 5,117 samples (0.67 ms)
   * - ``top_power_ssb``
     - 2 to 5
     - 1,900 samples
     - 5,661 samples (0.74 ms)

Each span is the wake lead, the SSB symbols and the time to transform,
measure and write the record. The wake lead is ``WAKE_LEAD`` plus the
largest unit lead of ``DRX_LEAD0`` and ``DRX_LEAD1``, counted from the slot
start ``T`` and not from the first SSB symbol. An SSB in symbols 8 to 11,
which ends 6,584 samples after ``T``, therefore keeps within 1 ms only with
a wake lead below about 1,100 samples.

Soft reset
----------

A write of 1 to ``CTRL.SOFT_RESET`` sends ``csr_srst_req``. snp_seq opens
every gate for one cycle, drives ``seq_srst`` for two cycles and keeps the
gates open for one more. During ``seq_srst`` it clears the queue pointers,
the order reference and its same-``T`` group, the job contexts, the waiting
late join, the request FIFO pointers and the slot state, and it releases
bank 0 and then bank 1 if they were held. The counter, the boundaries, the
loop state and the events are kept. The queue entries, the descriptor
registers and the slot context keep their contents, because nothing reads
them before a valid bit is set again. snp_csr clears its six staging words
while ``seq_srst`` is high, each behind its own gate, which the soft reset
opens, so a staging write in those two cycles is lost. ``CTRL.SOFT_RESET``
reads 1 from the write until ``seq_srst`` and then while ``eq_closing`` is
high, and a write of 1 in that time is ignored.

snp_seq_srst drives thirteen flops that all take the same next state:
``seq_srst`` for snp_csr, ``seq_srst_fe``, ``seq_srst_fft``,
``seq_srst_grid``, ``seq_srst_rs``, ``seq_srst_chest``, ``seq_srst_eq``,
``seq_srst_pss``, ``seq_srst_sss`` and ``seq_srst_trk`` for the units, and
one each for the queue, the slot logic and the search. Every copy is high in
the same two cycles, so each unit sees exactly the ``seq_srst`` of the
:doc:`microarch` page. The copies carry the ``keep`` attribute so that
synthesis does not merge them. Connect each unit's ``seq_srst`` port to its
own copy.

For a request ``csr_srst_req`` in cycle ``R``, every copy is high in cycles
``R + 2`` and ``R + 3`` with every unit gate and the core gate open, every
gate is also open in ``R + 1`` and ``R + 4``, and no copy is high in any
other cycle (``a_srst_delivered``, ``a_srst_only_in_window`` and
``a_srst_gates_around`` in ``dv/formal/snp_seq_srst_sva.sv``). A unit that
registers a copy of its own per submodule clears in ``R + 4``, which the
open gates still cover.

Clearing ENABLE
---------------

A slot dispatched but not started keeps the boundary it was given when
``CTRL.ENABLE`` is cleared, which is the reason for the rule on clearing it
given with ``CTRL`` in :doc:`interface`.

Ports
-----

snp_seq has the ports below. Buses of the four candidates carry entry ``c``
in bits ``[w c + w - 1 : w c]``.

.. list-table::
   :header-rows: 1
   :widths: 36 6 10 48

   * - Port
     - Dir
     - Width
     - Function
   * - ``clk``, ``clk_core``, ``rst_n``
     - in
     - 1
     - Free-running clock, core clock, synchronized reset
   * - ``trx_strobe``, ``trx_a0_i``, ``trx_a0_q``, ``trx_a1_i``,
       ``trx_a1_q``
     - in
     - 1, 12
     - Sample strobe, ADC samples
   * - ``apb_psel``, ``csr_enable``, ``csr_srst_req``, ``csr_push_req``,
       ``csr_push_desc``
     - in
     - 1, 192
     - APB select, ``CTRL.ENABLE``, soft reset request, push in the first
       access cycle, staged descriptor
   * - ``cfg_origin``, ``cfg_timing_d``, ``cfg_window_adv``,
       ``cfg_wake_lead``, ``cfg_deadline``, ``cfg_gating``
     - in
     - 64, 16, 6, 12, 14, 1
     - ``ORIGIN``, active ``D`` and ``A``, ``LEAD``, ``DEADLINE``,
       ``GATE_CFG.GATING``
   * - ``cfg_nco_inc``, ``cfg_ds_class``
     - in
     - 32, 2
     - ``NCO_INC`` in force after the current edge, ``CHEST_CFG``
       delay-spread class
   * - ``cfg_trk_freq``, ``cfg_trk_sco``, ``cfg_trk_timing``,
       ``cfg_trk_ds_class``, ``csr_trk_clear``
     - in
     - 1
     - Loop enables, ``TRK_CFG.CLEAR`` pulse
   * - ``cfg_search_bursts``, ``cfg_search_period``
     - in
     - 4, 21
     - ``SEARCH_CFG.BURSTS``, ``SEARCH_PERIOD``
   * - ``cfg_drx_enable``, ``cfg_drx_sleep_lead``, ``cfg_drx_lead_fe``,
       ``cfg_drx_lead_fft``, ``cfg_drx_lead_pss``, ``cfg_drx_lead_trk``
     - in
     - 1, 24, 16
     - ``DRX_CFG.ENABLE``, ``DRX_SLEEP.LEAD``, unit wake leads from
       ``DRX_LEAD0`` and ``DRX_LEAD1``
   * - ``seq_smp_valid``, ``seq_smp_sym_start``, ``seq_smp_boundary``,
       ``seq_commit``
     - out
     - 1
     - Sample passed to snp_fe, symbol start, boundary and commit marks
   * - ``seq_smp_restart``
     - out
     - 1
     - High with ``seq_smp_boundary`` on the first boundary after
       ``CTRL.ENABLE`` is set
   * - ``seq_smp_data``, ``seq_smp_index``, ``seq_count``,
       ``seq_smp_sym``, ``seq_smp_sym_len``
     - out
     - 48, 64, 64, 4, 10
     - Sample of both antennas, its index, counter, symbol in the slot,
       samples to the next symbol start
   * - ``seq_smp_skip``, ``seq_smp_skip_phase``
     - out
     - 10, 32
     - Samples not passed to snp_fe since the last one passed, sum of their
       NCO increments
   * - ``seq_gain_hold``
     - out
     - 1
     - No gain drive at this sample (see `Gain hold`_)
   * - ``seq_push_ack``, ``seq_push_status``
     - out
     - 1, 2
     - Push answer, 0 queued, 1 full, 2 malformed, 3 order
   * - ``seq_job_valid``, ``seq_job_bank``, ``seq_job_late``,
       ``seq_job_ctx``, ``seq_job_desc``
     - out
     - 1, 1, 1, 3, 192
     - Dispatch pulse, bank, late join, job context, descriptor
   * - ``seq_slot_adv``
     - out
     - 12
     - Window advance of each bank's slot
   * - ``fft_req_ready``
     - in
     - 1
     - FFT request taken
   * - ``seq_fft_req_valid``, ``seq_fft_req_bank``, ``seq_fft_req_start``,
       ``seq_fft_req_sym``, ``seq_fft_req_shift0``, ``seq_fft_req_shift1``,
       ``seq_fft_req_gain``, ``seq_fft_req_adv``
     - out
     - 1, 1, 16, 4, 4, 4, 5, 6
     - FFT request, bank, window start, symbol (search slot for a search
       window), input shifts, gain tag, window advance
   * - ``seq_fft_req_search``, ``seq_fft_req_rot_inc``,
       ``seq_fft_req_rot_offset``
     - out
     - 1, 32, 12
     - Search window flag and its derotation, zero on slot requests
   * - ``seq_fft_req_late``
     - out
     - 1
     - Search window to be transformed as an overrun (see the Windows rule
       of Search), zero on slot requests
   * - ``seq_grid_ramp_valid``, ``seq_grid_ramp_bank``,
       ``seq_grid_ramp_sym``, ``seq_grid_ramp_delay``
     - out
     - 1, 1, 4, 22
     - Delay ramp of a slot request's bank and symbol
   * - ``fft_done_valid``, ``fft_done_search``, ``fft_done_bank``,
       ``fft_done_overrun``, ``fft_done_sym``
     - in
     - 1, 1, 1, 1, 4
     - Request completion
   * - ``seq_bank_alloc``, ``seq_bank_alloc_id``, ``seq_bank_release``,
       ``seq_bank_release_id``
     - out
     - 1
     - Bank control
   * - ``grid_written``, ``grid_search_written``
     - in
     - 28, 32
     - Written flags, search slots at bit ``16 bank + slot``
   * - ``fe_sym_valid``, ``fe_sym_index``, ``fe_sym_shift0``,
       ``fe_sym_shift1``, ``fe_sym_gain``
     - in
     - 1, 4, 4, 4, 5
     - Symbol record of snp_fe
   * - ``eq_job_done``, ``eq_job_done_flagged``, ``eq_job_done_ctx``
     - in
     - 1, 1, 3
     - Job finished by snp_eq
   * - ``seq_search_run``, ``seq_search_burst``, ``seq_search_end``,
       ``seq_search_burst_num``
     - out
     - 1, 1, 1, 4
     - Search level, burst marker, end pulse, marker number
   * - ``pss_period_done``, ``pss_cand_valid``, ``pss_cand_timing``,
       ``pss_cand_root``, ``pss_cand_cfo``, ``pss_cand_gen``, ``pss_best``
     - in
     - 1, 4, 84, 8, 64, 16, 2
     - Candidate table of snp_pss
   * - ``seq_sss_start``, ``seq_sss_cand``, ``seq_sss_gen``,
       ``seq_sss_root``, ``seq_sss_bank``, ``seq_sss_slot``,
       ``seq_sss_timing``, ``seq_sss_cfo``, ``seq_sss_adv``
     - out
     - 1, 2, 4, 2, 1, 4, 32, 16, 6
     - snp_sss start, first search slot ``4 c``, frozen CFO, window advance
       ``A`` of the take
   * - ``sss_cand_done``, ``sss_cand_done_cand``, ``sss_lead``
     - in
     - 1, 2, 1
     - Candidate read, margin test
   * - ``sss_job_done``, ``sss_job_done_ctx``
     - in
     - 1, 3
     - SSB job or search finished
   * - ``seq_search_status``, ``seq_slot_count``
     - out
     - 14
     - ``SEARCH_STATUS`` bits 13:0, count of the slot starting at the
       boundary
   * - ``trk_meas_valid``, ``trk_meas_slot``, ``trk_meas_freq``,
       ``trk_meas_sco``, ``trk_meas_timing``
     - in
     - 1, 14, 1, 1, 1
     - Loop measurement of a slot and its presence bits
   * - ``trk_freq``, ``trk_sco``, ``trk_timing_step``, ``trk_ds_class``
     - in
     - 32, 32, 8, 2
     - Loop outputs
   * - ``seq_nco_inc``, ``seq_timing_d``, ``seq_ds_class``
     - out
     - 32, 16, 2
     - Active NCO increment, ``D`` and delay-spread class
   * - ``seq_trk_freq``, ``seq_trk_sco``, ``seq_trk_g``
     - out
     - 32, 32, 16
     - ``F``, drift rate and ``G`` for ``TRK_FREQ``, ``TRK_SCO`` and
       ``TRK_TIMING``
   * - ``seq_srst``, ``seq_srst_fe`` to ``seq_srst_trk``
     - out
     - 1
     - Soft reset, two cycles, one copy per unit
   * - ``seq_busy``, ``seq_queue_count``, ``seq_ctx_used``, ``seq_slots``
     - out
     - 1, 4, 3, 2
     - A job queued or in flight, jobs queued, contexts in use, slots in
       flight
   * - ``seq_event_valid``, ``seq_event_irq``, ``seq_event_code``,
       ``seq_event_tag``
     - out
     - 1, 1, 4, 4
     - Event record, interrupt request
   * - ``seq_status_set``
     - out
     - 10
     - ``STATUS`` set pulses
   * - ``fe_idle``, ``fft_idle``, ``grid_idle``, ``rs_idle``,
       ``chest_idle``, ``eq_idle``, ``pss_idle``, ``sss_idle``,
       ``trk_idle``
     - in
     - 1
     - Unit idle flags
   * - ``fe_buf_we``, ``fft_out_valid``, ``chest_ifft_valid``,
       ``chest_grid_req``, ``eq_grid_req``, ``sss_grid_req``,
       ``chest_rs_start``, ``eq_rs_start``, ``eq_est_req``, ``eq_sym_done``,
       ``fe_pss_valid``, ``fft_cp_valid``, ``fft_out_inverse``,
       ``chest_trk_valid``
     - in
     - 1
     - Requests that open gates
   * - ``seq_gate_fe`` to ``seq_gate_trk``, ``seq_gate_core``
     - out
     - 1
     - Gate enables, ``seq_gate_core`` also to snp_csr
   * - ``seq_buf_sleep``, ``seq_ram_sleep``, ``seq_gating``
     - out
     - 1, 7, 1
     - Input buffer sleep, RAM group sleep requests, ``GATE_CFG.GATING``
       to snp_grid
   * - ``seq_asleep``, ``seq_drx_slept``
     - out
     - 1, 32
     - ``DRX_STATUS.ASLEEP``, ``DRX_SLEPT``

snp_csr has ``clk``, ``csr_gclk`` and ``rst_n``, the APB4 signals and
``irq`` of the top level, and as inputs the snp_seq outputs above that it
reads, ``eq_closing``, ``fe_gain``, ``fe_agc_level``,
``sss_meas_valid``, ``sss_meas_data``, ``trk_rec_valid`` and
``trk_rec_data``. It drives ``csr_push_req``, ``csr_push_desc``,
``csr_enable``, ``csr_srst_req``, ``csr_trk_clear`` and one ``cfg_<field>``
net for each configuration field (``cfg_trk_gains`` is 24 bits).

Verification
------------

The testbench in ``dv/tb/seq`` runs snp_seq and snp_csr together with an
APB driver, stand-ins for the units and a reference model of the rules in
:doc:`interface`. The model predicts every sample, boundary, symbol start,
commit and active ``D`` and ``A`` cycle by cycle, the outcome of every push,
and the order, time, bank and lateness of every dispatch and rejection. The
checkers in ``dv/sva`` are bound in every test. Every search test that
checks its takes also checks ``seq_gain_hold`` at every sample passed to
snp_fe against the stretches of `Gain hold`_, computed from the markers and
the tables of the snp_pss stand-in. Samples between a marker whose table is
empty and that table are not checked. The late flag of every search request
is checked against the counter of the cycle in which snp_seq queues the
request and against the records logged from the window's load, which is the
take or, for a held take, the snp_sss start of the burst before. Those
records also give the shifts and gain tag expected of a window that no
record covered.

The formal harnesses ``seq`` and ``queue`` (``python3
dv/formal/run_formal.py seq``) prove that every term of the table in `Clock
gates`_ opens its gate, apart from the ramp write of the grid gate, which
they do not check. They also prove the soft reset and gating-off rules over
all twelve gates, the soft reset window, ``a_queue_gate_open`` (a queue
entry's gate opens exactly on a push to it), ``a_search_sym_gate`` and
``h_queue_head_copy`` (the head register equals the head entry whenever the
queue is not empty). They take a unit's idle flag and request inputs as the
whole of its work, and they run on one clock with the gate replaced by a
wire (``dv/formal/snp_clk_gate_formal.sv``), so every gated process of
snp_seq also keeps its load condition. snp_csr has no harness.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - Covers
   * - ``seq_registers``
     - Access started in reset, reset values, unmapped addresses, read-only
       writes, masks, ``WINDOW`` clamp, byte strobes, ``ORIGIN`` locked while
       enabled, counter read
   * - ``seq_push_checks``
     - Each malformed case alone, valid corners, same ``T``, order, staging
       kept, full queue ahead of the other checks
   * - ``seq_dispatch``
     - Dispatch times with ``D`` and ``LEAD``, a slot of two jobs, banks, no
       bank, late and misaligned ``T``, release, events, interrupts
   * - ``seq_late_pdsch``
     - Join before the deadline, second join, PDSCH outside the capture,
       push after the deadline
   * - ``seq_boundaries``
     - ``D`` stepping up and down, ``A`` changes, catch-up at enable,
       ``ORIGIN + D`` on the next sample, a restart mark after each of the
       three enables
   * - ``seq_shadow``
     - Writes completing one cycle before, in and after the commit cycle
   * - ``seq_soft_reset``
     - Queue, staging and slots cleared, ``PUSH`` refused, ``STATUS`` and
       configuration kept, access right after the closing beats
   * - ``seq_status``
     - Strobe gap, W1C and read in the set cycle, event FIFO overflow and
       order, ``irq`` timing, ``EVENT`` read meeting a record
   * - ``seq_strobes``
     - Random strobe spacing, strobe in the first cycle after reset
   * - ``seq_meas_registers``
     - Reset values, masks and byte strobes of the search, tracking and DRX
       registers, ``TRK_CFG.CLEAR``, read-only ``DRX_STATUS`` and
       ``DRX_SLEPT``
   * - ``seq_meas_fifo``
     - Order from both sources, both in one cycle, a held tracking record
       behind a later snp_sss record, overflow, ``DROPPED`` saturation and
       clear, ``MEAS`` interrupt, pop meeting a record into a full and an
       empty FIFO
   * - ``seq_search_push``
     - SEARCH with ignored fields, same ``T``, order, SSB symbol count,
       layers, capture, ``12 RB_START + K_SSB`` limit, second SSB of a slot
   * - ``seq_ssb_job``
     - SSB jobs alone and with a PDSCH, record and last beat in either order
       or one cycle, an SSB record and a PDSCH end in one cycle with a
       flagged last beat later, a flagged last beat ahead of the record
   * - ``seq_search``
     - Three candidates taken at markers 1 and 2, ``NCO_INC`` left alone,
       window placement, slots, derotation fields, shifts and gain tags,
       snp_sss start fields, a candidate replaced at a marker, a PDSCH during
       the search in the other bank, release and event
   * - ``seq_search_sss_cfo``
     - Frozen CFO on ``seq_sss_cfo`` and ``seq_fft_req_rot_inc`` against a
       non-zero ``NCO_INC``, CFO down to -32,768
   * - ``seq_search_held``
     - A read past the next marker, windows crossing it, a replaced
       candidate held behind its crossing burst, one dropped for the
       2,048-sample gap, ``BURSTS`` of 1 taking exactly one burst
   * - ``seq_search_nco_commit``
     - ``NCO_INC`` commits inside a burst and 20 samples before a taking
       marker applied at the first boundary after the last window
   * - ``seq_search_commit_period``
     - A commit between the bursts of two markers applied at once, the next
       take carrying it
   * - ``seq_search_gating``
     - ``GATE_CFG.GATING`` toggled through a search, the grid gate open on
       every ``sss_grid_req``
   * - ``seq_search_late``
     - snp_sss holding each candidate's first read until window 0 of its
       second burst is 1,536, 1,537, 32,768, 66,000, 67,073 or 100,000
       samples old, ``seq_fft_req_late`` and ``seq_fft_req_start`` of every
       window
   * - ``seq_search_held_past``
     - One candidate, ``SEARCH_PERIOD`` 4,500, ``BURSTS`` 4 and reads of
       15,000 samples, so that the take of marker 3 loads after its windows
       have passed. All 12 windows are requested, the 4 that passed are
       late, snp_sss starts three times, and the search ends and releases
       its bank
   * - ``seq_search_held_inside``
     - The same search with reads of 9,000 samples, so that the take of
       marker 3 loads while its windows go by. The 3 windows that began
       before the last record are missed, the last completes against the
       records, all 4 are late from the wait for the read, and the search
       ends and releases its bank
   * - ``seq_search_record_gap``
     - The snp_fe stand-in withholding the records under four waiting
       windows of two candidates, one window without any record. Each is
       ready and late when the next record arrives, three of them less than
       1,537 samples old
   * - ``seq_search_no_candidate``, ``seq_search_early_end``
     - Empty table, ``sss_lead`` ending after one burst with gating on
   * - ``seq_search_soft_reset``, ``seq_search_no_bank``
     - Soft reset in mid-search, a search rejected with both banks held,
       one beside a slot in bank 0 taking bank 1
   * - ``seq_track_apply``
     - Every loop applied at slot ``n + 2``, the active values, the loop
       registers, boundaries placed with ``G``
   * - ``seq_track_missing``
     - ``MEAS_MISSING`` for a transformed slot without a measurement, none
       for idle slots
   * - ``seq_track_drift``
     - Drift at positive and negative rates, ``TRK_CFG.CLEAR`` at the next
       boundary and at once while disabled
   * - ``seq_drx_entry``
     - Empty queue, ``ENABLE`` and ``GATING`` each needed, each of the nine
       unit idles alone, the head 2,100 and 1,980 samples away with
       ``DRX_SLEEP.LEAD`` 2,000, a slot in flight
   * - ``seq_drx_wake``
     - Wake at ``W`` for four sets of unit leads (all zero among them), each
       unit opening at its lead, zero leads held to the dispatch, dispatch
       at ``H``
   * - ``seq_drx_push_enable``
     - Wake on a soft reset, on a push to an empty queue and behind the head,
       on an ``ENABLE`` and a ``GATING`` clear, jobs dispatched on time
   * - ``seq_drx_apb``
     - Accesses in sleep with one wait state, a read starting one cycle
       before, in and after the first cycle of sleep, a push one cycle before
       and in it, accesses while waking
   * - ``seq_drx_slept``
     - ``DRX_SLEPT`` over two sleeps, held while awake, saturation from a
       preset count
   * - ``seq_drx_ram_sleep``
     - Every group awake with gating off, asleep with no work, awake from
       dispatch to release of a PDSCH slot (snp_pss asleep), asleep in DRX
       sleep
   * - ``seq_drx_drift``
     - A drift rate of 1/1,000 through a sleep of about seven slots, the wake
       at ``W`` with the drifted ``D``, the loops at every boundary
   * - ``seq_drx_loop_held``
     - snp_trk busy until its report in slot ``n + 1``, sleep within 400
       cycles of it, ``TRK_FREQ`` and ``seq_nco_inc`` updated at slot
       ``n + 2`` in sleep without a wake
   * - ``seq_drx_nco``
     - ``seq_smp_skip`` and ``seq_smp_skip_phase`` against the testbench's
       own sums through a drain, commits in sleep, a push that wakes and
       sleeps again, a soft reset in sleep, the wake at the snp_fe lead, past
       the 1,023 count

Every DRX test also checks that no unit gate opens while the block sleeps
and that the core gate opens then only around an access. The unit idles and
requests are stand-ins, so whether the real units come back to work after a
sleep is left to the top-level DRX tests. The ``COUNT_HI`` snapshot is
checked only with a counter below 2^32, and a late push meeting the deadline
in the same cycle is not tested.
