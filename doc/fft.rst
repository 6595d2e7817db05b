FFT unit (snp_fft)
==================

snp_fft turns windows of the input buffer into 512-bin spectra for both
antennas, runs inverse transforms for snp_chest, and measures the cyclic-prefix
correlation of every data and SSB window for snp_trk. Search windows are
derotated on their way out of the input buffer, each at the frozen CFO of its
candidate. The arithmetic is the one in
the FFT section of :doc:`microarch`, and this page describes how the unit
carries it out and where it had to add rules of its own.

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

Pipeline
--------

The pipeline is a radix-2^2 single-path delay-feedback FFT. A token is one
complex sample of one antenna, and the two antennas alternate token by token,
so a frame is 1,024 tokens and every delay line holds twice the samples of
the one-antenna graph. Every stage advances on a valid token and not on the
clock, so a missing token is a bubble that changes nothing but timing.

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

The first delay line stores 16 bits per component, because the input and the
halved sum and difference of two inputs fit in 16 bits (the input clamp is
symmetric, at plus and minus 32,767). Every other value is 21 bits.

A rotator multiplies each component by a 16-bit twiddle with 14 fraction
bits. Every product is formed by two ``snp_mul``, one for the signed high
byte of the twiddle and one for the unsigned low byte, and the sum stage adds
the high products, shifted left by eight bits, to the low products. The sum
is exact, so the split changes no result. It keeps the first stage of each
multiplier down to five partial products, to meet the clock at the slow
corner. The cross products read copies of the twiddle registers, which
halves the load on each twiddle bit.

Each stage counts the frame position of the data at its input. The counter
starts at minus the delay of the stages in front of it, modulo 1,024, so every
stage sees position 0 when the first token of a frame arrives there. The
direction of a frame (forward or inverse) travels with its tokens, and each
delay stage keeps the direction of the previous frame for the tokens it still
sends out of it. The output of frame position ``p`` leaves 1,022 tokens after
its input, and the output stage counts positions from there.

The delay lines keep no data that matters between transforms, because the
pipeline is always flushed before it stops.

Delay lines
~~~~~~~~~~~

Every delay line is ``snp_fft_delay``, a circular array of flop words with a
write pointer and a head register. The butterfly always starts from the head
register and never behind a read select. The head holds the word written
one line length of shifts before the shift that uses it. A transform
reads and writes every line on every token, so the lines stay out of the
macros. A macro access costs 10 pJ or more, against about 1.5 pJ to load one
42-bit word of gated flops.

The five lines of 32 tokens and more are written and read in whole rows of
16 words (``SNP_FFT_DELAY_ROW``).

.. list-table::
   :header-rows: 1
   :widths: 25 35 40

   * - Register
     - Size
     - Loads
   * - Staging words
     - 15 words
     - The word under the pointer, through its own gate, on a shift that is
       not the last of a row
   * - Row array
     - Line length in rows of 16 words
     - The row under the pointer, through its own gate, on the last shift
       of the row. The 15 staging words and the input word are written
       together.
   * - Head
     - 1 word
     - The word after the pointer, selected in place from the row under the
       read select, on every shift
   * - Read select
     - One bit per row
     - Rotates on the shift in which the head takes the last word of a row

The row gates sit behind one write gate, which opens only on the last shift
of a row, so a row gate sees the clock once per 16 shifts. The read select is
one-hot so that each bit drives the AND gates of one row only, and the rows
are combined in a balanced OR tree.

For a line of ``L`` tokens, a row is read from ``L - 16`` to ``L - 1``
shifts after it was written, and the read select leaves it one shift before
it is written again. The row under the read select therefore never changes,
so the select tree switches once per row, and a line needs at least two rows
for this.

The lines of 16, 8, 4 and 2 tokens keep one gate per word, behind a single
row gate that the shift opens, and the head loads from a select of every
word. A shift register would clock every word of such a line on every token.

The bound checker asserts on every shift that the gate of the written
staging word or of the written row is open and no other is, that at most one
row is written in a cycle and only with the last word of a row, and that the
read select advances exactly when the write pointer is two words before the
end of a row and never in a row write.

