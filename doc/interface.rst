Sinope-RX interface specification
=================================

Sinope-RX is the digital inner receiver of a two-antenna NR reduced-capability
modem. It takes 12-bit I/Q samples from two antennas at 7.68 Msps, finds and
tracks the cell, transforms the slots that software schedules, estimates the
channel and delivers max-log LLRs for one or two layers over AXI4-Stream. This
page specifies everything that is seen at the ports and in the registers. The
numbers that a bit-exact model needs for the datapath are in the
:doc:`microarch` page, which you also need to verify the block.

Every port is synchronous to ``clk`` (76.8 MHz, ten cycles per sample period).
Widths and field positions named here are defined once in
``rtl/include/snp_defs.vh`` and ``rtl/include/snp_regs.vh``, and the register
header for software is ``sw/snp_regs.h``.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 6 6 66

   * - Port
     - Dir
     - Width
     - Function
   * - ``clk``
     - in
     - 1
     - Block clock, 76.8 MHz.
   * - ``rst_n``
     - in
     - 1
     - Hardware reset, active low, asynchronous assertion. It is synchronized
       inside, so the block leaves reset on the second rising edge of ``clk``
       after ``rst_n`` rises.
   * - ``test_en``
     - in
     - 1
     - Holds every clock gate open (scan and test). Tie low in operation.
   * - ``trx_strobe``
     - in
     - 1
     - Sample strobe. One cycle high per sample, nominally every tenth cycle.
   * - ``trx_a0_i``, ``trx_a0_q``, ``trx_a1_i``, ``trx_a1_q``
     - in
     - 12 each
     - Two's complement ADC samples of antennas 0 and 1, valid in the cycle
       ``trx_strobe`` is high.
   * - ``trx_gain``
     - out
     - 5
     - Gain word to the transceiver. Step ``g`` is an amplitude gain of
       2^(g/4) (about 1.5 dB a step). The transceiver applies a new word to
       the sample that arrives ``LATENCY`` strobes after the word changes.
   * - ``apb_psel``, ``apb_penable``, ``apb_pwrite``
     - in
     - 1 each
     - APB4 control.
   * - ``apb_paddr``
     - in
     - 12
     - Byte address. Bits 1:0 are ignored.
   * - ``apb_pwdata``
     - in
     - 32
     - Write data.
   * - ``apb_pstrb``
     - in
     - 4
     - Write byte strobes. Read-write registers update only the strobed bytes.
       ``PUSH`` and the write-one-to-clear registers ignore them.
   * - ``apb_pprot``
     - in
     - 3
     - Ignored.
   * - ``apb_prdata``
     - out
     - 32
     - Read data, valid with ``apb_pready`` on a read.
   * - ``apb_pready``
     - out
     - 1
     - Ends the access phase.
   * - ``apb_pslverr``
     - out
     - 1
     - Error response, valid with ``apb_pready``.
   * - ``axis_tvalid``, ``axis_tready``
     - out, in
     - 1 each
     - AXI4-Stream handshake. ``axis_tready`` can be held low for any time.
   * - ``axis_tdata``
     - out
     - 64
     - LLR bytes or an equalized symbol, see `Output beats`_.
   * - ``axis_tkeep``
     - out
     - 8
     - Valid bytes of ``axis_tdata``.
   * - ``axis_tid``
     - out
     - 4
     - Job tag from the descriptor.
   * - ``axis_tuser``
     - out
     - 16
     - RE position and error flag, see `Output beats`_.
   * - ``axis_tlast``
     - out
     - 1
     - Last beat of a job.
   * - ``irq``
     - out
     - 1
     - Level interrupt, the OR of ``IRQ_STATUS & IRQ_MASK``.

Sample interface
----------------

A strobe is accepted when at least eight cycles have passed since the last
accepted strobe, that is, when the previous accepted strobe was in cycle
``t - 8`` or earlier. A strobe closer than that is ignored and sets
``STATUS.STROBE_GAP``. Strobes are ignored while the block is in hardware
reset.

The 64-bit sample counter counts accepted strobes from hardware reset. The
sample accepted while the counter reads ``n`` has index ``n``, and the counter
then reads ``n + 1``. A sample time ``t`` has passed once the counter is
greater than ``t``. Sample times (``ORIGIN``, ``T`` and every time derived
from them) are signed 64-bit values, so a time below zero, such as
``ORIGIN + D`` with ``ORIGIN`` 0 and a negative ``D``, has always passed. The counter keeps running through the soft reset and while
``CTRL.ENABLE`` is low.

The transceiver samples ``trx_gain`` in the cycle of each accepted strobe,
and the word sampled with sample ``n`` applies to sample ``n + L``, where
``L`` is ``AGC_LIMITS.LATENCY`` (0 to 255). The gain word changes only so
that the new gain lands exactly on the first cyclic-prefix sample of a
symbol. A gain that must land on sample ``c`` is therefore put on
``trx_gain`` after the strobe of sample ``c - L - 1`` and is present at the
strobe of sample ``c - L``. A change that was decided but not yet driven when
``CTRL.ENABLE`` was cleared waits while ``ENABLE`` is low, so after
``ENABLE`` is set again the first gain change can land on symbol 1 of the
first slot.

Timing reference
----------------

A slot at 15 kHz subcarrier spacing is 7,680 samples and 14 symbols. Symbols 0
and 7 have a 40-sample cyclic prefix and the others 36. Symbol ``l`` starts
(first cyclic-prefix sample) at ``offset(l)`` in the slot and its useful part
starts at ``offset(l) + CP(l)``.

.. list-table::
   :header-rows: 1

   * - Symbol
     - 0
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
     - 8
     - 9
     - 10
     - 11
     - 12
     - 13
   * - offset
     - 0
     - 552
     - 1100
     - 1648
     - 2196
     - 2744
     - 3292
     - 3840
     - 4392
     - 4940
     - 5488
     - 6036
     - 6584
     - 7132
   * - CP
     - 40
     - 36
     - 36
     - 36
     - 36
     - 36
     - 36
     - 40
     - 36
     - 36
     - 36
     - 36
     - 36
     - 36

Software names each slot by the sample time ``T`` of its first sample in its
own timeline. Nominal slot starts are ``S(n) = ORIGIN + 7680 n``. The block
adds the timing offset ``D`` (register ``TIMING``, later driven by the timing
loop), so slot ``n`` starts at the boundary ``b(n) = S(n) + D(n)``. There is
exactly one boundary per nominal slot. The value of ``D`` committed at
boundary ``n`` first places boundary ``n + 1``, so ``D(n + 1)`` is the ``D`` in
effect after the commit at ``b(n)``. A slot never moves once it has started.

