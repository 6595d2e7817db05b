Tracking loops (snp_trk)
========================

snp_trk closes three loops around the receiver: a frequency-locked loop that
corrects the NCO, a sample-clock-offset estimate that feeds the drift
accumulator in snp_seq, and a timing loop that steps ``D`` and picks the
delay-spread class for snp_chest. Every input is a measurement of one slot.
snp_trk collects the measurements of slot ``n``, closes the slot at a fixed
time in slot ``n + 1``, runs the loop updates and reports the new outputs with
one ``trk_meas_valid`` pulse. snp_seq applies them at the boundary that starts
slot ``n + 2``.

All angles come from one time-shared CORDIC, and all multiplies from two
``snp_mul`` groups, one in the close engine and one in the delay-profile pass.
Notation follows the :doc:`microarch` page: ``rnd(x, k)`` rounds half up,
``sat(x, w)`` clamps to ``w`` signed bits and ``>>`` is an arithmetic shift.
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
   * - ``fft_out_re``, ``fft_out_im``
     - in
     - 16 each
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

The enables and gains are sampled when a slot closes, and ``PATH_THR`` when
a profile pass starts, so a change applies from the next close or pass on.
``TRK_CFG`` is not a shadow register.

Slots and attribution
---------------------

snp_trk keeps the slot count ``m`` and the sample count ``c_b =
seq_count[15:0]`` of the most recent boundary, and ``D`` of the current and
the previous slot (``D(m)`` and ``D(m - 1)``). Before the first boundary after
reset every input is dropped. The time into the current slot is
``t = (seq_count[15:0] - c_b) mod 2^16``.

Each input is assigned to a slot as follows.

Cyclic-prefix correlation
  Symbol ``l`` belongs to slot ``m`` when ``t >= U(l) + 476`` and to slot
  ``m - 1`` otherwise, where ``U(l) = offset(l) + CP(l)`` is the start of the
  useful part. A window of slot ``m`` cannot complete before ``U(l) + 476``
  (``A`` is at most 36). A result of slot ``m - 1`` arrives at most 1,776
  samples after its window start (the overrun limit of 1,536 samples plus
  the pipeline), which is more than 5,000 samples before that point. The
  result also marks its bank as holding that slot.

DMRS record
  The record belongs to the slot that its bank was last marked with by a
  correlation result. A record for a bank that no correlation result has
  marked since the soft reset is dropped.

Inverse transform
  The transform belongs to the slot of the most recent DMRS record before its
  first output, not counting dropped records for unmarked banks. snp_chest
  streams the LS values of a symbol only after it has measured the symbol,
  and the inverse FFT takes at least 1,024 cycles, so the record always comes
  first. The profile is used only if its slot is still open when the read
  pass ends, about 600 cycles after the last output.

An input is used only when its slot is ``m`` or ``m - 1`` and its slot has
not closed. The slot of parity ``s mod 2`` owns one of two measurement sets.
Slot ``n`` closes when ``t`` first reaches 4,096 while ``m = n + 1``. An input
for slot ``n`` after that is dropped. In every schedule that snp_seq admits,
the last correlation result of slot ``n`` arrives at most 1,536 + 240
samples after the window start of symbol 13, that is, before
``b(n + 1) + 1,400``. The DMRS records and the inverse transform follow
within the measurement time of snp_chest, estimated at under 1,500 samples
more when the DMRS lies in symbols 12 and 13, so the 4,096 samples leave a
margin. A late PDSCH (``K0 = 0``) that is measured as a backlog after the
close contributes nothing.

A slot that receives no input is never opened and gets no report, which
snp_seq treats like a report with every presence bit low. The report of slot
``n`` leaves at most 200 cycles after the close, so at ``b(n + 1) + 4,116``
samples at the latest, and the boundary that starts slot ``n + 2`` is at
least 7,552 samples after ``b(n + 1)`` (a ``D`` step of at most -127 and one
drift step).

Per slot the set holds:

* ``C = (Cre, Cim)``, the sum of every correlation result of the slot (44
  bits each), and a flag that one arrived.
