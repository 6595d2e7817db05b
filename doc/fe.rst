Front end (snp_fe)
==================

snp_fe takes each accepted sample pair from snp_seq, removes DC, corrects IQ
imbalance, taps the stream for snp_pss, derotates it with the NCO and writes
it into the snp_fft input buffer. It also measures every symbol for the FFT
input shifts and the AGC, and drives the gain word to the transceiver. The
arithmetic is defined in the front-end section of :doc:`microarch`. This
page describes how the unit carries it out.

Structure
---------

``snp_fe`` captures the sample, runs the per-sample control (symbol timing,
NCO phase, gain changes) and latches the configuration for the sample.
``snp_fe_path`` takes the two antennas of a sample in consecutive cycles
through one datapath, so one set of multipliers serves both antennas. It
holds the search tap, the derotation, the power and the buffer write, and
contains ``snp_fe_dc`` (DC removal and the scaling of the estimates at a
gain step, stages 2 to 4) and ``snp_fe_iq`` (IQ correction, IQ error and the
coefficient loop, stages 4 to 12). ``snp_fe_sym`` accumulates the symbol
peak and power, reports the symbol record and makes the AGC decision.

The path uses 14 ``snp_fe_mul``: four for the IQ correction, four for the
derotation, three for the IQ error, two 8-bit squarers for the power and one
32 x 16 multiplier that scales the DC estimates when a gain step lands.
``snp_fe_mul`` is the two-stage ``snp_mul`` with a clock input per stage.
Every stage holds at most one adder of 34 bits or a compare and a mux.

The DC estimate and the IQ coefficient of an antenna are read into a
register one cycle before the stage that uses them. This is safe because an
antenna's state is written only while its own sample passes, at least 8
cycles before its next read.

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
   * - ``seq_smp_valid``, ``seq_smp_data``, ``seq_smp_index``
     - in
     - 1, 48, 64
     - Accepted sample, at most one every 8 cycles.
   * - ``seq_smp_sym_start``, ``seq_smp_sym``, ``seq_smp_sym_len``
     - in
     - 1, 4, 10
     - First sample of a symbol, its number and its length in samples.
   * - ``seq_smp_boundary``
     - in
     - 1
     - Slot boundary. The unit does not use it, because the commit is seen
       through the ``cfg_`` inputs.
   * - ``seq_smp_skip``, ``seq_smp_skip_phase``
     - in
     - 10, 32
     - Accepted samples not passed on since the last sample passed
       (stopping at 1,023), and the sum of their NCO increments.
   * - ``seq_gain_hold``
     - in
     - 1
     - No gain drive at this sample, around the SSS bursts of a search.
   * - ``cfg_dc_shift``, ``cfg_iq_step``, ``cfg_iq_enable``, ``cfg_iq_freeze``
     - in
     - 4, 5, 1, 1
     - ``FE_CFG`` fields.
   * - ``cfg_agc_enable``, ``cfg_agc_manual``, ``cfg_agc_target``, ``cfg_agc_hyst``
     - in
     - 1, 5, 6, 4
     - ``AGC_CFG`` fields.
   * - ``cfg_agc_min``, ``cfg_agc_max``, ``cfg_agc_latency``
     - in
     - 5, 5, 8
     - ``AGC_LIMITS`` fields.
   * - ``cfg_nco_inc``
     - in
     - 32
     - ``NCO_INC``.
   * - ``fe_buf_we``, ``fe_buf_addr``, ``fe_buf_wdata``
     - out
     - 1, 11, 64
     - Input buffer write, address ``index mod 2048``.
   * - ``fe_pss_valid``, ``fe_pss_data``
     - out
     - 1, 64
     - Search tap after IQ correction.
   * - ``fe_sym_valid``, ``fe_sym_index``, ``fe_sym_gain``, ``fe_sym_shift0``,
       ``fe_sym_shift1``
     - out
     - 1, 4, 5, 4, 4
     - Symbol record.
   * - ``fe_gain``, ``fe_agc_level``, ``fe_idle``
     - out
     - 5, 6, 1
     - Gain word (``trx_gain``), last measured level, idle.

Timing
------

Cycle 0 is the cycle in which ``seq_smp_valid`` is high. Samples may come
every 8 cycles, so up to two samples are in the path at once.

