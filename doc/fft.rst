FFT unit (snp_fft)
==================

snp_fft turns windows of the input buffer into 512-bin spectra for both
antennas, runs inverse transforms for snp_chest, and measures the
cyclic-prefix correlation of every data and SSB window for snp_trk. Search
windows are derotated on their way out of the input buffer, each at the
frozen CFO of its candidate. The arithmetic (input shift, butterflies,
twiddles, output bound and shift) is defined in the FFT section of
:doc:`microarch`. This page describes how the unit carries it out and the
rules it adds.

Structure
---------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Module
     - Contents
   * - ``snp_fft_sched``
     - Input buffer (two banks of 1024 x 64 on ``snp_ram_1p``), request
       queues of four (data and SSB windows) and eight (search windows),
       start decision, buffer reader, word queue of four, frame queue of two.
   * - ``snp_fft_derotate``
     - Start phase of the head search request, input queue of two words,
       phase accumulator, sine table and eight ``snp_mul``.
   * - ``snp_fft_cp``
     - Cyclic-prefix correlator with four ``snp_mul`` and a result queue of
       four.
   * - ``snp_fft_feed``
     - Turns frames into pipeline tokens, applies the input shift and clamp,
       sums the input bound of each antenna, and starts the flush.
   * - ``snp_fft_bf``, ``snp_fft_delay``
     - Butterfly stage and its feedback delay line.
   * - ``snp_fft_rotate``, ``snp_fft_twiddle``
     - Twiddle multiply (eight ``snp_mul``) and the quarter-wave table that
       ``scripts/gen_twiddle.py`` generates.
   * - ``snp_fft_out``
     - Output position, bin order, output shift queue, rounding, exponent,
       completion and the correlation report.

Ports
-----

The handshake rules are given in the Internal interfaces section of
:doc:`microarch`.

.. list-table::
   :header-rows: 1
   :widths: 35 10 55

   * - Port
     - Width
     - Use
   * - ``clk``, ``clk_buf``, ``rst_n``, ``seq_srst``
     - 1
     - Unit clock, input buffer clock, hardware reset, soft reset.
   * - ``seq_count``
     - 64
     - Sample counter. The low 16 bits give the window age.
   * - ``seq_buf_sleep``
     - 1
     - Input buffer sleep. A read that meets it is held and retried.
   * - ``fe_buf_we``, ``fe_buf_addr``, ``fe_buf_wdata``
     - 1, 11, 64
     - Input buffer write from snp_fe, one sample of both antennas.
   * - ``seq_fft_req_valid``, ``fft_req_ready``
     - 1
     - Forward request handshake.
   * - ``seq_fft_req_start``
     - 16
     - Low bits of the first sample index of the window.
   * - ``seq_fft_req_bank``, ``seq_fft_req_sym``, ``seq_fft_req_gain``
     - 1, 4, 5
     - Tags passed to the outputs. A search window carries its search slot
       on ``seq_fft_req_sym``.
   * - ``seq_fft_req_shift0``, ``seq_fft_req_shift1``
     - 4 each
     - Input shift code ``u_a`` of each antenna.
   * - ``seq_fft_req_adv``
     - 6
     - Window advance ``A`` into the cyclic prefix. Ignored for a search
       window.
   * - ``seq_fft_req_search``
     - 1
     - Search window.
   * - ``seq_fft_req_late``
     - 1
     - Search window that is older than the input buffer holds, or that
       snp_seq has no full symbol record of (see :doc:`seq`). It is
       transformed at once as an overrun. Low on data and SSB requests.
   * - ``seq_fft_req_rot_inc``, ``seq_fft_req_rot_offset``
     - 32, 12
     - Derotation increment and sample offset of a search window.
   * - ``chest_ifft_valid``, ``fft_ifft_ready``, ``chest_ifft_data``,
       ``chest_ifft_last``
     - 1, 1, 64, 1
     - Inverse input stream, one pair word per transfer, ``last`` on the
       512th.
   * - ``fft_out_valid``, ``fft_out_bin``, ``fft_out_ant``
     - 1, 9, 1
     - Output strobe (no back-pressure), natural bin index, antenna.
   * - ``fft_out_re``, ``fft_out_im``, ``fft_out_exp``
     - 16, 16, 6
     - Output sample and its exponent.
   * - ``fft_out_bank``, ``fft_out_sym``, ``fft_out_gain``
     - 1, 4, 5
     - Tags of the request.
   * - ``fft_out_overrun``, ``fft_out_inverse``, ``fft_out_search``,
       ``fft_out_last``
     - 1 each
     - Frame flags. ``fft_out_last`` marks the last output of every frame.
   * - ``fft_done_valid``, ``fft_done_bank``, ``fft_done_sym``,
       ``fft_done_overrun``, ``fft_done_search``
     - 1, 1, 4, 1, 1
     - Completion of a forward request.
   * - ``fft_cp_valid``, ``fft_cp_bank``, ``fft_cp_sym``, ``fft_cp_re``,
       ``fft_cp_im``
     - 1, 1, 4, 40, 40
     - Cyclic-prefix correlation of a data or SSB window.
   * - ``fft_idle``
     - 1
     - Registered idle flag for the unit gate.

