Interface specification
=======================

Castlebar-SCL decodes the polar-coded control channels of the 5G NR downlink, and the polar-coded uplink control information (UCI). You post a job over AXI4-Lite. A downlink job lists PDCCH candidates, the DCI sizes to try at each and the RNTIs you monitor, and a UCI job lists UCI codewords. You stream the descrambled LLRs of the monitoring occasion, or of the UCI codewords, over AXI4-Stream. The block writes one result record per candidate-size pair, or per UCI codeword, into a ring of 32-byte slots in host memory over AXI4 and raises an interrupt. This document specifies everything that is visible at the ports, precisely enough to verify the block from it. The decode itself is specified in the decoder algorithm document.

There are two builds of the top module ``cb_top``, chosen by parameters.

.. list-table::
   :header-rows: 1

   * - build
     - ``NUM_CORES``
     - ``SLOT_UNITS``
     - ``ROB_ENTRIES``
   * - large
     - 4
     - 144
     - 16
   * - small
     - 1
     - 64
     - 4

Every register, limit and behaviour below is the same in both builds, except where a parameter is named.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - use
   * - ``clk_i``
     - in
     - 1
     - the only clock, 384 MHz
   * - ``rst_ni``
     - in
     - 1
     - active-low reset, asserted asynchronously, released through a synchronizer
   * - ``s_axis_tvalid``, ``s_axis_tready``
     - in, out
     - 1
     - LLR stream handshake
   * - ``s_axis_tdata``
     - in
     - 128
     - 16 signed 8-bit LLRs, LLR i in bits 8i+7 to 8i
   * - ``s_axis_tuser``
     - in
     - 8
     - fill tag, sampled on the first beat of a fill
   * - ``s_axis_tlast``
     - in
     - 1
     - last beat of a fill
   * - ``s_axil_awvalid``, ``s_axil_awready``, ``s_axil_awaddr``
     - in, out, in
     - 1, 1, 16
     - register write address
   * - ``s_axil_wvalid``, ``s_axil_wready``, ``s_axil_wdata``, ``s_axil_wstrb``
     - in, out, in, in
     - 1, 1, 32, 4
     - register write data
   * - ``s_axil_bvalid``, ``s_axil_bready``, ``s_axil_bresp``
     - out, in, out
     - 1, 1, 2
     - register write response
   * - ``s_axil_arvalid``, ``s_axil_arready``, ``s_axil_araddr``
     - in, out, in
     - 1, 1, 16
     - register read address
   * - ``s_axil_rvalid``, ``s_axil_rready``, ``s_axil_rdata``, ``s_axil_rresp``
     - out, in, out, out
     - 1, 1, 32, 2
     - register read data
   * - ``m_axi_awvalid``, ``m_axi_awready``, ``m_axi_awaddr``, ``m_axi_awlen``, ``m_axi_awsize``, ``m_axi_awburst``
     - out, in, out, out, out, out
     - 1, 1, 40, 8, 3, 2
     - record write address
   * - ``m_axi_wvalid``, ``m_axi_wready``, ``m_axi_wdata``, ``m_axi_wstrb``, ``m_axi_wlast``
     - out, in, out, out, out
     - 1, 1, 128, 16, 1
     - record write data
   * - ``m_axi_bvalid``, ``m_axi_bready``, ``m_axi_bresp``
     - in, out, in
     - 1, 1, 2
     - record write response
   * - ``m_axi_arvalid``, ``m_axi_arready``, ``m_axi_araddr``, ``m_axi_arlen``, ``m_axi_arsize``, ``m_axi_arburst``
     - out, in, out, out, out, out
     - 1, 1, 40, 8, 3, 2
     - table image read address
   * - ``m_axi_rvalid``, ``m_axi_rready``, ``m_axi_rdata``, ``m_axi_rresp``, ``m_axi_rlast``
     - in, out, in, in, in
     - 1, 1, 128, 2, 1
     - table image read data
   * - ``irq_o``
     - out
     - 1
     - level interrupt, the OR of the enabled interrupt causes

The AXI4 master uses a single ID, so it has no ID signals. Every burst is INCR (``awburst`` and ``arburst`` are 1) of 16-byte beats (``awsize`` and ``arsize`` are 4), at most 16 beats long, and never crosses a 4 KB boundary. Write strobes are all ones. At most one write burst and one read burst are outstanding at a time.

Clock, reset and quiescing
--------------------------

``rst_ni`` is the interface reset of all four interfaces, so the AXI peers and the stream source must be reset together with the block, as the AXI protocol requires. While ``rst_ni`` is low, and up to and including the third rising edge of ``clk_i`` after it rises, no port accepts a transfer (every ready is low) and no valid is asserted. A transfer offered from then on is taken normally, at the fourth edge at the earliest, on every port alike.

A reset empties everything: the job queue, the LLR slots, the reorder buffer, the staged images and the set map, so every set reads as never loaded. The generation, the ring indices and every register return to their reset values.

To reset the block while its peers keep running, first set ``CTRL.STOP``. From then on no record burst, table read burst or fill starts. Ones already started complete. When ``STATUS.IDLE`` reads 1, the reset can be applied. Decoding continues while ``STOP`` is set, and its records wait to be written.

A table load whose later bursts have not started pauses under ``STOP``. Its ``TBL_STATUS.BUSY`` stays set, ``STATUS.IDLE`` can read 1 between its bursts, and the load goes on with its next burst once ``STOP`` is cleared.

LLR input
---------

A CCE unit is the 108 LLRs of one CCE, sent as 7 beats. Beat b of a unit carries LLRs 16b to 16b+15 of the unit. The seventh beat carries LLRs 96 to 107 in bytes 0 to 11, and its bytes 12 to 15 are ignored. A positive LLR favours bit 0. The value -128 is read as -127.

A fill is the sequence of beats up to and including one with ``tlast``. Its tag is ``tuser`` of its first beat. A fill goes into one of two slots of ``SLOT_UNITS`` units each. The first beat of a fill is accepted only when a slot is empty, and then the fill takes that slot. If both slots are occupied, ``tready`` stays low at the start of a fill. Within a fill ``tready`` may also drop for any number of cycles. A fill is complete when its ``tlast`` beat has been accepted, and its unit count is the number of complete units received, at most ``SLOT_UNITS``.