The row size was chosen by the figures below, for all nine lines of a
transform of both antennas while tokens stream at one per cycle. A gate
counts as clocked when its clock input toggles. The select levels are those
of the row select and of the word select into the head, for the line of 512
tokens.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Figure
     - Rows of 16
     - Rows of 32
     - A gate per word
   * - Clock gates
     - 185
     - 234
     - 1,097
   * - Clock gates clocked per token
     - 127
     - 205
     - 185
   * - Bits clocked per token, words and heads
     - 924
     - 889
     - 736
   * - Flops in words, without heads
     - 40,804
     - 42,702
     - 37,804
   * - Select levels, row and word
     - 5 and 4
     - 4 and 5
     - 9

Rows of 16 need the fewest gates and flops, and their clock load is 2 %
below that of rows of 32, counting a clock gate at two thirds of a flop. A
word of a row line is clocked into a staging word and into its row before
the head takes it (the last word of a row goes straight into its row), so
all nine lines clock about a quarter more bits than with a gate per word.
In exchange the gates fall from 1,097 to 185, and the write pointer drives
only the enables of 15 staging gates and one row gate per row.

The pointer, its successor and the read select have the hardware reset
only. They move together and only on a shift, so the soft reset leaves them
alone.

Antenna order
~~~~~~~~~~~~~

The two antennas stay interleaved sample by sample. Sending one antenna
after the other would halve the delay storage, because every line would
hold the samples of one antenna only, and it was rejected on energy. The
figures are per transform of both antennas, for the delay lines as built
here.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Figure
     - Interleaved
     - One antenna after the other
   * - Delay line flops in words, without heads
     - 40,804
     - 21,272
   * - Delay line bits clocked per token, words and heads
     - 924
     - 884
   * - Delay line clock gates clocked per token, with heads
     - 127
     - 111
   * - Input buffer reads per transform
     - 512 + K
     - 1,024 + 2 K
   * - Energy of the extra buffer reads per slot
     - none
     - about 0.7 uJ
   * - Energy of the extra gates and bits per slot
     - about 30 nJ
     - none

A token is one sample of one antenna in both orders. The orders differ by
one line, which has rows when interleaved and a gate per word otherwise. The
order one antenna after the other must read every buffer word twice, once
per antenna, or keep the other antenna in a 512 x 32 store that gives back
the flops it saves. The 15 transforms of a full slot then add about 7,700
reads of 92 pJ, about 0.7 mW, against the 2.0 mW budget of the input buffer.
Interleaving also keeps both antennas of a bin next to each other, so
snp_grid writes a whole RE word per bin and the interface in
:doc:`interface` is unchanged. Its cost is area: about 19,500 flops and
their read selects, about 1.2 mm² at the 60 um² per register that the flop
lines add in the unit synthesis (see Synthesis), net of the macros they
replace. The flop counts come from the RTL (each line holds its length in
rows and words), the buffer energy from the typical Liberty of the 1024 x 64
macro, and the gate and bit counts from the row scheme above.

Clock gating
~~~~~~~~~~~~

Every register group wider than about 16 bits loads through its own
``snp_clk_gate``, with the enables below. The counters, valid bits, state
and the pointers stay on the unit clock with load enables.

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
   * - ``snp_fft_derotate``
     - Start phase, phase, increment, sine table output
     - Start phase step, request load or word pop, request load, word pop
   * - ``snp_fft_derotate``
     - Operands, antenna 1 hold, antenna 0 result
     - Word pop or antenna 1 load, word pop, antenna 0 product
   * - ``snp_fft_sched``
     - Copy of the head search request
     - Head changed and not yet copied
   * - ``snp_fft_derotate``
     - Clock of the eight ``snp_mul``
     - A word in either multiplier stage

``snp_mul`` has no enable of its own, so a unit that wants its multipliers
to hold feeds them a gated clock, open in the two cycles after an operand
load. The rotators and the correlator do that, and they hold the operand
registers between real multiplies.

The input buffer is two 1024 x 64 macros on ``snp_ram_1p``, selected by
address bit 10. An access enables only the macro that it addresses, the
wrapper clocks that macro only in the access cycle, the masks are tied high,
and the reader reads only words that it needs.

``fft_idle`` is high whenever no request is queued and no frame is in the
unit, so the unit gate closes between transforms.