* ``P = (Pre, Pim)``, the sum of ``chest_trk_freq`` over the slot's DMRS
  records (36 bits each), the ``delta`` and the ramp ``rho1`` of the first
  record, the ramp ``rhoL`` of the last record, and a flag.
* The time sum, symbol and distance of one DMRS record with
  ``chest_trk_time_valid``: the one with the largest distance, the first one
  on a tie.
* The delay-profile results of the last inverse transform of the slot.

Clock and idle
--------------

The snp_trk gate opens per measurement. Its enable in snp_top is the
``seq_gate_trk`` request of snp_seq, every ``seq_smp_boundary`` and
``trk_close_due``. snp_seq opens the gate for ``fft_cp_valid``, an inverse
``fft_out_valid``, ``chest_trk_valid``, ``cfg_trk_clear``, the soft reset
and while ``trk_idle`` is low.

``trk_idle`` is registered. It is low from the cycle after an input until
the input has been written into its measurement set, while the profile
pipeline, its read pass or the close engine runs, and while a report is
pending. An open measurement set holds no work in flight, so the gate is
closed between the inputs of a slot and between the last input and the
close. The close time is decoded from the live ``seq_count``, and
``trk_close_due`` opens the gate in the cycle in which ``t`` first reaches
4,096, which is the cycle in which an always-open unit would start the
close. The report therefore comes in the same cycle as with gating off.

Every boundary is clocked, also while snp_seq holds snp_trk for DRX sleep or
for its wake lead, because the slot count, ``c_b``, the sampled ``D`` values
and the boundary samples of ``F`` advance at each one. The wake lead of
snp_trk in ``DRX_LEAD1`` therefore has no effect on its gate.

The time ``t`` is formed from ``seq_count`` in every cycle rather than kept
in a register, which would still hold the value of its last clocked cycle
when the next input arrives. For the same reason an input for slot ``m - 1``
is dropped whenever ``t`` is 4,096 or more, also before the close of that
slot has been recorded.

Inside the unit the registered correlation and DMRS inputs load through
gates of their own, opened by ``fft_cp_valid`` and ``chest_trk_valid``.
Each measurement set has six gated groups, each clocked only in the cycles
that write it: slot and ``D``, the correlation sums, the slope sums with the
last ramp, the ``delta`` and ramp of the first record, the phase record and
the profile results. The close engine, with the CORDIC, its multiplier and
the loop state, runs on its own gate (``u_gate_close``), which is open while
a close starts or runs, for a report, a boundary, ``CLEAR`` and the soft
reset.

The proofs of ``dv/formal`` (harness ``trk``) show that ``trk_idle`` is low
whenever an input, a profile pass or a close is in flight, and that no
control or loop register changes in a cycle in which the unit gate or the
close gate is closed.

In the full-allocation slot of ``top_power_full`` (76,800 cycles from
sample 8,704) the unit gate is open in 1,753 cycles (2.3 %), the close gate
in 92, and snp_trk clocks 34 register bits per cycle on average, of which
the registers on the unit clock take 33. You can
count the edges of every snp_trk gate in any top-level test by adding
``+trk_activity=<first sample>`` and optionally
``+trk_activity_samples=<n>`` (7,680 by default). The counts are printed at
the end of the run. Multiply them by the register bits of each clock, which
are listed below.

.. list-table::
   :header-rows: 1
   :widths: 50 25

   * - Clock
     - Register bits
   * - Unit clock (boundary tracking, set flags, profile)
     - 1,439
   * - Close engine gate (``u_gate_close``)
     - 1,152
   * - ``u_gate_chest``, ``u_gate_cp``
     - 164, 95
   * - Per set: slope sums, correlation sums, phase record, head, first
       record, profile results
     - 94, 88, 72, 30, 26, 19

The soft reset empties both measurement sets, the bank marks and the profile
pass, and cancels a close. It keeps the loop state, the drift reference, the
slot count and the sampled ``D`` values. The loop state is cleared only by
``CLEAR`` and by the hardware reset.

CORDIC
------

The CORDIC takes a complex value ``(x, y)`` of 44 signed bits and returns its
angle ``a`` as a 20-bit signed value in units of 2^-20 turn (``-2^19`` is
minus a half turn).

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
The magnitude is not used, so the CORDIC gain needs no correction. One angle
takes 22 cycles.