.. list-table::
   :header-rows: 1

   * - case
     - outcome
   * - more than ``SLOT_UNITS`` x 7 beats
     - The extra beats are accepted and dropped. The slot keeps its ``SLOT_UNITS`` units. ``IRQ_STATUS.INPUT_ERROR`` and ``ERR_DETAIL.OVERFLOW`` are set.
   * - ``tlast`` not on the last beat of a unit
     - The incomplete unit is dropped, the fill completes with its complete units, ``INPUT_ERROR`` and ``ERR_DETAIL.PARTIAL_UNIT`` are set.
   * - orphan fill
     - See Job binding below. The fill is dropped and its slot emptied, ``INPUT_ERROR`` and ``ERR_DETAIL.ORPHAN`` are set.

A fill with more than ``SLOT_UNITS`` x 7 beats whose ``tlast`` is not on the last beat of a unit meets both of the first two cases, and both rows apply.

A slot is emptied once every pair of the job bound to it has finished gathering its LLRs, or when it is dropped.

Job binding
-----------

A job waits at the head of the queue until a complete fill with the job's fill tag is in a slot. It then binds that fill (the older one if both slots hold the tag) and becomes active. The active job keeps its entry in the queue of four until every pair but its last has been dispatched or reported. The entry is then freed, even while the last pair still waits for a core. A complete, unbound fill is an orphan and is dropped in two cases:

* a job binds a fill that arrived after it, or
* a job waits at the head of the queue while both slots hold complete unbound fills and neither has its tag. The older of the two is dropped.

With the queue empty, nothing is dropped, so you can stream two fills ahead of their doorbells.

Fills therefore must arrive in the order of their jobs. A job whose fill never arrives waits at the head of the queue.

Register map
------------

Registers are 32 bits wide at 4-byte aligned addresses. A register is written as a whole word. A write with any ``wstrb`` bit clear is ignored and gets SLVERR. An access to an address that is not listed, or that is not 4-byte aligned, gets SLVERR, and a read of one returns 0. A write to a read-only register is ignored and gets SLVERR, and so is a read of a write-only register, which returns 0. Reserved bits read as 0 and are ignored on writes. The AW and W channels may arrive in either order. Writes are performed one at a time in the order in which they are accepted, and so are reads. A read and a write accepted in the same cycle are performed read first.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x0000
     - ``ID``
     - RO
     - 0xCB5C0102
     - [31:16] block identifier 0xCB5C, [15:8] major version 1, [7:0] minor version 2 (release 1.2, which decodes UCI segments up to N = 1,024). Release 1.0 read 0xCB5C0100, and release 1.1, the first with UCI jobs, read 0xCB5C0101.
   * - 0x0004
     - ``BUILD``
     - RO
     - by build
     - [3:0] ``NUM_CORES``, [15:8] ``SLOT_UNITS``, [20:16] ``ROB_ENTRIES``
   * - 0x0008
     - ``CTRL``
     - RW
     - 0
     - [0] ``STOP``
   * - 0x000C
     - ``STATUS``
     - RO
     - 0x1
     - [0] ``IDLE``, 1 while no AXI4 master transaction is outstanding and no fill is in progress, whatever jobs, decodes or records are pending, [6:4] jobs in the queue, [7] queue full, [8] table load busy, [9] any core busy, [10] records pending, each from the dispatch of its pair (or the report of an invalid or skipped pair) until the write response of the last burst that holds it, [11] the owed-fill list is not empty
   * - 0x0010
     - ``IRQ_STATUS``
     - W1C
     - 0
     - [0] ``JOB_DONE``, [1] ``RING_THRESH`` (level, not cleared by writes), [2] ``DOORBELL_REFUSED``, [3] ``INPUT_ERROR``, [4] ``TABLE_LOADED``, [5] ``TABLE_ERROR``, [6] ``WRITE_ERROR``, [7] ``ABORTED``, [8] ``RING_STALL`` (level, not cleared by writes)
   * - 0x0014
     - ``IRQ_ENABLE``
     - RW
     - 0
     - same bits as ``IRQ_STATUS``
   * - 0x0018
     - ``ERR_DETAIL``
     - W1C
     - 0
     - [0] ``OVERFLOW``, [1] ``PARTIAL_UNIT``, [2] ``ORPHAN``, [3] ``TABLE_READ``, [4] ``TABLE_CRC``, [5] ``REFUSED_FULL``, [6] ``REFUSED_HEADER``, [7] ``WRITE_RESP``, [8] ``REFUSED_STAGING``, [9] ``REFUSED_TAG``, [10] ``REFUSED_OWED``, [11] ``REFUSED_RING``
   * - 0x0020
     - ``DOORBELL``
     - WO
     - n/a
     - any value posts the staged job
   * - 0x0024
     - ``JOB_STATUS``
     - RO
     - 0
     - [2:0] result of the last doorbell (0 none, 1 accepted, 2 to 7 refused, see Job staging and the doorbell), [15:8] pair count of the last accepted job minus 1, [31:16] accepted doorbells modulo 2^16
   * - 0x0028
     - ``JOBS_DONE``
     - RO
     - 0
     - [15:0] completed jobs modulo 2^16
   * - 0x0030
     - ``RING_BASE_LO``
     - RW
     - 0
     - [31:5] bits 31 to 5 of the ring address
   * - 0x0034
     - ``RING_BASE_HI``
     - RW
     - 0
     - [7:0] bits 39 to 32 of the ring address
   * - 0x0038
     - ``RING_SIZE``
     - RW
     - 3
     - [3:0] log2 of the ring size in slots, 0 to 15
   * - 0x003C
     - ``RING_RD``
     - RW
     - 0
     - [15:0] host read index, in slots
   * - 0x0040
     - ``RING_WR``
     - RO
     - 0
     - [15:0] write index, in slots
   * - 0x0044
     - ``RING_THRESH``
     - RW
     - 0
     - [15:0] unread-slot threshold, 0 disables
   * - 0x0050
     - ``TBL_ADDR_LO``
     - RW
     - 0
     - [31:10] bits 31 to 10 of the image address
   * - 0x0054
     - ``TBL_ADDR_HI``
     - RW
     - 0
     - [7:0] bits 39 to 32 of the image address
   * - 0x0058
     - ``TBL_LOAD``
     - WO
     - n/a
     - [3:0] target set, starts a load
   * - 0x005C
     - ``TBL_STATUS``
     - RO
     - 0
     - [0] ``BUSY``, [1] ``LAST_OK``, [2] ``READ_ERROR``, [3] ``CRC_ERROR``, [4] ``NO_BANK``, [31:16] staged sets
   * - 0x0060
     - ``TBL_COMMIT``
     - WO
     - n/a
     - [15:0] set mask
   * - 0x0064
     - ``TBL_GEN``
     - RO
     - 0
     - [15:0] generation
   * - 0x0068
     - ``TBL_LOADED``
     - RO
     - 0
     - [15:0] sets that are mapped
   * - 0x0070 + 4w, w = 0 to 3
     - ``SET_MAP``
     - RO
     - 0
     - byte i describes set 4w+i: [7] mapped, [4:0] bank
   * - 0x0080 + 4(b-1), b = 1 to 15
     - ``BOUNDARY_SHADOW``
     - RW
     - 0
     - [11:0] boundary b, loaded into the active set at the next commit
   * - 0x00C0 + 4(b-1), b = 1 to 15
     - ``BOUNDARY``
     - RO
     - 0
     - [11:0] active boundary b
   * - 0x0100
     - ``CORE_ONLINE``
     - RW
     - all ones
     - [NUM_CORES-1:0] core online mask, see Core drain
   * - 0x0104
     - ``CORE_STATUS``
     - RO
     - 0
     - [3:0] core busy, [11:8] core offline (its clock stopped), [23:16] state of core c in bits 2c+17 to 2c+16 (0 online, 1 draining, 2 offline, 3 waking)
   * - 0x0108
     - ``ABORT``
     - WO
     - n/a
     - [15:0] job tag to abort, see Deadlines and abort
   * - 0x010C
     - ``OWED_CLEAR``
     - WO
     - n/a
     - any value empties the owed-fill list
   * - 0x1000 to 0x17FC
     - staging window
     - WO
     - see below
     - job staging, reads get OKAY and return 0
   * - 0x1800 to 0x1BFC
     - codeword window
     - WO
     - see below
     - UCI codeword staging, reads get OKAY and return 0