While a transform streams one token per cycle, about 4,830 register bits
and 280 clock gate inputs are clocked per cycle.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Part
     - Bits per token
   * - Delay line words, rows and heads
     - 1,124
   * - Butterfly outputs
     - 385
   * - Rotators, of which multiplier stages about 1,620
     - 2,620
   * - Feeder, output word and queues
     - 250
   * - Unit clock (counters, valids, pointers, state)
     - 453

The rotator figure assumes the share of twiddles of one of each block size
(a quarter for block 512, five eighths for block 8). Before this structure
the 6,138 registers on the unit clock were clocked in every cycle of an open
gate, the lines of 8, 4 and 2 tokens moved 588 bits per token, the token
lines clocked their one-hot tokens, and the three long lines made one read
and one write of a two-port macro per token.

Internal width
~~~~~~~~~~~~~~

Every internal value is kept as 21-bit two's complement. The input stage
clamps each shifted component to plus or minus 32,767, so the complex
magnitude that enters is below 2^15.5. Each component of a value inside the
pipeline is a sum of inputs times twiddles of magnitude at most 1 + 2^-15,
halved once per scaling stage already passed, so after four unscaled stages
it stays below 2^19.5 plus the rounding errors, well inside 2^20. No
internal value can therefore wrap, whatever the input.

Output shift
~~~~~~~~~~~~

A symbol whose energy sits in a few bins (one or two RBs on an otherwise
empty carrier, or a tone) reaches bin magnitudes up to the sum of its input
magnitudes, far above what its time-domain peak suggests. The output stage
therefore picks its shift from a bound on the input and not from the peak.

The feeder accumulates ``B_a`` (see the FFT Output section of
:doc:`microarch`) from the clamped tokens of each antenna as they enter, so
the bound of a frame is complete with its last input token, dozens of cycles
before its first bin reaches the output stage. The shift ``s_a`` and the
exponent ``5 - u_a + s_a`` follow from it, and each bin leaves as
``sat(rne(v, s_a), 16)``.

The bound holds for every input, as follows. For a complex value with
``M = max(|re|, |im|)`` and ``m = min(|re|, |im|)``, ``(M + m/2)^2 =
M^2 + M m + m^2/4 >= M^2 + m^2`` because ``M >= 3m/4``, so
``|x| <= M + m/2`` and the sum ``S`` of the input magnitudes is at most
``B_a / 2``. Every bin of the exact DFT has ``|X_k| <= S``. The transform
result ``v`` differs from ``X_k / 32`` by at most the error bound of the
testbench (see Verification), ``32.55 + 1.73e-4 S / 32`` in magnitude.
The rule gives ``B_a < 511 * 2^(12 + s)``, so ``S / 32 < 32,704 * 2^s`` and

.. code-block:: text

   |v| / 2^s < 32,704 * 1.000173 + 32.55 / 2^s < 32,743 - 0.71

The rounding ``rne`` adds at most 0.71 to the magnitude, so every output
has magnitude below 32,743 and neither component reaches the 16-bit limit.
The grid factor has magnitude at most ``16,384.6 / 16,384``, so a rotated
component stays at or below 32,767 after its rounding and the grid does
not saturate either. With 16-bit inputs ``B_a`` is at most
``512 * 3 * 32,767``, below ``511 * 2^17``, so ``s_a = 5`` always
satisfies the rule.

The bound is pessimistic for wideband symbols. A full-allocation symbol gets
an output shift of 2 or 3, where its largest bin would have fitted with a
shift two smaller. To keep its SQNR, the input enters at twice the scale of
the peak rule alone (16 bits instead of 15, hence the 21-bit internal
width), and the output rounds half to even, which removes the bias of the
half-up rounding that would otherwise add to every bin. The SQNR of the
occupied bins against a double-precision DFT of the buffer samples, for 400
64QAM symbols on bins -150 to 149 with a time-domain RMS level spread from
300 to 6,000 per component, is:

.. list-table::
   :header-rows: 1

   * - Rule
     - Mean (dB)
     - 10th percentile (dB)
     - Minimum (dB)
   * - Peak rule (exponent ``6 - u``, 20 bits)
     - 69.11
     - 65.99
     - 63.79
   * - Bound rule (exponent ``5 - u + s``, 21 bits)
     - 69.39
     - 67.36
     - 64.10