The FFT window of symbol ``l`` of slot ``n`` is the 512 samples starting at
``b(n) + offset(l) + CP(l) - A``, where ``A`` is the window advance
(``WINDOW``, 0 to 36) committed at ``b(n)``. Every comparison that involves a
job's time uses ``T + D`` of the job's slot: the dispatch time, lateness, bank
allocation, FFT windows and the capture deadline. The windows of a search
burst start ``A`` samples early as well, with the ``A`` in force when the
burst is taken. The advance turns subcarrier ``k`` of every symbol by
``exp(-2 pi j k A / 512)``, and the block turns it back before it estimates
the channel (:doc:`chest`) and before it measures an SSB job or a search
candidate (:doc:`sss`), so a record does not depend on ``A`` beyond a phase
common to all subcarriers.

With the timing or sample-clock loop on (``TRK_CFG.TIMING`` or ``SCO``),
``A`` must be at least ``TIME_HYST + 2``, because a window that starts after
the first path takes samples of the next symbol's cyclic prefix. The timing
loop leaves the first path up to ``TIME_HYST`` samples ahead of the start of
the useful part, and within a slot a drift of 50 ppm moves it up to about
0.8 samples further (``tau`` below).

Boundaries start when ``CTRL.ENABLE`` is set. The first boundary is at
``ORIGIN + D``. If that time has already passed, the block steps ``S`` by one
slot per cycle until ``S + D`` lies in the future, and no boundary is emitted
while it steps. ``ORIGIN`` can be written only while ``ENABLE`` is low.

Within a slot the timing keeps drifting by the sample-clock offset, while
``D`` moves only at boundaries, so snp_grid rotates every transformed symbol
of a slot by a delay ramp across its subcarriers. Every symbol of the slot is
then aligned to the integer ``D`` that placed the slot. The ramp comes from
the drift accumulator ``q`` (48 bits, 32 fractional, signed), which adds the
active drift rate on every accepted sample while ``CTRL.ENABLE`` is set. On
the boundary sample ``q`` first adds the rate in force before the boundary,
then moves its integer part (rounded down) into ``G`` and keeps the fraction.
The rate committed at the boundary applies from the next sample. The move
``m(n)`` made at ``b(n)`` places only boundary ``n + 1``, so the windows of
slot ``n`` still lie on the ``D`` before it.

The ramp delay of symbol ``l`` of slot ``n`` is

.. code-block:: text

   tau(l) = sat(rnd(q_w + m(n) * 2^32, 16), 22)

in 2^-16 samples, where ``q_w`` is ``q`` after the first sample of the
symbol's FFT window, ``b(n) + offset(l) + CP(l) - A``. It is not wrapped, so
it lies between about -0.8 and +1.8 samples at 50 ppm, and saturates at
32 samples, which an offset of about 2,000 ppm reaches. ``TRK_CFG.CLEAR``
sets ``m`` to zero with ``q``. A symbol whose window starts at or after the
next boundary gets ``tau = 0``, as do the windows of a search. snp_grid
multiplies subcarrier ``k`` (bin ``f = k - 150``) by
``exp(j 2 pi f tau / (512 * 2^16))`` together with the carrier phase, as
given on the :doc:`grid` page.

At each boundary the shadow registers commit together (see `Shadow
registers`_). ``A``, ``D``, the NCO increment and every other shadow register
change only there. Loop measurements made in slot ``n`` take effect at the
boundary that starts slot ``n + 2``. If an enabled loop's measurement is missing at that boundary, the old
value is held and ``STATUS.MEAS_MISSING`` is set (see `Tracking`_).

Jobs
----

A job is described by six 32-bit words written to ``DESC0`` to ``DESC5`` in
any order and queued by a write to ``PUSH``. The queue holds eight jobs. Jobs
leave the queue in order. Fields are named in ``snp_defs.vh``.

.. list-table:: Descriptor layout
   :header-rows: 1
   :widths: 12 14 74

   * - Word
     - Bits
     - Field
   * - 0
     - 1:0
     - ``TYPE``: 0 search, 1 SSB, 2 PDCCH, 3 PDSCH.
   * - 0
     - 2
     - ``IRQ``: raise ``IRQ_STATUS.JOB_DONE`` when the job finishes.
   * - 0
     - 3
     - ``FORMAT``: 0 LLRs, 1 equalized symbols.
   * - 0
     - 7:4
     - ``TAG``: job tag, sent on ``axis_tid`` and in event records.
   * - 0
     - 9:8
     - ``MOD``: 0 QPSK, 1 16QAM, 2 64QAM, 3 256QAM.
   * - 0
     - 10
     - ``LAYERS``: 0 one layer, 1 two layers.
   * - 0
     - 11
     - ``DOPPLER``: 0 AVERAGE, 1 INTERPOLATE.
   * - 0
     - 12, 14:13
     - Delay-spread class override enable and class.
   * - 0
     - 15, 17:16
     - SNR class override enable and class.
   * - 0
     - 21:18
     - ``START_SYM``: first symbol, 0 to 13.
   * - 0
     - 25:22
     - ``NUM_SYM``: number of symbols, 1 to 14.
   * - 1, 2
     - 31:0
     - ``T``: sample time of the slot start in software's timeline, low word
       then high word.
   * - 3
     - 9:0
     - ``FRAME``: system frame number, 0 to 1023.
   * - 3
     - 13:10
     - ``SLOT``: slot in the frame, 0 to 9.
   * - 3
     - 18:14
     - ``RB_START``: first resource block of the carrier, 0 to 24.
   * - 3
     - 23:19
     - ``RB_NUM``: number of resource blocks, 1 to 25.
   * - 3
     - 24
     - ``DMRS_TYPE``: 0 configuration type 1, 1 configuration type 2.
   * - 3
     - 25
     - ``DOUBLE``: double-symbol DMRS.
   * - 3
     - 27:26
     - ``CDM_NODATA``: CDM groups without data, 1 to 3.
   * - 3
     - 31:28
     - ``PORT``: first DMRS port minus 1000. The second layer uses
       ``PORT + 1``.
   * - 4
     - 15:0
     - ``NID``: DMRS scrambling identity.
   * - 4
     - 16
     - ``NSCID``.
   * - 4
     - 30:17
     - ``DMRS_POS``: bit ``l`` marks symbol ``l`` as a DMRS symbol. With
       ``DOUBLE``, it marks the first symbol of each pair.
   * - 5
     - 13:0
     - ``CAPTURE``: symbols to transform and keep for a later PDSCH (PDCCH
       jobs only).
   * - 5
     - 16:14
     - ``SSB_INDEX`` (SSB jobs).
   * - 5
     - 17
     - ``HALF_FRAME`` (SSB jobs).
   * - 5
     - 21:18
     - ``K_SSB``: subcarrier offset of the SSB in its first resource block
       (SSB jobs).