Job staging and the doorbell
----------------------------

You write a job into the staging window and then write ``DOORBELL``. The job kind bit of ``JOB_HDR0`` (bit 31, reserved in release 1.0) selects a downlink job (0) or a UCI job (1). A downlink job uses the size, RNTI and candidate words. A UCI job uses the codeword words in place of them and ignores the size, RNTI and candidate words and the RNTI count.

.. list-table::
   :header-rows: 1

   * - offset
     - word
     - fields
   * - 0x1000
     - ``JOB_HDR0``
     - [15:0] job tag, [23:16] fill tag, [25:24] list size (1 is L = 2, 2 is L = 4, 3 is L = 8), [31] job kind (0 downlink, 1 UCI)
   * - 0x1004
     - ``JOB_HDR1``
     - [8:0] candidate count (1 to 256), or codeword count (1 to 128) in a UCI job, [19:16] RNTI count (1 to 8), [24] force a set, [31:28] forced set
   * - 0x1008
     - ``JOB_DEADLINE``
     - [30:0] deadline in cycles from the doorbell, 0 for none, [31] reserved
   * - 0x1010 + 4s, s = 0 to 3
     - ``SIZE[s]``
     - [7:0] payload size A (1 to 140), [8] PBCH, [31] valid
   * - 0x1020 + 4r, r = 0 to 7
     - ``RNTI[r]``
     - [15:0] RNTI r
   * - 0x1400 + 4c, c = 0 to 255
     - ``CAND[c]``
     - [7:0] first CCE unit, [12:8] aggregation level (1, 2, 4, 8 or 16), [19:16] size mask, bit s selecting ``SIZE[s]``
   * - 0x1800 + 8c, c = 0 to 127
     - ``UCI_CW0[c]``
     - [7:0] first CCE unit of codeword c, [29:16] rate-matched length E (32 to 8,192)
   * - 0x1804 + 8c, c = 0 to 127
     - ``UCI_CW1[c]``
     - [10:0] payload size A (12 to 1,706)

The header, size and RNTI words keep their values across doorbells, so you only rewrite what changes. Candidate and codeword words are consumed by each doorbell: every candidate below the candidate count of a downlink job, and both words of every codeword below the codeword count of a UCI job, must be written after the previous doorbell. A write to an offset of the staging window that holds no word (0x100C, and 0x1040 to 0x13FC) is ignored and gets OKAY. While the queue holds four jobs, a write anywhere in the staging or codeword window is not performed and gets SLVERR.

A doorbell is refused with SLVERR, nothing is queued and ``IRQ_STATUS.DOORBELL_REFUSED`` is set in the cases below. When several apply, the first in the list gives the ``JOB_STATUS`` result and the ``ERR_DETAIL`` bit.

* the queue already holds four jobs (``ERR_DETAIL.REFUSED_FULL``, ``JOB_STATUS`` result 2);
* a staging write got SLVERR since the previous doorbell (``REFUSED_STAGING``, result 6), because the staged job may then be partly an older one;
* the header is out of range (``ERR_DETAIL.REFUSED_HEADER``, result 3). For a downlink job these are list size 0, candidate count 0 or above 256, RNTI count 0 or above 8, a candidate below the count not written since the previous doorbell, or a pair count of 0 or above 256. For a UCI job they are list size 0, codeword count 0 or above 128, or a codeword word below the count not written since the previous doorbell;
* the job is a UCI job and the ring holds fewer than 8 slots, ``RING_SIZE`` below 3 (``REFUSED_RING``, result 7), because the longest UCI record is 8 slots;
* the job tag is live (``REFUSED_TAG``, result 4). A job is live from its accepted doorbell until the write response of the last burst of its last record, so a tag names one live job at a time. A response that arrives within three cycles of the cycle in which the doorbell is performed may not yet free the tag, so the doorbell can still be refused;
* the fill tag is on the owed-fill list (``REFUSED_OWED``, result 5), see Deadlines and abort.

