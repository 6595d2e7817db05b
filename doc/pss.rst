PSS correlator and candidate tracker (snp_pss)
==============================================

snp_pss finds the PSS of up to four cells during a cell search. It takes the
search tap of snp_fe (both antennas after IQ correction, before the NCO),
filters and decimates it to 1.92 Msps, quantizes it to 3 bits and correlates
it with the three PSS roots under five frequency hypotheses. Peaks of the
noise-normalized correlation power enter a track list of 32 entries, which
follows each peak from period to period and sums its power. At every period
end the four best entries are chosen again as the candidate table for snp_seq
and snp_sss. This page gives the arithmetic bit for bit, so that you can
build a model that matches the unit exactly. Notation (``>>``, ``rnd``,
``sat``) is that of :doc:`microarch`, and ``clamp(x, a, b)`` limits ``x`` to
``a`` to ``b``.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Module
     - Function
   * - ``snp_pss``
     - Burst marker, search start and stop, idle
   * - ``snp_pss_decim``
     - Tap queue, 41-tap filter with decimation by 4, 3-bit quantizer with
       its block scale, decimated-sample FIFO
   * - ``snp_pss_corr``
     - 128-sample window, window energy, segment sums, hypothesis rotations
       summed per half window
   * - ``snp_pss_power``
     - Correlation power and half-window product per root and hypothesis
   * - ``snp_pss_peak``
     - Best hypothesis per root, history of seven positions, peak test,
       challenger list
   * - ``snp_pss_table``, ``snp_pss_list``
     - Track list storage and its read ports
   * - ``snp_pss_measure``
     - Walk of the track list and measurement of each entry
   * - ``snp_pss_merge``
     - End-of-period fold, new peaks, sort, join and window reach
   * - ``snp_pss_select``, ``snp_pss_cordic``, ``snp_pss_publish``
     - Candidate selection, CFO and publication

``scripts/gen_pss_tables.py`` generates the constant tables
(``snp_pss_taps.v``, ``snp_pss_ref.v``, ``snp_pss_atan.v``), whose values
are repeated below. The unit has no RAM. The track list (32 x 170 bits), the
filter line (41 x 64 bits) and the window (128 x 12 bits) are flops, so the
pss bit of ``seq_ram_sleep`` has nothing to put to sleep.

Ports
-----

Entry ``c`` of a candidate bus is in bits ``[w c + w - 1 : w c]``.

.. list-table::
   :header-rows: 1
   :widths: 28 6 12 54

   * - Port
     - Dir
     - Width
     - Function
   * - ``clk``, ``rst_n``, ``seq_srst``
     - in
     - 1
     - Gated clock, reset, soft reset
   * - ``seq_smp_valid``
     - in
     - 1
     - Accepted sample, qualifies ``seq_search_burst``
   * - ``fe_pss_valid``, ``fe_pss_data``
     - in
     - 1, 64
     - Search tap, one per accepted sample, in the pair-word layout
   * - ``seq_search_run``, ``seq_search_end``
     - in
     - 1
     - High from the dispatch of a SEARCH job to its end, end pulse
   * - ``seq_search_burst``, ``seq_search_burst_num``
     - in
     - 1, 4
     - First sample of a period, its number (0 for the first)
   * - ``seq_cand_lock``
     - in
     - 4
     - Bit ``c`` freezes the published fields of candidate ``c``, tied to 0
       in snp_top
   * - ``cfg_search_threshold``
     - in
     - 8
     - ``SEARCH_CFG.THRESHOLD``
   * - ``pss_cand_valid``, ``pss_cand_timing``, ``pss_cand_root``,
       ``pss_cand_cfo``, ``pss_cand_metric``, ``pss_cand_gen``
     - out
     - 4 x (1, 21, 2, 16, 16, 4)
     - Candidate table
   * - ``pss_cand_fresh``
     - out
     - 4
     - Bit ``c`` high in the cycle after entry ``c`` may have changed, left
       open in snp_top
   * - ``pss_best``
     - out
     - 2
     - Candidate of the highest rank
   * - ``pss_period_done``
     - out
     - 1
     - The table of the period that just ended is final
   * - ``pss_idle``
     - out
     - 1
     - No search running, nothing inside, nothing to publish