Pipeline
--------

The pipeline is a radix-2^2 single-path delay-feedback FFT. A token is one
complex sample of one antenna. The two antennas alternate token by token, so
a frame is 1,024 tokens and every delay line holds twice the samples of the
one-antenna graph. Every stage advances on a valid token and not on the
clock, and a missing token is a bubble that changes nothing but timing.

.. list-table::
   :header-rows: 1

   * - Stage
     - Operation
     - Delay line (tokens)
   * - ``u_bf_512a``
     - Halving butterfly, block 512
     - 512 x 32 bits
   * - ``u_bf_512b``
     - Butterfly with -j, block 512
     - 256 x 42 bits
   * - ``u_rotate_512``
     - Twiddles of block 512
     - none, 6 register stages
   * - ``u_bf_128a``
     - Halving butterfly, block 128
     - 128 x 42 bits
   * - ``u_bf_128b``, ``u_rotate_128``
     - Block 128
     - 64 x 42 bits
   * - ``u_bf_32a``, ``u_bf_32b``, ``u_rotate_32``
     - Block 32
     - 32 and 16 x 42 bits
   * - ``u_bf_8a``, ``u_bf_8b``, ``u_rotate_8``
     - Block 8
     - 8 and 4 x 42 bits
   * - ``u_bf_2``
     - Last halving butterfly
     - 2 x 42 bits

The first delay line stores 16 bits per component, because the clamped
input (plus or minus 32,767) and the halved sum and difference of two inputs
fit in 16 bits. Every other value is 21-bit two's complement. Each
component inside the pipeline is a sum of inputs times twiddles of
magnitude at most 1 + 2^-15, halved once per scaling stage passed, so after
four unscaled stages it stays below 2^19.5 plus rounding errors. No internal
value can wrap, whatever the input.

A rotator multiplies each component by a 16-bit twiddle with 14 fraction
bits. Each product is formed by two ``snp_mul``, one for the signed high
byte of the twiddle and one for the unsigned low byte, and the sum stage
adds the high products, shifted left by eight bits, to the low products.
The sum is exact. The split keeps the first stage of each multiplier to five
partial products so that it meets the slow corner. The cross products read
copies of the twiddle registers to halve the load on each twiddle bit.

Each stage counts the frame position of the data at its input. The counter
starts at minus the delay of the stages in front of it, modulo 1,024, so
every stage sees position 0 when the first token of a frame arrives. The
direction of a frame (forward or inverse) travels with its tokens, and each
delay stage keeps the direction of the previous frame for the tokens it
still sends out. The output of frame position ``p`` leaves 1,022 tokens
after its input. The delay lines keep no data that matters between
transforms, because the pipeline is always flushed before it stops.

