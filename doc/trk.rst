Tracking loops (snp_trk)
========================

snp_trk closes three loops around the receiver. A frequency-locked loop
corrects the NCO, a sample-clock-offset estimate feeds the drift accumulator
in snp_seq, and a timing loop steps ``D`` and picks the delay-spread class
for snp_chest. snp_trk collects the measurements of slot ``n``, closes the
slot at a fixed time in slot ``n + 1``, runs the loop updates and reports the
new outputs with one ``trk_meas_valid`` pulse. snp_seq applies them at the
boundary that starts slot ``n + 2``.

Every angle comes from one time-shared CORDIC, and every multiply from two
``snp_mul`` groups, one in the close engine and one in the delay-profile
pass. The notation follows :doc:`microarch`. ``rnd(x, k)`` rounds half up,
``sat(x, w)`` clamps to ``w`` signed bits, ``>>`` is an arithmetic shift and
``wrap(x, w)`` keeps the low ``w`` bits of ``x`` as a signed value.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 30 6 8 56

   * - Port
     - Dir
     - Width
     - Function
   * - ``clk``, ``rst_n``, ``seq_srst``
     - in
     - 1 each
     - Gated clock, reset and soft reset.
   * - ``seq_smp_boundary``, ``seq_slot_count``
     - in
     - 1, 14
     - Slot boundary pulse and the count of the slot that starts there.
   * - ``seq_smp_restart``
     - in
     - 1
     - Restart mark, high with the first boundary after ``CTRL.ENABLE`` is
       set.
   * - ``seq_count``
     - in
     - 64
     - Sample counter. Bits 15:0 are used.
   * - ``seq_timing_d``
     - in
     - 16
     - Active ``D``, signed samples. In the cycle of a boundary it still
       holds the ``D`` that placed that boundary, and it changes in the next
       cycle to the ``D`` that places the next one.
   * - ``seq_ram_sleep_trk``
     - in
     - 1
     - Sleep request for the delay-profile RAM.
   * - ``fft_cp_valid``, ``fft_cp_bank``, ``fft_cp_sym``
     - in
     - 1, 1, 4
     - Cyclic-prefix correlation of one forward request (:doc:`fft`).
   * - ``fft_cp_re``, ``fft_cp_im``
     - in
     - 40 each
     - Sum of ``e * conj(t)`` over both antennas.
   * - ``fft_out_valid``, ``fft_out_inverse``, ``fft_out_last``
     - in
     - 1 each
     - FFT output. Only outputs with ``fft_out_inverse`` are used.
   * - ``fft_out_bin``, ``fft_out_ant``
     - in
     - 9, 1
     - Natural bin index and antenna.
   * - ``fft_out_re``, ``fft_out_im``, ``fft_out_exp``
     - in
     - 16, 16, 6
     - Output value. The exponent of an inverse transform is always 5 and
       is not used.
   * - ``chest_trk_valid``, ``chest_trk_bank``, ``chest_trk_sym``
     - in
     - 1, 1, 4
     - DMRS measurement record of one DMRS symbol of a PDSCH job.
   * - ``chest_trk_freq_re``, ``chest_trk_freq_im``, ``chest_trk_freq_delta``
     - in
     - 32, 32, 4
     - Sum of ``conj(LS(k)) LS(k + delta)`` over both antennas, layer 0.
   * - ``chest_trk_time_re``, ``chest_trk_time_im``
     - in
     - 32 each
     - Sum of ``conj(LS_prev(k)) LS(k)`` against the previous DMRS symbol
       of the same job.
   * - ``chest_trk_time_valid``, ``chest_trk_time_dist``
     - in
     - 1, 4
     - The time sum is present, and the distance in symbols.
   * - ``chest_trk_exp``, ``chest_trk_noise``
     - in
     - 6, 24
     - Not used. Every sum of one slot shares the job's reference exponent.
   * - ``grid_trk_ramp``
     - in
     - 22
     - Delay ramp that snp_grid applied to the record's bank and symbol,
       signed, 2^-16 samples, valid with ``chest_trk_valid``.
   * - ``cfg_trk_freq``, ``cfg_trk_sco``, ``cfg_trk_timing``,
       ``cfg_trk_ds_class``, ``cfg_trk_record``, ``cfg_trk_clear``
     - in
     - 1 each
     - ``TRK_CFG`` enables, and the ``CLEAR`` pulse.
   * - ``cfg_trk_gains``
     - in
     - 24
     - ``TRK_CFG`` bits 31:8 (see `Gains`_).
   * - ``trk_meas_valid``, ``trk_meas_slot``
     - out
     - 1, 14
     - Report pulse and the measured slot ``n``.
   * - ``trk_meas_freq``, ``trk_meas_sco``, ``trk_meas_timing``
     - out
     - 1 each
     - Presence bits, valid with the pulse.
   * - ``trk_freq``, ``trk_sco``
     - out
     - 32 each
     - ``F`` in NCO units and the drift rate in 2^-32 samples per sample.
   * - ``trk_timing_step``, ``trk_ds_class``
     - out
     - 8, 2
     - Signed whole-sample step of ``D`` and the delay-spread class.
   * - ``trk_rec_valid``, ``trk_rec_data``
     - out
     - 1, 128
     - Tracking record, in the cycle of ``trk_meas_valid`` when
       ``RECORD`` is set.
   * - ``trk_close_due``
     - out
     - 1
     - Close time of the previous slot reached and not yet recorded. It
       opens the unit gate in snp_top.
   * - ``trk_idle``
     - out
     - 1
     - No input in the registers, no profile pass and no close due or in
       progress.