Periods
-------

``seq_search_burst`` is high in the cycle of ``seq_smp_valid`` of the
period's first sample ``b``. snp_fe taps every sample exactly 10 cycles
after its ``seq_smp_valid`` (:doc:`fe`), so snp_pss delays the burst mark by
10 cycles and takes the tap that arrives with it as the tap of sample ``b``.
A burst mark counts only while ``seq_search_run`` is high.

Period ``k`` runs from burst ``k`` to burst ``k + 1``. Its samples are
numbered from the burst, ``x(n)`` being the tap of sample ``b + n`` for each
antenna and component (16 bits, signed). In the first period
(``seq_search_burst_num = 0``) samples before the burst count as zero. Later
periods continue the same stream, so the filter in period ``k`` sees the end
of period ``k - 1``.

Every period is processed in the same way. Each entry of the track list
takes the largest power near its position, and peaks found away from every
entry go into a challenger list. When the next burst arrives the period
ends, the challengers are merged into the track list and the candidate table
is chosen from it. The first merge, at burst 1, fills the list from empty.

Decimation
----------

Decimated sample ``d`` of a period (``d = 0, 1, ...``) belongs to input
samples ``4 d`` to ``4 d + 3`` and is computed once sample ``4 d + 3`` has
arrived. For each antenna and component
``y(d) = sat(rnd(sum over k = 0 to 40 of c(k) x(4 d + 3 - k), 15), 16)``.
An incomplete group at the end of a period gives no decimated sample. The
taps are symmetric, ``c(40 - k) = c(k)``, and sum to 32768.

.. list-table::
   :header-rows: 1

   * - ``k``
     - 0 to 6
     - 7 to 13
     - 14 to 20
   * - ``c(k)``
     - -99, -212, -220, -102, 162, 336, 259
     - -125, -520, -559, -42, 713, 1056, 460
     - -881, -1974, -1549, 995, 4983, 8641, 10124

The filter is an equiripple low pass with its passband to 990 kHz (the PSS
with 2 subcarriers of CFO either side), 0.37 dB ripple, and its stopband from
1.4 MHz at least 52.7 dB down (``scripts/gen_pss_tables.py --doc``), so
everything that folds into ``|f| <= 520 kHz`` is at least 52.7 dB down.
Input between 0.93 and 1.4 MHz, where a PSS symbol holds only noise and
other cells, folds onto the outer PSS subcarriers with less attenuation.
The group delay is 20 input samples.

Quantizer
---------

Each component of ``y(d)`` becomes a 3-bit code ``q = clamp(y >> e, -4, 3)``
and a level ``v = 2 q + 1`` (one of ``-7, -5, ..., 7``). The shift ``e`` is
set per block of 64 decimated samples, block ``j`` holding ``d = 64 j`` to
``64 j + 63`` of a period. With ``S(j)`` the sum of ``|y|`` over the 256
values of block ``j`` (both antennas, both components,
``|-32768| = 32768``), the shift for block ``j + 1`` is ``e = 0`` if
``S(j) < 256`` and otherwise ``m - 8``, where ``m`` is the position of the
leading one of ``S(j)``. The shift carries over from the last complete block
of a period to block 0 of the next, an incomplete last block changes
nothing, and ``e = 0`` at the search start.

Correlation
-----------