.. list-table::
   :header-rows: 1

   * - Event
     - Cycle
   * - Configuration and ``seq_gain_hold`` for the sample are sampled
     - 0
   * - ``fe_gain`` changes, when the sample is a drive point
     - 2
   * - ``fe_pss_valid``
     - 10
   * - ``fe_buf_we``
     - 14
   * - ``fe_sym_valid`` after the last sample of the symbol
     - 16

``fe_idle`` is low from the cycle after ``seq_smp_valid`` until the last
output of the sample, and while the AGC decision of a symbol is on its way
(three cycles after the record).

A sample is processed with the configuration seen in the cycle of its
``seq_smp_valid``. A commit at a boundary sample shows on the ``cfg_``
inputs one cycle later, so the fields committed at boundary ``b`` apply
from sample ``b + 1`` on. The NCO increment is the exception (see NCO).
The IQ step, enable and freeze travel with the sample down the path.

NCO
---

The phase used for sample ``n`` is ``phi(n)``. The step to ``n + 1`` adds
the ``cfg_nco_inc`` seen in the cycle after the sample's ``seq_smp_valid``,
so the increment committed at boundary ``b`` first makes the step from ``b``
to ``b + 1`` and the phase stays continuous. The phase moves only on a
sample.

Across a DRX sleep snp_seq withholds samples and sums their increments on
``seq_smp_skip_phase`` (see :doc:`seq`). The unit adds that sum in the cycle
of ``seq_smp_valid``, then reads the phase for the sample and steps by
``cfg_nco_inc`` in the next cycle, so every sample taken has the phase it
would have had if every accepted sample had been taken, as
:doc:`interface` requires.

DC removal and acquisition
--------------------------

Started from zero with a fixed shift of ``DC_SHIFT = k``, the DC estimate
would need about ``3 * 2^k`` samples to settle, far more than a DRX wake
lead gives. The unit therefore counts the samples taken with ``DC_SHIFT``
above zero and uses the shift ``min(DC_SHIFT, max(6, b))``, where ``b`` is
the bit length of the count. The first 64 samples use a shift of 6, and the
shift then grows by one each time the count doubles, so the estimate stays
close to the mean of all samples taken so far. A loop with ``DC_SHIFT`` 13
reaches its own shift after 4,096 samples. The 15-bit count stops at 2^14,
which allows a shift of 15. The update, the rounding and the scaling at a
gain step do not depend on the count. The acquisition has no register.

The count is loop state and is kept wherever the estimates are kept: across
a soft reset, a gain step that lands, a DRX sleep and the samples that
snp_fe does not take, which do not count. A wake before the estimate has
settled continues the acquisition, and a wake after it has settled uses
``DC_SHIFT`` from its first sample. Hardware reset clears the count, and so
does a sample with ``DC_SHIFT`` at zero, which also clears the estimates.

DC removal also takes part of the signal on subcarrier 0, which it treats as
DC. With ``DC_SHIFT = k`` the estimate averages that subcarrier over about
``2^k`` samples, so subcarrier 0 keeps a signal-to-interference ratio of
about ``2^(k+1) / 552``, or 14.7 dB at ``k = 13`` and 20.7 dB at ``k = 15``.
The early estimate of the acquisition is noisier than that of a loop at its
own shift, and the noise falls on subcarrier 0 as well.

IQ coefficient
--------------

Each antenna keeps the coefficient in use and the next one. When the path
reads the coefficient for sample ``n + 1``, the next one becomes the one in
use, and the product of sample ``n`` updates the next one. With samples 8
cycles apart the update of sample ``n`` finishes in the cycle of the read
for sample ``n + 1``, and the new value is forwarded.

``IQ_STEP``, ``IQ_FREEZE`` and ``IQ_ENABLE`` of sample ``n`` decide what its
product does. A frozen sample leaves the next coefficient unchanged. A
sample with ``IQ_ENABLE`` low passes ``z = y`` and clears both coefficients,
so the first sample after ``IQ_ENABLE`` is set again starts from zero.

Symbols and records
-------------------

A symbol starts at a sample with ``seq_smp_sym_start`` and ends after
``seq_smp_sym_len`` samples. Its record follows 16 cycles after its last
sample. The count of samples left in the symbol also steps by
``seq_smp_skip``, so it follows the sample index across samples that were
not taken, and the symbol ends on its true last sample.