Every doorbell, accepted or refused, clears the record of a rejected staging write.

The pair count P of a downlink job is the sum over candidates below the count of the number of bits set in their size masks. The pair count of a UCI job is the sum of the segment counts of its codewords (see UCI codewords), at most 256. An accepted doorbell gets OKAY, and the job is queued behind the others. Every doorbell, accepted or refused, marks all candidate and codeword words as not written.

Pairs
-----

The pairs of a downlink job are numbered 0 to P-1 in candidate order and, within a candidate, in size order. Each pair yields exactly one record. A pair is invalid, and is not decoded, when any of these holds:

* its size entry is not valid, or a DCI size has A of 0 or above 140;
* the aggregation level is not 1, 2, 4, 8 or 16;
* the candidate reaches beyond the fill: first unit + level is above the fill's unit count;
* a PBCH size is used at a level other than 8;
* K is greater than E.

K, E and A' follow the decoder algorithm document (A' = max(A, 12) and K = A' + 24 for DCI, K = 56 and A' = 32 for PBCH, E = 108 x level).

A valid pair is handed to a core together with a snapshot of the table store taken in the cycle it is dispatched: the generation, the bank map of the 16 sets and the 15 active boundaries. The core gathers the candidate's E LLRs, e_k being LLR (k mod 108) of unit first unit + floor(k/108), and chooses a set. With ``JOB_HDR1`` force set, the set is the forced one. Otherwise the set is the number of boundaries b (1 to 15) for which ``16 x S >= B_b x E``, where S is the sum of ``|e_k|`` over the E LLRs and B_b is active boundary b of the snapshot. Boundaries are unsigned with 4 fractional bits, in units of the 8-bit LLR. If the chosen set is not mapped in the snapshot, the pair reports no-table and is not decoded. If the set was chosen from S and its image has the stop bit of the pair, the pair is stopped and is not decoded (see Stopped pairs). Otherwise the pair is rate-recovered, quantized with the set's thresholds and decoded with its tables, as the decoder algorithm document specifies.

Stopped pairs
   A noise-only candidate has a smaller mean LLR magnitude than a decodable frame of the same code, so it picks a lower set. Each image therefore has a stop bit S[l][b] for every level and K bucket. The level index l is 0, 1, 2, 3 and 4 for DCI at aggregation levels 1, 2, 4, 8 and 16, and 5 for PBCH. The K bucket is b = floor((K - 36) / 8), from 0 for K of 36 to 43 up to 16 for K = 164. A pair whose set was chosen from S is stopped when bit S[l][b] of that set's image is 1. A forced set never stops a pair, and an image whose stop bits are all 0 stops none.

   A stopped pair reports status early-terminated with metric 0, cycle count 0, RNTI index 0xF, RNTI value 0 and a zero payload, together with its A', the chosen set and the snapshot's generation. Its core releases the pair's table references and takes its next pair as soon as the stop is known, without waiting for the decode of the pair ahead of it, so results leave a core out of pair order and the reorder buffer restores the order. A job expiry that reaches a stopped pair before its result is handed over ends it as aborted, like any pair held by a core.

UCI codewords
-------------

A UCI job decodes up to 128 codewords of polar-coded UCI (3GPP TS 38.212, Multiplexing and channel coding, section 6.3.1). Codeword c has a payload a_0 to a_(A-1) and E rate-matched LLRs, which you place in the fill from its first CCE unit on: codeword LLR j is LLR (j mod 108) of unit first unit + floor(j/108). The fill format is unchanged, so a codeword occupies ceil(E/108) units and the rest of its last unit is not read. Codewords may share units, and the block does not check their placement.

A codeword is decoded as C segments, where C is 2 when A >= 1,013, or A >= 360 and E >= 1,088, and 1 otherwise (38.212 sections 5.2.1 and 6.3.1.2.1). The rule is applied to the staged A and E as they are, also when they are out of range. Segment r takes the codeword's LLRs r x E_r to r x E_r + E_r - 1, where E_r = floor(E/C), so with C = 2 and E odd the last LLR is not used. The decoder algorithm document gives the payload of each segment, its filler bit and its code.

Each segment is one pair. The pairs of a UCI job are numbered 0 to P-1 in codeword order and, within a codeword, in segment order, so the two pairs of a codeword are adjacent. A job of 128 codewords of two segments has 256 pairs, the most that any job has. Each codeword yields exactly one record, which reports each of its segments (see UCI records).

A codeword is invalid, and none of its segments is decoded, when any of these holds:

* A is below 12 or above 1,706;
* E is below 32 or above 8,192;
* the codeword reaches beyond the fill: first unit + ceil(E/108) is above the fill's unit count;
* K_r + n_PC > E_r.

Every other codeword is decoded, with mother codes from N = 32 up to N = 1,024 (version 1.1 reported a segment with N = 1,024 invalid). An unsegmented codeword carries up to A = 1,012 payload bits and a segment of a two-segment codeword up to A_s = 853.

An LLR slot holds 108 x ``SLOT_UNITS`` LLRs, 15,552 in the large build and 6,912 in the small one. A codeword longer than that reaches beyond every fill, so in the small build a codeword with E above 6,912 is always invalid. The small build still reaches every A from 12 to 1,706 and N = 1,024, because a segment needs only E_r of 513 or more for N = 1,024 and the largest codeword needs E of at least 1,728. Each check gives the same answer for both segments of a codeword, because they have the same A_s, K_r, E_r and N, so every segment of an invalid codeword is invalid.

A valid segment is dispatched and decoded like a downlink pair (see Pairs), with its own snapshot of the table store. Its set is the forced one, or the number of boundaries b for which ``16 x S >= B_b x E_r``, where S is the sum of ``|LLR|`` over the segment's E_r LLRs. The stop bits of the image are never applied to a segment, so a UCI segment never reports early-terminated, and a chosen set that is not mapped gives status no-table. The list size, forced set and deadline of the header work as for a downlink job.

Core result port
----------------

This port is inside the block, between each decoder core and the reorder buffer. It is given here because the core's own testbench checks it, and because the two-beat hand-over decides when a pair counts as done.