Position ``d`` correlates the 128 levels ``v(d - 127)`` to ``v(d)`` of each
antenna ``a`` with each root ``r`` (``N_ID2``). The reference of root ``r``
is ``rho(i) = (1 - 2 bre(i)) + j (1 - 2 bim(i))`` for ``i = 0`` to 127,
where ``bre`` and ``bim`` are the sign bits of the real and imaginary parts
of ``sum over m = 0 to 126 of d_PSS(m) exp(j 2 pi (m - 64) i / 128)``, with
``d_PSS`` from TS 38.211, 7.4.2.2.1 (SSB subcarrier 120 at DC). A part that
is exactly zero (the imaginary part of samples 0 and 64) has sign bit 0.

The reference is split into 16 segments of 8 samples. Segment ``s`` of root
``r`` is one 16-bit word, in which bit ``2 k`` is ``bre(8 s + k)`` and bit
``2 k + 1`` is ``bim(8 s + k)``.

.. list-table::
   :header-rows: 1

   * - Root
     - Segment words, ``s = 0`` to 15 (hex)
   * - 0
     - 26a9 6bd7 1881 4e3d 5f78 7edf 524c e9b0 9305 6cbe 745e 1d7d 586e a23b
       f50f 00c9
   * - 1
     - e98d 4f82 6964 aca1 33cd 0604 450b 7202 a89d 2bec e8e9 659a 8243 cf0f
       a16e 6304
   * - 2
     - 6091 1331 dfaf 7bac b4f5 526f b615 fe38 1854 f8d2 4cbf d6d1 411f 4176
       99b9 b28f

With ``u = v(d - 127 + 8 s + k)`` of antenna ``a``, the segment sum is
``g(r, a, s) = sum over k = 0 to 7 of u conj(rho(8 s + k))``, that is
``gre = sum (u_re rho_re + u_im rho_im)`` and
``gim = sum (u_im rho_re - u_re rho_im)``. Each part lies in -112 to 112.

Hypothesis ``h`` (-2 to 2) removes a CFO of ``h`` subcarriers by rotating
segment ``s`` by ``exp(-j 2 pi h s / 16)``, with the factor
``(W_re, W_im) = (COS16(p), -h_sign SIN16(p))`` for ``p = |h| s mod 16``.
``COS16(p) = round(256 cos(2 pi p / 16))`` is 256, 237, 181, 98, 0, -98,
-181, -237, -256, -237, -181, -98, 0, 98, 181, 237 for ``p = 0`` to 15,
``SIN16(p) = COS16((p - 4) mod 16)``, ``h_sign`` is the sign of ``h``, and
``h = 0`` has the factor ``(256, 0)``.

The rotated segments are summed per half window, each half rounded once:
``E1(r, a, h) = rnd(sum over s = 0 to 7 of (gre W_re - gim W_im, gre W_im + gim W_re), 8)``
and ``E2`` the same over ``s = 8`` to 15. Each part of a half lies in
-1,267 to 1,267. From them, over both antennas:

- correlation ``C = E1 + E2`` and plain power
  ``Pc(r, h) = sum over a of (C_re^2 + C_im^2)``,
- half-window product ``D(r, h) = sum over a of E2 conj(E1)``, exact, with
  ``Dre = sum (E2re E1re + E2im E1im)`` and
  ``Dim = sum (E2im E1re - E2re E1im)``,
- window energy, shared by the roots,
  ``N = sum over a and the 128 window samples of (v_re^2 + v_im^2)``,
- power ``P(r, h) = max(Pc, Pc - 2 Dre + 2 |Dim|)``, which fits in 27 bits.

The second term of ``P`` is the power with the second half turned a quarter
turn against the first, summed over the antennas. It follows a CFO half a
spacing away from the hypothesis, where the plain power has lost 3.9 dB, so
the hypotheses cover the range up to 2.5 spacings without gaps.

The best hypothesis ``H(r)`` of a root is the first with the largest plain
power ``Pc`` in the order 0, -1, +1, -2, +2, with ``Q(r) = P(r, H(r))`` and
``D(r) = D(r, H(r))``. Choosing on ``Pc`` keeps the CFO estimate starting
from the hypothesis of the plain power.