The following symbols give no record and no AGC decision:

* an open symbol abandoned by a symbol start before its count has run out,
* an open symbol that meets a sample with a non-zero ``seq_smp_skip``
  (its timing runs on, so a drive point inside it is still found),
* the open symbol at a soft reset, whose record or decision in flight is
  dropped as well.

A symbol that starts while ``seq_srst`` is high is not measured, and a
symbol start with a length of zero is ignored.

A symbol with a length below 548 samples (symbol 13 before an early
boundary) keeps its timing but has no drive point (see AGC), and its peaks
are taken in a second measurement, the tail. The tail runs for 548 taken
samples from the start, beside the measurement of the next symbol, and its
samples carry three tag bits of their own through the path. ``snp_fe_sym``
keeps the tail peaks apart from the symbol peaks, and the record follows 16
cycles after the 548th sample with the gain tag of the start. The tail gives
no level and no AGC decision. A sample not taken or a soft reset ends it
without a record.

AGC
---

A gain change is pending from the end of the symbol that decided it until it
takes effect at the ADC. A symbol is used for a decision only if no change
is pending at its last sample. With ``AGC_CFG.ENABLE`` high the decision
follows the level and the hysteresis, and the new gain is
``clamp(g + e, MIN, MAX)`` with ``MIN`` applied first. When ``MIN`` is above
``MAX`` a sum below ``MIN`` gives ``MIN`` and any other sum gives ``MAX``.
With ``ENABLE`` low the decision is the ``MANUAL`` value. A decision that
differs from the gain word is armed when it arrives, about 18 cycles after
the last sample of the symbol.

The word is changed while the sample that lies ``L + 1`` samples before the
target symbol start is processed, so the transceiver sees it first at the
strobe of sample ``c - L``. A change lands on the start of symbol ``l + 2``
only if ``L`` is below the length of symbol ``l + 1`` minus 3, because the
decision takes up to three samples to arrive. With longer latencies it lands
one symbol later.

A symbol shorter than 548 samples has no drive point, because its FFT window
ends ``548 - A`` samples after its start and would contain the start that
follows it. The change stays armed and lands on the next start that follows
a symbol of at least 548 samples. A change decided on symbol 12 before a
boundary brought early therefore lands on symbol 1 of the next slot. The
unit does not know ``A``, so it also passes on the start after a cut symbol
of 512 to 547 samples whose window ends in time.

A change in flight counts down ``L`` samples from its drive. A taken sample
subtracts ``seq_smp_skip + 1``, and the change lands on the first taken
sample at or after the landing sample. A change whose drive point falls on a
sample that is not taken, or on a sample that comes with ``seq_gain_hold``
high, stays armed and is driven at the next drive point that is taken
without the hold, so it lands on a later symbol start. snp_seq raises the
hold so that no change lands inside the SSS bursts of a search (see
:doc:`seq`).

When a change lands, the four DC estimates are scaled by the gain step as
:doc:`microarch` gives. One shared ``snp_mul`` forms the four products after
the landing sample has updated the estimates, and the last one is written
before the next sample reads them, at the 8-cycle minimum spacing. Without
the scaling, a step of ``d`` gain steps would leave a DC error of
``(2^(d/4) - 1)`` times the DC offset on subcarrier 0 for about ``2^k``
samples.

Resets
------

Hardware reset clears every loop (DC estimates and their count, IQ
coefficients, NCO phase, gain word and pending changes) and the path. The
soft reset keeps the loops and keeps processing samples, so the buffer, the
tap and the NCO stay continuous (see Symbols and records for what it
abandons).

Every valid bit and the loop state (the above plus the symbol accumulators)
are reset. Stage data, antenna and tag bits, the per-sample configuration,
the tap and buffer words and the measurement words are written before they
are read and have no reset.

Clock gating
------------