Unused bits must be written as zero and are ignored. A PDCCH job uses
``NID`` as its DMRS scrambling identity and ignores ``PORT``, ``DOUBLE``,
``CDM_NODATA``, ``DMRS_TYPE``, ``DMRS_POS`` and ``NSCID``. DMRS sequences of
both channels are counted from common resource block 0, which lies
``CELL.CRB`` resource blocks below the carrier's first resource block, so a
CORESET 0 with its own reference point is not supported. The block does not
rate-match around the SSB: a PDSCH job's data REs are every RE of its
resource blocks that is not DMRS or in a CDM group without data.

PUSH checks
~~~~~~~~~~~

A write to ``PUSH`` checks the staged descriptor and either enqueues it or
returns ``PSLVERR``. A SEARCH job is checked only for the full queue, a job
with the same ``T`` and the order. Its other fields are ignored, so the
field checks below do not apply to it. The staging registers keep their contents in both cases,
so software can fix one word and push again. The checks, in order, and the
status bit each sets are given below. A push that fails several checks sets
the status bit of the first of them alone.

.. list-table::
   :header-rows: 1
   :widths: 60 20 20

   * - Check
     - Outcome
     - Status bit
   * - Soft reset in progress
     - ``PSLVERR``
     - none
   * - Queue full in the first access cycle of the push (a dispatch in that
       cycle does not make room)
     - ``PSLVERR``
     - ``PUSH_FULL``
   * - ``START_SYM + NUM_SYM > 14``, ``NUM_SYM = 0``, ``RB_NUM = 0``,
       ``RB_START + RB_NUM > 25``, ``SLOT > 9``, an SSB job with
       ``NUM_SYM`` other than 4, ``LAYERS`` set or
       ``12 RB_START + K_SSB > 60``, a SEARCH job and another job with the
       same ``T``, in either order, PDCCH with ``MOD`` not QPSK or ``LAYERS`` set, two
       layers with an odd ``PORT``, ``PORT`` outside the configuration type
       (type 1: 0 to 3 single, 0 to 7 double; type 2: 0 to 5 single, 0 to 11
       double), for a PDSCH ``CDM_NODATA`` 0, above 2 for type 1, or below the ports' CDM
       group plus one, a
       PDSCH with no DMRS symbol inside its symbols, a double-symbol pair
       that leaves the job's symbols, ``CAPTURE`` set on a job that is not a
       PDCCH, or a second job of the same type with the same ``T``, or a
       PDCCH and a PDSCH with the same ``T`` that share a symbol
     - ``PSLVERR``
     - ``PUSH_MALFORMED``
   * - A PDSCH with ``DOUBLE`` set and two double-symbol pairs that share a
       symbol (``DMRS_POS`` bits ``l`` and ``l + 1`` both inside the job's
       symbols)
     - ``PSLVERR``
     - ``PUSH_MALFORMED``
   * - ``T`` below the ``T`` of the job pushed before it, unless the job is a
       late PDSCH that joins an open capture (below)
     - ``PSLVERR``
     - ``PUSH_ORDER``

The checks against jobs with the same ``T`` compare the job with the jobs
queued since ``T`` last changed, so a job that repeats an older ``T`` fails
the order check.

A PDSCH whose ``T`` matches a dispatched PDCCH job that holds a capture, and
that is pushed before that capture's deadline, is a late PDSCH. It is not
queued. It joins the PDCCH's slot directly, bypassing the ``T`` order and the
lateness check, provided that its symbols lie inside the capture mask. If they
do not, it is checked as an ordinary push. A late PDSCH needs no queue
entry, so a full queue does not refuse it, and it leaves the ``T`` that the
next push is ordered against unchanged. It is malformed if its fields fail,
if the slot already has a PDSCH, or if it shares a symbol with the slot's
PDCCH. Its latency is counted from the later of each symbol's last sample
and the push.

Dispatch
~~~~~~~~

The job at the head of the queue is dispatched while the counter equals
``T + D - LEAD`` (``WAKE_LEAD``). Jobs with the same ``T`` are dispatched in
the same sample period, in queue order. A job that reaches the head when the
counter is already past ``T + D - LEAD`` is rejected as late. The first job of
a slot takes one of the two grid banks. If neither is free, it and every job
of its slot are rejected with no bank. A rejected job emits no beats. It
writes an event record (`Events`_), sets ``STATUS.JOB_LATE`` or
``STATUS.JOB_NO_BANK`` and raises ``IRQ_STATUS.JOB_REJECT``.

A slot is transformed once, as the union of its jobs' symbols and the
capture mask. The slot keeps its bank until its capture deadline
(``T + D + DEADLINE``) has passed, every accepted job of the slot has
finished and no FFT write to the bank is outstanding. A job finishes when its
last beat is accepted. At most two slots are in flight.

Output beats
------------

A dispatched job emits exactly its data REs, in order, even when a symbol is
flagged. The data REs of a job are the REs of its symbols and resource blocks
that are neither DMRS nor in a CDM group without data. PDCCH DMRS is every
fourth subcarrier starting at offset 1, in every symbol of the job.

One beat carries one RE of one layer. The order within a job is: symbol,
then subcarrier from low to high, then layer 0 before layer 1. Within a slot,
beats go symbol by symbol and, within a symbol, job by job in queue order, so
the beats of the jobs of a slot interleave and ``axis_tid`` tells them apart.
``axis_tlast`` marks the last beat of each job. Slots are read out oldest
first. The exception is a late PDSCH: its beats can interleave with the beats
of later slots at symbol granularity. Within one ``axis_tid`` the order is
always fixed.

.. list-table:: ``axis_tuser``
   :header-rows: 1

   * - Bits
     - Field
   * - 0
     - Error: the RE comes from a symbol written as zero after an FFT overrun,
       or the beat is a closing beat.
   * - 1
     - Layer.
   * - 5:2
     - Symbol in the slot.
   * - 10:6
     - Resource block of the carrier.
   * - 14:11
     - Subcarrier in the resource block, 0 to 11.
   * - 15
     - Zero.

With ``FORMAT`` 0 the beat holds the LLRs of the RE's bits ``b(0)`` to
``b(Qm - 1)`` in the NR bit order of the modulation mapper, ``b(i)`` in byte
``i``. An LLR is the signed value ``log(P(b = 0) / P(b = 1))`` in the scaled
units of the :doc:`microarch` page, saturated to -127 to 127, so -128 never
appears. ``axis_tkeep`` has its low ``Qm`` bits set (2, 4, 6 or 8).