Frequency loop
--------------

The loop state is ``F`` and the integral ``V``, 32-bit signed, and two
copies of ``F`` taken at boundaries: at each boundary ``Fe1`` takes the value
of ``Fe0`` and ``Fe0`` takes ``F``. When slot ``n`` closes, ``Fe1`` is the
``F`` of the latest report for a slot at or before ``n - 2``, which is the
correction that snp_fe applied during slot ``n``.

Cyclic prefix
  With a residual offset ``f`` in turns per sample, the correlation has the
  angle ``-512 f``. With ``a_cp`` the angle of ``C``, the error in NCO units
  is ``e_cp = -8 a_cp``. It is zero when the slot has no correlation result.

DMRS phase
  The time sum of symbol ``l`` at distance ``k`` has the angle ``f Delta``,
  with ``Delta = U(l) - U(l - k)`` in samples. The record is used only when
  ``1 <= k <= l``. With ``a_t`` its angle:

  .. code-block:: text

     pred = rnd(e_cp * Delta, 12)
     w    = wrap(a_t - pred, 20)
     e_dm = e_cp + rnd(w * R(k), 16)

  where ``R(k) = round(2^28 * 14 / (7680 k))``: 489335, 244668, 163112,
  122334, 97867, 81556, 69905, 61167, 54371, 48934, 44485, 40778, 37641
  for ``k`` = 1 to 13. The cyclic prefix resolves the offset within half a
  subcarrier, and the DMRS phase refines it within its own unambiguous
  range around that value. ``R`` uses the mean symbol length, so the
  refinement has a gain error below 0.8 %, which the loop absorbs.

Update
  The slot's error is ``e = e_dm`` when a DMRS record is used, else
  ``e_cp`` when a correlation result arrived. Otherwise, or with
  ``FREQ`` low, the frequency presence bit is low and ``F`` and ``V`` hold.

  .. code-block:: text

     ec = sat(e - (F - Fe1), 32)
     V  = sat(V + rnd(ec, ki), 32)      only when FREQ_KI is not 0
     F  = sat(F + rnd(ec, kp) + V, 32)

  The sum in the last line is formed in 34 bits before the clamp. The
  term ``F - Fe1`` removes the correction already decided but not yet
  applied, because a report takes effect two slots after its measurement.
  With ``kp = 0`` and the integral off, the loop corrects the whole error in
  one report.

Accuracy
  With a PDSCH job in every slot, DMRS in two symbols, ``FREQ_KP`` 1 and
  30 dB SNR, the loop brings a residual offset of 2 % of a subcarrier
  spacing (300 Hz, what the search may leave) to within 5 Hz in eight slots,
  from the slot in which the offset appears, and holds it there.

Sample-clock offset
-------------------

A delay of ``tau`` samples rotates subcarrier ``k`` by ``-2 pi k tau / 512``,
so the angle ``a_p`` of ``P`` gives the delay of slot ``n`` in 2^-16 samples:

.. code-block:: text

   tau  = -rnd(a_p * Q(delta), 10)
   rho  = rnd(rho1 + rhoL, 1)
   tabs = tau + rho + 65536 * D(n)

with ``Q(delta) = round(2^15 / delta)``: 32768, 16384, 10923, 8192, 6554,
5461 for ``delta`` = 1 to 6. A slot whose ``delta`` is 0 or above 6, or that
has no DMRS record, has no delay measurement. snp_grid has already removed
the ramp of each symbol, so ``tau`` is the residual delay against the drift
applied so far, and adding the ramp back makes ``tabs`` the delay against
the nominal slot start. ``P`` averages the residuals of all DMRS symbols of
the slot, which differ while the applied rate is wrong, so the ramp added
back is the one at the middle of the DMRS symbols, ``rho``. The ramp is
linear in time within a slot, so ``rho`` is the mean ramp of the records
when the DMRS symbols are evenly spaced (2 and 11, or 2, 5, 8 and 11). The
ramp of the first record alone would bias every rate measured while the
applied rate is still moving. The rate below therefore integrates the
residual: a rate that matches the drift leaves ``tau`` constant and is kept,
and an error adds its residual slope to the rate already applied. Reporting
the residual slope itself as the rate would make the applied rate alternate
between the drift and zero. ``tabs`` is 34 bits, so whole-sample moves of
``D`` by the timing loop or the drift accumulator do not appear as drift.