A core hands over each result on ``result_valid_o``, ``result_ready_i``, ``result_rob_idx_o`` and ``result_o`` (``core_result_t``), and the reorder buffer takes a beat in a cycle in which valid and ready are both high. ``result_o.payload`` carries 512 payload bits a beat. A result is one beat, with ``pay_more`` and ``pay_second`` low, except a decoded UCI segment (status OK or CRC failure) whose A_s is above 512, which only an N = 1,024 segment has. That result is two beats on consecutive cycles:

.. list-table::
   :header-rows: 1

   * - beat
     - ``pay_more``
     - ``pay_second``
     - payload
     - other fields
   * - first
     - 1
     - 0
     - c_0 to c_511
     - the result
   * - second
     - 0
     - 1
     - c_512 to c_1023, zero from A_s up
     - equal to the first beat's

The two beats are one indivisible hand-over. The core drives the second beat in the cycle after the first was taken, and the reorder buffer takes it in that cycle, holding its payload write port for that core over both cycles. Each beat is written as a row of its own, and the pair counts as done in the cycle of the second beat. The core releases the pair's table references with the last beat of its result (``release_valid_o``), exactly once. A kill of the pair's reorder index that reaches the core after the first beat was taken does not end the pair, because its result is already complete. A result without a payload (invalid, no-table, stopped, aborted) and every result with A_s of 512 or less is one beat, as is every downlink result.

Deadlines and abort
-------------------

A job with a nonzero ``JOB_DEADLINE`` D expires in cycle t0 + D, where t0 is the cycle in which its doorbell is accepted. A write of ``ABORT`` with tag T makes the live job with job tag T expire in the cycle in which the write is performed, or earlier if its deadline falls earlier. An abort that names no live job does nothing and still gets OKAY. Like every register write, an ``ABORT`` write with a partial strobe is ignored and gets SLVERR. Deadlines run while ``STOP`` is set and while every core is offline.

When a job expires, each pair that has no result yet ends in one of two ways:

* A pair not yet handed to a core is skipped. Skipped records are produced at up to one a cycle, in pair order.
* A pair held by a core, in its front end or its decoder, ends within 32 cycles with status aborted. Its table references are released and its slot's gather is closed as for a finished pair. A core whose pair ended in its front end may finish the code construction that it had started for it, so the core can stay busy (``STATUS`` bit 9 and ``CORE_STATUS``) for up to 1,000 cycles after the aborted record. That delays the core's next pair, never a result.

A pair whose result reached the reorder buffer before the expiry keeps it, and results that are waiting for the ring, also under AXI write backpressure, are written unchanged. Invalid pairs that were not yet reached are skipped too. Every pair of an expired job still yields exactly one record, in order, and ``JOB_DONE`` follows its last record as usual. ``IRQ_STATUS.ABORTED`` is set when an aborted or skipped record is produced, and a job whose pairs all had results before its expiry sets nothing.

The records of an expired job are therefore checkable as follows. Each record is the one that the job would have produced without the expiry, or aborted, or skipped. The skipped records are the last records of the job in pair order, and no record after the first skipped one has any other status. An aborted pair was dispatched, so the pairs before it that are valid were dispatched too.

In a UCI job these rules apply to each segment, because a segment is a pair. An expiry can therefore leave one segment of a codeword decoded and the other aborted or skipped, or one aborted and the other skipped. The codeword still yields exactly one record, with each segment's own status and fields, and its codeword status follows from them (see UCI records). The skipped segments are the last pairs of the job, so every codeword after one with a skipped segment has all of its segments skipped. ``IRQ_STATUS.ABORTED`` is set when a segment ends aborted or skipped.

A slot bound to an expired job is emptied once every gather of its dispatched pairs has stopped. A job that had not bound a fill when it expired stops waiting for one, and its fill is then owed. Its skipped records are produced when it reaches the head of the queue, and it counts as queued until then:

* Fills are matched to jobs in order. The fills with fill tag F that no job has bound, in arrival order, belong to the claims on F in order, where the claims are the queued jobs that name F and have not bound a fill, together with the expired jobs that had not, in doorbell order.
* A fill whose claim is an expired job is dropped without an error. If it is complete in a slot when the job expires, the slot is emptied. If it is arriving, or arrives later, it is taken up to ``tlast`` and dropped. Its first beat waits for a free slot like that of any other fill, but the fill is never stored, so the slot stays free.
* An expired claim whose fill has not arrived is kept on the owed-fill list, which holds four claims. A doorbell that names a fill tag on the list is refused. ``STATUS`` bit 11 is set while the list is not empty. A write of ``OWED_CLEAR`` empties the list, and the fills that its claims would have dropped are then handled as if the expired jobs had never been posted. An expiry that would need a fifth claim evicts the oldest one, and the fills of its tag are then handled as if its job had never been posted, as after ``OWED_CLEAR``. The claims on that tag that were behind the evicted one each move up one fill. A fill whose first beat was taken in or before the cycle in which the clear or the eviction is performed is still dropped whole.

Core drain
----------

Each core is online, draining, offline or waking, as ``CORE_STATUS`` shows. Pairs are dispatched only to online cores.

.. list-table::
   :header-rows: 1

   * - state
     - entered when
     - the core
   * - online
     - after reset, or its ``CORE_ONLINE`` bit is set while draining, or its wake-up completes
     - takes pairs
   * - draining
     - its ``CORE_ONLINE`` bit is cleared while online
     - takes no pair and finishes the pairs it holds, whose records are those of an online core
   * - offline
     - it holds no pair and all of its outputs are idle, while draining with the bit clear
     - has its clock stopped
   * - waking
     - its ``CORE_ONLINE`` bit is set while offline
     - has its clock running again, and becomes online when its own clock has acknowledged the wake-up, a few cycles later

A core whose bit is cleared again while waking becomes online and then draining. The bit may change in any cycle, and no pair or result is lost or reordered by any sequence of changes. With every core offline, valid pairs wait for a core, and so do the pairs behind them, because pairs leave in order. A job of invalid pairs alone still completes when no valid pair waits ahead of it. Deadlines keep running.

Table sets
----------