Every output keeps its value between reports. ``trk_freq`` and ``trk_sco``
change only in the cycle of ``trk_meas_valid`` and on ``CLEAR``.

Gains
-----

``TRK_CFG`` bits 31:8 reach snp_trk as ``cfg_trk_gains``. Every gain is a
shift, so a field of zero is the largest gain.

.. list-table::
   :header-rows: 1
   :widths: 14 16 70

   * - Bits
     - Field
     - Meaning
   * - 11:8
     - ``FREQ_KP``
     - Proportional shift ``kp`` of the frequency loop, 0 to 15.
   * - 15:12
     - ``FREQ_KI``
     - Integral shift ``ki = FREQ_KI``. Zero turns the integral path off,
       which makes the loop first order.
   * - 19:16
     - ``SCO_K``
     - Smoothing shift ``ks`` of the drift rate, 0 to 15.
   * - 21:20
     - ``TIME_K``
     - Shift ``kt`` of the timing step, 0 to 3.
   * - 24:22
     - ``TIME_HYST``
     - Hysteresis ``h`` in samples, 0 to 7.
   * - 27:25
     - ``PATH_THR``
     - First-path threshold shift ``kthr = PATH_THR + 3``, so the default
       threshold is the peak over 8 (-9 dB).
   * - 31:28
     - none
     - Not used.

The enables and gains are sampled when a slot closes, and ``PATH_THR`` when a
profile pass starts, so a change applies from the next close or pass.
``TRK_CFG`` is not a shadow register.

Slots and attribution
---------------------

snp_trk keeps the slot count ``m`` and the sample count
``c_b = seq_count[15:0]`` of the latest boundary, its restart mark, and
``D(m)`` and ``D(m - 1)``. Every input before the first boundary after reset
is dropped. The time into the current slot is
``t = (seq_count[15:0] - c_b) mod 2^16``, formed from the live ``seq_count``
in every cycle. Each input is assigned to a slot as follows.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Input
     - Slot
   * - Cyclic-prefix correlation
     - Slot ``m`` when ``t >= U(l) + 476`` and slot ``m - 1`` otherwise,
       where ``U(l) = offset(l) + CP(l)`` is the start of the useful part of
       symbol ``l``. The result also marks its bank with that slot.
   * - DMRS record
     - The slot with which a correlation result last marked its bank. A
       record for a bank not marked since the soft reset is dropped.
   * - Inverse transform
     - The slot of the latest DMRS record before its first output, not
       counting dropped records. The profile is used only if its slot is
       still open when the read pass ends.

The margin of 476 samples holds because ``A`` is at most 36, so a window of
slot ``m`` cannot complete earlier, and a result of slot ``m - 1`` arrives at
most 1,776 samples after its window start (the overrun limit of 1,536 samples
plus the pipeline). A DMRS record always comes before the inverse transform
of its symbol, because snp_chest streams the LS values only after it has
measured the symbol and the inverse FFT takes at least 1,024 cycles.