snp_seq opens the unit clock for a sample. The path is about 16 cycles long
against a sample period of 10 cycles, so the unit clock runs through a burst
of samples and stops in the gaps. Inside the unit each stage group loads
through its own ``snp_clk_gate``, opened by the valid of the stage that
writes it, and each stage of a multiplier has a gate of its own. Only the
valid bits, the issue flags, a few narrow registers of the symbol close and
the gate latches stay on the unit clock.

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Group
     - Contents
     - Gate enable
   * - ``capture``, ``s2`` (``snp_fe``)
     - Sample, its configuration and tags
     - ``seq_smp_valid``, sample issue
   * - ``phase``
     - NCO phase and table index
     - ``seq_smp_valid`` or sample issue
   * - ``sincos``
     - Oscillator table output
     - The cycle after sample issue (``fe_issue_s2``)
   * - ``control``
     - Symbol timing, skipped-sample count, DC acquisition count, gain word
       and pending changes
     - ``seq_smp_valid``, sample issue, ``seq_srst``, ``fe_decide_change``
   * - ``close``
     - Gain tag and AGC fields of a closing symbol
     - Last sample of a measured symbol
   * - ``power``, ``record`` (``snp_fe_sym``)
     - Power sum and peaks of the symbol, closing peaks and power
     - Measured sample, symbol close
   * - ``report``
     - Symbol record, level, AGC error and new gain
     - ``fe_close_c1``, ``fe_decide_c2``, ``fe_decide_c3``
   * - ``s2`` to ``s4`` (``snp_fe_dc``)
     - Sample, DC estimate read, error, corrected sample
     - Sample issue, ``fe_valid_s2``, ``fe_valid_s3``
   * - ``acc_i0``, ``acc_q0``, ``acc_i1``, ``acc_q1``
     - DC estimates, one per component and antenna
     - Update of that antenna, scaled write of that estimate
   * - ``scale_mul``, ``scale_sum``
     - Scaling multiplier, first and second stage
     - Scaling in issue, scaling in its second stage
   * - ``s4`` to ``s8``, ``s11``, ``s12`` (``snp_fe_iq``)
     - Coefficient read, corrected sample, IQ error, new coefficient
     - Valid of the stage before
   * - ``corr_mul``, ``corr_sum``, ``err_mul``, ``err_sum``
     - First and second stage of the correction and IQ error multipliers
     - ``fe_valid_s4``, ``fe_valid_s5``, ``fe_valid_s8``, ``fe_valid_s9``
   * - ``w0``, ``w1``, ``n0``, ``n1``
     - IQ coefficients in use and next, per antenna
     - Read of that antenna's sample, update or clear of that antenna
   * - ``pss_hold``, ``pss_data``, ``buf_hold``, ``buf_data``
     - Search tap and buffer word, per antenna half
     - Stage valid and antenna
   * - ``rot_mul``, ``rot_sum``, ``s11``, ``s12``, ``meas``
     - First and second stage of the derotation and power products,
       derotated sample, measurement
     - ``fe_valid_s8``, ``fe_valid_s9``, valid of the stage before

The gates of the reset groups also open during reset, so that the
asynchronous reset is applied even when ``rst_n`` has no falling edge in
simulation. They take a registered flag and never ``rst_n`` itself, to keep
the reset net of the top out of every gate enable. The flag is set by
``rst_n`` and cleared on the first clock edge after reset, so it is still
high for one edge after ``rst_n`` rises, and that edge must not load a
group.

.. list-table::
   :header-rows: 1
   :widths: 25 35 40

   * - Part
     - Flag
     - Groups and reset
   * - ``snp_fe``
     - ``fe_reset_open``
     - ``phase`` and ``control`` keep their load condition in the process
       and are reset by ``rst_n``, because a sample can arrive in the first
       cycle after reset.
   * - ``snp_fe_dc``
     - ``fe_dc_open``
     - The DC estimates are reset by the copy ``fe_dc_rst_n``.
   * - ``snp_fe_iq``
     - ``fe_iq_open``
     - The IQ coefficients are reset by the copy ``fe_iq_rst_n``.
   * - ``snp_fe_sym``
     - ``fe_sym_open``
     - ``power`` and ``report`` are reset by the copy ``fe_sym_rst_n``.

A reset copy rises one cycle after ``rst_n``, together with the fall of its
flag, and no group that it resets can load in that cycle. Each flag and copy
carries a keep attribute so that synthesis does not merge them, and a flag
drives only the gate enables of its part.

Results
-------

``make synth DESIGN=snp_fe NUM_CORES=2`` at commit b6b3b9c, at the
13.021 ns clock before placement, gives the figures below. The number of
mapping buffers varies between runs on the same logic.

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - Cells (mapping buffers)
     - 71,621 (36,663)
   * - Registers (flip-flops)
     - 3,202 (3,167)
   * - Area
     - 0.837 mm²
   * - Worst setup slack, slow and fast corners
     - 0.651 ns and 2.129 ns
   * - Worst hold slack, slow and fast corners
     - 0.166 ns and 0.014 ns