With ``FORMAT`` 1 the beat holds the equalized symbol: bits 15:0 the real
part and bits 31:16 the imaginary part, signed, with the constellation's unit
average power at 2048, bits 47:32 the post-equalization SINR in the format of
the :doc:`microarch` page, and bits 63:48 zero. ``axis_tkeep`` is ``0x3F``.

Cell search
-----------

A SEARCH job finds up to four cells on the carrier and writes one
measurement record per candidate, with an absolute CFO from which you load
``NCO_INC`` for the jobs that follow. You push it like any other job. Only
``TYPE``, ``IRQ``, ``TAG`` and ``T`` are used, and the other fields must be
zero. The search is dispatched at ``T + D - LEAD`` when one grid bank is
free and no other search runs, and it is rejected with no bank otherwise. It
holds that one bank until it ends, so the other bank serves slot jobs
(PDSCH, PDCCH, SSB) pushed behind it while it runs. The search never writes
``NCO_INC``.

The search runs in periods of ``SEARCH_PERIOD`` samples, the first starting
at ``T + D``. With ``BURSTS`` = ``b``, snp_pss correlates in periods 1 to
``b`` and the SSB symbols are transformed and read in periods 2 to ``b``
(period 2 alone for ``b`` of 1 or 2).

Detection
  snp_pss correlates the decimated samples of both antennas, taken before the
  NCO, against the three PSS roots and five frequency hypotheses (-2 to +2
  subcarrier spacings), and keeps a track list of peaks. At the end of each
  period it chooses up to four candidates from the power summed over the
  periods (:doc:`pss`). A candidate keeps its generation and its CFO as long
  as it stays. If period 1 gives no candidate, the search ends with no
  record.

SSS bursts
  At the start of periods 2 to ``b`` each candidate's four SSB symbols are
  transformed into its own four slots of the search bank. The generation,
  timing, CFO and phase origin of a candidate are fixed for the four windows
  of the burst, also when the burst crosses into the next period. Each
  window is derotated by the candidate's CFO less the NCO increment that its
  samples were written with, so the result does not depend on ``NCO_INC``.
  snp_sss sums the SSS correlations of each identity coherently over the
  candidate's bursts, tests the PBCH DMRS hypotheses (SSB index 0 to 3 and
  half-frame) of the leading identities and refines the CFO (:doc:`sss`).

End
  The search ends once the bursts started in period ``b`` have been read, or
  earlier once the best identity leads the second by ``MARGIN`` and its PBCH
  hypothesis leads too (``MARGIN`` non-zero). One record per candidate is
  written (`Measurement records`_), in candidate order, and the job finishes
  with an event record (code 0) and ``JOB_DONE`` if its ``IRQ`` bit is set.
  ``SEARCH_STATUS`` shows the progress.