An input is used only when its slot is ``m`` or ``m - 1`` and has not closed,
and each slot parity owns one of two measurement sets. Slot ``n`` closes when
``t`` first reaches 4,096 while ``m = n + 1``, and a later input for slot
``n`` is dropped. An input for slot ``m - 1`` is also dropped whenever ``t``
is 4,096 or more. In every schedule that snp_seq admits the last correlation
result of slot ``n`` arrives at most 1,536 + 240 samples after the window
start of symbol 13, before ``b(n + 1) + 1,400``, and the DMRS records and
inverse transform follow within the measurement time of snp_chest, estimated
at under 1,500 samples more when the DMRS lies in symbols 12 and 13. A late
PDSCH (``K0 = 0``) measured as a backlog after the close contributes nothing.

A slot that receives no input is never opened and gets no report, which
snp_seq treats like a report with every presence bit low. The report of slot
``n`` leaves at most 200 cycles after the close (``b(n + 1) + 4,116`` samples
at the latest), and the boundary that starts slot ``n + 2`` is at least
7,552 samples after ``b(n + 1)``.

Each measurement set holds the following.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Content
     - Value
   * - ``C = (Cre, Cim)``
     - Sum of every correlation result of the slot (44 bits each), and a
       flag that one arrived.
   * - ``P = (Pre, Pim)``
     - Sum of ``chest_trk_freq`` over the slot's DMRS records (36 bits
       each), the ``delta`` and ramp ``rho1`` of the first record, the ramp
       ``rhoL`` of the last record, and a flag.
   * - Phase record
     - Time sum, symbol and distance of the record with
       ``chest_trk_time_valid`` and the largest distance, the first one on a
       tie.
   * - Profile
     - Delay-profile results of the slot's last inverse transform.

CORDIC
------

The CORDIC takes a complex value ``(x, y)`` of 44 signed bits and returns its
angle ``a`` as a 20-bit signed value in units of 2^-20 turn (``-2^19`` is
minus a half turn). One angle takes 22 cycles.

1. Let ``g = max(|x|, |y|)``. If ``g = 0`` the angle is 0. Otherwise let ``b``
   be the position of the leading one of ``g``. For ``b >= 22``,
   ``x1 = x >> (b - 22)`` and ``y1 = y >> (b - 22)``. For ``b < 22``,
   ``x1 = x << (22 - b)`` and ``y1 = y << (22 - b)``. Both fit in 24 bits.
2. If ``x1 < 0``: ``x = -x1``, ``y = -y1`` and ``z = -2^19``. Otherwise
   ``x = x1``, ``y = y1`` and ``z = 0``.
3. For ``i = 0`` to 17, with ``d = +1`` when ``y >= 0`` and ``-1`` otherwise:
   ``x' = x + d (y >> i)``, ``y' = y - d (x >> i)``, ``z' = wrap(z + d
   a(i), 20)``. ``x`` and ``y`` are 26-bit signed and never overflow.
4. The angle is ``z`` after the 18th step.

The table is ``a(i) = round(2^20 atan(2^-i) / (2 pi))``: 131072, 77376,
40884, 20753, 10417, 5213, 2607, 1304, 652, 326, 163, 81, 41, 20, 10, 5, 3, 1.

The magnitude is not used, so the CORDIC gain needs no correction.

Frequency loop
--------------

The loop state is ``F`` and the integral ``V`` (32-bit signed), and two
copies of ``F`` taken at boundaries. At each boundary ``Fe1`` takes ``Fe0``
and ``Fe0`` takes ``F``, so when slot ``n`` closes, ``Fe1`` is the ``F`` of the
latest report for a slot at or before ``n - 2``, which is the correction that
snp_fe applied during slot ``n``.

The error from the cyclic prefix is ``e_cp = -8 a_cp`` in NCO units, with
``a_cp`` the angle of ``C``, and zero when the slot has no correlation
result. The phase record of symbol ``l`` at distance ``k`` is used only when
``1 <= k <= l``. With ``a_t`` its angle and ``Delta = U(l) - U(l - k)``, it
refines the error within its own unambiguous range:

.. code-block:: text

   pred = rnd(e_cp * Delta, 12)
   w    = wrap(a_t - pred, 20)
   e_dm = e_cp + rnd(w * R(k), 16)

with ``R(k) = round(2^28 * 14 / (7680 k))``: 489335, 244668, 163112, 122334,
97867, 81556, 69905, 61167, 54371, 48934, 44485, 40778, 37641 for ``k`` = 1
to 13. ``R`` uses the mean symbol length, which leaves a gain error below
0.8 %.

The slot's error is ``e = e_dm`` when a phase record is used, or else
``e_cp`` when a correlation result arrived. Otherwise, or with ``FREQ`` low,
the frequency presence bit is low and ``F`` and ``V`` hold.

.. code-block:: text

   ec = sat(e - (F - Fe1), 32)
   V  = sat(V + rnd(ec, ki), 32)      only when FREQ_KI is not 0
   F  = sat(F + rnd(ec, kp) + V, 32)

The last sum is formed in 34 bits before the clamp. ``F - Fe1`` removes the
correction already decided but not yet applied. With ``kp = 0`` and the
integral off, one report corrects the whole error.

Sample-clock offset
-------------------

The angle ``a_p`` of ``P`` gives the residual delay ``tau`` of slot ``n``
in 2^-16 samples, and adding back the ramp at the middle of the DMRS symbols
gives the delay ``tabs`` (34 bits) against the nominal slot start:

.. code-block:: text

   tau  = -rnd(a_p * Q(delta), 10)
   rho  = rnd(rho1 + rhoL, 1)
   tabs = tau + rho + 65536 * D(n)

with ``Q(delta) = round(2^15 / delta)``: 32768, 16384, 10923, 8192, 6554,
5461 for ``delta`` = 1 to 6. A slot whose ``delta`` is 0 or above 6, or that
has no DMRS record, has no delay measurement. ``rho`` is the mean ramp of
the records when the DMRS symbols are evenly spaced (2 and 11, or 2, 5, 8
and 11).

The reference holds ``tabs_ref``, the ``tabs`` of the latest slot ``nr``
with a delay measurement, and its age ``gap``. A delay measurement always
becomes the new reference with ``gap = 0``, also when ``SCO`` is low or the
old reference was not used. ``gap`` then counts the boundaries that snp_trk
sees and saturates at 7, so ``gap = n - nr`` when slot ``n`` closes, for a
reference up to 7 slots old. ``sco`` updates only when slot ``n`` closes
with a reference held, ``gap`` from 1 to 4 and ``SCO`` set:

.. code-block:: text

   dt  = sat(tabs - tabs_ref, 24)
   r   = rnd(dt * M(gap), 16)
   sco = sat(sco + rnd(r - sco, ks), 32)

with ``M(gap) = round(2^32 / (7680 gap))``: 559241, 279620, 186414, 139810.
The sample-clock presence bit is high when ``sco`` updates.

While ``CTRL.ENABLE`` is low there are no boundaries and the slot count
stops, so neither shows how long the break lasted. The reference is
therefore forgotten at the boundary after the one that carries
``seq_smp_restart``, however long ``ENABLE`` was low and even when no
nominal slot was missed. It is not forgotten at the marked boundary itself,
because the last slot before the break closes after that boundary. That
slot can still update from a reference taken before the break, and the
reference it takes is the one dropped. The first slot after a restart never
updates ``sco``, and the slot after it can.

Delay profile
-------------

Each inverse output ``(re, im)`` gives ``re^2 + im^2``, and the bin's power
``p`` (33 bits) is the sum over both antennas, antenna 1 following antenna
0. It is stored at address ``fft_out_bin`` of the 512 x 16 RAM as
``pack(p)``. For ``p < 2048`` the word is ``p``, and otherwise, with ``j``
the leading-one position of ``p``, it is
``(j - 10) * 2048 + (p >> (j - 10))``. A word ``w`` has the value
``val(w) = (w mod 2048) << (w >> 11)``, and packing keeps the order of the
powers. The RAM is awake from the first inverse output to the end of the
read pass, and asleep otherwise or while ``seq_ram_sleep_trk`` is high.