Peaks
-----

Position ``d`` is a peak of root ``r`` when all of these hold:

* ``d >= 132``, and position ``d + 4`` exists in the same period. The test
  of position ``d`` is made after the track list has taken position
  ``d + 2``.
* ``Q(d) > Q(d - 1)``, ``Q(d) > Q(d - 2)``, ``Q(d) >= Q(d + 1)`` and
  ``Q(d) >= Q(d + 2)``, all of root ``r``. A plateau keeps its earliest
  position, and two peaks of one root are at least three positions apart.
* ``4 Q(d) >= T N(d)`` with ``T = cfg_search_threshold``, the least ratio of
  power to window energy in steps of 1/4. Without a signal the mean of
  ``P / N`` is 2, so the reset value 48 (a ratio of 12) is six times the
  noise mean.
* No entry of the track list has root ``r`` and a listed position within
  ``d - 2`` to ``d + 2``. Such a peak is that entry seen again.

Peaks of one position are taken in root order 0, 1, 2. Positions below 132
are not tested, because their timing would lie before the burst.

The metric of a power ``X`` over an energy ``Y`` is
``M = max(0, L8(X) - L8(Y))``, where ``L8(x) = 256 m + f`` for ``x >= 1``,
``m`` is the position of the leading one of ``x``, ``f`` the eight bits
below it (zero-filled), and ``L8(0) = 0``. ``M / 256`` is close to
``log2(X / Y)``. The timing of a position, in samples from the burst to the
first sample after the PSS cyclic prefix, is ``t = 4 d - 525``.

Each period has a challenger list of eight, empty at its start. A peak
carries its root, ``H(r)``, ``d``, ``Q``, ``N``, ``D(r)`` and its metric
``M(Q, N)``. It takes the lowest free challenger slot, or, with all eight
full, replaces the weakest challenger (the lowest metric, and of equal
metrics the highest slot) when its metric is strictly higher. Otherwise it
is dropped.

Track list
----------

The track list holds up to 32 entries. Entries 0 to ``fill - 1`` are used,
and a used entry is either listed or free. A join (see `Merge`_) leaves a
free entry, which the next new peak takes.

.. list-table::
   :header-rows: 1
   :widths: 22 12 66

   * - Field
     - Bits
     - Value
   * - ``root``, ``h``
     - 2, 3
     - Root and integer hypothesis of the peak that created the entry
   * - ``p``
     - 19
     - Listed position, fixed during a period
   * - ``offset``, ``seen``
     - 3, 1
     - Move measured in the period (-2 to 2), and whether one was measured
   * - ``count``
     - 4
     - Periods since the entry was created, the first included, saturating
       at 15
   * - ``Pacc``, ``Nacc``
     - 32, 24
     - Power and energy summed over those periods, unsigned, saturating
   * - ``Dre``, ``Dim``
     - 32 each
     - Half-window product summed over those periods
   * - ``metric``
     - 16
     - ``M(Pacc, Nacc)`` of the last merge
   * - ``reach``
     - 2
     - Upper reach of the window, 0 to 2

In every period each listed entry is measured once position ``p + 2`` has
been correlated, whether or not its power passes the threshold. Its window
is positions ``p - 2`` to ``p + reach``, without those below 132 and those
below ``m + 3``, where ``m`` is the position that the previous listed entry
of the same root moved to in this period (its listed position if it was not
measured). With ``reach`` set at the merge from the next entry of the root
(below), the window stays three positions clear of both neighbours of its
root, so two entries of one root never come within two positions of each
other by their own moves, and one peak never draws two entries.