The table store holds 20 banks of one image each. Sixteen sets can be mapped to banks, and a set that has never been committed is unmapped.

Loading
   You write the image address to ``TBL_ADDR_LO`` and ``TBL_ADDR_HI`` and the target set to ``TBL_LOAD``. If a load is in progress the write gets SLVERR and is ignored. If no bank is free (unmapped, not staged and not held by an in-flight decode), the write gets SLVERR, ``TBL_STATUS.NO_BANK`` is set and nothing starts. Otherwise ``BUSY`` is set and the image is read in bursts of 16 beats. Every burst reads from the address that ``TBL_ADDR_LO`` and ``TBL_ADDR_HI`` held when the ``TBL_LOAD`` write was performed, so you can write the next image's address while a load runs. A read response other than OKAY on any beat, or a CRC-32 mismatch, fails the load: the bank is returned, ``READ_ERROR`` or ``CRC_ERROR`` is set, and ``IRQ_STATUS.TABLE_ERROR`` is raised with ``ERR_DETAIL.TABLE_READ`` or ``TABLE_CRC``. A passing image becomes the staged image of its set, replacing and returning any earlier staged image of that set, and ``LAST_OK`` and ``IRQ_STATUS.TABLE_LOADED`` are set. A failed load leaves an earlier staged image in place. ``LAST_OK``, ``READ_ERROR``, ``CRC_ERROR`` and ``NO_BANK`` describe the last load request and clear at the next one.

Commit
   A write to ``TBL_COMMIT`` maps every set in the mask that has a staged image to its staged bank, in one cycle. It also copies the 15 boundary shadows to the active boundaries and increments the generation by 1 (modulo 2^16), whatever the mask. A bank replaced by a commit returns to the free pool once no decode dispatched before the commit still uses it. A decode holds every bank that its snapshot maps, from its dispatch until the last beat of its result is taken, whichever set it chooses. A pair that its core ends without a decode (no-table, stopped or aborted) holds them until its one-beat result is taken, and an invalid or skipped pair is never dispatched and holds none. If that is in cycle t, a ``TBL_LOAD`` write performed in cycle t + 2 or later no longer counts the banks as held by that decode, while one performed in cycle t + 1 still does. A load that is in progress at the commit is not affected and stages when it finishes.

Commit and dispatch
   A pair dispatched in the same cycle as a commit takes its snapshot from the state before the commit.

Image format
   An image is 1,024 bytes (64 beats of 128 bits). Beat b is bytes 16b to 16b+15, and bit i of a beat is bit (i mod 8) of byte 16b + floor(i/8). Reserved bits are written as 0 and ignored.

.. list-table::
   :header-rows: 1

   * - beat
     - bits
     - field
   * - 0
     - 0
     - mode: 0 for 4-bit indices, 1 for 3-bit indices
   * - 0
     - 16 + 10(t-1) to 25 + 10(t-1), t = 1 to 7
     - quantizer threshold T_t, unsigned
   * - 1
     - 20l + b, l = 0 to 5, b = 0 to 16
     - stop bit S[l][b] of level l and K bucket b, see Stopped pairs
   * - 1
     - 20l + 17 to 20l + 19, and 120 to 127
     - reserved
   * - 2 + 6(d-1) to 7 + 6(d-1), d = 1 to 9
     - 768-bit depth block, counted from bit 0 of its first beat
     - f and g tables of depth d
   * - within a depth block
     - 3(8a + b) to 3(8a + b) + 2
     - f entry F_d[a][b], a 3-bit magnitude
   * - within a depth block
     - 192 + 4(64g + 8a + b) to 195 + 4(64g + 8a + b)
     - g entry G_d[g][a][b], a 4-bit index, with g = 1 when the two terms agree in sign
   * - 56 to 62
     - 896-bit tail block, counted from bit 0 of beat 56
     - metric tables and termination thresholds
   * - within the tail block
     - 48(d-1) + 6m to 48(d-1) + 6m + 5, d = 1 to 9, m = 0 to 7
     - metric entry M_d[m] of depth d, unsigned
   * - within the tail block
     - 432 + 48c + 16(k-1) to 447 + 48c + 16(k-1), c = 0 to 8, k = 1 to 3
     - early-termination threshold C[c][k] of code class c at checkpoint k, unsigned
   * - within the tail block
     - 864 to 895
     - reserved
   * - 63
     - 0 to 31
     - CRC-32 of bytes 0 to 1007, the reflected IEEE 802.3 CRC with initial value and final XOR 0xFFFFFFFF (as zlib computes it), little-endian

Indices and quantizer
   An index is 4 bits: bit 3 is the sign (1 is negative and favours bit 1) and bits 2 to 0 are a magnitude class. A recovered 10-bit signed value v gets sign ``v < 0`` and magnitude equal to the number of thresholds T_1 to T_7 that ``|v|`` reaches (``|v| >= T_t``). In 3-bit mode only T_1 to T_3 count. The value +511, which only a shortened position can have, gets magnitude 7 in both modes, so in a 3-bit set magnitude 7 stands for a known bit. The 3-bit mode reduces the quantizer alone. The f, g and metric tables of a 3-bit set keep eight magnitudes at every depth, and nothing is clamped.

LLR scale
   The sets and their boundaries assume that an input LLR of 8 steps stands for a log-likelihood ratio of 1, saturated at 127 (and -128 read as -127). A demapper that delivers another scale still gets correct decodes from every set, but the set choice, and with it the stop bits and termination thresholds, were calibrated at this scale and at LLRs 1 dB smaller (each LLR multiplied by 10^(-1/20)).

Boundaries
   You load the 15 boundaries that the table generator gives into ``BOUNDARY_SHADOW`` 1 to 15 before the commit that maps your sets. One list serves all four generated families, and the stop bits and termination thresholds of the generated images were calibrated with it, so other boundaries can stop correct decodes or let through noise-only candidates that these boundaries stop. ``sw/cb_regs.h`` holds the list as the initializer ``CB_BOUNDARY_VALUES``, and the generator writes it to ``images/boundaries.txt`` in the table folder.