Bins ``j`` and ``j + 256`` (``0 <= j < 256``) are folded into
``q(j) = val(w(j)) + val(w(j + 256))``, with delay ``d = j`` for ``j < 128``
and ``d = j - 256`` otherwise. The peak ``pk`` is the largest ``q(j)``,
found as the words are written. The profile repeats every ``512 / delta``
samples (see :doc:`chest`), so a channel longer than one period (16.7 us for
type 1 and 11.1 us for type 2) cannot be told from its copies. The search
covers one period, chosen by the
``delta`` of the latest DMRS record before the transform's first output.

.. list-table::
   :header-rows: 1

   * - ``delta``
     - Pattern
     - Period
     - ``d_lo``
     - ``d_hi``
   * - 6
     - Type 2
     - 85.3 samples
     - -42
     - 42
   * - any other
     - Type 1
     - 128 samples
     - -64
     - 63

With ``pk = 0`` the slot has no profile. Otherwise the threshold is
``thr = pk >> kthr``, and the first path ``d_f`` is the smallest delay from
``d_lo`` to ``d_hi`` with ``q >= thr``. When no delay in the range reaches
``thr`` the slot has no profile either. The read pass reads the RAM once in
delay order from -128 to 127 (512 reads, two per delay), ignores the delays
outside the range, and ends about 600 cycles after the last inverse output.

With ``s = max(0, jp - 11)``, where ``jp`` is the leading-one position of
``pk``, each delay ``d`` from ``d_f`` to ``min(d_f + 31, d_hi)`` with
``q >= thr`` contributes ``v = q >> s`` (at most 4095) with ``r = d - d_f``:

.. code-block:: text

   S0 = sum v,   S1 = sum v r,   S2 = sum v r^2
   X  = S0 S2 - S1^2

The RMS delay spread ``sd`` in 1/16 sample is the largest integer from 0 to
511 with ``(sd S0)^2 <= 256 X``, found bit by bit from bit 8 down. The
delay-spread class is 0 for ``sd < 16`` (1 sample, 130 ns at 7.68 Msps), 1
for ``sd < 32``, 2 for ``sd < 64`` and 3 otherwise.

A second inverse transform of one slot replaces the profile of the first. An
inverse transform whose first output comes before the read pass has ended
cancels the pass, and the earlier profile is lost.

Timing loop
-----------

The profile of slot ``n`` was taken with ``D(n)``. When slot ``n`` closes,
``seq_timing_d`` holds ``D(n + 2)``, which contains every step reported up
to slot ``n - 1`` and every drift step up to that boundary. ``d_f`` is
counted from ``D(n) + rho1``, so the error adds ``rho1`` back in whole
samples (zero when the slot has no DMRS record):

.. code-block:: text

   e = d_f + rnd(rho1, 16) - (D(n + 2) - D(n))     (16-bit, saturated)
   step = 0                              if |e| <= h
   step = sat(rnd(e, kt), 8)             otherwise

The target position is zero. snp_chest rotates the LS values by ``A``, so a
first path at the start of the useful part gives ``d_f = 0``.

The timing presence bit is high when the slot has a profile and ``TIMING``
or ``DS_CLASS`` is set. ``trk_timing_step`` is ``step`` with ``TIMING`` set
and zero otherwise, and it keeps its last value while the presence bit is
low, so snp_seq must not apply it then. ``trk_ds_class`` takes the slot's
class only with ``DS_CLASS`` set.

Report and record
-----------------

When slot ``n`` closes, the close engine takes the angles of ``C``, the
phase record and ``P`` (when present), runs the updates in the order
frequency, sample clock, timing, and pulses ``trk_meas_valid`` for one cycle
with the new outputs. With ``RECORD`` set, ``trk_rec_valid`` pulses in the
same cycle with the record below.

.. list-table::
   :header-rows: 1
   :widths: 10 14 76

   * - Word
     - Bits
     - Field
   * - 0
     - 31, 29:28
     - Valid (1) and type 2. Bits 27:24 are zero.
   * - 0
     - 13:0
     - ``n``.
   * - 0
     - 16:14
     - Presence bits: frequency, sample clock, timing.
   * - 0
     - 18:17
     - ``trk_ds_class`` after the update.
   * - 1
     - 31:0
     - ``F`` after the update.
   * - 2
     - 31:0
     - ``sco`` after the update.
   * - 3
     - 15:0
     - ``16 d_f`` when the slot has a profile, else zero.
   * - 3
     - 31:16
     - ``sd`` when the slot has a profile, else zero.