Delay lines
~~~~~~~~~~~

Every delay line is ``snp_fft_delay``, a circular array of flop words with a
write pointer and a head register. The butterfly always starts from the head
register, which holds the word written one line length of shifts earlier.
The lines are flops rather than macros because a transform reads and writes
every line on every token. The antennas stay interleaved, so both antennas
of a bin leave next to each other and snp_grid writes a whole RE word per
bin.

The five lines of 32 tokens and more are written and read in rows of 16
words (``SNP_FFT_DELAY_ROW``).

.. list-table::
   :header-rows: 1
   :widths: 25 35 40

   * - Register
     - Size
     - Loads
   * - Staging words
     - 15 words
     - The word under the pointer, through its own gate, on a shift that is
       not the last of a row.
   * - Row array
     - Line length in rows of 16 words
     - The row under the pointer, through its own gate, on the last shift
       of the row. The 15 staging words and the input word are written
       together.
   * - Head
     - 1 word
     - The word after the pointer, selected in place from the row under the
       read select, on every shift.
   * - Read select
     - One bit per row
     - Rotates on the shift in which the head takes the last word of a row.

The row gates sit behind one write gate that opens only on the last shift
of a row. The read select is one-hot, and the rows are combined in a
balanced OR tree. For a line of ``L`` tokens a row is read from ``L - 16``
to ``L - 1`` shifts after it was written, and the read select leaves it one
shift before it is written again, so the row under the read select never
changes. A row line therefore needs at least two rows.

The lines of 16, 8, 4 and 2 tokens keep one gate per word behind a single
row gate that the shift opens, and the head loads from a select of every
word.

The pointer, its successor and the read select have the hardware reset
only. They move together and only on a shift, so the soft reset leaves them
alone.

Clock gating
~~~~~~~~~~~~

Every register group wider than about 16 bits loads through its own
``snp_clk_gate``. Counters, valid bits, state and pointers stay on the unit
clock with load enables.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Module
     - Group
     - Gate enable
   * - ``snp_fft_feed``
     - Frame description, token, bound stage, bound sums
     - Frame load, token emit, token valid, bound valid or soft reset
   * - ``snp_fft_bf``
     - Output stage
     - Input valid
   * - ``snp_fft_rotate``
     - Stage 1, stage 6
     - Stage valid
   * - ``snp_fft_rotate``
     - Bypass stages 2 to 5
     - Stage valid and a twiddle of one
   * - ``snp_fft_rotate``
     - Multiplier operands and twiddles, product sums
     - Stage valid and a real twiddle
   * - ``snp_fft_rotate``
     - Clock of the eight ``snp_mul``
     - A real twiddle in either multiplier stage
   * - ``snp_fft_cp``
     - Early word, antenna 1 samples, operands, terms, sums, result
     - Early read, late read, late read or antenna 1 issue, product valid,
       term valid or soft reset, last term
   * - ``snp_fft_cp``
     - Clock of the four ``snp_mul``
     - Any of the three cycles after a late read
   * - ``snp_fft_out``
     - Output word, completion and correlation report
     - Output emit, completion
   * - ``snp_fft_sched``
     - Request, frame and word queues
     - One gate per word in ``snp_fifo``
   * - ``snp_fft_sched``
     - Copy of the head search request
     - Head changed and not yet copied
   * - ``snp_fft_derotate``
     - Start phase, phase, increment, sine table output
     - Start phase step, request load or word pop, request load, word pop
   * - ``snp_fft_derotate``
     - Operands, antenna 1 hold, antenna 0 result
     - Word pop or antenna 1 load, word pop, antenna 0 product
   * - ``snp_fft_derotate``
     - Clock of the eight ``snp_mul``
     - A word in either multiplier stage

``snp_mul`` has no enable, so a unit that wants its multipliers to hold
feeds them a gated clock, open in the two cycles after an operand load, and
holds the operand registers between real multiplies.