The worst setup path runs from ``fe_z_i_s8`` or ``fe_z_q_s8`` into the
first stage of a derotation multiplier. No path from ``rst_n`` reaches a
gate enable. Synthesis merges the latches of gates with the same enable
(the second stage of the IQ correction products shares the latch of
``s6``, for example).

``make power DESIGN=snp_fe`` has not been run on this netlist. Its last
run, at commit 00449eb with one gate per multiplier, gave 6.996 mW on the
full-allocation slot. That figure is too high, because synthesis placed a
buffer between each clock gate and its named clock net, and the activity of
the unnamed gated nets was propagated from the enable latch, about 0.05
too open.

Verification
------------

The testbench in ``dv/tb/fe`` compares every buffer word, tap word, symbol
record, level and the gain word seen at every strobe with the reference
model through DPI. Independently of the model it checks that every gain
change lands on a symbol start at least 548 samples after the start of the
symbol before it and was driven without the hold, that the record shifts
match the peaks of the buffer words, that the NCO phase steps follow the
increments across a boundary, that the image ratio falls by at least 15 dB
and that the DC is removed. Before every sample it compares the phase
register with the phase of the model, and the gain that the unit counts
landed with the gain that its transceiver model applied to the last sample
taken.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Assertion (``dv/sva/snp_fe_sva.sv``)
     - Rule
   * - ``a_nco_step``
     - The phase steps by exactly the ``cfg_nco_inc`` in force at every
       accepted sample, including the sample where it changes.
   * - ``a_nco_skip``
     - The phase takes ``seq_smp_skip_phase`` in the cycle of
       ``seq_smp_valid``.
   * - ``a_gain_hold``
     - The gain word does not change for a sample that comes with
       ``seq_gain_hold`` high.
   * - ``a_nco_apart``, ``a_nco_hold``
     - A sample never meets the step of the one before, and the phase holds
       otherwise.
   * - ``a_reset_open_once``
     - The reset flag of ``snp_fe`` falls exactly one cycle after ``rst_n``
       rises.
   * - ``a_control_gate``
     - The control gate is open in every cycle in which its group can load.
   * - ``a_sincos_current``
     - The derotation reads the same oscillator value as an ungated copy of
       the table indexed by ``fe_nco_index_s2``.
   * - ``a_copy_follows_reset``, ``a_open_while_copy_low``, ``a_open_once``
     - In ``snp_fe_dc``, ``snp_fe_iq`` and ``snp_fe_sym``
       (``snp_fe_reset_copy_sva``), the reset copy rises one cycle after
       ``rst_n`` and the flag is high exactly while the copy is low.