The same run finds a saturated bin in 246 of 400 one- and two-RB symbols at
full scale under the peak rule, and none under the bound rule, where the
largest output magnitude over those symbols and over 2,560 full-scale tones
and square waves is 23,170.5. The figures come from
``python3 dv/tb/fft/fft_sqnr.py`` (also registered as the test
``fft_sqnr_study``), which carries its own fixed-point model of both rules.
Neither change is enough alone. In the same run the bound rule gives a mean
of 66.36 dB with the 15-bit input of the peak rule and 68.80 dB with
half-up output rounding, both below the peak rule.

Schedule
--------

snp_fe writes sample ``n`` at address ``n mod 2048`` whenever it wants the
port. The reader uses the other cycles, and a read that loses its cycle to a
write, or that meets ``seq_buf_sleep``, is held and retried. The reader has
twice the bandwidth that the pipeline takes (one word per two tokens), so
writes at the highest rate (one per 8 cycles) do not slow a transform.

A request with ``seq_fft_req_search`` low (a data or SSB window) enters the
data queue of four, and a search window enters the search queue of eight.
``fft_req_ready`` is the room of the queue that the presented request names,
so a full search queue never holds back a data request that is presented
instead, and the request must stay stable while it waits, as before.

The age of a head request is ``d = (seq_count[15:0] - start) mod 2^16``, and
the head of a queue is complete when ``512 <= d < 32768``. In the first cycle
in which the reader is free and the frame queue has room, the scheduler
starts the head data request if it is complete, else the head search request
if it is complete, its start phase is formed and no flush is running, else an
inverse stream. If the started request has ``d > 1536``, it is an overrun. An overrun frame goes through the
pipeline as 1,024 zero tokens without a buffer read, so its bins are exactly
zero. A value of ``d`` of 32,768 or more counts as a window that has not
started yet, and the request waits.

Because the last window sample is read at least 511 reads after the first
one, snp_fe must write sample ``n`` within 500 cycles after the counter
passes ``n``.

An inverse transform starts when ``chest_ifft_valid`` is high, the reader is
free and neither head forward request is complete. Forward requests win when
both are ready. The 512 words of the stream go through the
same word queue as buffer words, with a shift of 0.

An inverse stream holds the reader until its last word, so it delays the
forward request that completes while it runs. The worst moment for it to
start is one sample before a window completes: the forward request then
waits for the whole stream, which the pipeline takes at one word per two
cycles. With three full slots (14 forward requests each, strobes every 8
or every 10 cycles) and one such inverse stream per slot, the largest window
age at which a forward request starts is 613 samples (strobes every 8
cycles) and 638 samples (every 10 cycles), far below the overrun limit of
1,536 (tests ``fft_interleave8`` and ``fft_interleave10``). The scheduler
therefore needs no change for one inverse stream per slot, under one rule
for snp_chest: once it has sent the first word of a stream, it may hold
``chest_ifft_valid`` low for at most 4,096 cycles in total before the last
word. Those 4,096 cycles add at most 512 samples of age at one sample per 8
cycles, which still leaves a margin of more than 350 samples. The checker
asserts the rule (``a_inverse_pause``).

When a frame has entered the pipeline and the next frame is not in the frame
queue, the feeder flushes at once with a dummy frame of 1,024 zero tokens.
A flush always runs to its end, because the next frame must start at
position 0 of every stage. A request that becomes ready during a flush
therefore waits up to 1,024 cycles. When the next frame is queued in time,
its tokens follow the previous frame without a gap and push it out.

Search windows
--------------

A request with ``seq_fft_req_search`` high is a search window. Its words go
through ``snp_fft_derotate`` between the buffer read and the word queue, and
every other request reaches the word queue exactly as read (the checker
asserts it as ``a_plain_unrotated``). Input-buffer sample ``n`` of the window
(``n`` from 0 to 511, counted from ``seq_fft_req_start``) of both antennas is
turned by the phase

.. code-block:: text

   theta_n = ROT_INC * (ROT_OFFSET + n) mod 2^32
   p_n     = rnd(theta_n, 22) mod 1024
   y_re    = sat16(rnd(x_re cos(p_n) + x_im sin(p_n), 15))
   y_im    = sat16(rnd(x_im cos(p_n) - x_re sin(p_n), 15))