The entry takes the position ``w`` of the largest ``Q`` of its root in the
window (the earliest of equal values) and adds ``Q(w)`` to ``Pacc``,
``N(w)`` to ``Nacc`` and ``D(w)`` to ``Dacc``. When ``H(w)`` and ``h``
differ by an odd number, ``D(w)`` is negated first, because the residual
that a neighbouring hypothesis sees is half a turn away. The entry then has
``seen = 1`` and ``offset = w - p``. An entry whose position ``p + 2`` does
not occur in the period, or whose window is empty, is not measured. A
sample-clock offset of 15 ppm moves an SSB by 0.58 decimated samples per
20 ms period, which the window follows.

An order list of entry numbers keeps the list in position order, and a
pointer walks it as the period runs. For every position ``d`` the pointer
takes the listed entries at ``p = d - 2``, one per cycle, skipping free
entries, and then the peak test of position ``d - 4`` starts. Each root
keeps the listed position of its last measured entry, which is the
exclusion test of the peak, and the position that entry moved to, which is
the lower limit of the next window of the root.

Merge
-----

A period ends when the first decimated sample of the next period reaches
the correlator. The list and the table are then updated in this order, with
the key of an entry ``65536 (count >= 2) + metric``.

#. Every used entry with ``seen = 1`` moves to ``p + offset`` and counts the
   period (``count + 1``, at most 15). Every used entry then gets
   ``seen = 0``, ``reach = 2`` and ``metric = M(Pacc, Nacc)``.
#. The challengers are taken in order of decreasing metric (equal metrics in
   slot order). Each becomes the lowest free entry, else entry ``fill``
   while the list has fewer than 32 entries. Otherwise it replaces, among
   the entries whose metric is below its own, the one with the lowest key
   (of equal keys the highest entry), or it is dropped when there is none.
   The new entry takes the challenger's root, hypothesis and position, with
   ``count = 1``, ``Pacc = Q``, ``Nacc = N``, ``Dacc = D``, ``reach = 2``
   and the challenger's metric. A candidate slot linked to that entry loses
   its link.
#. The order list is sorted by position. In position order (the lower entry
   of equal positions first), an entry that lies within two positions of
   the last kept entry of its root joins it. Of the two, the one with the
   lower key is freed (the higher entry of equal keys), and a candidate slot
   linked to it loses its link.
#. In position order, every listed entry with a listed entry of the same
   root at ``p'`` before it, less than five positions away, sets ``reach``
   of that one to ``max(0, p - p' - 3)``.
#. The four listed entries with the highest keys (the lowest entry of equal
   keys first) are the winners, so entries seen in two or more periods come
   before every single-period entry.
#. A candidate slot that is valid and linked to a winner keeps it. The other
   winners, in rank order, take the lowest slots that keep nothing. Such a
   slot becomes valid and linked, and its generation goes up by 1 modulo 16
   if it was valid before.
#. A slot that took a new winner takes the root, hypothesis and the CFO of
   the entry's ``Dacc``, and these stay frozen while the slot keeps the
   entry. Every valid, linked slot takes the position and metric of its
   entry.
#. ``best`` is the slot of the first winner.

The list, the generations and the table are cleared when ``seq_search_run``
rises. The metric of an entry is the ratio of its mean power to the mean
window energy, so a noise peak falls back towards the noise level of about
256. A challenger is the largest of about 10^5 peak tests of its period and
its metric is biased upwards, which is why confirmed entries rank first.
The CFO is frozen at selection because the SSS sums of the candidate are
coherent over its bursts, and a later change would move the cell into
another SSS shift row.

CFO
---

The two half windows are 64 samples apart at 1.92 Msps, so the angle of
``Dacc`` is ``pi f`` for a CFO ``f`` left after the hypothesis, in
subcarriers.

#. Normalize with ``z = bitlen(max(|Dre|, |Dim|))`` (0 for 0),
   ``sh = max(0, z - 16)``, ``x = Dre >> sh`` and ``y = Dim >> sh``.
#. Pre-rotate. If ``x < 0``, then ``x = -x``, ``y = -y`` and
   ``phi = 32768`` when ``y`` was not negative before the negation, else
   ``-32768``. Otherwise ``phi = 0``.