The input buffer macros are selected by address bit 10. An access enables
only the macro it addresses, the wrapper clocks that macro only in the
access cycle, the masks are tied high, and the reader reads only words that
it needs.

Output shift
------------

A symbol whose energy sits in a few bins (one or two RBs on an otherwise
empty carrier, or a tone) reaches bin magnitudes up to the sum of its input
magnitudes, far above its time-domain peak. The output stage therefore
picks its shift from the input bound ``B_a`` of :doc:`microarch` and not
from the peak. The feeder accumulates ``B_a`` from the clamped tokens as
they enter, so the bound is complete with the last input token, well before
the first bin reaches the output stage.

The rule bounds every output below a magnitude of 32,743, so neither
component reaches the 16-bit limit and the grid rotation, whose factor has
magnitude at most ``16,384.6 / 16,384``, does not saturate either. The
proof uses ``|x| <= max + min/2`` per sample, so every DFT bin is at most
``B_a / 2``, plus the error bound of the testbench (see Verification). With
16-bit inputs ``B_a`` is below ``511 * 2^17``, so ``s_a = 5`` always
satisfies the rule.

The bound is pessimistic for wideband symbols, which get an output shift of
2 or 3. To keep their SQNR the input enters at 16 bits (hence the 21-bit
internal width) and the output rounds half to even. ``make test
TESTS=fft_sqnr_study`` runs ``dv/tb/fft/fft_sqnr.py``, which carries its own
fixed-point model of the rule, on 400 64QAM symbols on bins -150 to 149 with
a time-domain RMS level from 300 to 6,000 per component.

.. list-table::
   :header-rows: 1

   * - Result of ``fft_sqnr_study``
     - Value
   * - SQNR of the occupied bins, mean
     - 69.39 dB
   * - SQNR, 10th percentile
     - 67.36 dB
   * - SQNR, minimum
     - 64.10 dB
   * - Saturated bins in 400 one- and two-RB symbols at full scale
     - 0
   * - Largest output magnitude, those symbols and 2,560 full-scale tones
       and square waves
     - 23,170.5

Schedule
--------

snp_fe writes sample ``n`` at address ``n mod 2048`` whenever it wants the
port. The reader uses the other cycles, and a read that loses its cycle to a
write, or that meets ``seq_buf_sleep``, is held and retried. The reader has
twice the bandwidth the pipeline takes (one word per two tokens), so writes
at one per 8 cycles do not slow a transform.

A request with ``seq_fft_req_search`` low (a data or SSB window) enters the
data queue of four, and a search window enters the search queue of eight.
``fft_req_ready`` gives the room of the queue that the presented request
names, so a full search queue never holds back a data request. A request
must stay stable while it waits.

The age of a head request is ``d = (seq_count[15:0] - start) mod 2^16``. A
request is complete when ``512 <= d < 32768``, and a search request with
``seq_fft_req_late`` set is complete at once. In the first cycle in which the
reader is free and the frame queue has room, the scheduler starts, in this
order of priority:

1. the head data request, if it is complete,
2. the head search request, if it is complete, its start phase is formed and
   no flush is running,
3. an inverse stream, if ``chest_ifft_valid`` is high.

A started request with ``d > 1536``, or with ``seq_fft_req_late`` set, is an
overrun. It goes through the pipeline as 1,024 zero tokens without a buffer
read, so its bins are exactly zero. A value of ``d`` of 32,768 or more is a
window that has not started, and the request waits. Because the last window
sample is read at least 511 reads after the first, snp_fe must write sample
``n`` within 500 cycles after the counter passes ``n``.

The 16-bit age is exact while a request starts less than 32,768 samples
after its first sample. snp_seq requests a data or SSB window with the
symbol record that covers it, and a search window once it is complete, with
``seq_fft_req_late`` set if it is then more than 1,536 samples old or lacks
a record. A search
window can wait for snp_sss for several search periods, but it waits in
snp_seq, where its age is formed in 32 bits (see :doc:`seq`). Once accepted,
a request waits only for the requests ahead of it in its queue (at most
three data windows or seven search windows), for data windows, which start
first, and for one inverse stream or flush. That adds a few thousand samples
at most, so a request without ``seq_fft_req_late`` starts far less than
32,768 samples after its first sample.