where ``ROT_INC`` is ``seq_fft_req_rot_inc``, ``ROT_OFFSET`` is
``seq_fft_req_rot_offset``, and ``cos`` and ``sin`` come from the 16-bit
table of ``snp_sincos``. This is the convention of the snp_fe NCO, so an
increment of ``cfo << 11`` removes a positive CFO of ``cfo`` in 2^-12
subcarrier spacings. The offset counts samples from the burst's PSS window,
so the four windows of a burst continue one phase. The input shift and clamp
of the feeder follow the derotation.

The start phase ``ROT_INC * ROT_OFFSET`` is formed once per request, by
shift and add over the 12 offset bits in the 12 cycles after the request
reaches the head of the search queue, and a search window does not start
before it is formed. The accumulator then adds ``ROT_INC`` once per word.
The two antennas of a word share one phase and pass through the multipliers
one after the other, so the derotator makes one complex product per antenna
sample. The start decision reads a registered copy of the head search
request, loaded in the cycle after the head changes, so that it does not run
through the read select of the eight queue words.

.. list-table::
   :header-rows: 1

   * - Word
     - Width
     - Reason
   * - Phase, increment and start phase
     - 32 bits
     - A step of 2^-32 cycles per sample is 1.8 mHz. The candidate CFO in
       NCO units (``cfo << 11``) and the NCO increment are exact in it, so
       the derotator adds no CFO bias.
   * - Table index
     - 10 bits
     - A phase error of at most pi/1024, zero mean.
   * - Sine and cosine
     - 16 bits, 15 fraction bits
     - The table of the snp_fe NCO.
   * - Samples and products
     - 16 x 16 bits, 32-bit products, 34-bit sums
     - Results rounded and saturated to the 16-bit buffer word.

.. list-table:: Multiplies per antenna sample
   :header-rows: 1

   * - Product
     - Operands
     - Count
   * - ``x_re cos``, ``x_im sin``, ``x_im cos``, ``x_re sin``
     - 16 x 16 bits, each as 16 x 9 (low byte, unsigned) and 16 x 8 (high
       byte) in two ``snp_mul`` with two pipeline stages, summed exactly
     - 4 (8 ``snp_mul``)
   * - ``ROT_INC * ROT_OFFSET``
     - 32 x 12 bits by shift and add
     - once per request

In ``fft_search8`` and ``fft_search10`` the derotated samples of 48 search
windows each are 55.0 dB above their difference from an exact rotation of
the buffer samples (``make test TESTS='fft_search8 fft_search10'``, commit
ea6f95e), and every sample lies within its bound of ``|x| (pi/1024 + 2^-14)
+ 0.6``. The search runs at -6 dB SNR, so the derotation loss is about
10^-6 dB. A sample of magnitude above 32,767 can saturate in the rotation, as
in the snp_fe NCO. A search window with an increment of 0 is multiplied by
32,767/32,768 and is not the identity.

The derotator reads one word per two cycles, the rate at which the pipeline
takes words, through an input queue of two words that the reader fills
between snp_fe writes. A search transform therefore holds the reader for
about 1,030 cycles and streams into the pipeline without gaps. A search
window produces no cyclic-prefix reads and no ``fft_cp_valid`` pulse, so
snp_trk never sees one, and ``seq_fft_req_adv`` is ignored for it.

A start queues the frame at once, so that the feeder does not flush, but the
reader waits until the derotator has drained the words of the request before
it. A search request then loads its start phase and increment and leaves the
search queue. The derotator is clocked only while a search word is inside it.

Data and SSB windows win over search windows at every start, and a search
window also waits while the feeder flushes. A search transform that has
started is not interrupted, so a data window that completes behind it waits
for one frame, as it waits for one flush without the search. The table
below come from ``make test TESTS='fft_search8 fft_search10'`` at commit
ea6f95e: three full slots of data windows, and three search bursts of four
candidates each (four candidates at one timing on symbols 2 to 5, four at
spread timings, four at one timing on symbols 8 to 11).

.. list-table::
   :header-rows: 1

   * - Figure
     - Strobes every 10 cycles, one inverse stream per slot
     - Strobes every 8 cycles
   * - Largest search window age at a start, samples (limit 1,536)
     - 1,008
     - 1,440
   * - Largest data window age at a start, samples
     - 606
     - 637
   * - Last output of a data window after its last sample, cycles
     - 3,045
     - 3,105