#. Run fourteen vectoring steps, ``i = 0`` to 13. If ``y >= 0``, then
   ``(x, y, phi) = (x + (y >> i), y - (x >> i), phi + A(i))``, else
   ``(x - (y >> i), y + (x >> i), phi - A(i))``, both updates from the old
   ``x`` and ``y``. ``A(i) = round(atan(2^-i) 32768 / pi)`` is 8192, 4836,
   2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5, 3, 1.
#. Remove the root's offset, the angle that the sign reference itself puts
   between the halves, with ``F = rnd(phi, 3) - O(r)`` and ``O`` = 177, 64,
   -344 for roots 0, 1, 2.
#. ``cfo = 4096 h + clamp(F, -3072, 3072)``, 16 bits, signed, in 2^-12
   subcarrier spacings.

``phi`` is in units of ``pi / 32768`` and ``rnd(phi, 3)`` in 2^-12
subcarrier spacings. ``x`` and ``y`` need 20 bits and ``phi`` 18 bits.

Candidate table
---------------

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Field
     - Value
   * - ``pss_cand_valid``
     - Entry valid
   * - ``pss_cand_timing``
     - ``4 p - 525`` for the entry's position ``p``, at least 3
   * - ``pss_cand_root``
     - ``N_ID2``
   * - ``pss_cand_cfo``
     - ``cfo`` of the linked entry when the slot took it
   * - ``pss_cand_metric``
     - ``metric`` of the last merge
   * - ``pss_cand_gen``
     - Generation
   * - ``pss_best``
     - ``best`` of the last merge

``pss_period_done`` pulses in the cycle in which the merged table first
shows on the ports, within 2,000 cycles of the burst that ended the period,
and the table then stays constant until the next pulse. The merge must end
before the track list is first walked in the new period, at position 134,
about 4,300 cycles after the burst. Entry ``c`` of the ports follows the
merged table in every cycle in which ``seq_cand_lock[c]`` is low, and
``pss_best`` follows it while no lock is high, so a merge that ends while
an entry is locked reaches the ports when the lock falls.

A search that ends (``seq_search_end`` or ``seq_search_run`` low) drops the
period in progress without a merge, and a merge that is already running
finishes. The soft reset clears the table and the ports.

Throughput
----------

The correlator takes one decimated sample every 32 cycles and never stalls.
In each cycle it forms three segment sums (one per root, the same antenna
and segment), 24 complex sign-MACs, and rotates them for the four non-zero
hypotheses with eight ``snp_mul`` products per root. Strobes at the closest
allowed spacing of 8 cycles bring no more than one decimated sample every 32
cycles. The tap queue and the FIFO hold 4 samples each. The power
stage walks the 15 root and hypothesis pairs in 15 cycles with 12
``snp_mul``, and the half-spacing power adds one pipeline stage. It reads
the antenna 0 results until the cycle before the next position overwrites
them. The filter uses 4 multipliers for 21 cycles per decimated sample and
the threshold one more, 41 ``snp_mul`` instances in all.

The unit testbench prints the figures below (``make test TESTS='pss_*'``),
with burst periods of 8,192 samples.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Figure
     - Value, test
   * - Cycles per decimated sample (correlator)
     - 32, every ``pss_*`` test
   * - MACs and rotations per busy cycle
     - 39.0, every ``pss_*`` test
   * - Correlator busy, strobes every 8 cycles
     - 99.4 % of the search, ``pss_full_load``
   * - Correlator busy, strobes every 10 cycles
     - 79.6 % of the search, ``pss_hyp_0``
   * - FIFO high-water mark, strobes every 8 cycles
     - 1 (tap queue 2), ``pss_full_load``
   * - FIFO high-water mark, strobes every 10 cycles
     - 1 (tap queue 2), every other ``pss_*`` test
   * - Burst to ``pss_period_done``
     - at most 1,496 cycles, ``pss_full``