The checkers ``a_data_age`` and ``a_search_age`` read ``d`` in the cycle in
which a request starts and assert that it is below 16,384 for every data or
SSB request and for every search request without ``seq_fft_req_late``. They
fire when such a request starts with ``16384 <= d < 32768``. They cannot see
an age that has wrapped past 65,536, because snp_fft holds only the low 16
bits of the start.

When a frame has entered the pipeline and the next frame is not in the
frame queue, the feeder flushes at once with 1,024 zero tokens. A flush
always runs to its end, because the next frame must start at position 0 of
every stage, so a request that becomes ready during a flush waits up to
1,024 cycles. A frame queued in time follows the previous one without a
gap.

Inverse streams
~~~~~~~~~~~~~~~

The 512 words of an inverse stream go through the word queue with a shift of
0. ``fft_ifft_ready`` is high only while a stream is being taken. A stream
holds the reader until its last word and the pipeline takes it at one word
per two cycles, so a forward request that completes one sample after the
stream starts waits for the whole stream. Once snp_chest has sent the first
word of a stream, it may hold ``chest_ifft_valid`` low for at most 4,096
cycles in total before the last word (checker ``a_inverse_pause``). At one
sample per 8 cycles this adds at most 512 samples of age.

With one such stream per slot, placed one sample before a window completes,
``fft_interleave8`` and ``fft_interleave10`` measure the largest window age
at a forward start as 613 samples (strobes every 8 cycles) and 638 samples
(every 10 cycles), against the overrun limit of 1,536.

Search windows
--------------

A search window's words go through ``snp_fft_derotate`` between the buffer
read and the word queue. Every other request reaches the word queue exactly
as read (checker ``a_plain_unrotated``). Buffer sample ``n`` of the window
(0 to 511, counted from ``seq_fft_req_start``) of both antennas is turned by
the phase

.. code-block:: text

   theta_n = ROT_INC * (ROT_OFFSET + n) mod 2^32
   p_n     = rnd(theta_n, 22) mod 1024
   y_re    = sat16(rnd(x_re cos(p_n) + x_im sin(p_n), 15))
   y_im    = sat16(rnd(x_im cos(p_n) - x_re sin(p_n), 15))

where ``ROT_INC`` is ``seq_fft_req_rot_inc``, ``ROT_OFFSET`` is
``seq_fft_req_rot_offset``, and ``cos`` and ``sin`` come from the 16-bit
table of ``snp_sincos``. This is the convention of the snp_fe NCO, so an
increment of ``cfo << 11`` removes a positive CFO of ``cfo`` in 2^-12
subcarrier spacings. The offset counts samples from the PSS window of the
burst, so the four windows of a burst continue one phase. The input shift
and clamp of the feeder follow the derotation.

.. list-table::
   :header-rows: 1

   * - Word
     - Width
   * - Phase, increment and start phase
     - 32 bits. The candidate CFO in NCO units and the NCO increment are
       exact in it, so the derotator adds no CFO bias.
   * - Table index
     - 10 bits, a phase error of at most pi/1024 with zero mean
   * - Sine and cosine
     - 16 bits with 15 fraction bits, the table of the snp_fe NCO
   * - Samples, products and sums
     - 16 x 16 bits, 32-bit products, 34-bit sums, rounded and saturated
       to the 16-bit buffer word

The start phase ``ROT_INC * ROT_OFFSET`` is formed by shift and add over the
12 offset bits in the 12 cycles after the request reaches the head of the
search queue, and the window does not start before it is formed. The
accumulator then adds ``ROT_INC`` once per word. The two antennas of a word
share one phase and pass through the multipliers one after the other. Each
of the four products per antenna sample is split, as in the rotators, into
a 16 x 9 (low byte, unsigned) and a 16 x 8 (high byte) ``snp_mul`` and
summed exactly. The start decision reads a registered copy of the head
search request, loaded in the cycle after the head changes.