The CFO of a search record (word 2) is absolute in 2^-12 subcarrier
spacings. To tune to the cell, write ``NCO_INC = CFO << 11`` (sign-extended,
2^23 per spacing). An ``NCO_INC`` write during a search is accepted and reads
back at once, but the increment applied to the samples changes only at the
first slot boundary outside the SSS bursts of the search (from 64 samples
before a period start to the end of that period's last burst). A
frequency-loop step waits the same way.

A gain change never lands in that stretch either. While the search runs, a
change whose drive sample lies from 320 samples before a period start that
takes bursts to the last sample of that period's last burst is not driven.
It stays pending and is driven at the next drive sample outside the stretch,
so it lands before the NCO hold begins or after the last burst. The 320
samples are the 64 of the NCO hold plus 256, the longest time from a drive
to its landing.

SSB jobs
--------

An SSB job measures the serving cell's SS/PBCH block in one slot. Its
``START_SYM`` is the PSS symbol and ``NUM_SYM`` must be 4. The SSB lies on
carrier subcarriers ``12 RB_START + K_SSB`` to ``12 RB_START + K_SSB + 239``,
with ``K_SSB`` in descriptor word 5, bits 21:18, and the identity is
``CELL.ID``. ``SSB_INDEX`` and ``HALF_FRAME`` give the expected hypothesis.
The job takes a job context and a bank like other jobs and shares its slot.
snp_sss reads the four symbols once they are written, measures RSRP, SINR
and the residual CFO, tests the eight PBCH DMRS hypotheses and writes one
SSB record.

An SSB job also emits the PBCH LLRs. Its data REs are the PBCH REs of SSB
symbols 1 to 3 that do not carry PBCH DMRS: 180, 72 and 180 REs, 432 in
all. The beats follow `Output beats`_ with one layer and QPSK (``Qm`` of
2), ``axis_tuser`` gives the carrier resource block and subcarrier of each
RE, and ``FORMAT`` 1 gives the equalized symbols instead. The LLRs are not
descrambled. The channel estimate of a PBCH symbol comes from the PBCH DMRS
of the descriptor's ``SSB_INDEX`` and ``HALF_FRAME`` in that symbol and is
held in the PBCH estimate buffer of snp_chest, so an SSB job never takes one
of the three data estimate buffers. The job finishes when its record is
written and its last beat is accepted.

Tracking
--------

snp_trk runs three loops from the slots that the block transforms. Each is
enabled by a ``TRK_CFG`` bit and has its gain there.

Frequency
  A frequency-locked loop on the cyclic-prefix correlation of every
  transformed symbol and on the phase between DMRS symbols of a PDSCH job.
  Its output is an offset added to ``NCO_INC``.

Sample clock
  The phase slope across DMRS subcarriers, followed from slot to slot,
  gives the sample-clock offset. The drift accumulator in the strobe-clocked
  group adds the offset every sample and moves ``D`` by whole samples at
  slot boundaries, also during DRX sleep. Because the grid has already
  removed the ramp of each symbol, the slope is a residual, and snp_trk adds
  the ramp at the middle of the slot's DMRS symbols back before it follows
  the delay, so a correct rate is kept and an error adds its residual slope
  to the rate.

Timing
  Once per slot the LS values of the first DMRS symbol of a PDSCH job go
  through the inverse FFT, and the delay profile gives the timing error,
  which steps ``D``, and the delay-spread class of the channel estimator.

Measurements of slot ``n`` take effect at the boundary that starts slot
``n + 2``. The active values are then
``NCO = NCO_INC + F``, ``D = TIMING + G`` and the active delay-spread
class, where ``F`` and ``G`` are the loop offsets. If an enabled loop has no
measurement of slot ``n`` at that boundary, its output is held and
``STATUS.MEAS_MISSING`` is set. A measurement counts as missing only for a
slot that feeds the loop: for the frequency loop a slot that was
transformed for a job, and for the sample-clock, timing and delay-spread
loops a slot with a PDSCH job. Idle slots and searches never set the bit. A window move of ``D`` applies only at a
boundary, with one boundary per nominal slot. ``TRK_CFG.CLEAR`` sets
``F``, ``G``, the drift rate and the drift accumulator to zero at the next
boundary, and at once while ``CTRL.ENABLE`` is low. The loop equations are
in the :doc:`trk` page.

Measurement records
-------------------

Search candidates, SSB measurements and, with ``TRK_CFG.RECORD`` set, one
tracking record per slot go into a 32-entry measurement FIFO. A record is
four words. ``MEAS0`` to ``MEAS3`` show the oldest record, and a read of
``MEAS3`` removes it. ``MEAS0`` reads zero when the FIFO is empty.
``IRQ_STATUS.MEAS`` is set by every record written. A record that finds the
FIFO full is dropped, sets ``STATUS.MEAS_OVERFLOW`` and ``IRQ_STATUS.MEAS``
and counts in ``MEAS_STATUS.DROPPED``.

Word 0 is common to every record.

.. list-table:: Record word 0
   :header-rows: 1
   :widths: 14 86

   * - Bits
     - Field
   * - 31
     - Valid.
   * - 29:28
     - Type: 0 search candidate, 1 SSB measurement, 2 tracking.
   * - 27:24
     - Job tag (zero for tracking records).
   * - 23:0
     - Depends on the type.

.. list-table:: Search candidate and SSB record
   :header-rows: 1
   :widths: 10 14 76

   * - Word
     - Bits
     - Field
   * - 0
     - 9:0
     - Cell identity ``3 N_ID1 + N_ID2``.
   * - 0
     - 12:10
     - SSB index of the best PBCH DMRS hypothesis, 0 to 3.
   * - 0
     - 13
     - Half-frame of the best PBCH DMRS hypothesis.
   * - 0
     - 15:14
     - Candidate number (search), zero for SSB records.
   * - 0
     - 19:16
     - Generation (search), zero for SSB records.
   * - 0
     - 20
     - Identity found: the SSS metric of the best identity stands above the
       mean metric of all identities of the candidate by 33/8 (search,
       :doc:`sss`). For SSB records, the best PBCH DMRS hypothesis equals
       ``SSB_INDEX`` and ``HALF_FRAME`` of the descriptor.
   * - 1
     - 31:0
     - Search: sample index, low 32 bits, of the first sample after the
       cyclic prefix of the PSS symbol in the last burst. SSB: bits 31:0 of
       the job's ``T``.
   * - 2
     - 15:0
     - CFO, signed, in 2^-12 subcarrier spacings. Search: the absolute CFO of
       the candidate (its frozen hypothesis and fraction, the integer shift
       and the fine CFO of the SSS and PBCH DMRS), independent of
       ``NCO_INC``. SSB: the residual CFO after the NCO.
   * - 2
     - 31:16
     - RSRP as ``L(P)`` of the mean PSS and SSS RE energy, in squared grid
       units at exponent 0.
   * - 3
     - 15:0
     - SINR as ``L(S) - L(N)``, signed.
   * - 3
     - 31:16
     - Search: accumulated SSS metric of the best identity, saturated.
       SSB: the PBCH DMRS metric of the best hypothesis.

``L(x)`` is a base-2 logarithm in 1/16 steps: for ``x >= 1`` with leading
one at bit ``m``, ``L(x) = 16 m + f``, where ``f`` is the four bits below
the leading one (zero-filled), and ``L(0) = 0``.

.. list-table:: Tracking record
   :header-rows: 1
   :widths: 10 14 76

   * - Word
     - Bits
     - Field
   * - 0
     - 13:0
     - Slot count of the measured slot, low 14 bits.
   * - 0
     - 16:14
     - Measurements present: bit 14 frequency, 15 sample clock, 16 timing.
   * - 0
     - 18:17
     - Delay-spread class.
   * - 1
     - 31:0
     - Frequency offset ``F`` after the update, signed, NCO units.
   * - 2
     - 31:0
     - Sample-clock offset after the update, signed, in 2^-32 samples per
       sample.
   * - 3
     - 15:0
     - Timing error of the slot, signed, in 1/16 sample.
   * - 3
     - 31:16
     - RMS delay spread, in 1/16 sample.

DRX sleep
---------

With ``DRX_CFG.ENABLE`` and ``GATE_CFG.GATING`` set, the block falls asleep
when every unit is idle, no job is in flight (no slot, search, job context
or late join) and the queue's head job, if any, has its ``H = T + D - LEAD``
more than
``DRX_SLEEP.LEAD`` samples away, that is, ``H`` is above the counter plus
``DRX_SLEEP.LEAD``, and the wake time ``W`` below has not been reached.
``D`` is the active value, drift included, and an empty queue counts as far
away. The block does not fall asleep while a push is being answered or in
the five cycles after a push or a dispatch. snp_trk is busy while a
measurement is in its pipeline and while it closes a slot, and idle while a
slot's measurements only wait for their close. It closes slot ``n`` 4,096
samples into slot ``n + 1``, also during sleep, and its report waits in the
sequencer for the boundary that starts slot ``n + 2``, where it is applied,
also during sleep. After the last job slot ``n`` the block therefore starts
the drain as soon as the last record of its jobs is written.

The entry takes two steps, because snp_fe and snp_pss work on the sample
stream and are never idle while it flows. Once every other condition holds,
the block stops passing samples to snp_fe and search taps to snp_pss, and
waits for snp_fe, snp_pss and snp_trk to empty. It falls asleep in the
first cycle in which they are idle and every other condition still holds,
and it returns to normal operation if a condition fails in the meantime. A
sample that carries a slot boundary is always passed on, and the wait starts
again after it, so snp_fe and snp_trk see every boundary while the block is
awake. With the 13-stage front end this wait is at most two samples, and
the samples it drops are never part of a job, because the head job is more
than ``DRX_SLEEP.LEAD`` samples away. ``DRX_STATUS.ASLEEP`` reads 1 from the
cycle after the decision, so the block can fall asleep a few samples after
the first count at which the conditions hold.

snp_fe keeps its DC, IQ and AGC loop state through a sleep, and the loops
resume from it on the first sample it takes after the wake. The NCO phase
advances for every accepted sample, taken or not, so the carrier stays
continuous across the sleep (see `Front end across a sleep`_).

During sleep only the strobe capture, the gate control and the APB front
end run on the free clock. The sample counter, the boundary generator, the
drift accumulator, the loop outputs and the wake comparator are clocked on
the accepted strobes, and a boundary commit opens the gates of the loop
outputs and the shadow registers in its cycle. Slot boundaries, shadow
commits and loop updates therefore continue through a sleep, and every unit
and every SRAM sleeps. A sleeping SRAM keeps no contents. Because the block
sleeps only with no job in flight, what is lost is never read again.

.. list-table:: Contents through DRX sleep
   :header-rows: 1
   :widths: 50 50

   * - Lost
     - Kept
   * - Input buffer and FFT delay lines
     - Job queue and staged descriptor
   * - Grid banks
     - Every register of the register map, with both shadow copies
   * - snp_chest LS, estimate and tracking buffers and inverse FFT stream
     - Loop offsets ``F`` and ``G``, drift rate and drift accumulator
   * - snp_eq output FIFO (empty at sleep)
     - Event FIFO and measurement FIFO
   * - snp_sss product buffer, metric store and PBCH sums
     - AXI4-Stream output register and open-packet state
   * - snp_trk delay profile
     - snp_pss candidates

The block wakes at the earliest of these events:

- The counter reaches ``W = H - Lmax``, where ``Lmax`` is the largest of
  the four unit wake leads. ``ASLEEP`` falls within the sample period in
  which the counter reads ``W``, and ``W`` stops at zero.
- A push, whether or not it changes the head. The block falls asleep
  again if the new head is far enough away.
- A clear of ``DRX_CFG.ENABLE`` or of ``GATE_CFG.GATING``, or a soft reset.

After a push the block keeps the sample feed stopped until the new head has
been compared, five cycles later, so it can fall asleep again without
snp_fe taking a sample. A soft reset runs every unit clock while it lasts,
so the snp_fe and snp_fft gates open for it. The block falls asleep again
after it when the conditions hold, and the unit leads below count from that
fall.

Each unit's gate opens its own lead ahead of ``H`` (``DRX_LEAD0`` and
``DRX_LEAD1``): snp_fft from the counter value ``H - lead``, snp_fe from
the sample with index ``H - lead`` and snp_pss from ``H - lead`` for its
search taps. snp_trk is clocked at every slot boundary, also in sleep, so
its field of ``DRX_LEAD1`` has no effect. A unit with a zero lead opens on
its first request after the dispatch. The front end must be running for its
AGC and DC loops to settle, so its lead is normally several symbols. After
the head job is dispatched or rejected the block is awake and every gate
follows its requests.