Clock gating
------------

``pss_idle`` is high only while ``seq_search_run`` is low, the tap queue,
the FIFO and every pipeline stage are empty, no walk or merge is running and
every entry of the ports matches the merged table. The unit is busy for as
long as ``seq_search_run`` is high, so its gate stays open for the whole
search. ``seq_cand_lock`` falling is not a request, because a merge waiting
for it holds ``pss_idle`` low.

``pss_clear`` is high while ``seq_search_run`` is low, and every tap is then
dropped. The unit gate still opens on each tap of snp_fe (``fe_pss_valid``,
one cycle in ten), so every register group wider than about 16 bits loads
through a gate of its own (``u_gate_<group>``), opened only on a load
condition that cannot be true outside a search. The stages of the filter,
the correlator, the power walk and the peak test open on their valid flags.
Each word of the filter line, the window, the challenger list, the track
list and the order list has its own gate, opened in a cycle that writes it.

The filter line and the window are written through a pointer to their oldest
word, one word per sample, and read through pointers (the filter pair from
the newest and the oldest word inwards, the window by column from the oldest
word), so a sample clocks one word. The first sample of a search opens the
gate of every filter word, so that the other words are cleared. The window
must be zero at the start of a search. It is cleared by the first
``pss_clear`` after it has taken a sample and then keeps its zeros without a
clock.

In the full-allocation schedule (``top_power_full``) the unit clock is open
in 10.0 % of the cycles and in the SSB-only schedule (``top_power_ssb``) in
1.7 %, with no search in either. Every group gate stays closed in both,
apart from the one window clear after reset.

Search trials
-------------

``make targets`` measures the cell-search target on the bit-exact model (200
fixed-seed trials at -6 dB per antenna, CFO uniform in +-2.5 spacings, four
bursts). At commit a827c62 it gives the figures below, against 90 % for
each share, so the target is missed. Of the 40 wrong answers, 37 have no
record on a transmitted SSB, which means that no candidate of snp_pss lay on
one of the four SSBs in the periods that fed the SSS bursts.

.. list-table::
   :header-rows: 1
   :widths: 40 15 22 23

   * - Trials
     - Count
     - Identity and SSB index
     - Residual CFO under 2 %
   * - All
     - 200
     - 80.0 %
     - 79.0 %
   * - Short profile
     - 60
     - 83.3 %
     - 80.0 %
   * - Medium profile
     - 70
     - 88.6 %
     - 88.6 %
   * - Long profile
     - 70
     - 68.6 %
     - 68.6 %
   * - CFO within 0.1 spacings of a half spacing
     - 42
     - 76.2 %
     - 76.2 %

Two correlator options were tried on the model, on trials outside seeds 1
to 200: the sum of the powers, energies and half-window products of two
adjacent positions (the timing taken half a position earlier), and the power
formed non-coherently from two groups of eight segments (the threshold
scaled by the number of groups so that noise keeps its ratio). Commit
1f84752 added both to the model, selected by ``PSS_TRIAL_ADJACENT=1`` and
``PSS_TRIAL_GROUPS=2`` in the trial driver's environment, and they were
measured with ``make targets TRIALS=30 TARGET_FLAGS='--first-seed 1001
--profile long'`` and ``TARGET_FLAGS='--first-seed 1001 --boundary 0.1'``.
Neither gained, commit 77cd517 removes both, and the RTL has neither.

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 22

   * - Option
     - Trials
     - Identity and SSB index
     - Residual CFO under 2 %
   * - None
     - 30 long profile
     - 73.3 %
     - 70.0 %
   * - Adjacent positions summed
     - 30 long profile
     - 56.7 %
     - 56.7 %
   * - Two segment groups, non-coherent
     - 30 long profile
     - 13.3 %
     - 13.3 %
   * - None
     - 30 near a boundary
     - 66.7 %
     - 66.7 %
   * - Adjacent positions summed
     - 30 near a boundary
     - 60.0 %
     - 60.0 %
   * - Two segment groups, non-coherent
     - 30 near a boundary
     - 36.7 %
     - 36.7 %