The search windows of four candidates at one timing and a data window take
five transforms of about 1,030 cycles in each symbol period. That fits a
symbol period of 5,480 cycles, so at the nominal strobe rate the backlog
stays near 500 samples past window completion. Sustained strobes every 8
cycles leave 4,384 cycles per symbol, so the backlog grows for four symbols
and reaches 928 samples past completion, 96 samples within the limit.
``fft_search8`` asserts a data latency of at most 3,200 cycles, the one flush
of 1,024 cycles ahead of a transform of 2,085 plus the drain of the
derotator.

Outputs and completion
----------------------

Bins leave in bit-reversed order, antenna 0 and then antenna 1 of each bin,
with ``fft_out_bin`` as the natural bin index and
``fft_out_exp = 5 - u_a + s_a``. An inverse frame carries
``fft_out_inverse``, exponent ``5 + s_a`` and zero bank, symbol and gain. ``fft_out_last`` marks the last output of every frame.

``fft_out_search`` is high on every output of a search window, which snp_grid
writes in the packed search layout, and ``fft_out_sym`` then carries the
search slot (0 to 15). ``fft_done_valid`` pulses exactly one cycle after
``fft_out_last`` of a forward request, including an overrun, and never for an
inverse transform, with ``fft_done_search`` high for a search window.
``fft_cp_valid`` pulses in the same cycle for a data or SSB window without
overrun, with the same bank and symbol. An overrun request and a search
window have no correlation result. Search windows and data windows complete
in the order of their start, not of their acceptance.

``fft_req_ready`` is low during hardware reset, in the first cycle after it
and while ``seq_srst`` is high. ``fft_ifft_ready`` is high only while an
inverse stream is being taken. The soft reset empties every queue, drops
every frame in the pipeline and sets the output stage back to wait for a new
first frame. The input buffer keeps its contents.

``fft_idle`` is registered. It is high when no request is queued, the reader
is idle, no frame is queued or in the feeder, no token is in the pipeline and
no output, completion or correlation pulse is pending.

Cyclic-prefix correlation
-------------------------

For a forward request with window start ``s``, symbol ``l`` and advance ``A``,
the number of early samples is ``K = max(0, CP(l) - A)``, with ``CP(l)`` 40
for symbols 0 and 7 and 36 otherwise. The early samples are
``x(s - K + j)`` for ``0 <= j < K``, and their late partners
``x(s - K + j + 512)`` are the last ``K`` samples of the window. With the
unshifted 16-bit buffer values of antenna ``a`` written as ``e = x_a(s - K + j)``
and ``t = x_a(s - K + j + 512)``, the unit reports

.. code-block:: text

   fft_cp_re = sum over a and j of  e_re * t_re + e_im * t_im
   fft_cp_im = sum over a and j of  e_im * t_re - e_re * t_im

as 40-bit signed values, exact, which is the sum of ``e * conj(t)``. With
``K = 0`` both sums are zero and are still reported.

Each early sample is read just before its late partner, so the correlator
holds one word and no extra buffer pass is needed. A request reads
``512 + K`` buffer words in total.

Measured performance
--------------------

The figures below come from the unit testbench, in cycles of the 76.8 MHz clock.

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
   * - Wait behind a running flush, at most
     - 1,024
   * - Wait of a data window behind a running search transform, at most
     - about 1,030

Synthesis
---------

With the search derotator, the search queue and its head copy (commit
6e7099e), ``make synth DESIGN=snp_fft NUM_CORES=2`` gives 323,176 cells
(163,931 buffers), 50,067 registers, two SRAM macros and 5.742 mm² before
placement. Every path of the derotator and of the search start meets the
slow corner. The one negative path (-0.359 ns) ends in the first stage of a
multiplier of ``u_rotate_8``, which met by 0.13 ns in the run of commit
816824f below, so the rotator margin stays thin. The other listed endpoints
are clock gate latches at zero slack, among them the phase gate of the
derotator, whose enable comes from the start decision. The first run of the
derotator (commit 7891a99), with 16 x 16 products and the start decision on
the read select of the search queue, failed by 4.954 ns on that select and by
0.607 ns in the first multiplier stage, which the registered head copy and
the byte split removed. The figures of this run are not in the table below, whose columns
were measured at older commits.