The reference is the ``tabs`` and slot count ``nr`` of the latest slot with a
delay measurement. With ``gap = (n - nr) mod 2^14`` from 1 to 4:

.. code-block:: text

   dt  = sat(tabs - tabs_ref, 24)
   r   = rnd(dt * M(gap), 16)
   sco = sat(sco + rnd(r - sco, ks), 32)

with ``M(gap) = round(2^32 / (7680 gap))``: 559241, 279620, 186414, 139810.
The sample-clock presence bit is then high if ``SCO`` is set, and ``sco``
updates only then. A delay measurement always becomes the new reference,
also when ``SCO`` is low or the gap is out of range.

Delay profile
-------------

Power
  Each inverse output ``(re, im)`` of antenna ``a`` gives ``re^2 + im^2``.
  Antenna 1 of a bin follows antenna 0, and the bin's power ``p`` is the sum
  over both (33 bits). It is stored at address ``fft_out_bin`` of the 512 x
  16 RAM as ``pack(p)``: for ``p < 2048`` the word is ``p``; otherwise, with
  ``j`` the position of the leading one of ``p``, the word is ``(j - 10) *
  2048 + (p >> (j - 10))``. The value of a word ``w`` is ``val(w) =
  (w mod 2048) << (w >> 11)``. Packing keeps the order of the powers, so
  a larger word never has a smaller value. The RAM is awake from the first
  inverse output to the end of the read pass, and asleep otherwise or while
  ``seq_ram_sleep_trk`` is high.

Folding
  Bins ``j`` and ``j + 256`` (``0 <= j < 256``) are added:
  ``q(j) = val(w(j)) + val(w(j + 256))``. Index ``j`` is the delay ``d = j``
  for ``j < 128`` and ``d = j - 256`` otherwise. The peak ``pk`` is the
  largest ``q(j)``. Because bins ``j`` and ``j + 256`` leave the FFT one
  after the other, ``pk`` is found as the words are written.

Delay range
  snp_chest streams one LS value every ``delta`` subcarriers (see
  :doc:`chest`), so the profile repeats every ``512 / delta`` samples, and a
  path at ``d`` also appears at ``d`` minus that period. The first path and
  the spread are therefore searched only in the delays that one period
  covers, from ``d_lo`` to ``d_hi``. The ``delta`` is that of the latest DMRS
  record before the transform's first output.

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

  A channel whose paths span more than one period cannot be told from its
  copies. At 7.68 Msps this is 16.7 us for type 1 and 11.1 us for type 2,
  far longer than the cyclic prefix.

First path
  With ``pk = 0`` the slot has no profile. Otherwise the threshold is
  ``thr = pk >> kthr``, and the first path ``d_f`` is the smallest delay
  ``d`` from ``d_lo`` to ``d_hi`` with ``q >= thr``. When no delay in the
  range reaches ``thr`` the slot has no profile either. The read pass reads
  the RAM once in delay order from -128 to 127, 512 reads, two per delay,
  and ignores the delays outside the range.

Delay spread
  With ``s = max(0, jp - 11)``, where ``jp`` is the leading-one position of
  ``pk``, each delay ``d`` from ``d_f`` to ``min(d_f + 31, d_hi)`` with
  ``q >= thr`` contributes ``v = q >> s`` (at most 4095) with ``r = d - d_f``:

  .. code-block:: text

     S0 = sum v,   S1 = sum v r,   S2 = sum v r^2
     X  = S0 S2 - S1^2

  The RMS delay spread in 1/16 sample, ``sd``, is the largest integer from 0
  to 511 with ``(sd S0)^2 <= 256 X``, found bit by bit from bit 8 down.

Classes
  The delay-spread class is 0 for ``sd < 16`` (below 1 sample, 130 ns at
  7.68 Msps), 1 for ``sd < 32`` (2 samples), 2 for ``sd < 64`` (4 samples)
  and 3 otherwise.