An APB access wakes the register file but not the block: ``apb_psel``
opens the snp_csr and snp_seq gates in the setup cycle, and ``apb_pready``
stays low until their clocks run. Because they run from the first access
cycle, an access during sleep, one that starts in the cycle the block falls
asleep and one during the wake all keep the single wait state.
``DRX_SLEPT`` counts the samples accepted while ``ASLEEP`` is 1.

Front end across a sleep
~~~~~~~~~~~~~~~~~~~~~~~~

The block accepts every strobe that `Sample interface`_ allows, and snp_seq
passes each accepted sample on to snp_fe unless, in the cycle after its
strobe, the block is draining, asleep, or waking before the snp_fe lead has
come. snp_fe takes the samples passed on, and the others are untaken. A
boundary sample is always taken while the block drains, but a boundary that
comes while the block is asleep or before the snp_fe lead is untaken. In
snp_top, ``seq_smp_valid`` is high for one cycle with ``seq_smp_index`` for
every taken sample and for no other.

The NCO phase counts every accepted sample. For each accepted sample ``n``,
taken or not, ``phi(n + 1) = phi(n) + I(n)`` modulo 2^32, where ``I(n)`` is
the active increment ``NCO_INC + F`` in force after sample ``n``, the one
committed at ``n`` when ``n`` is a boundary. A taken sample is derotated with
``phi`` of its own index, which equals the phase of a front end that took
every sample. A drain never spans a boundary, so ``I`` is constant across
it. A sleep can span boundaries, and an increment committed at one of them
(a new ``NCO_INC`` written during the sleep, or ``F`` cleared or updated)
counts from that boundary sample on.

The rest of snp_fe does the following on an untaken sample.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - State
     - Untaken sample
   * - DC accumulators and IQ coefficients
     - Held. The next taken sample updates them as if it followed the last
       taken one, so "sample ``n + 2``" in the IQ rule means the second
       taken sample after ``n``.
   * - Configuration
     - Fields committed at an untaken boundary apply from the next taken
       sample on.
   * - Input buffer and search tap
     - No buffer write and no tap word. The buffer word at the sample's
       address keeps its old contents, or none after a sleep.
   * - Symbol timing
     - A symbol opened by a taken start ``s`` of length ``len`` covers
       samples ``s`` to ``s + len - 1`` whether or not they are taken. A
       start that is untaken opens no symbol, so snp_fe is outside every
       symbol until the next taken start.
   * - Symbol measurement
     - A symbol is measured only if every sample from its start to the
       last sample of its peak (see Peak and shift in :doc:`microarch`) is
       taken. Any other symbol gives no record (``fe_sym_valid``), no level
       and no AGC decision.
   * - Gain change, drive
     - A decided change is driven in a taken sample that lies ``L + 1``
       samples before a symbol start ``c``, inside a symbol of at least 548
       samples opened by a taken start and outside the gain hold of a search
       (see `Cell search`_), and it then targets ``c``. When that sample of the
       intended start is untaken, the change stays pending and is driven at
       the first later start whose drive sample meets the rule.
   * - Gain change, landing
     - A driven change reaches the ADC on sample ``c`` whether or not ``c``
       is taken. snp_fe lands it on the first taken sample at or after
       ``c``, which has the new gain and gives it as the gain tag of a
       symbol starting there. The change is pending until then.

``L`` is ``AGC_LIMITS.LATENCY``. The soft reset does not change these rules
and keeps the phase, so increments of samples that were untaken before a
soft reset still count. The hardware reset sets ``phi`` to zero and drops
what was counted for untaken samples, as it clears every other front-end
loop.

Registers
---------

Registers are 32 bits wide at word addresses. Every access takes one wait
state: ``apb_pready`` is low in the first cycle of the access phase and high
in the second. It stays low longer only while the register file's clock
wakes from DRX sleep and while the block is in hardware reset. In this
design the clock wakes in the setup cycle, so an access during DRX sleep
also takes one wait state. A read returns, and a ``PUSH`` is checked
against, the state in the first access cycle (the last with ``apb_pready``
low), and an accepted ``PUSH`` enters the queue at its end. A write takes
effect at the end of the second cycle, in which ``apb_pready`` is high. An
access to an address that is not listed returns ``PSLVERR`` and reads zero. Writes to
read-only registers are ignored without an error. Fields not listed read as
zero.