The figures below were measured by ``make synth DESIGN=snp_fft NUM_CORES=2``
at the 13.021 ns clock, before placement, for the macro delay lines with one
clock for the whole unit (commit 9794ca2), for the gated flop lines with a
gate per word (commit 31607e4), for the lines written in rows (commit
91af7e6), for the row lines read in place (commit 5b5a9b1) and for the
rotator products split over the twiddle halves on the row lines (commit
816824f). The two last changes were measured apart, and the unit with both
was not synthesized on its own. About half of the cells are buffers that
the flow inserts during mapping and removes again at floorplan.

.. list-table::
   :header-rows: 1

   * - Figure
     - Macro lines
     - Gated flop lines
     - Row lines
     - Rows read in place
     - Split products
   * - Cells (buffers)
     - 173,009 (89,596)
     - 256,797 (131,731)
     - 287,924 (146,676)
     - 281,567 (141,735)
     - 297,701 (152,252)
   * - Registers
     - 11,605
     - 45,098
     - 50,453
     - 47,248
     - 51,637
   * - SRAM macros
     - 6
     - 2
     - 2
     - 2
     - 2
   * - Area
     - 2.978 mm²
     - 4.989 mm²
     - 5.302 mm²
     - 5.078 mm²
     - 5.512 mm²
   * - Worst setup slack, slow and fast corners
     - 0.918 ns and 2.578 ns
     - -187.263 ns and -71.301 ns
     - -1.491 ns and 0.000 ns
     - -0.955 ns and 0.000 ns
     - -0.154 ns and 0.000 ns
   * - Failing setup endpoints, slow corner
     - 0
     - 260 in 19 groups
     - 37 in 17 groups
     - 36 in 15 groups
     - 16 in 9 groups

The flop lines add 33,493 registers and 2.01 mm², net of the four macros
that they replace. The failing paths of the flop lines start at the
successor pointer of the five longest lines, whose bits select among 512
words and drive up to 4,099 inputs as one unbuffered net (a single stage of
165 ns). Buffering that net is left to placement, so these figures do not
show whether the lines meet timing. One other path, through the first stage
of a rotator multiplier, is 0.348 ns short at the slow corner. Without head
registers the select, the butterfly and the fanout of the written data to
every word were one path, and 39,393 endpoints failed. Hold is not repaired
before placement, so hold slack is negative at the macro pins here.

The row lines add 5,355 registers and 0.31 mm² to the gated flop lines, for
the staging and output rows. The negative slack is in the first stage of
the rotator multipliers. In the lines only clock gate latches are listed,
at zero slack, among them the output row gate of each row line. Its enable
comes from the low bits of the successor pointer, which also select the
head word from the output row and make the longest stage in the lines
(7.1 ns, unbuffered).

Reading the rows in place removes the five output rows, 3,205 registers and
0.22 mm². The output row gates leave the list of latches at zero slack, and
every failing path starts in a rotator. The unit has not been placed since
the row lines.

Splitting the rotator products adds 1,184 registers and 0.21 mm². Every
rotator path now meets the slow corner, the worst with 0.13 ns of slack, so
the margin is thin. The one negative path left (-0.154 ns) ends in the first
stage of a multiplier of the cyclic-prefix correlator in ``snp_fft_cp``,
which starts from ``cp_early_im``. The other listed endpoints are clock gate
latches at zero slack, as before. Hold slack is negative only at the macro
pins. The unit has not been placed since the row lines.

Power
~~~~~

The unit netlist was measured by ``make power DESIGN=snp_fft`` on the
full-allocation slot, with the activity of ``u_fft`` in the top-level
testbench, before and after the rows were read in place. The figures are
at the typical corner, without the clock-tree estimate.

.. list-table::
   :header-rows: 1

   * - Figure
     - Row lines (6db6451)
     - Rows read in place (5b5a9b1)
   * - Power
     - 18.30 mW
     - 17.80 mW
   * - Flip-flops
     - 50,193
     - 46,993
   * - Register bits clocked per cycle
     - 802.7
     - 753.7