``CLEAR`` sets ``F``, ``V``, ``Fe0``, ``Fe1`` and ``sco`` to zero and forgets
the delay reference in the cycle after the pulse. A ``CLEAR`` during a close
is applied in the cycle after that close's report, so the report still
carries the updated values.

Soft reset
----------

The soft reset empties both measurement sets, the bank marks and the profile
pass, and cancels a close. It keeps the loop state, the drift reference and
its age, the slot count, ``c_b``, the restart mark and the sampled ``D``
values. The loop state is cleared only by ``CLEAR`` and by the hardware
reset.

Clock gating
------------

The unit gate in snp_top opens on the ``seq_gate_trk`` request of snp_seq,
every ``seq_smp_boundary`` and ``trk_close_due``. snp_seq requests it for
``fft_cp_valid``, an inverse ``fft_out_valid``, ``chest_trk_valid``,
``cfg_trk_clear``, the soft reset and while ``trk_idle`` is low. Every
boundary is clocked, also during DRX sleep and its wake lead, because the
slot count, ``c_b``, the restart mark, ``D``, the reference age and the
copies of ``F`` advance there, so the wake lead in ``DRX_LEAD1`` has no
effect on snp_trk.

``trk_idle`` is registered. It is low from the cycle after an input until
the input is in its measurement set, while the profile pipeline, its read
pass or the close engine runs, and while a report is pending. An open
measurement set is not work, so the gate is closed between the inputs of a
slot. ``trk_close_due`` opens the gate in the cycle in which ``t`` first
reaches 4,096, so the report comes in the same cycle as with gating off.

The registered inputs load through ``u_gate_cp`` and ``u_gate_chest``, each
measurement set has six gated groups clocked only when written, and the close
engine with the CORDIC and the loop state runs on ``u_gate_close``. That gate
is open while a close starts or runs and for a report, a boundary, ``CLEAR``
and the soft reset. The proofs of ``dv/formal`` (harness ``trk``) show that
``trk_idle`` is low whenever an input, a profile pass or a close is in
flight, and that no control or loop register changes while the unit gate or
the close gate is closed.

In ``make test TESTS=top_power_full`` (76,800 cycles from sample 8,704) the
unit gate is open in 1,753 cycles (2.3 %) and the close gate in 92, and
snp_trk clocks 34 register bits per cycle on average, 33 of them on the unit
clock. You can count the gate edges in any top-level test by adding
``+trk_activity=<first sample>`` and ``+trk_activity_samples=<n>`` (7,680 by
default). The register bits behind each clock are given below.

.. list-table::
   :header-rows: 1
   :widths: 50 25

   * - Clock
     - Register bits
   * - Unit clock (boundary tracking, set flags, profile)
     - 1,440
   * - Close engine gate (``u_gate_close``)
     - 1,141
   * - ``u_gate_chest``, ``u_gate_cp``
     - 164, 95
   * - Per set: slope sums, correlation sums, phase record, head, first
       record, profile results
     - 94, 88, 72, 30, 26, 19

Unit tests
----------