.. list-table:: Register map
   :header-rows: 1
   :widths: 8 18 8 66

   * - Offset
     - Name
     - Access
     - Contents
   * - 0x000
     - ``ID``
     - RO
     - ``0x534E5052``.
   * - 0x004
     - ``VERSION``
     - RO
     - ``0x00010000``.
   * - 0x008
     - ``CTRL``
     - RW
     - Bit 0 ``ENABLE``. Clear it only while no job is queued or in flight,
       or follow the clear with a soft reset, because a slot dispatched but
       not started keeps the boundary it was given. Bit 1 ``SOFT_RESET``:
       write 1 to start a soft reset, reads 1 until it has finished. Bit 2 ``BUSY`` (RO): a job is queued or
       in flight, or a closing beat is pending.
   * - 0x00C
     - ``STATUS``
     - W1C
     - Sticky error bits: 0 ``PUSH_FULL``, 1 ``PUSH_MALFORMED``,
       2 ``PUSH_ORDER``, 3 ``JOB_LATE``, 4 ``JOB_NO_BANK``, 5 ``FFT_OVERRUN``,
       6 ``STROBE_GAP``, 7 ``MEAS_MISSING``, 8 ``MEAS_OVERFLOW``,
       9 ``EVENT_OVERFLOW``.
   * - 0x010
     - ``IRQ_STATUS``
     - W1C
     - 0 ``JOB_DONE``, 1 ``JOB_REJECT``, 2 ``OVERRUN``, 3 ``MEAS``.
   * - 0x014
     - ``IRQ_MASK``
     - RW
     - 1 enables the matching ``IRQ_STATUS`` bit onto ``irq``. Reset 0.
   * - 0x018
     - ``QUEUE_STATUS``
     - RO
     - 3:0 jobs queued, 8 full, 9 empty, 18:16 job contexts in use, 21:20
       slots in flight.
   * - 0x01C
     - ``EVENT``
     - RO
     - Oldest event record, removed by the read. Bit 31 valid, 27:24 code,
       3:0 tag. Reads zero when empty.
   * - 0x020 to 0x034
     - ``DESC0`` to ``DESC5``
     - RW
     - Descriptor staging. The soft reset clears the words while it runs,
       so write them after ``CTRL.SOFT_RESET`` reads 0.
   * - 0x038
     - ``PUSH``
     - WO
     - Any write checks and enqueues the staged descriptor.
   * - 0x040
     - ``COUNT_LO``
     - RO
     - Sample counter bits 31:0. A read also copies bits 63:32 into
       ``COUNT_HI``.
   * - 0x044
     - ``COUNT_HI``
     - RO
     - Bits 63:32 as copied by the last ``COUNT_LO`` read.
   * - 0x048, 0x04C
     - ``ORIGIN_LO``, ``ORIGIN_HI``
     - RW
     - Nominal start of a slot, 64 bits. Writes are ignored while
       ``ENABLE`` is set.
   * - 0x050
     - ``TIMING``
     - RW, shadow
     - ``D``, signed, bits 15:0.
   * - 0x054
     - ``WINDOW``
     - RW, shadow
     - ``A`` in bits 5:0. Higher bits are ignored, and a value of bits 5:0
       above 36 is written as 36. At least ``TIME_HYST + 2`` with the
       timing or sample-clock loop on (see `Timing reference`_).
   * - 0x058
     - ``NCO_INC``
     - RW, shadow
     - NCO phase increment per sample, signed, 2^32 for a full turn.
   * - 0x05C
     - ``CARRIER_INC``
     - RW
     - Fractional part of ``f0 / 7.68 MHz`` times 2^32, for the per-symbol
       carrier phase. Change it only with no job in flight.
   * - 0x060
     - ``CELL``
     - RW, shadow
     - 9:0 physical cell identity, 24:16 carrier offset from common resource
       block 0 in resource blocks.
   * - 0x064
     - ``FE_CFG``
     - RW, shadow
     - 3:0 ``DC_SHIFT`` (0 disables DC removal), 8:4 ``IQ_STEP``, 9
       ``IQ_ENABLE``, 10 ``IQ_FREEZE``. The DC estimate follows every gain
       step that lands (see :doc:`microarch`).
   * - 0x068
     - ``AGC_CFG``
     - RW, shadow
     - 0 ``ENABLE``, 12:8 ``MANUAL`` gain, 21:16 ``TARGET`` level, 27:24
       ``HYST``.
   * - 0x06C
     - ``AGC_LIMITS``
     - RW, shadow
     - 4:0 ``MIN``, 12:8 ``MAX``, 23:16 ``LATENCY`` in samples.
   * - 0x070
     - ``AGC_STATUS``
     - RO
     - 4:0 gain word, 13:8 last measured level.
   * - 0x074
     - ``WAKE_LEAD``
     - RW
     - ``LEAD`` in samples, 11:0.
   * - 0x078
     - ``DEADLINE``
     - RW
     - Capture deadline in samples after ``T + D``, 13:0.
   * - 0x07C
     - ``CHEST_CFG``
     - RW, shadow
     - 1:0 default delay-spread class, 5:4 default SNR class.
   * - 0x080
     - ``EQ_CFG``
     - RW, shadow
     - 7:0 ``LLR_SCALE``.
   * - 0x084
     - ``GATE_CFG``
     - RW
     - 0 ``GATING``: 1 lets the sequencer gate unit clocks and sleep RAMs.
   * - 0x088
     - ``SEARCH_CFG``
     - RW
     - 7:0 ``THRESHOLD`` (see :doc:`pss`), 15:8 ``MARGIN``, 19:16
       ``BURSTS`` (1 to 15, 0 counts as 1): periods of the search, the SSS
       bursts in periods 2 to ``BURSTS``. Resets to ``0x0004_0030``.
   * - 0x08C
     - ``SEARCH_PERIOD``
     - RW
     - 20:0 ``PERIOD``, search period in samples. Resets to 153,600 (20 ms).
   * - 0x090
     - ``SEARCH_STATUS``
     - RO
     - 0 ``RUNNING``, 1 ``FIRST`` (first period), 7:4 periods done, 11:8
       valid candidates, 13:12 best candidate.
   * - 0x094
     - ``TRK_CFG``
     - RW
     - 0 ``FREQ``, 1 ``SCO``, 2 ``TIMING``, 3 ``DS_CLASS`` (loop enables and
       the delay-spread class from the delay profile), 4 ``RECORD``, 5
       ``CLEAR`` (write 1 to clear the loop state, reads 0), 31:8 loop
       gains as given in :doc:`trk`.
   * - 0x098
     - ``TRK_FREQ``
     - RO
     - Active frequency offset ``F``, signed, NCO units.
   * - 0x09C
     - ``TRK_SCO``
     - RO
     - Active sample-clock offset, signed, 2^-32 samples per sample.
   * - 0x0A0
     - ``TRK_TIMING``
     - RO
     - 15:0 active timing offset ``G``, signed samples, 31:16 last timing
       error in 1/16 sample.
   * - 0x0A4
     - ``MEAS_STATUS``
     - RO
     - 5:0 records held, 15:8 ``DROPPED`` (saturating, cleared when
       ``STATUS.MEAS_OVERFLOW`` is cleared).
   * - 0x0A8 to 0x0B4
     - ``MEAS0`` to ``MEAS3``
     - RO
     - Oldest measurement record. A read of ``MEAS3`` removes it.
   * - 0x0B8
     - ``DRX_CFG``
     - RW
     - 0 ``ENABLE``. Changes only with byte 0 strobed.
   * - 0x0BC
     - ``DRX_SLEEP``
     - RW
     - 23:0 ``LEAD``, the least distance in samples to the next job's
       dispatch for the block to fall asleep.
   * - 0x0C0
     - ``DRX_LEAD0``
     - RW
     - Wake leads in samples: 15:0 snp_fe, 31:16 snp_fft.
   * - 0x0C4
     - ``DRX_LEAD1``
     - RW
     - Wake leads in samples: 15:0 snp_pss, 31:16 snp_trk.
   * - 0x0C8
     - ``DRX_STATUS``
     - RO
     - 0 ``ASLEEP``.
   * - 0x0CC
     - ``DRX_SLEPT``
     - RO
     - Samples spent asleep since hardware reset, saturating at 2^32 - 1.
       The soft reset keeps it.