.. list-table::
   :header-rows: 1

   * - b
     - boundary (1/16 of an LLR step)
     - mean magnitude (8-bit LLR)
   * - 1
     - 70
     - 4.38
   * - 2
     - 84
     - 5.25
   * - 3
     - 104
     - 6.50
   * - 4
     - 127
     - 7.94
   * - 5
     - 155
     - 9.69
   * - 6
     - 191
     - 11.94
   * - 7
     - 239
     - 14.94
   * - 8
     - 297
     - 18.56
   * - 9
     - 383
     - 23.94
   * - 10
     - 480
     - 30.00
   * - 11
     - 609
     - 38.06
   * - 12
     - 755
     - 47.19
   * - 13
     - 936
     - 58.50
   * - 14
     - 1160
     - 72.50
   * - 15
     - 1437
     - 89.81

Rate recovery
   A core accumulates the candidate's E LLRs into N signed 10-bit values, as 3GPP TS 38.212 (Multiplexing and channel coding) section 5.4.1 implies. With repetition (E >= N), LLR e_k adds into position k mod N. With puncturing, e_k goes to position k + N - E and positions below N - E are 0. With shortening, e_k goes to position k and positions from E up are +511. The value at position n then belongs to mother-code bit J(n), where J is the sub-block interleaver of 38.212 5.4.1.1.

Result records
--------------

Records are written to a ring of ``2^RING_SIZE`` slots of 32 bytes at the address ``RING_BASE``, slot i (counting from 0 since the last write of ``RING_SIZE``) at ``RING_BASE + 32 x (i mod 2^RING_SIZE)``. ``RING_WR`` and ``RING_RD`` are free-running 16-bit slot indices. These ring slots are unrelated to the LLR slots of the input. A DCI or PBCH record is one slot. A UCI record is a header slot followed by its payload slots, and a record of s slots that starts at slot i takes slots i to i + s - 1, wrapping at the end of the ring. After reading a record you advance ``RING_RD`` by its slot count. Records leave in job order, within a downlink job in pair order and within a UCI job in codeword order.

Downlink records
~~~~~~~~~~~~~~~~

A downlink pair's record is one slot.

.. list-table::
   :header-rows: 1

   * - bits
     - field
   * - 15 to 0
     - job tag
   * - 23 to 16
     - pair number
   * - 31 to 24
     - candidate index
   * - 35 to 32
     - status
   * - 37 to 36
     - size index
   * - 39 to 38
     - list size code, as in the header
   * - 43 to 40
     - table set (0 for invalid pairs)
   * - 47 to 44
     - matched RNTI index, 0xF for none
   * - 63 to 48
     - matched RNTI value, 0 for none
   * - 79 to 64
     - final path metric
   * - 95 to 80
     - table generation of the snapshot (0 for invalid pairs)
   * - 107 to 96
     - decoder cycle count, saturating at 4,095
   * - 115 to 108
     - A' (payload length in bits, 0 for invalid pairs)
   * - 255 to 116
     - payload, bit 116 + j holding a_j, zero from A' up

Bit i of a record is bit (i mod 8) of byte floor(i/8), so bits 0 to 127 are the first 16-byte beat.

.. list-table::
   :header-rows: 1

   * - code
     - status
     - meaning
   * - 0
     - OK
     - the CRC passed with a matching RNTI (any CRC pass for PBCH)
   * - 1
     - CRC failure
     - decoded to the end, no path passed
   * - 2
     - early-terminated
     - the decoder stopped early, as the decoder algorithm document specifies, or the pair was stopped before decoding (see Stopped pairs)
   * - 3
     - invalid
     - not decoded, see Pairs
   * - 4
     - no-table
     - the chosen set is not mapped in the pair's snapshot
   * - 5
     - aborted
     - the job was aborted while the pair decoded
   * - 6
     - skipped
     - the job was aborted before the pair was dispatched

Records that were not decoded report a metric, cycle count and payload of 0, and the RNTI index 0xF. No-table records carry the chosen set and the snapshot's generation. An aborted record carries A', the snapshot's generation and the decoder cycles counted until the pair ended (0 if its decode had not started), with set 0. A skipped record reports A', set and generation as 0, like an invalid one.

UCI records
~~~~~~~~~~~

A UCI codeword's record is a header slot followed by ceil(A/256) payload slots, at most 7, so the record has s = 1 + ceil(A/256) slots for A from 12 to 1,706. A codeword whose A is out of range has no payload slots (s = 1). The slot count depends on A alone, so you can size the ring from the staged codewords, whatever their outcome. Bits are numbered within each slot as in a downlink record.

.. list-table:: Header slot
   :header-rows: 1

   * - bits
     - field
   * - 15 to 0
     - job tag
   * - 23 to 16
     - pair number of segment 0
   * - 31 to 24
     - codeword index c
   * - 35 to 32
     - codeword status
   * - 37 to 36
     - segment count C (1 or 2)
   * - 39 to 38
     - list size code, as in the header
   * - 43 to 40
     - slot count s (1 to 8)
   * - 47 to 44
     - reserved, 0
   * - 58 to 48
     - A, as staged
   * - 63 to 59
     - reserved, 0
   * - 127 to 64
     - segment 0, at o = 64
   * - 191 to 128
     - segment 1, at o = 128, all 0 when C = 1
   * - 255 to 192
     - reserved, 0

The job tag, status and list size code are where a downlink record has them, so you can tell the records of a UCI job from the job tag before you know their length.

.. list-table:: Segment fields, from bit o of the header slot
   :header-rows: 1

   * - bits
     - field
   * - o + 3 to o
     - segment status
   * - o + 7 to o + 4
     - table set
   * - o + 19 to o + 8
     - decoder cycle count, saturating at 4,095
   * - o + 31 to o + 20
     - reserved, 0
   * - o + 47 to o + 32
     - final path metric
   * - o + 63 to o + 48
     - table generation of the segment's snapshot

Each segment reports its own set and generation, because the two segments choose their sets from their own LLRs and are dispatched in different cycles, so a commit can fall between them. The fields of a segment follow its status as for a downlink pair.