Verification
------------

The unit testbench ``dv/tb/pss`` drives the unit with taps made by
``dv/tb/pss/pss_cases.py``: the py3gpp PSS on a 512-point OFDM symbol with
SSB subcarrier 120 at DC, a CFO, a random phase per antenna and burst, and
noise at the stated SNR inside the PSS band. A front-end stand-in delays
each tap 10 cycles after its ``seq_smp_valid``, and burst periods are 8,192
samples. Each test checks that every cell of the stimulus is in the final
table with its root, a timing within 4 samples, its integer hypothesis
(either neighbour on a boundary) and a CFO within 0.1 subcarrier spacings,
and that the unit is idle after the search. The testbench also feeds every
tap and burst to the C model (``snp_model_pss_*`` over DPI) and compares,
after every merge and at the end, the valid bits, timings, roots,
generations, positions, hypotheses and the best entry bit for bit. Where
the table says so, it compares the metrics and CFOs as well.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test
     - Case
   * - ``pss_hyp_m2`` to ``pss_hyp_p2``
     - One cell at 0 dB under each hypothesis (CFO -2.0, -1.1, 0.2, 0.9 and
       2.3 spacings)
   * - ``pss_boundary``
     - CFOs of 0.5 and -1.5 spacings, exactly between two hypotheses
   * - ``pss_two_cells``
     - Two cells on root 1, 300 samples apart, both kept
   * - ``pss_lock``
     - Four cells, then a stronger fifth from the second period. Every lock
       is held across the end of the third period, where the fifth is first
       seen twice. The table must not move under the locks, and when they
       fall the weakest entry shows the new cell with its generation raised
       by one.
   * - ``pss_rank``
     - Three cells at 3 dB and one at 0 dB, then a fifth at 4 dB from the
       second period, which replaces the 0 dB cell once seen in two periods
   * - ``pss_buried``
     - One cell at 0 dB behind four stronger cells of the first period only,
       not a candidate after the first period and one at the end
   * - ``pss_shared_root``
     - Two cells on root 1, three positions apart, at 9 and 3 dB, both
       drifting 2 samples a period, four periods, both in the final table in
       their own entries, metrics and CFOs compared
   * - ``pss_drift``
     - One cell at -3 dB moving 3 samples a period (more than 15 ppm gives
       over 20 ms), six periods, followed by its entry, metrics and CFOs
       compared
   * - ``pss_full``
     - One cell in noise at ``THRESHOLD`` 24, seven periods, the list full
       and every later merge replacing entries, metrics and CFOs compared
   * - ``pss_half``
     - Cells at -3 dB with CFOs of 2.45 and -0.5 spacings, metrics and CFOs
       compared
   * - ``pss_noise``
     - Noise only, ``THRESHOLD`` 112, no candidate
   * - ``pss_full_load``
     - Strobes every 8 cycles, no overflow, FIFO high-water mark printed
   * - ``pss_srst``, ``pss_reset``
     - Soft or hardware reset in mid-search, the search restarted in the
       first cycle after the reset, the cell found again
   * - ``pss_low_snr``
     - One cell at -6 dB per antenna, metrics and CFOs compared
   * - ``pss_model_all``
     - The ``pss_hyp_0`` case, metrics and CFOs compared

The bound checker ``dv/sva/snp_pss_sva.sv`` asserts that every search tap
comes 10 cycles after its sample, that the tap queue and the FIFO never
overflow, that the power walk never meets an overwrite of the results it
reads, that no peak or measurement reaches the list during a merge, that the
walk of a position ends before the next position, that a locked entry's
published fields hold, that a generation moves only by one and only when a
merge replaces a valid entry, that the best entry is valid, and that the
unit is not idle during a search.
