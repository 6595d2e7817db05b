Reference-signal unit (snp_rs)
==============================

snp_rs tells the two grid scanners which REs of a symbol to read. The DMRS
channel serves snp_chest. For one symbol of one job it lists the DMRS REs
that the estimator needs, each with the two Gold-sequence bits of its
reference. The data channel serves snp_eq. For one symbol of one job it lists
the data REs, or answers that there are none. The two channels are
independent and can be busy at the same time. Each has its own pattern
decoder and RE walker, the DMRS channel also has the Gold-sequence generator,
and the unit holds no RAM.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 26 6 8 60

   * - Port
     - Dir
     - Width
     - Function
   * - ``clk``, ``rst_n``, ``seq_srst``
     - in
     - 1 each
     - Gated clock, reset and soft reset.
   * - ``cfg_cell_id``
     - in
     - 10
     - Physical cell identity, used for PBCH DMRS.
   * - ``cfg_crb_offset``
     - in
     - 9
     - Common resource block of the carrier's resource block 0.
   * - ``chest_rs_start``, ``chest_rs_desc``, ``chest_rs_sym``,
       ``chest_rs_second``
     - in
     - 1, 192, 4, 1
     - Start of a DMRS stream for symbol ``chest_rs_sym`` of the job.
   * - ``rs_dmrs_valid``, ``chest_rs_ready``
     - out, in
     - 1 each
     - DMRS stream handshake.
   * - ``rs_dmrs_sc``, ``rs_dmrs_ref``, ``rs_dmrs_kprime``, ``rs_dmrs_last``
     - out
     - 9, 2, 1, 1
     - Carrier subcarrier, reference bits, ``k'`` and last RE of the stream.
   * - ``eq_rs_start``, ``eq_rs_desc``, ``eq_rs_sym``
     - in
     - 1, 192, 4
     - Start of a data stream for symbol ``eq_rs_sym`` of the job.
   * - ``rs_data_valid``, ``eq_rs_ready``
     - out, in
     - 1 each
     - Data stream handshake.
   * - ``rs_data_sc``, ``rs_data_last``
     - out
     - 9, 1
     - Carrier subcarrier and last RE of the stream.
   * - ``rs_data_empty``
     - out
     - 1
     - One-cycle pulse instead of a stream when the symbol has no data RE.
   * - ``rs_idle``
     - out
     - 1
     - Neither channel has a stream open or a start in progress.

Streams
-------

A start is a one-cycle pulse with the descriptor and the symbol. snp_rs
samples the descriptor, the symbol, ``cfg_cell_id`` and ``cfg_crb_offset``
in the start cycle only, so you can change them afterwards. The REs then
follow with the usual valid and ready rules, and an RE held while ready is
low does not change. REs come in increasing subcarrier order, at most one per
cycle and with no gap while ready stays high. ``last`` is set on the final
RE, and valid falls after it.

.. list-table::
   :header-rows: 1

   * - Channel
     - First ``valid`` or ``rs_data_empty`` for a start in cycle ``t``
   * - DMRS
     - Cycle ``t + 18``
   * - Data
     - Cycle ``t + 2``

You must start a channel only when it has no stream open, that is, after the
last RE was transferred or the empty pulse was seen. A start while a stream
is open abandons that stream. ``chest_rs_second`` does not change the
stream, because ``chest_rs_sym`` already names the second symbol of a pair.

Subcarriers are carrier subcarriers (0 to 299), and ``12 RB_START`` is the
first subcarrier of the job. Within a resource block ``j`` is the subcarrier
index 0 to 11.

DMRS REs
--------

The DMRS channel lists the REs of one pattern in every resource block of the
job, from ``RB_START`` to ``RB_START + RB_NUM - 1``. It does not check
``DMRS_POS`` or the job's symbols, because snp_chest asks only for DMRS
symbols.

.. list-table::
   :header-rows: 1
   :widths: 24 30 24 22

   * - Job
     - REs in each resource block
     - ``k'``
     - REs per RB ``P``
   * - PDSCH, type 1, group ``d``
     - ``j mod 2 = d``
     - ``(j >> 1) mod 2``
     - 6
   * - PDSCH, type 2, group ``d``
     - ``(j mod 6) >> 1 = d``
     - ``j mod 2``
     - 4
   * - PDCCH
     - ``j mod 4 = 1``
     - 0
     - 3
   * - SSB (PBCH)
     - ``j mod 4 = v``
     - 0
     - 3