Timing loop
  The profile of slot ``n`` was taken with ``D(n)``, sampled at the boundary
  that started slot ``n``. When slot ``n`` closes, ``seq_timing_d`` holds
  ``D(n + 2)``, which already contains every step reported up to slot
  ``n - 1`` and every drift step up to that boundary, so the error left is

  .. code-block:: text

     e = d_f + rnd(rho1, 16) - (D(n + 2) - D(n))     (16-bit, saturated)
     step = 0                              if |e| <= h
     step = sat(rnd(e, kt), 8)             otherwise

  The target position is zero. snp_chest rotates the LS values by ``A``
  before the stream, so a first path at the start of the useful part gives
  ``d_f = 0``. The LS values come from the grid after the ramp ``rho1`` of
  the slot's first DMRS symbol, so ``d_f`` is counted from
  ``D(n) + rho1``, and the error adds ``rho1`` back in whole samples (zero
  when the slot has no DMRS record). Without it, every drift move already in ``D(n + 2)``
  would count as an error of one sample.

The timing presence bit is high when the slot has a profile and ``TIMING`` or
``DS_CLASS`` is set. ``trk_timing_step`` is ``step`` with ``TIMING`` set and
zero otherwise. With the timing presence bit low it keeps its last value,
which snp_seq must not apply. ``trk_ds_class`` takes the slot's class only with
``DS_CLASS`` set and holds otherwise. A second inverse transform of one slot
replaces the profile of the first. The read pass takes about 600 cycles
after the last inverse output. An inverse transform whose first output comes
before the pass has ended cancels it, and the earlier profile is lost.

Report and record
-----------------

When slot ``n`` closes, the close engine computes the angles of ``C``, the
time sum and ``P`` (when present), runs the three updates above in the order
frequency, sample clock, timing, and then pulses ``trk_meas_valid`` for one
cycle with the new outputs. ``trk_meas_freq`` and ``trk_meas_sco`` are the
presence bits above. With ``RECORD`` set, ``trk_rec_valid`` pulses in the
same cycle with this record:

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
the delay reference in the cycle after the pulse. A ``CLEAR`` that comes while
a close runs is held and applied in the cycle after that close's report, so
the report still carries the updated values.

Unit tests
----------

The testbench (``dv/tb/trk``) stands in for snp_seq, snp_fft and snp_chest.
It keeps the channel (carrier offset, delay, drift and a tapped delay
profile), synthesizes the correlation sums, DMRS records and inverse outputs
of every slot from the offset and delay left after the corrections that
snp_seq would apply two slots after each report, and runs the drift
accumulator on ``trk_sco``. The loops are checked against the injected
values after a settling time. With ``+bitexact`` every input is also
replayed into the C model in the order snp_trk sees it, and every report and
record must match the model bit for bit.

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

The tests that exercise the integral shift or a timing step also run a
second time with ``+bitexact``, and the two comb tests run with it only.

Synthesis
---------

``make synth DESIGN=snp_trk`` gives the figures below, before placement and
with the flow's mapping buffers still in the netlist. Hold is not repaired
at this stage, and the failing hold paths end at the profile RAM inputs.

.. list-table::
   :header-rows: 1

   * - Cells (buffers)
     - Registers
     - Area
     - Setup WNS, slow corner
     - Setup WNS, fast corner
   * - 78,499 (41,007)
     - 3,297
     - 0.980 mm2
     - +0.398 ns
     - +2.481 ns

The worst setup path at the slow corner runs from ``seq_timing_d``, with
the input delay of the constraints, to the registered timing error.

Structure
---------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Module
     - Contents
   * - ``snp_trk``
     - Boundary tracking, attribution, the two measurement sets, idle.
   * - ``snp_trk_profile``
     - Power, packing, the delay-profile RAM on ``snp_ram_1p``, peak, read
       pass, moments and the bit-serial spread.
   * - ``snp_trk_close``
     - Close engine: angle sequence, the three loop updates, report and
       record.
   * - ``snp_trk_cordic``
     - The vectoring CORDIC.