.. list-table::
   :header-rows: 1

   * - Test
     - Content
   * - ``fe_random``
     - Noise with DC, IQ, AGC and NCO on, configuration changes at boundaries,
       sample gaps of 8 to 12 cycles.
   * - ``fe_nco``
     - Increment change at a boundary, phase steps checked.
   * - ``fe_nco_updates``
     - Five increment changes at five boundaries over six slots (negative,
       zero, near half a turn per sample, small), every phase step of the
       derotated output checked, and every buffer word against the model.
   * - ``fe_agc_latency1``, ``fe_agc_latency37``, ``fe_agc_latency255``,
       ``fe_agc_latency0``
     - Level steps in mid-slot with automatic AGC.
   * - ``fe_manual``
     - Manual gain changes at random times.
   * - ``fe_iq``, ``fe_dc``
     - Convergence.
   * - ``fe_dc_gain_step``
     - DC offsets ahead of the gain with ``DC_SHIFT`` 13 and five manual
       gain steps of -7 to +9 steps. Over the 1,024 samples after each
       landing the mean of every tap component stays within 5 % of the
       step of the DC at the ADC plus 64 (4 ADC LSB).
   * - ``fe_dc_acquire``
     - DC offsets with ``DC_SHIFT`` 13 from the first sample, after reset
       and again after 200 samples with DC removal off. Over samples 1,024
       to 2,047 of each run the mean of every tap component stays within
       10 % of the offset plus 96 (6 ADC LSB), where a loop at its own
       shift from the start would keep about 83 % of it.
   * - ``fe_srst``, ``fe_reset``
     - Soft reset in mid-symbol, hardware reset in mid-traffic with a sample
       in the first cycle after it.
   * - ``fe_skip_phase``
     - Samples not taken, with the testbench's own count and sum on
       ``seq_smp_skip`` and ``seq_smp_skip_phase``. The cases are drains
       of one and two samples, a run of 9,500 samples over two boundaries
       whose increments commit inside it, a soft reset inside that run, and
       two samples just before a boundary. The model runs every accepted sample
       with the DC and IQ loops off, and every buffer word, tap word and
       record of a symbol taken whole is compared with it.
   * - ``fe_short_last``
     - Symbol 13 cut to 1, 2, 3, 300, 547, 40 and 200 samples by an early
       boundary, with manual gain changes decided at the end of symbol 12, a
       soft reset inside one tail and a sample not taken inside another.
       Every record, level, buffer word and gain word is compared with the
       model.
   * - ``fe_agc_cut``
     - A 12 dB rise of the level from symbol 12 on with the AGC loop, and a
       manual change made in symbol 12, each before a symbol 13 of 1 to 547
       samples at latencies 0 to 29. Every change decided on symbol 12 must
       land on symbol 1 of the next slot. Symbols 13 of 548 and 1,023
       samples are the controls, whose changes land on the boundary.
   * - ``fe_gain_hold``
     - Manual gain changes at latency 20 with ``seq_gain_hold`` high on no
       sample, on exactly the drive sample, on the samples just before it,
       over five drive points and over the flight after the drive. Each
       change must land on the first start whose drive sample is free.
   * - ``fe_skip_agc``
     - Manual gain changes at latency 20 with samples not taken over a
       landing sample, over a drive sample, over a landing and a boundary,
       and between a drive and its landing. The drive samples, the landing
       on symbol starts and the gain tags of the records are checked
       against the testbench's transceiver model, and the buffer words
       against the model.

Top-level error counts
~~~~~~~~~~~~~~~~~~~~~~

The scene ``drx_fe_loops.json`` runs every front-end loop through DRX
sleeps (see :doc:`verification`), with 16QAM jobs at 25 dB and 64QAM jobs
at 30 dB, one layer over two antennas on an identity channel. Between two
jobs snp_fe runs only for its wake lead, 1,100 samples in the scene and
5,200 and 14,000 samples in the ``_lead`` variants. Away from subcarrier 0
the bit error rate is below ``1e-22``. The expected errors come from
subcarrier 0, which carries 1/300 of the data bits and the DC removal
residue (about -14.7 dB at ``DC_SHIFT`` 13), and from the 4 PBCH bits on
subcarrier 0 of the SSB job of slot 0, counted as lost half the time. The
limit is the 99.9 % point of a Poisson count with that mean. ``make test``
at commit 7b69d92 gives:

.. list-table::
   :header-rows: 1

   * - Test
     - Bits
     - Subcarrier 0 SINR
     - Expected errors
     - Limit
     - Seen
   * - ``top_drx_fe_loops_16qam``
     - 44,928
     - 14.5 dB
     - 3.0
     - 10 (223 ppm)
     - 0
   * - ``top_drx_fe_loops_64qam``
     - 66,528
     - 14.7 dB
     - 17.4
     - 32 (482 ppm)
     - 12
   * - ``top_drx_fe_loops_16qam_lead``
     - 44,928
     - 14.5 dB
     - 3.0
     - 10 (223 ppm)
     - 1
   * - ``top_drx_fe_loops_64qam_lead``
     - 66,528
     - 14.7 dB
     - 17.4
     - 32 (482 ppm)
     - 18

The AGC step of ``agc_step_data.json`` (64QAM at 30 dB, the gain lowered by
4 steps on symbol 2 of a job with DMRS in symbol 0) is checked against the
same slot without the step. Both give no wrong LLR sign in 23,400
(``top_agc_step_64qam`` and ``top_agc_step_64qam_flat``), and with
equalized symbols both must stay below -32.4 dB EVM
(``top_agc_step_64qam_evm`` and ``top_agc_step_64qam_evm_flat``), where
they measure -32.66 and -32.67 dB.