The testbench (``dv/tb/trk``) stands in for snp_seq, snp_fft and snp_chest. It
synthesizes the inputs of every slot from a channel (carrier offset, delay,
drift and a tapped delay profile) with the corrections that snp_seq would
apply, and runs the drift accumulator on ``trk_sco``. The loops are checked
against the injected values after a settling time. With ``+bitexact`` every
input is also replayed into the C model in the order snp_trk sees it, and
every report and record must match it bit for bit. Each case below runs as the
test ``trk_<case>`` and always with ``+bitexact``, for ``freq_integral``,
``timing_lock``, ``timing_alias``, ``hold``, ``hold_dmrs`` and ``record`` in a
second test ``trk_<case>_bitexact``.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test
     - Contents
   * - ``freq_lock``, ``freq_cp_only``
     - 3 kHz offset with ``FREQ_KP`` 0 and DMRS phase, and 2 kHz from the
       cyclic prefix alone. The residual must stay within 5 Hz (20 Hz without
       DMRS) from slot 10 on.
   * - ``freq_step``, ``freq_integral``
     - A -2.5 kHz step at slot 15, and -4 kHz with the integral path on.
   * - ``freq_ties``
     - DMRS in symbols 2, 5, 8 and 11, so three phase records tie on their
       distance.
   * - ``sco_lock``
     - 5 ppm drift. The drift rate must come within 0.5 ppm.
   * - ``sco_ramp``
     - 50 ppm drift from a fraction of 0.8 at the first boundary, with the
       grid ramp applied to every DMRS record and passed on
       ``grid_trk_ramp``. The drift rate must come within 0.5 ppm, and the
       residual delay of the first DMRS symbol must move by at most 0.01
       samples from one slot to the next after slot 20, so the rate does
       not alternate.
   * - ``timing_lock``, ``timing_alias``
     - A first path 17 samples late with a second path, and 9 samples early
       with copies 256 samples away. The residual delay must stay within the
       hysteresis plus half a sample.
   * - ``timing_comb4``, ``timing_comb6``
     - The profile of a type 1 comb (``delta`` 4, a path 7 samples late with
       copies every 128 samples) and of a type 2 comb (``delta`` 6, 20
       samples late with copies every 85.3 samples). The loop must take the
       path, not a copy.
   * - ``hold``, ``hold_dmrs``
     - Slots 12 to 15 with no input at all, and with correlation results but
       no DMRS. No report, or presence bits low, and held outputs.
   * - ``ds_class0`` to ``ds_class3``, ``ds_edge1``, ``ds_edge2``,
       ``ds_under1``
     - Two paths 1, 3, 6 and 12 samples apart, exactly on the class
       boundaries of 1 and 2 samples, and just below 1 sample. The class and
       the spread in the record are checked against a double-precision spread.
   * - ``record``
     - Every loop on, with the record fields checked.
   * - ``srst``, ``hwreset``, ``clear``
     - Soft and hardware reset in mid-slot, each followed by an input in its
       first cycle, and ``CLEAR``.
   * - ``sco_wrap``
     - 5 ppm drift, then delay measurements 16,385 and 16,388 slots after
       the reference, where the 14-bit slot count gives a gap of 1 and 4,
       and one 4 slots after the reference. The first two must leave the
       drift rate unchanged with its presence bit low and become the new
       reference, so that the slot after each updates, and the third must
       update. The testbench passes over each slot without input in a few
       cycles.
   * - ``sco_restart``
     - 5 ppm drift, then three restarts as ``CTRL.ENABLE`` low gives them.
       The boundaries stop for 40 nominal slots, for 3 nominal slots
       followed by three slots without input, and for none. Each time the
       slot count goes on by one and the next boundary carries
       ``seq_smp_restart``. The slot before each restart must update, the
       first delay measurement after it must leave the drift rate unchanged
       with its presence bit low, and the next must update.

Synthesis
---------

``make synth DESIGN=snp_trk`` gives the figures below before placement, with
the mapping buffers still in the netlist, and ``make place DESIGN=snp_trk``
gives them after placement and timing repair. Both were run at e17354b.
Hold is not repaired at the synthesis stage, and its failing hold paths end
at the profile RAM inputs.

.. list-table::
   :header-rows: 1

   * - Stage
     - Cells (buffers)
     - Registers
     - Area
     - Setup WNS, slow corner
     - Setup WNS, fast corner
   * - Synthesis
     - 74,727 (38,761)
     - 3,401
     - 0.959 mm2
     - -1.919 ns
     - 0.000 ns
   * - Placement
     - 42,006 (3,238)
     - 3,401
     - 0.591 mm2
     - -0.004 ns
     - 0.000 ns

Every failing setup path starts at ``seq_count``, with the input delay of
the constraints, and runs through the time into the slot. After placement
one path fails, to the ``trk_close_due`` output with its output delay
(-0.004 ns). Before placement the paths also end at the ``D`` of the
measurement sets and at ``cp_slot``. The clock-gate latches of the
measurement sets meet setup by borrowing time.