At 6db6451 the anonymous logic of the unit (butterfly adders, rotator
multipliers and all selects) takes 10.5 mW and the registers 7.6 mW, of
which 3.7 mW are in the rotators and twiddles and 2.7 mW in the delay lines.
The 258 clock gates take 0.25 mW and the two input buffer macros 0.20 mW.

Verification
------------

The testbench in ``dv/tb/fft`` writes samples at one sample per 8 to 10
cycles (a complex tone plus uniform noise per antenna, or a periodic
512-sample symbol with QAM on a chosen range of bins) and checks every frame
in three ways. It computes the output shift from its own copy of the input
bound and checks the exponent, and it compares each antenna with a
double-precision DFT of the shifted and clamped input, divided by
``32 * 2^s``. The error bound per component is

.. code-block:: text

   B = (46 * 0.7071 * (1 + 4 d) + 4.001 * d * sum |x(n)| / 32) / 2^s + (0.5 if s > 0)
   d = 0.7071 / 16384

where 46 is the sum over the rounding points of their gain to the output
(16, 8, 8, 4, 4, 2, 2, 1 and 1 for the nine stages and twiddle passes in
order), ``d`` bounds the twiddle quantization and 0.5 is the output
rounding. The RMS error of a frame must also stay below 2 LSB, and no output
may reach a magnitude of 32,743. With ``+bitexact`` every frame and its
output shift must match ``snp_model_fft`` exactly. The testbench also checks
the correlation sums against a direct sum over its own copy of the samples,
the completion pulses, the tags, the bin order and the number of buffer
reads.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Stimulus
   * - ``fft_forward``
     - Ten windows one symbol apart, some issued before they complete.
   * - ``fft_bitexact``
     - Shifts from two below to two above the peak rule, so that the input
       clamp acts, and three inverse streams, bit-exact.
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
       least 63.8 dB, the minimum of the peak rule in the study above. The
       run measures 69.24 dB mean and 67.57 dB minimum over 20 antenna
       transforms.
   * - ``fft_inverse``
     - Inverse streams with random gaps between forward requests, bit-exact.
   * - ``fft_interleave8``, ``fft_interleave10``
     - Three full slots with one inverse stream per slot, each starting one
       sample before a window completes, strobes every 8 or every 10 cycles,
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
     - The SQNR and saturation study of the output shift rule (see Output
       shift).
   * - ``fft_search8``, ``fft_search10``
     - Three full slots of data windows and 48 search windows in three
       bursts (see Search windows), strobes every 8 or every 10 cycles, one
       inverse stream per slot at 10, bit-exact. No overrun may occur, and at
       8 the last output of every data window must come within 3,200 cycles
       of its last sample.
   * - ``fft_search_overrun``
     - The same load with every third search window issued past the limit:
       zero bins, overrun and search flags, no correlation result.
   * - ``fft_search_srst``, ``fft_search_hwreset``
     - Two slots of data windows and the search bursts, with a soft or
       hardware reset while a search window is read and others wait, and a
       request that must be taken in the first cycle allowed.

For a search window the testbench derotates the buffer samples through
``snp_model_fft_derotate``, holds the result to an exact double-precision
rotation within the bound given in Search windows, and then checks the
frame against that input as above, bit-exact against ``snp_model_fft``
with ``+bitexact``. It matches data frames and search frames to their own
queues of accepted requests, because the two classes complete in the order
of their start.

The checkers in ``dv/sva/snp_fft_sva.sv`` cover the handshakes, the buffer
port, the antenna pairs, the frame length, the overrun and inverse outputs,
the output margin, the output shift queue, the pauses of an inverse stream,
the completion and correlation pulses, and idle. The checker bound into
``snp_fft_sched`` asserts the start priority, one start per cycle, that every
word of a data or SSB window reaches the word queue unchanged, and that
search words take the derotator and feed no correlation. The checker bound
into ``snp_fft_derotate`` asserts that a request starts only with its start
phase formed, that the multiplier gate stays open for both stages of both
antennas, that no derotator gate opens without a search word inside, and
that idle multiplier operands hold. Checkers bound into
``snp_fft_delay``, ``snp_fft_rotate``, ``snp_fft_cp`` and ``snp_fft_feed``
check that the written word of a delay line has its word and row gates
open and no other, that the multiplier gates stay open for both multiplier
stages, that idle multiplier operands hold, and that the accumulator gates
open for every term and for the soft reset.