The derotator reads one word per two cycles through an input queue of two
words, so a search transform holds the reader for about 1,030 cycles and
streams into the pipeline without gaps. A start queues the frame at once so
that the feeder does not flush, but the reader waits until the derotator
has drained the words of the request before it. The derotator is clocked
only while a search word is inside it.

A search window makes no cyclic-prefix reads and no ``fft_cp_valid`` pulse,
and ``seq_fft_req_adv`` is ignored for it. A sample of magnitude above
32,767 can saturate in the rotation, as in the snp_fe NCO. An increment of 0
multiplies the window by 32,767/32,768 and is not the identity.

A search transform that has started is not interrupted, so a data window
that completes behind it waits for one frame. The search windows of four
candidates at one timing and a data window take five transforms of about
1,030 cycles in each symbol period of 5,480 cycles at the nominal strobe
rate. ``make test TESTS='fft_search8 fft_search10'`` at commit ea6f95e runs
three full slots of data windows and three search bursts of four candidates
each (one timing on symbols 2 to 5, spread timings, one timing on symbols 8
to 11).

.. list-table::
   :header-rows: 1

   * - Result
     - Strobes every 10 cycles, one inverse stream per slot
     - Strobes every 8 cycles
   * - Largest search window age at a start, samples (limit 1,536)
     - 1,008
     - 1,440
   * - Largest data window age at a start, samples
     - 606
     - 637
   * - Last output of a data window after its last sample, cycles
       (limit 3,200)
     - 3,045
     - 3,105
   * - Derotated samples over their difference from an exact rotation
     - 55.0 dB
     - 55.0 dB

Every derotated sample lies within ``|x| (pi/1024 + 2^-14) + 0.6`` of an
exact rotation. The limit of 3,200 cycles is one flush of 1,024 cycles ahead
of a transform of 2,085 plus the drain of the derotator.

Outputs and completion
----------------------

Bins leave in bit-reversed order, antenna 0 then antenna 1 of each bin,
with ``fft_out_exp = 5 - u_a + s_a``. An inverse frame carries
``fft_out_inverse``, exponent ``5 + s_a`` and zero bank, symbol and gain.
A search window has ``fft_out_search`` high on every output, and
``fft_out_sym`` carries its search slot (0 to 15), which snp_grid writes in
the packed search layout.

``fft_done_valid`` pulses exactly one cycle after ``fft_out_last`` of a
forward request, including an overrun, and never for an inverse transform.
``fft_done_search`` is high for a search window. ``fft_cp_valid`` pulses in
the same cycle for a data or SSB window without overrun, with the same bank
and symbol. Search windows and data windows complete in the order of their
start, not of their acceptance.

``fft_idle`` is high when no request is queued, the reader is idle, no frame
is queued or in the feeder, no token is in the pipeline and no output,
completion or correlation pulse is pending. The unit gate closes on it
between transforms.

``fft_req_ready`` is low during hardware reset, in the first cycle after
it, and while ``seq_srst`` is high. The soft reset empties every queue,
drops every frame in the pipeline and sets the output stage back to wait
for a new first frame. The input buffer keeps its contents.

Cyclic-prefix correlation
-------------------------

For a forward request with window start ``s``, symbol ``l`` and advance
``A``, the number of early samples is ``K = max(0, CP(l) - A)``, with
``CP(l)`` 40 for symbols 0 and 7 and 36 otherwise. The early samples are
``x(s - K + j)`` for ``0 <= j < K``, and their late partners are the last
``K`` samples of the window. With the unshifted 16-bit buffer values of
antenna ``a`` written as ``e = x_a(s - K + j)`` and
``t = x_a(s - K + j + 512)``, the unit reports the exact sum of
``e * conj(t)`` as 40-bit signed values:

.. code-block:: text

   fft_cp_re = sum over a and j of  e_re * t_re + e_im * t_im
   fft_cp_im = sum over a and j of  e_im * t_re - e_re * t_im

With ``K = 0`` both sums are zero and are still reported. Each early sample
is read just before its late partner, so the correlator holds one word and
a request reads ``512 + K`` buffer words in total.

Results
-------

The unit testbench prints its latencies at the end of every test
(``make test TESTS='fft_*'``), in cycles of the 76.8 MHz clock.

.. list-table::
   :header-rows: 1

   * - Figure
     - Cycles
   * - Acceptance to first output, window complete, pipeline idle
     - 1,061
   * - Acceptance to last output, same case
     - 2,084
   * - Completion interval, requests back to back
     - 1,024

``make synth DESIGN=snp_fft NUM_CORES=2`` at commit 6e7099e, at the
13.021 ns clock before placement, gives the figures below. About half of the
cells are buffers that the flow inserts during mapping and removes at
floorplan. Hold is not repaired before placement, so hold slack is negative
at the macro pins.

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - Cells (buffers)
     - 323,176 (163,931)
   * - Registers
     - 50,067
   * - SRAM macros
     - 2
   * - Area
     - 5.742 mm²
   * - Worst setup slack, slow corner
     - -0.359 ns, in the first stage of a multiplier of ``u_rotate_8``

Every path of the derotator and the search start meets the slow corner. The
other listed endpoints are clock gate latches at zero slack, among them the
phase gate of the derotator. The rotator margin is thin. The unit has not
been placed in this form.

``make power DESIGN=snp_fft`` at commit 5b5a9b1, which precedes the split
rotator products and the derotator, measured 17.80 mW at the typical corner
without the clock-tree estimate, with the activity of ``u_fft`` on the
full-allocation slot of the top-level testbench. The netlist had 46,993
flip-flops and clocked 753.7 register bits per cycle.

Verification
------------

The testbench in ``dv/tb/fft`` writes samples at one sample per 8 to 10
cycles (a complex tone plus uniform noise per antenna, or a periodic
512-sample symbol with QAM on a chosen range of bins) and checks every
frame. It computes the output shift from its own copy of the input bound and
checks the exponent, and it compares each antenna with a double-precision
DFT of the shifted and clamped input, divided by ``32 * 2^s``. The error
bound per component is

.. code-block:: text

   B = (46 * 0.7071 * (1 + 4 d) + 4.001 * d * sum |x(n)| / 32) / 2^s + (0.5 if s > 0)
   d = 0.7071 / 16384

where 46 is the sum over the rounding points of their gain to the output
(16, 8, 8, 4, 4, 2, 2, 1 and 1 for the nine stages and twiddle passes in
order), ``d`` bounds the twiddle quantization and 0.5 is the output
rounding. The RMS error of a frame must stay below 2 LSB, and no output may
reach a magnitude of 32,743. With ``+bitexact`` every frame and its output
shift must match ``snp_model_fft`` exactly. The testbench also checks the
correlation sums against a direct sum, the completion pulses, the tags, the
bin order and the number of buffer reads.