The CDM group ``d`` of ``PORT`` is ``(PORT >> 1) mod 2`` for type 1 and
``(PORT mod 6) >> 1`` for type 2. A two-layer job uses ``PORT`` and
``PORT + 1``, which share the group, so one stream serves both layers. The
two REs of one ``k'`` pair always follow each other.

``rs_dmrs_ref`` holds ``c(2m)`` in bit 0 and ``c(2m + 1)`` in bit 1, where
``c`` is the Gold sequence of TS 38.211, 5.2.1, and ``m`` is the index of the
RE's sequence element. No OCC weight is applied. For PDSCH and PDCCH, ``m``
counts from common resource block 0, so the ``i``-th RE (from 0) of the
stream has ``m = P (cfg_crb_offset + RB_START) + i``.

.. list-table:: ``c_init``
   :header-rows: 1
   :widths: 16 84

   * - Job
     - ``c_init``
   * - PDSCH
     - ``(2^17 (14 SLOT + l + 1)(2 NID + 1) + 2 NID + NSCID) mod 2^31``
   * - PDCCH
     - ``(2^17 (14 SLOT + l + 1)(2 NID + 1) + 2 NID) mod 2^31``
   * - SSB
     - ``2^11 (i + 1)(floor(N / 4) + 1) + 2^6 (i + 1) + (N mod 4)``

Here ``l`` is ``chest_rs_sym`` and ``N`` is ``cfg_cell_id``. The PDSCH form is
that of TS 38.211, 7.4.1.1.1 without ``dmrs-Downlink-r16``, so the CDM group
does not enter ``c_init``. For the SSB,
``i = (SSB_INDEX mod 4) + 4 HALF_FRAME``, which is the ``L = 4`` case of
7.4.1.4.1.

Data REs
--------

The data channel lists every RE of the job's resource blocks in the symbol
except those in the table. It answers with ``rs_data_empty`` when no RE is
left, and for a symbol outside ``START_SYM`` to ``START_SYM + NUM_SYM - 1``.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Job and symbol
     - REs left out in each resource block
   * - PDSCH, DMRS symbol
     - Every CDM group below ``CDM_NODATA``. A DMRS symbol is a bit of
       ``DMRS_POS`` or, with ``DOUBLE``, the symbol after it. With
       ``CDM_NODATA`` 2 or 3 for type 1, or 3 for type 2, the symbol is
       empty.
   * - PDSCH, other symbol
     - None.
   * - PDCCH, every symbol of the job
     - ``j mod 4 = 1``.

SSB jobs
--------

The block occupies 20 SSB resource blocks from carrier subcarrier
``12 RB_START + K_SSB`` in the symbols ``START_SYM`` to ``START_SYM + 3``,
with SSB symbol ``s = sym - START_SYM``. The walker adds ``K_SSB`` to every
subcarrier, so ``j`` in the tables above is the subcarrier within the SSB
resource block, and PBCH DMRS uses ``v = cfg_cell_id mod 4``. Every SSB
resource block carries PBCH in SSB symbols 1 and 3, and only blocks 0 to 3
and 16 to 19 in SSB symbol 2, around the SSS. The sequence index continues
across the symbols, so the first RE of symbols 1, 2 and 3 has ``m`` = 0, 60
and 84, and ``K_SSB`` does not enter ``m``. The data channel lists the PBCH
data REs and is empty in SSB symbol 0 and outside the block. The DMRS channel
gives no RE for SSB symbol 0, so snp_chest must not ask for it.

Gold generator
--------------

The generator holds the two 31-bit registers ``x1`` and ``x2`` with bit ``k``
equal to ``x(n + k)``, so ``rs_dmrs_ref`` is the XOR of their two low bits.
Each transferred RE steps both registers by two positions.