.. list-table::
   :header-rows: 1

   * - segment status
     - set
     - generation
     - metric
     - cycles
     - payload bits
   * - OK, CRC failure
     - chosen set
     - snapshot's
     - reported path's
     - counted
     - decoded
   * - invalid
     - 0
     - 0
     - 0
     - 0
     - 0
   * - no-table
     - chosen set
     - snapshot's
     - 0
     - 0
     - 0
   * - aborted
     - 0
     - snapshot's
     - 0
     - counted until the segment ended, 0 if its decode had not started
     - 0
   * - skipped
     - 0
     - 0
     - 0
     - 0
     - 0

Payload slot p (1 to s - 1) holds a_(256(p-1)) to a_(256(p-1) + 255), a_j in bit j mod 256, and bits from A up are 0. The payload is a_0 to a_(A-1) in order: the filler bit is removed and the two segments are joined. With C = 1, a_j is bit j of the segment's c. With C = 2 and F = A' - A filler bits (0 or 1), a_j is bit j + F of segment 0's c for j < A_s - F, and bit j + F - A_s of segment 1's c from there on. The bits that come from a segment whose status is neither OK nor CRC failure are 0.

The codeword status is OK only when every segment passed its CRC. It is the largest status code among the segments, which gives the codeword status for every combination of segment statuses.

.. list-table::
   :header-rows: 1

   * - codeword status
     - segment statuses
   * - OK
     - every segment OK
   * - CRC failure
     - every segment OK or CRC failure, at least one CRC failure
   * - invalid
     - at least one invalid, the others OK, CRC failure or invalid. Only every segment invalid occurs, because the segments of a codeword are valid or invalid together
   * - no-table
     - at least one no-table, none aborted or skipped
   * - aborted
     - at least one aborted, none skipped
   * - skipped
     - at least one skipped

A codeword of one segment therefore has that segment's status. A codeword with one segment decoded and the other aborted reports aborted and carries the decoded segment's payload bits, its metric, set and generation, so you can still use them. Early-terminated never appears in a UCI record.

Writing the ring
~~~~~~~~~~~~~~~~

The block keeps an issue index, which advances when a burst's address is accepted, and writes a record of s slots only while ``issue - RING_RD + s <= 2^RING_SIZE`` (modulo 2^16), so a record is written only when all its slots are free. DCI and PBCH records are written up to eight per burst (two beats each), and a DCI or PBCH record that is ready is never held back for ring space while one slot is free: the burst is then shortened to the free slots. A UCI record is written in a burst of its own of 2s beats, which is split at the end of the ring and at every 4 KB boundary that it crosses. A burst never crosses the end of the ring or a 4 KB boundary, and never holds records of two jobs.

``RING_WR`` advances by a record's slot count when the write response of the last burst that holds its slots arrives, so ``RING_WR`` never passes the header of a record whose payload is still in flight. A DCI or PBCH record is never split, so ``RING_WR`` advances by n at the response of a burst of n of them. A response other than OKAY sets ``IRQ_STATUS.WRITE_ERROR`` and ``ERR_DETAIL.WRITE_RESP``, and the slots still count as written. ``JOB_DONE`` is set when the response for the last burst of a job's last record arrives, and ``JOBS_DONE`` counts it.

``IRQ_STATUS.RING_THRESH`` is 1 while the ``RING_THRESH`` register is not 0 and the unread slots ``RING_WR - RING_RD`` (modulo 2^16) are at least it, so that a host can drain a ring that is smaller than a job. A record of several slots can wait for space while fewer slots than your threshold are unread, so ``IRQ_STATUS.RING_STALL`` is 1 while the next record to be written has all its results and ``issue - RING_RD + s > 2^RING_SIZE``. For a DCI or PBCH record that means the ring is full. An interrupt-driven host that posts UCI jobs enables both causes.

``RING_BASE_LO``, ``RING_BASE_HI`` and ``RING_SIZE`` may be written only while no record is pending (``STATUS`` bit 10 clear), and a write at any other time gets SLVERR and is ignored. A write of ``RING_SIZE`` with a value below 3 while a UCI job is live gets SLVERR and is ignored too. An accepted write of ``RING_SIZE`` sets ``RING_WR``, ``RING_RD`` and the issue index to 0. A write of ``RING_RD`` takes effect at once, and a burst whose space check already passed is not recalled.

Interrupts
----------

``irq_o`` is high while any bit of ``IRQ_STATUS AND IRQ_ENABLE`` is set. Event bits are set in the cycle of their event and stay set until you write 1 to them. An event in or after the cycle in which your clearing write is performed leaves the bit set. A register write is performed at the earliest in the cycle after both its address and its data have been accepted, and the events of a record write response (``JOB_DONE``, ``WRITE_ERROR``) count in the cycle after that response. ``RING_THRESH`` and ``RING_STALL`` are levels that follow their conditions (see Writing the ring), and writes do not change them.

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - requests
     - outcome
   * - commit and dispatch in the same cycle
     - the dispatched pair's snapshot is the state before the commit
   * - a doorbell and a staging write
     - register writes are performed one at a time, so a staging write belongs to the next job if it is performed after the doorbell
   * - ``RING_RD`` write and a write response in the same cycle
     - both take effect
   * - ``TBL_LOAD`` while a load runs
     - SLVERR, the running load continues
   * - a commit while a load of the same set runs
     - the commit uses the image staged before, if any, and the running load stages afterwards
   * - boundary shadow writes while decodes run
     - no effect until the next commit, and none on pairs dispatched before it
   * - a fill of an expired job arriving
     - dropped without an error, see Deadlines and abort
   * - ``ABORT`` in the cycle in which the job's last pair is dispatched
     - the pair is aborted or completes, and reports once
   * - an expiry and a core's result hand-over in the same cycle
     - the result is kept
   * - an expiry while records wait under write backpressure
     - the waiting records are written unchanged
   * - a doorbell naming the tag of a job whose last record is in flight
     - refused until the write response of that record's last burst arrives
   * - a ``RING_SIZE`` write below 3 while a UCI job is live
     - SLVERR, the ring is unchanged
   * - an expiry between the two segments of a codeword
     - one record, with one segment decoded and the other aborted or skipped
   * - a ``CORE_ONLINE`` change and a dispatch in the same cycle
     - a core whose bit is cleared in that cycle may still take the pair, and finishes it while draining
   * - a commit while a core is offline
     - no effect on the core, which copies its tables again after waking when the next pair needs them