For a search window the testbench derotates the buffer samples through
``snp_model_fft_derotate``, holds the result to an exact double-precision
rotation within the bound of Search windows, and checks the frame against
that input as above. It matches data frames and search frames to their own
queues of accepted requests, because the two classes complete in the order
of their start.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Stimulus
   * - ``fft_forward``
     - Ten windows one symbol apart, some issued before they complete.
   * - ``fft_bitexact``
     - Input shifts from two below to two above the code of the peak, so that
       the input clamp acts, and three inverse streams, bit-exact.
   * - ``fft_antennas``
     - A tone on one antenna and noise on the other, different shifts,
       then swapped.
   * - ``fft_narrow``
     - One RB on one antenna and two RBs on the other, each at full scale
       on an otherwise empty carrier, then swapped. No bin may saturate.
   * - ``fft_tone``
     - A full-scale tone on antenna 0 (at 45 degrees) and then on antenna
       1, with low noise on the other antenna.
   * - ``fft_sqnr``
     - Full allocation (64QAM on bins -150 to 149) at four levels. The SQNR
       of the occupied bins against a DFT of the buffer samples must be at
       least 63.8 dB. The run measures 69.24 dB mean and 67.57 dB minimum
       over 20 antenna transforms.
   * - ``fft_inverse``
     - Inverse streams with random gaps between forward requests, bit-exact.
   * - ``fft_interleave8``, ``fft_interleave10``
     - Three full slots with one inverse stream per slot, each starting one
       sample before a window completes, strobes every 8 or 10 cycles,
       bit-exact.
   * - ``fft_backtoback``
     - Bursts of six requests with complete windows, random gaps.
   * - ``fft_stall``
     - The same bursts with a write every 8 cycles.
   * - ``fft_overrun``
     - Requests issued past the limit between normal ones.
   * - ``fft_cp``
     - Every symbol with advances 0, 36, random and 37 to 40.
   * - ``fft_srst``, ``fft_hwreset``
     - Soft or hardware reset during a transform, with a request waiting in
       the reset that must be taken in the first cycle allowed.
   * - ``fft_random_1``, ``fft_random_2``
     - Random mix of symbols, bursts, late requests and inverse streams,
       bit-exact.
   * - ``fft_macro``
     - The random mix on the RAM macro simulation models.
   * - ``fft_sqnr_study``
     - The SQNR and saturation study of the output shift (see Output
       shift).
   * - ``fft_search8``, ``fft_search10``
     - Three full slots of data windows and 48 search windows in three
       bursts, strobes every 8 or 10 cycles, one inverse stream per slot at
       10, bit-exact. No overrun may occur, and at 8 the last output of
       every data window must come within 3,200 cycles of its last sample.
   * - ``fft_search_overrun``
     - The same load with every third search window issued past the limit.
       Bins must be zero, the overrun and search flags set, and no
       correlation result given.
   * - ``fft_search_late``
     - The same load with six search requests that carry
       ``seq_fft_req_late``, at ages of 100,000, 32,768 and 66,000 samples
       (16-bit ages of 34,464, 32,768 and 464) and of 600, 1,000 and 1,537,
       each followed by a search request in time. A late request must come
       out as an overrun without a buffer read, with its first output at
       most 2,200 cycles after its acceptance or the first output of the
       frame before it, whichever is later. The requests beside it must be
       bit-exact.
   * - ``fft_search_srst``, ``fft_search_hwreset``
     - Two slots of data windows and the search bursts, with a soft or
       hardware reset while a search window is read and others wait, and a
       request that must be taken in the first cycle allowed.

The checkers in ``dv/sva/snp_fft_sva.sv`` cover the handshakes, the buffer
port, the antenna pairs, the frame length, the overrun and inverse outputs,
the output margin, the output shift queue, the pauses of an inverse stream,
the completion and correlation pulses, and idle. Bound checkers assert the
following:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Bound into
     - Assertions
   * - ``snp_fft_sched``
     - Start priority, one start per cycle, the window age at a start
       (``a_data_age``, ``a_search_age``), every word of a data or SSB
       window reaches the word queue unchanged, and search words take the
       derotator and feed no correlation.
   * - ``snp_fft_derotate``
     - A request starts only with its start phase formed, the multiplier
       gate stays open for both stages of both antennas, no gate opens
       without a search word inside, and idle multiplier operands hold.
   * - ``snp_fft_delay``
     - The gate of the written staging word or row is open and no other,
       at most one row is written in a cycle and only with the last word of
       a row, and the read select advances exactly when the write pointer
       is two words before the end of a row and never in a row write.
   * - ``snp_fft_rotate``, ``snp_fft_cp``, ``snp_fft_feed``
     - The multiplier gates stay open for both multiplier stages, idle
       multiplier operands hold, and the accumulator gates open for every
       term and for the soft reset.