A stream starts ``1600 + 2 m`` positions into the sequence, up to 8,020 for
``cfg_crb_offset`` 511. snp_rs reaches that point with jump matrices, the
GF(2) powers ``A^(2^k)`` of the one-step matrix for ``k`` from 1 to 12 (bit 0
of the offset is always zero). The table ``rtl/snp_rs/snp_rs_gold_table.v``
is generated by ``scripts/gen_gold_jump.py``, which checks every matrix
against plain stepping. Of the 18 cycles of DMRS latency, four go to the
descriptor, ``m`` and the two-stage ``c_init`` multiply, one to the seed
``x1 = 1``, ``x2 = c_init``, twelve to one jump per offset bit, and one to
the output register.

Clocks and resets
-----------------

snp_seq opens the unit clock for a start from snp_chest or snp_eq and keeps
it open while ``rs_idle`` is low. Inside each channel the scan pattern loads
through its own ``snp_clk_gate`` at the start, and the next-RE table derived
from it through another in the cycle after. The Gold generator has four
gates of its own. Registers loaded by the start that uses them have no reset,
and ``x1`` and ``x2`` keep theirs.

.. list-table::
   :header-rows: 1
   :widths: 22 46 32

   * - Gate
     - Registers
     - Enable
   * - ``u_gate_desc``
     - Descriptor fields (job type, slot, symbol, identities, CRB, SSB index)
     - A start outside ``seq_srst``
   * - ``u_gate_operand``
     - Multiplier operands, low bits of ``c_init``, first index ``m``
     - Valid of the descriptor stage
   * - ``u_gate_mul``
     - Both stages of the ``c_init`` multiplier
     - Valid of the operand or product stage
   * - ``u_gate_sequence``
     - ``x1`` and ``x2``
     - The seed, each jump and each accepted DMRS RE

In the full-allocation slot of ``make test TESTS=top_power_full`` the gates
are open for these fractions of its 76,800 cycles.

.. list-table::
   :header-rows: 1

   * - Unit clock
     - ``u_gate_sequence``
     - ``u_gate_mul``
     - ``u_gate_desc``, ``u_gate_operand``
   * - 12.4 %
     - 0.42 %
     - 0.005 %
     - 0.003 %

``rst_n`` and ``seq_srst`` both close the two channels at once. Valid falls,
no empty pulse is sent, and ``rs_idle`` is high in the next cycle. A start
during ``seq_srst`` is ignored, and a start in the first cycle after either
reset is served normally.

Verification
------------

The testbench ``dv/tb/rs`` runs ``dv/tb/rs/rs_cases.py`` at test time, which
writes the expected streams under ``build/rs``. The reference bits come from
py3gpp (``nrPRBS``, ``nrPBCHDMRS`` and ``nrPBCHIndices``, partly through
``dv/stim/nr.py``), and the RE sets from TS 38.211, 7.4.1 and 7.4.3.1. Both
channels run at once with random back-pressure and random gaps between
starts. Every RE (subcarrier, reference bits, ``k'``, order and ``last``),
every empty pulse and both latencies are compared. The checker
``dv/sva/snp_rs_sva.sv`` and the gate checker
``dv/formal/snp_rs_gold_gate_sva.sv`` are bound in every run. The formal
harness ``rs_gold`` proves on ``snp_rs_gold`` that no gated group changes
while its gate is closed and that the multiplier gate is open while a
product is in flight.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Test
     - Content
   * - ``rs_type1``, ``rs_type2``
     - Random PDSCH jobs of one configuration type: single and double
       symbol, one and two layers, every port and ``CDM_NODATA`` allowed,
       ``NSCID``, scrambling identities, slots, RB ranges, carrier offsets.
   * - ``rs_pdcch``
     - Random PDCCH jobs.
   * - ``rs_pbch``
     - SSB jobs with random cell identities, SSB indices, half frames and
       ``K_SSB`` (0 to 11, with ``12 RB_START + K_SSB`` up to 60).
   * - ``rs_mixed``, ``rs_mixed_full_ready``
     - All job types mixed, with 70 % and with 100 % ready.
   * - ``rs_gold``
     - Full-carrier streams with carrier offsets up to 511, the PDSCH bits
       also checked against ``nrPRBS`` with py3gpp's own ``c_init``.
   * - ``rs_reset``
     - Soft and hardware reset in mid-stream on both channels, then starts in
       the first cycle after the reset.

``make test TESTS='rs_*'`` on ``0916281`` passes all eight tests. Synthesis
and timing of the unit have not been run.