All read-write registers reset to zero except ``AGC_LIMITS.MAX``, which resets
to 31, and the search registers as listed.

Shadow registers
~~~~~~~~~~~~~~~~

A write to a shadow register goes to its pending copy, which is what a read
returns. At every slot boundary all pending copies are copied to the active
copies in one cycle. A write that completes in the same cycle as a commit is
not part of that commit and takes effect at the next boundary. While
``ENABLE`` is low there are no boundaries, so a write also updates the
active copy at once.

Status and interrupts
~~~~~~~~~~~~~~~~~~~~~

A status bit that is set in the same cycle as a write of 1 clears it stays
set. A read returns the value before any set in the same cycle. ``irq`` is
registered and follows ``IRQ_STATUS`` and ``IRQ_MASK`` one cycle later.

Events
~~~~~~

Each finished or rejected job writes one record to an eight-entry event FIFO:
code 0 done, 1 done with flagged REs, 2 rejected late, 3 rejected with no
bank. A finished job with its ``IRQ`` bit set, or any flagged job, raises
``IRQ_STATUS.JOB_DONE``. A record that finds the FIFO full is dropped and
sets ``STATUS.EVENT_OVERFLOW``.

Errors
------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Outcome
   * - PUSH to a full queue, malformed descriptor, ``T`` out of order
     - ``PSLVERR``, staging kept, status bit
   * - Job late at dispatch, no free bank
     - Job rejected before it reads anything, event record, status bit,
       ``JOB_REJECT`` interrupt
   * - FFT overrun: a window not read before its first sample is
       overwritten, or a search window without a full symbol record
     - The symbol's REs are written as zero and every job that reads them
       carries the error flag on those beats, ``STATUS.FFT_OVERRUN``,
       ``OVERRUN`` interrupt, the job's event code is 1. A search reads a
       zeroed window like any other, its records carry no flag and it ends
       with event code 0
   * - Strobe closer than 8 cycles
     - Strobe ignored, ``STATUS.STROBE_GAP``
   * - Event FIFO full
     - Record dropped, ``STATUS.EVENT_OVERFLOW``
   * - Measurement FIFO full
     - Record dropped, ``STATUS.MEAS_OVERFLOW``, ``MEAS_STATUS.DROPPED``
       counts, ``MEAS`` interrupt
   * - Loop measurement missing at its boundary
     - Old value held, ``STATUS.MEAS_MISSING``

Resets
------

During hardware reset ``axis_tvalid``, ``apb_pready``, ``apb_pslverr`` and
``irq`` are low, ``trx_gain`` is zero and strobes are ignored. An APB access
that starts during reset waits with ``apb_pready`` low and completes normally
after reset. A strobe in the first cycle after the block leaves reset is
accepted. A beat presented on ``axis_tvalid`` when ``rst_n`` falls is dropped
and no closing beat follows, so the AXI4-Stream sink must be reset with
``rst_n``.

The soft reset clears the job queue (so the next push has no previous ``T``
to be ordered against), the staging registers, the job contexts,
the FFT requests, the grid banks, the estimation and equalization pipelines
and the output FIFO. It keeps the configuration, the sample counter, the slot
boundaries, the front-end loops (DC, IQ, AGC, NCO), ``STATUS``,
``IRQ_STATUS`` and the event FIFO. The AXI4-Stream output register and the
per-tag packet state are outside the soft reset. A beat already presented
stays until it is accepted. Then every tag with an open packet (a beat sent
and no ``axis_tlast`` yet) gets one closing beat, in ascending tag order, with
``axis_tlast`` set, ``axis_tkeep`` zero, ``axis_tdata`` zero, the error flag
set and the other ``axis_tuser`` fields zero. Until the last closing beat is
accepted, ``CTRL.SOFT_RESET`` and ``CTRL.BUSY`` read 1 and ``PUSH`` returns
``PSLVERR``. An APB access in the first cycle after the soft reset finishes
behaves normally.

Meeting requests
----------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Requests that meet
     - Outcome
   * - A dispatch in the first access cycle of a ``PUSH``
     - Both happen. Fullness is judged before the dispatch, so a push to a
       queue that was full fails.
   * - A shadow write and a commit in the same cycle
     - The write waits for the next boundary.
   * - A status set in the second access cycle of a W1C write
     - The bit stays set.
   * - A status set in the first access cycle of a read
     - The read returns the old value.
   * - An FFT write and a reader on the same grid macro
     - The write goes first and the reader waits a cycle. A reader only
       reads symbols already written, so it never sees a half-written symbol.
   * - Two readers on one grid macro
     - Fixed priority: estimation, then search, then equalization.
   * - The capture deadline passing in the first access cycle of a late
       PDSCH push
     - The deadline wins and the push is checked as an ordinary push.
   * - ``EVENT`` read and a new record in the same cycle
     - The read takes the oldest record, the new one is added behind it.
   * - A ``MEAS3`` read and a record into a full FIFO in the same cycle
     - The read removes the oldest record and the new one is kept.
   * - A ``MEAS`` read and the first record into an empty FIFO in the same
       cycle
     - The read returns zero and removes nothing. The record shows one cycle
       later.
