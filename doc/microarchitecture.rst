Microarchitecture
=================

Castlebar-SCL is one synchronous block on ``clk_i``. The top module ``cb_top`` contains a register block, an LLR ingest unit with two CCE slots, a scheduler, a table store, a record writer and ``NUM_CORES`` decoder cores. Each core contains its own front end (gather, rate recovery, set choice and quantizer), a code plan, a PE array and a path unit. The port behaviour is fixed by the interface specification and the decode by the decoder algorithm document. This document describes how the RTL implements them, so that you can place the block on a chip and find your way through its source.

Unit tree
---------

.. list-table::
   :header-rows: 1

   * - unit
     - file(s) under ``rtl/``
     - job
     - main storage
     - instances
   * - ``cb_top``
     - ``top/cb_top.sv``
     - unit wiring, reset synchronizer
     - none
     - 1
   * - ``cb_csr``
     - ``top/cb_csr.sv``
     - AXI4-Lite registers, staging writes, doorbell, interrupt
     - registers, 15 boundary shadows
     - 1
   * - ``cb_llr_in``
     - ``top/cb_llr_in.sv``
     - stream ingest, two LLR slots, orphan drops, owed-fill list, gather arbiter
     - two ``cb_ram_sp`` of ``SLOT_UNITS`` x 7 rows of 128 bits, four owed entries in registers
     - 1
   * - ``cb_sched``
     - ``top/cb_sched.sv``, ``top/cb_sched_stage.sv``, ``top/cb_sched_deadline.sv``, ``top/cb_sched_walk.sv``, ``top/cb_sched_uci.sv``, ``top/cb_sched_pick.sv``, ``top/cb_sched_rob.sv``, ``top/cb_sched_claim.sv``, ``top/cb_sched_live.sv``
     - staging registers and doorbell check, job queue, fill binding, pair enumeration, dispatch, deadlines and abort, reorder buffer, kill mask, fill claims, tag liveness, slot release
     - ``cb_ram_sp`` of 2,048 x 32 (candidate words of four jobs in the lower half, codeword words in the upper half), ``cb_ram_1r1w`` for the UCI payloads of the reorder entries, four queued jobs, ``ROB_ENTRIES`` reorder entries and nine live tags in registers
     - 1
   * - ``cb_tbl``
     - ``top/cb_tbl.sv``
     - table store, image DMA with CRC-32, staging and commit, set map, reference counts, read arbiter
     - ``cb_ram_sp`` of 1,280 x 128 (20 banks of 64 rows)
     - 1
   * - ``cb_out``
     - ``top/cb_out.sv``
     - ring indices, record bursts on the AXI4 write channels, job-done and threshold events
     - eight 256-bit records and two 1,024-bit UCI segment payloads in registers
     - 1
   * - ``cb_core_slice``
     - ``core/cb_core_slice.sv``
     - drain states, clock gate, wake acknowledgement, output masks
     - none
     - ``NUM_CORES``
   * - ``cb_core``
     - ``core/cb_core.sv``
     - pair hand-over, UCI segment code, front-end and decoder sequencing, kills, result register
     - one pair descriptor, one result with the upper 512 payload bits beside it, one aborted or stopped result
     - ``NUM_CORES``
   * - ``cb_rrec``
     - ``front/cb_rrec.sv``, ``front/cb_rrec_walk.sv``
     - gather requests, rate recovery, UCI channel deinterleaver, d-domain readout
     - 1,024 recovered 16-bit sums and a buffer of 64 LLRs in registers
     - one per core
   * - ``cb_quant``
     - ``front/cb_quant.sv``
     - magnitude sum, set choice, stop bit, table fetch, quantizer
     - tags of the two table-copy halves, 15 boundary products
     - one per core
   * - ``cb_plan``
     - ``core/cb_plan.sv``, ``core/cb_plan_frozen.sv``, ``core/cb_plan_info.sv``, ``core/cb_plan_tree.sv``
     - info set, info map and node schedule of a code, in an active and an idle half
     - two ``cb_ram_2p`` of 128 x 9 bits (node lists), two info maps of 164 entries, info and parity-check masks of 1,024 bits, all in registers
     - one per core
   * - ``cb_pe``
     - ``core/cb_pe.sv``, ``core/cb_pe_lane.sv``, ``core/cb_pe_chan.sv``, ``core/cb_pe_imem.sv``, ``core/cb_pe_tcopy.sv``
     - 8 lanes of 32 PEs with LUT f and g, channel memory, index memory with pointers, table copy
     - channel indices (2 x 1,024) and table copy in two halves, index memory of 8 x 1,022 indices, all in registers
     - one per core
   * - ``cb_path``
     - ``core/cb_path.sv``, ``core/cb_path_ctrl.sv``, ``core/cb_path_ctrl_walk.sv``, ``core/cb_path_ctrl_child.sv``, ``core/cb_path_ctrl_best.sv``, ``core/cb_path_sort.sv``, ``core/cb_path_rank.sv``, ``core/cb_path_pen.sv``, ``core/cb_path_crc.sv``, ``core/cb_path_psum.sv``, ``core/cb_path_mem.sv``, ``core/cb_path_mem_seg.sv``, ``core/cb_path_post.sv``
     - decode sequencer, path metrics, sorter, reliability order, partial sums, CRC and RNTI tracking, UCI parity bits and CRC, decoded bits, early termination, final selection
     - per-path state in registers
     - one per core

The shared types are in ``pkg/cb_pkg.sv``. ``pkg/cb_rom_pkg.sv`` holds the reliability sequence, the interleaving pattern, the sub-block pattern and the CRC columns. It is generated from the installed py3gpp package by ``scripts/gen_rom_pkg.py``, and ``make rom`` fails when the committed file differs from a fresh one. ``core/cb_dec.sv`` is a wrapper of plan, PE array and path unit for the decoder testbench and is not in the file list.

Memories
--------

Three memories are built from SRAM macros, each behind ``cb_ram_sp``. The wrapper keeps arrays of up to 4,096 bits in registers and tiles larger ones from the ASAP7 fakeram macros (``fakeram_256x128`` when the width is a multiple of 128, ``fakeram7_256x32`` otherwise). Its read data is valid in the cycle after the request and is held in a register from then on, because the macro output is not defined after a write or an idle cycle.

.. list-table::
   :header-rows: 1

   * - memory
     - words x bits
     - macros, small build
     - macros, large build
   * - LLR slot (two per block)
     - ``SLOT_UNITS`` x 7 x 128
     - 2 x 2 ``fakeram_256x128``
     - 2 x 4 ``fakeram_256x128``
   * - candidate RAM
     - 2,048 x 32
     - 8 ``fakeram7_256x32``
     - 8 ``fakeram7_256x32``
   * - table store
     - 1,280 x 128
     - 5 ``fakeram_256x128``
     - 5 ``fakeram_256x128``

The UCI payloads of the reorder buffer are kept in ``cb_ram_1r1w``, which has one read and one write port. Each entry has two rows of 512 bits, at row addresses 2r and 2r + 1 of entry r, because the macros have no write mask and a core hands a long payload over in two beats. The wrapper keeps arrays of up to 4,096 bits in registers (8 x 512 bits in the small build) and tiles larger ones from ``fakeregfile_64x64`` register files, eight of them side by side for the 32 x 512 bits of the large build, which use half of their 64 rows. Like ``cb_ram_sp`` it gives read data in the cycle after the request and holds it from then on. A read of the row being written in the same cycle is not defined, and an assertion checks that it never happens.

The node lists of the plan use ``cb_ram_2p``, which is always built from registers and reads the old word when a read and a write meet on one address. Every other store in a core (recovered values, channel indices, table copy, index memory, partial sums, decoded bits) is a register array, because it is read across all paths or all 32 PEs in every cycle.

Data flow of one pair
---------------------

A pair passes through the block in the following steps.

1. The host stages a job and writes ``DOORBELL``. Candidate words went into the candidate RAM at the queue position of the next job as they were staged. ``cb_sched_stage`` checks the header in three cycles (group pair counts, total, decision), and ``cb_csr`` holds the write response until the result is known. An accepted job enters the four-entry queue.
2. ``cb_llr_in`` writes each accepted beat, one cycle later, into the slot that its fill took. The job at the head of the queue binds a complete fill with its tag.
3. ``cb_sched`` fetches the head job's candidates into a two-entry buffer and walks each size mask, lowest size first, at most one pair a cycle. The pair register holds the pair until it leaves. A valid pair is dispatched to a free online core, chosen round-robin, when a reorder entry is free. The dispatched descriptor carries the table snapshot that ``cb_tbl`` presents in that cycle. An invalid pair takes a reorder entry that is already complete and goes to no core.
4. The core's ``cb_rrec`` requests the candidate's 7 x level beats through the gather port and accumulates them into the d-domain store, while ``cb_quant`` sums their magnitudes. ``cb_plan`` builds the code plan in its idle half at the same time.
5. ``cb_quant`` chooses the set and, unless the set was forced, reads the set's stop bit for the pair. A stopped pair ends here (see Stopped pairs under Decoder core). Otherwise ``cb_quant`` copies the set's table rows from the table store into the PE array's idle table half, then reads the recovered values one row of 32 a cycle and writes their indices into the idle channel half.
6. When the front end is done, the plan is ready, the decoder is idle and the result register is empty, the core swaps all idle halves in (``swap``) and starts ``cb_path``. The front end then takes the next pair while this one decodes.
7. ``cb_path`` drives the PE array node by node, and its result goes to the core's result register, which writes it into the pair's reorder entry.
8. The reorder buffer hands complete entries to ``cb_out`` in pair order. ``cb_out`` packs them into bursts, and ``RING_WR`` advances when a burst's write response arrives.

Register block
--------------

``cb_csr`` accepts AW and W independently and holds each until both are there. A write is performed in the cycle when both are held and no write response is waiting, so writes are performed one at a time in acceptance order. A doorbell write is held in addition until the scheduler reports its result, and only then is the response raised. A read is performed in the cycle its address is accepted, and the next address is not accepted until the read data has been taken. A write is performed at the earliest in the cycle after both halves are accepted, so ``arready`` stays low while both halves are held, to keep reads behind every accepted write. A read accepted in the same cycle as the second half of a write is performed first, as the interface specification requires. An access whose address bits 1 and 0 are not zero is not performed and gets SLVERR.

Command pulses leave the block in the cycle the write is performed, with their data taken straight from the held write word.

.. list-table::
   :header-rows: 1

   * - output
     - pulse on
     - data
   * - ``stage_we_o``
     - a write into the staging or codeword window that gets OKAY
     - ``stage_word_o`` (address bits 11 to 2, so codeword word w of codeword c is 512 + 2c + w), ``stage_wdata_o`` (bit 31 of ``JOB_DEADLINE`` cleared)
   * - ``doorbell_o``
     - a ``DOORBELL`` write with all strobes set
     - none
   * - ``abort_o``
     - an ``ABORT`` write with all strobes set
     - ``abort_tag_o``, bits 15 to 0 of the write
   * - ``owed_clear_o``
     - an ``OWED_CLEAR`` write with all strobes set
     - none
   * - ``load_start_o``, ``commit_o``, ``ring_reset_o``
     - an accepted ``TBL_LOAD``, ``TBL_COMMIT`` or ``RING_SIZE`` write
     - ``load_set_o``, ``commit_mask_o``

The scheduler answers a doorbell with ``doorbell_done_i`` and a result on ``doorbell_result_i``, which the block copies into ``JOB_STATUS`` bits 2 to 0. Every result other than 1 raises ``DOORBELL_REFUSED`` and the SLVERR response, and sets one ``ERR_DETAIL`` bit.

.. list-table::
   :header-rows: 1

   * - result
     - meaning
     - ``ERR_DETAIL`` bit
   * - 1
     - accepted
     - none
   * - 2
     - queue full
     - 5
   * - 3
     - header out of range
     - 6
   * - 4
     - job tag live
     - 9
   * - 5
     - fill tag owed
     - 10
   * - 6
     - staging write rejected
     - 8
   * - 7
     - UCI job on a ring of fewer than 8 slots
     - 11

``doorbell_stage_err_o`` is set by any write into the staging window that gets SLVERR, including a partial or misaligned one. It is cleared when a doorbell result comes back, accepted or refused, and not when the doorbell is performed. Because no write is performed while a doorbell waits, the level is stable over the whole check, and the scheduler may sample it in any cycle of it. A ``DOORBELL`` write with a partial strobe is not a doorbell and leaves the level set.

``RING_SIZE`` takes any value from 0 to 15 while no record is pending, except a value below 3 while ``uci_live_i`` is high. The scheduler raises ``uci_live_i`` from the doorbell of a UCI job until the job-done event of the last live UCI job. ``IRQ_STATUS`` bits 1 and 8 are registered copies of ``ring_thresh_hit_i`` and ``ring_stall_i``, the ring levels of ``cb_out``, so writes do not change them.

``CORE_STATUS`` is built from ``core_busy_i`` and ``core_state_i`` without a register stage. Bits 11 to 8 decode the offline state (2) of each core, and bits 23 to 16 carry the raw states. ``STATUS`` bit 11 is ``owed_nonempty_i``. ``CORE_ONLINE`` resets to ``NUM_CORES`` ones and drives ``core_online_o`` directly.

``STATUS.IDLE`` is ``idle_i``, which ``cb_top`` drives high while no fill is open (``fill_active_o`` of ``cb_llr_in``), no image read is outstanding (``dma_active_o`` of ``cb_tbl``, high from its ``ARVALID`` to the last read beat of the burst) and no record burst is open (``burst_active_o`` of ``cb_out``). Records that wait in ``cb_out`` or in the reorder buffer do not hold it low. They show in ``STATUS`` bit 10, which is high while the reorder buffer holds an entry or ``busy_o`` of ``cb_out`` is high.

LLR ingest
----------

A fill takes the lower free slot when its first beat is accepted. Beats then go through one write register into the slot RAM, with -128 replaced by -127 and bytes 12 to 15 of the seventh beat cleared. The unit counts complete units and drops beats past ``SLOT_UNITS`` x 7. The orphan rules of the interface specification are evaluated in the cycle the scheduler binds (``bind_drop``) or waits at the head of the queue (``wait_drop``).

Gather requests of the cores are granted round-robin, one beat a cycle for the whole block. The granted unit and beat are turned into a row address (8u - u + b, to avoid a multiplier) and registered, the slot RAM is read in the next cycle, and the data is registered once more, so a core sees its beat three cycles after its grant. A slot is written only while a fill is in progress and read only while it is bound, and a fill never goes into a bound slot, so the two never meet on one RAM.

Owed fills
   The owed-fill list keeps up to four claims of expired jobs, oldest first. An entry holds the fill tag, the number of fills with that tag that must start before its own, the queue entry of its job, and a mask of the queue entries whose jobs named the same tag and were behind the expired job. When a fill starts, an entry of its tag with a count of 0 is removed and the fill is dropped. Every other entry of the tag counts down by one. A dropped fill is accepted up to ``tlast`` but is not written, does not mark its slot full and raises no input error. ``OWED_CLEAR`` empties the list.

   The scheduler hands over one claim at a time (see Scheduler). The ingest places it in the order of claims on its tag. The position is the number of open claims ahead of it in the queue, plus the entries of the same tag whose mask contains the claim's queue entry. The unbound fills of that tag that are present take the first positions, in the order older slot, newer slot and fill in progress. If the position falls on one of them, that fill is dropped at once (an emptied slot, or a fill in progress that is dropped from then on). Otherwise an entry is added with the position less the present fills as its count, and the oldest entry is evicted if the list is full. An eviction counts down by one every entry of the evicted tag whose queue entry is in the evicted entry's mask, and the new claim if its own queue entry is, because those claims counted the evicted claim's fill, which has not started. A job with an owed tag cannot be posted, so every such entry was already in the queue when the evicted entry took its mask. The first beat of a fill is held back in the cycle a claim is placed, so that the fills counted by the claim do not change under it.

   ``fill_active_o`` is high from the first beat of a fill to its ``tlast`` beat, also while the source pauses and for a dropped fill, so ``STATUS.IDLE`` stays low until the fill has ended.

Scheduler
---------

``cb_sched`` holds the job queue, the expired and claim flags of the queue entries, the binding of the head job, the candidate RAM, the pair register and the slot counters. The other parts are sub-modules.

.. list-table::
   :header-rows: 1

   * - module
     - contents
   * - ``cb_sched_stage``
     - staging registers and the doorbell check
   * - ``cb_sched_deadline``
     - the cycle counters and the expiry sum of the staged job
   * - ``cb_sched_walk``
     - candidate fetch, the two-entry buffer, the size-mask walk and the checks for invalid pairs
   * - ``cb_sched_uci``
     - codeword fetch, the segment parameters, the checks for invalid codewords and the segment walk
   * - ``cb_sched_pick``
     - round-robin choice of a free online core
   * - ``cb_sched_rob``
     - reorder buffer and kill mask
   * - ``cb_sched_claim``
     - fill claims of expired jobs
   * - ``cb_sched_live``
     - job tags that wait for the write response of their last record

The queue keeps the header, size and RNTI words of four jobs in registers and their candidates in the candidate RAM, addressed by queue position and candidate index. Staging writes have priority on the RAM port, and the fetch of the head job's candidates waits for them. The written flag and the pair count of each of the 256 candidates are mirrored in registers. The pair count is the number of sizes in the candidate's size mask, counted when the candidate word is written, and the candidate count is decoded into group and member flags when ``JOB_HDR1`` is written. The doorbell check then adds the pair counts of each group of 16 candidates as a balanced tree in its first cycle, and the 16 group sums the same way in its second.

UCI jobs
   The two words of codeword c are kept in the upper half of the candidate RAM, in entries 2c and 2c + 1 of the job's queue position, so a candidate write never overwrites a codeword word and the reverse. Only the defined fields are written, and the reserved bits read back as 0. The stage mirrors the written flag of every codeword word and three flags of every codeword (A at least 360, A at least 1,013, E at least 1,088), taken from the word as it is written. The codeword count is decoded into group and member flags of eight codewords when ``JOB_HDR1`` is written, next to the candidate decode, and the job kind bit of ``JOB_HDR0`` chooses which of the two the check uses. A UCI codeword counts one pair, or two when the flags give two segments, and the group sums and the total use the same trees as the candidates. The ring refusal (7) is decided after the header and before the live tag.

   ``cb_sched_uci`` walks the head job when it is a UCI job, and ``cb_sched_walk`` when it is a downlink job. It reads the two words of each codeword in consecutive fetches and passes the joined codeword through three registers before the segment walk: the first computes C, A_s, the filler flag and E_r with shifts and one add, and checks the ranges of A and E and the fill (``E <= 108 (units - first unit)``, the product as four shifted terms), the second computes K_r and checks ``K_r + n_PC > E_r``, and the third holds the checked codeword for the walk. Every N up to 1,024 is decoded, so no check depends on n. A new codeword is fetched only while fewer than four codewords are between their first fetch and their last segment, so the landing codeword always finds the first register free. The walk emits segment 0 and then segment 1 of a codeword, at most one pair a cycle, with the pair descriptor's UCI fields, and marks both invalid when a check failed. The pair register keeps the codeword index, the segment index, the two-segment flag and A for the reorder allocation.

   A 32-entry FIFO keeps the kind of every live job in doorbell order, pushed at acceptance and popped at the job-done event, and a counter of the UCI jobs in it drives ``uci_live_o``. Thirty-two covers the four queued jobs, one job per reorder entry, the pair register and the nine jobs of ``cb_sched_live``.

The reorder buffer has ``ROB_ENTRIES`` entries, allocated in pair order as pairs leave the pair register. Each entry keeps the job context (tag, pair number, candidate, size index, list size, A', last pair of the job, and for a UCI segment the codeword index, segment index, segment count, A and the record's slot count) and is completed by the core result addressed by ``rob_idx``. The result stays in registers with the 140 payload bits of a DCI record, and the payload of a decoded UCI segment (status OK or CRC failure) goes into the payload RAM at the entry's rows. Only one row is written a cycle. When several cores offer payloads together the lowest core's is taken, and the others see ``result_ready_o`` low. A result without a payload (every DCI and PBCH result, and a segment that is invalid, no-table or aborted) writes no row and is always taken at once.

   A segment above 512 bits comes as two beats (see Core result port in the interface specification). The first beat, with ``pay_more`` set, is written to row 0 and sets ``hold_q`` with the core and the reorder index. In the next cycle the port belongs to that core alone, its second beat is taken and written to row 1, and only then is the entry marked done. Other cores that offer a payload in that cycle wait one more cycle, so a core waits at most two cycles for each core below it. The fields of the second beat equal those of the first, and the entry's result registers take both. The kill mask bit of an entry that owes its second beat is held low, because the result is already complete, and the entry neither retires nor counts as ended between the beats. Assertions check that the second beat is offered and taken in the cycle after the first, by the same core for the same entry, that no second beat comes without a first, that one row is written a cycle and only to a waiting entry, and that every result without a payload is taken in the cycle it is offered. The head entry is offered to ``cb_out`` when it is complete, and the record is assembled from context and result without a register stage. A two-segment codeword is offered only when both its entries are complete, as one record whose first slot is the UCI header: each segment's fields as its status allows, and the codeword status as the larger segment status. Its two entries retire together. ``rec_uci_o`` marks a UCI record, and ``cb_out`` reads the payload rows through ``pay_rd_i``, ``pay_rd_seg_i`` and ``pay_rd_row_i`` while the record is offered. A counter per slot tracks the pairs dispatched from the slot less the gathers finished. A slot is released when the last pair of its job has left the pair register and the counter is zero.

Deadlines and abort
   A 32-bit cycle counter runs from reset. An accepted job stores its expiry cycle, the counter at acceptance plus ``JOB_DEADLINE``, in its queue entry. The pair register copies it from the head job, and every reorder entry from the pair register, so that a deadline still acts after the queue entry has been freed or reused. Each of these holders compares its expiry with the counter and keeps an expired flag, and an ``ABORT`` sets the flag of every holder whose job tag equals the abort tag. Since the counter is one bit wider than a deadline, a compare matches exactly once. The expired flag of a pair that leaves the pair register in the cycle of its expiry or abort is passed straight into its reorder entry.

   The expiry is added before the doorbell is accepted, so the queue entry is written from a register. The sum starts from a second counter that runs two cycles ahead of the first, which leaves the first counter to the expiry compares, whose number grows with the reorder buffer. The low 16 bits of that counter and of the staged deadline are added and registered with their carry, and the high halves are added with the carry in the next cycle. The sum therefore uses the deadline of two cycles before the acceptance. That is the accepted deadline, because no staging write is performed in the doorbell cycle or during the two cycles of the check. Assertions check that the staged deadline is unchanged over those cycles and that the expiry at acceptance equals the counter plus the deadline. A doorbell check of one cycle would need a sum of one cycle again.

   A pair whose job has expired is not dispatched. It leaves the pair register into a reorder entry that is already complete with status skipped, at most one a cycle, and the pairs behind it are enumerated the same way. The reorder buffer drives ``kill_mask_o`` bit r while entry r is allocated, expired and waiting for its result, and every core ends the pair it holds under a set bit. A result is written as the core returns it, so a pair that finished before the kill took effect keeps its result. ``evt_aborted_o`` is pulsed one cycle after a record with status aborted or skipped leaves the reorder buffer.

Fill claims
   An expired job that had not bound a fill is handed to the ingest as a claim by ``cb_sched_claim``, oldest first and one a cycle. The claim is registered and carries the signals below. The job is then enumerated without a fill, with every pair skipped. While a claim is picked or on its way, the head job neither binds nor reports that it waits, so no orphan drop changes the fills the claim counts. Claims are not picked in the two cycles of a doorbell check, so that the fill tag check sees every claim.

.. list-table::
   :header-rows: 1

   * - signal
     - width
     - meaning
   * - ``claim_valid_o``
     - 1
     - one-cycle pulse, a claim to place
   * - ``claim_tag_o``
     - 8
     - fill tag of the expired job
   * - ``claim_ahead_o``
     - 3
     - queued jobs ahead of it that name the same tag and have not bound a fill or been claimed
   * - ``claim_pos_o``
     - 2
     - queue entry of the expired job
   * - ``claim_behind_o``
     - 4
     - queue entries behind it that name the same tag and have not bound a fill or been claimed

Each queue entry compares its fill tag with those of the other entries and forms two masks of the open claims with the same tag, one of the entries ahead of it and one of those behind it in queue order. The order comes from each entry's distance to the head. The pick of the oldest waiting entry is one-hot and selects the masks of one entry, and the claim count is the number of bits set in its mask of entries ahead. No tag compare waits for the pick.

Tag liveness and the doorbell check
   ``cb_sched_live`` keeps the job tags whose last record has left the reorder buffer, pushed at that record and popped at the job-done event of ``cb_out``. Because jobs complete in order, it is a FIFO. It holds nine tags, which is what ``cb_out`` can hold (eight buffered records, and the burst that waits for its response, which never holds two job ends), and an assertion checks that it never overflows. A job tag is live while it is in a queue entry, the pair register, a reorder entry or this FIFO. In every cycle the staged job tag is compared with all of them and the staged fill tag with the owed-fill list and the claim on its way, and both results are registered. The decision cycle of the doorbell check uses the values from the cycle before it, so a job whose write response arrives during the check can still refuse the tag. The staging-error level is sampled in the doorbell cycle. The result is the first that applies of full (2), staging error (6), header (3), ring (7), live tag (4), owed fill tag (5) and accepted (1).

Table store
-----------

The loader state machine has the states ``LOAD_IDLE``, ``LOAD_ADDR``, ``LOAD_DATA`` and ``LOAD_CHECK``. A load takes the lowest free bank, where a bank is free when it is neither mapped nor staged nor held by a reference count nor being loaded. It reads the image as four bursts of 16 beats and writes every beat into the store. Beats 0 to 62 are also registered and folded into the CRC-32 over the next two cycles, one beat a cycle. In the first cycle, the term of the beat alone is computed as one parity a CRC bit over the data bits that feed it, from a table built at elaboration. In the second, the running CRC is advanced over 128 bits the same way and the term is added. A read error ends the load at the end of its burst. ``LOAD_CHECK`` waits until the last term has been added, then compares the complemented CRC with the low word of beat 63 and stages the bank for its set.

A commit writes the set map, the boundaries and the generation in one cycle. The snapshot presented to the scheduler is the registered state, so a pair dispatched in the commit cycle sees the state before it. Each bank has a 6-bit reference count, and an assertion checks that no count reaches 63. A dispatch adds one to the bank of every set mapped in the snapshot, and a core that hands its result back subtracts one for every set mapped in the pair's snapshot. The release is registered before it is counted, because it comes late in the cycle from the result select of the core, so a bank whose last reference returns in cycle t is free from cycle t + 2. Dispatches are counted at once, so a bank is never freed early. For each bank, the sets that map it and the registered releases that name it are counted in balanced trees, so that a dispatch only selects the first count, and each reference count is updated with one addition and one subtraction. Each bank also has a load serial, incremented when a load into it starts, so that a core can tell a reloaded bank from the image it already holds.

The store port gives an image beat priority over core reads, and grants core reads round-robin. Read data reaches the core two cycles after the grant.

Record writer
-------------

``cb_out`` buffers up to eight DCI records and has the states ``OUT_IDLE``, ``OUT_BURST`` and ``OUT_RESP``, so one burst is outstanding at a time. Ring indices count 32-byte slots. The burst size is the smallest of the buffered records, the records up to the first job end, the free ring entries (``2^RING_SIZE`` less the issue index minus ``RING_RD``), the records to the end of the ring and the records to the next 4 KB boundary. Because the free entries are one term of that minimum, a burst is shortened to the space that is left rather than waiting for room for all buffered records, so a ring with one free entry always takes the next record and the unread count can reach ``RING_THRESH``. The last three are computed one cycle ahead in registers, and a new burst waits one cycle after an address handshake, a ``RING_SIZE`` write or a change of the ring base or size. A burst starts when the buffer is full, when no further record is offered, or when a job end is buffered, so that a job's done event is never held back by the next job.

A UCI record is taken once the DCI buffer is empty and no earlier UCI record has data left to send. ``cb_out`` reads rows 0 and 1 of segment 0 and then of segment 1 from the reorder buffer, one a cycle, into two 1,024-bit segment registers, and then takes the record with its header slot. It keeps a segment's rows only when its status is OK or CRC failure, and keeps row 1 only when A_s is above 512, because that row was not written for a shorter segment. No DCI record is taken while a UCI record has data left, so ``cb_out`` never holds more than nine job ends. The record's first burst starts only when all its slots are free, and each burst is the smallest of the slots left, the slots to the end of the ring and the slots to the next 4 KB boundary. The write index moves by the whole record at the response of its last burst, and every earlier burst moves it by 0. ``RING_STALL`` is registered from the next record to be written: a UCI record that has not started, else the first buffered DCI record, else the record that the reorder buffer offers.

``burst_active_o`` is high in every state but ``OUT_IDLE``, so from the first cycle of a burst's address to its write response, and it feeds ``STATUS.IDLE``. ``busy_o`` is also high while DCI records wait in the buffer, while a UCI record is held and while its payload rows are read. It feeds ``STATUS`` bit 10 and holds off writes of the ring base and size. No burst starts while ``stop_i`` is high, so under ``STOP`` the output ``burst_active_o`` falls at the response of the burst in flight, even when records wait.

The beats of a UCI record come from a pipeline of two registers that stalls under write backpressure. The first holds, for the next beat, the chunk selects and the bit limits of each segment: segment 0 supplies the bits below floor(A/2) with two segments (below A with one), from bit F on, and segment 1 the bits from floor(A/2) up to A, which is A_s - F. The second register holds the beat, built from two of the eight 128-bit chunks of each segment, segment 0 shifted down by F and segment 1 shifted up by floor(A/2) mod 128 bits, each masked to its bits. The join therefore costs a 7-level shifter of 256 bits and no search.

Decoder core
------------

A core holds one pair in its front end and one in its decoder. The front end, the plan, the channel memory and the table copy have an active half, read by the decoder, and an idle half, written for the next pair. The ``swap`` pulse exchanges them. A no-table pair swaps as well, so that its plan leaves the idle half, but it goes straight to the result register. The reorder buffer takes a result in the cycle it is offered, and the handshake of its last beat returns the pair's snapshot to the reference counts.

Stopped pairs
   A pair whose set was chosen from its magnitude sum and whose stop bit is set never swaps. It retires from the front end like a killed pair (see Kill below) as soon as ``cb_quant`` reports the stop, its reads are back and the front result register is free. That register then holds status early-terminated, RNTI index 0xF, the chosen set and the generation, with metric, cycle count, RNTI value and payload 0. The plan built for the pair is dropped, and the front end takes its next pair at once, so a stopped pair never waits for the decode ahead of it and its result usually leaves the core before that decode's result. The reorder buffer restores the pair order.

   The result register and the front result register are offered on the one result port. When both are full, the one that was offered first stays on the port until it is taken, and the other waits. A stopped result is never dropped or offered twice, also while ``result_ready_i`` is low, and its snapshot release goes with its hand-over like that of any result. A kill that reaches a stopped result before it is first offered turns it into an aborted result (set 0). Once offered, the result is held unchanged until it is taken. Assertions check that the core takes each reorder index once, offers a result only for a pair that it holds, never holds two results of one pair, keeps an offered result stable and never swaps a stopped pair in.

Kill
   ``kill_mask_i`` holds one bit per reorder index, and the core compares it with the reorder index of its front-end pair and of its decoder pair. Both compares are registered, so a kill takes effect one cycle after its bit rises. A pair whose result is already in the result register keeps it, and so does a decode that finishes in the cycle the registered kill arrives.

   A killed decoder pair ends through ``abort_i`` of the sequencer, which leaves the walk the same way an early stop does (``StDone``, payload cleared, operations, forks and sorts dropped) but reports status aborted with metric 0. The result then takes the normal path, with set 0 and the cycle count reached so far.

   A killed front-end pair stops its gather and table requests at once. ``cb_rrec`` counts the gather reads it was granted, drops their responses as they arrive and, if the gather was still open, signals ``gather_done_o`` once the last of them is back. ``cb_quant`` waits for its table reads and row reads in the same way and returns to ``StIdle`` without a done. The pair then retires into the front result register beside the first, which carries the aborted status, the reorder index and the generation, so that a long decode of the other pair never holds it back. Whichever register is offered first stays on the port until it is taken, and the release of the snapshot goes with it as usual. The channel and table-copy halves written by the killed pair are idle halves. The table-copy tag is marked valid only when the last row of a copy arrives, so a partial copy is fetched again by the next pair.

   ``cb_plan`` does not stop a build once started, so a plan requested by a killed pair is finished and then dropped with ``drop_i`` (``StReady`` back to ``StFree`` without a swap). The front end takes the next pair as soon as the killed one retires, and its plan request waits until the drop. A request that the plan never took is withdrawn instead.

UCI pairs
   A UCI segment is decoded as a pair of its own. Its descriptor has ``uci`` set and carries ``seg_a_len`` (A_s), ``filler``, ``e_len`` (E_r) and ``llr_offset`` (r x E_r), while ``pbch``, ``a_len``, ``al_log2`` and the RNTI fields are 0. The core works out the segment's code in the cycle it takes the pair: K_r is ``uci_k(seg_a_len)``, and n and the rate-matching mode come from ``uci_n_log2`` and ``uci_rm_mode`` of the package with K_r and E_r. Both are registered with the descriptor, so that the E_r arithmetic is not in front of the front-end start. A DCI or PBCH pair still takes its code from A' and the aggregation level, and drives every UCI input of the units with 0.

   .. list-table::
      :header-rows: 1

      * - unit
        - inputs for a segment
        - inputs held at 0 or not used
      * - ``cb_rrec``
        - ``uci_i``, ``e_len_i``, ``llr_offset_i``, and ``n_log2_i`` and ``rm_mode_i`` of the segment
        - ``al_log2_i``
      * - ``cb_quant``
        - ``uci_i``, ``e_len_i``, ``n_log2_i``
        - ``al_log2_i``, ``k_i``
      * - ``cb_plan``
        - ``prep_uci_i``, ``prep_seg_a_len_i``, ``prep_filler_i``, ``prep_e_len_i``
        - ``prep_a_len_i``, ``prep_pbch_i``, ``prep_al_log2_i``
      * - ``cb_path``
        - ``uci_i``, ``seg_a_len_i`` and ``filler_i`` of the plan's active half
        - ``rnti_count_i``

   Every segment that the core is given is decoded, with n from 5 to 10. The scheduler reports invalid codewords itself, so the core never produces status invalid. A segment passes the front end, the plan, the swap and the decode like a DCI pair. Only a segment can reach n = 10, because DCI and PBCH codes stop at n = 9.

   The path unit hands over ``SegPayloadW`` = 1,024 payload bits. A DCI or PBCH result has its payload in bits 0 to 139 and 0 above, and a segment has c_k in bit k for k < A_s, with the filler bit (when present) as bit 0 and 0. The result register keeps bits 0 to 511 in its ``payload`` field and bits 512 to 1,023 in ``result_upper_q`` beside it. The reorder buffer copies bits 0 to 139 of a DCI result into the record, whose format is unchanged.

Two-beat results
   A decoded segment (status OK or CRC failure) with A_s above 512 leaves the result register in two beats, as the interface guide specifies under Core result port. Only an N = 1024 segment has such a payload. The first beat has ``pay_more`` set and bits 0 to 511. When it is taken, the register clears ``pay_more``, sets ``pay_second`` and loads ``result_upper_q`` into the payload field, and it offers the second beat in the next cycle with every other field unchanged. The reorder buffer must take the second beat in that cycle.

   The front result register is never offered between the two beats. It is offered only while the result register is empty or when it was offered first, and the result register stays valid until its second beat is taken. ``release_valid_o`` goes with the last beat of a result only, so the snapshot is released once. A kill that reaches the core after the first beat changes nothing, because the result register does not react to a kill. Every other result (no payload, 512 payload bits or fewer, every DCI and PBCH result, and every front result) is one beat with both flags low.

   Assertions check that a DCI or PBCH pair arrives with every UCI field 0 and has n of 9 or less, that a segment arrives with its DCI fields 0 and is never stopped, that no result has status invalid, and that a decoded segment reports RNTI index 0xF, no early termination and no payload bit at A_s or above. For the two beats they check that a payload bit above 511 comes only with a two-beat result and that only OK and CRC-failure results take two beats. They also check that the second beat follows the first in the next cycle with the same reorder index, fields and snapshot, and is taken in that cycle, that the front result never comes between them, and that the snapshot is released with the last beat and never with the first.

Drain and clock gate
   ``cb_core_slice`` wraps ``cb_core`` with the drain state machine (``StOnline``, ``StDraining``, ``StOffline``, ``StWaking``, in the encoding of ``CORE_STATUS``) and a ``cb_clock_gate`` on ``clk_i``. The core runs on the gated clock. Pairs reach it only while the state is online, and ``pair_ready_o`` is low in every other state. A draining core closes its gate only in a cycle in which it holds no pair and its request, gather-done, result and release outputs are all low, because a gate closed during a hand-over would freeze the handshake with its valid high. While offline or waking, the outputs and the kill mask are masked. A wake-up opens the gate at once, and the core becomes online only when ``wake_ack_q``, a register on the gated clock that samples the waking state, has seen a clock edge. Waking therefore takes two cycles, and a bit cleared meanwhile is acted on after the core is back online.

Rate recovery
   ``cb_rrec`` issues one gather request a cycle while granted. Each returned beat is registered, then its up to 16 LLRs are rotated into the 16 lanes of the d-domain store (64 rows of 16 values, which a beat touches in at most two rows), the old values are read, and the sums are written in the next cycle. Two consecutive beats never touch the same value because N is at least 32, so the write of one beat overlaps the read of the next. A candidate's code is at most 512 long and repeats at most four times, so these reads cover only the 32 low rows and the low 10 bits of an entry, and an assertion checks that every candidate sum stays within ±511. Positions that no LLR reached read as 0 (puncturing) or +511 (shortening). The readout returns one row of 32 values in the d domain a cycle (``rd_row_i`` of ``ChanRowW`` bits, 32 rows at N = 1024), selected from the store by a constant table per N and row that is built at elaboration from the sub-block pattern. The rows of the pair's N are picked first, because N holds still for the whole readout, and the row number drives only the last select.

   The store keeps 16-bit sums, which hold up to 256 LLRs of magnitude 127 on one position exactly, as a UCI segment of 8,192 LLRs on N = 32 needs. The 32 sums of the read row are saturated to the range -511 to +511 after the row select, so a position of an N = 1024 segment that sums eight LLRs to ±1,016 reads as ±511. Candidate sums never reach the limits, so a DCI or PBCH pair reads the same values as before.

UCI segments
   A UCI segment starts at LLR ``llr_offset_i`` of its codeword. When the pair starts, ``cb_rrec`` compares the offset with every multiple of 108 to find the unit and the position in it, and the requests begin at that unit and beat. The requests and the responses each count the LLRs still to come, so the last beat is known without a divide. Lanes of the first and last beats outside the segment are cleared, both for the walk and on ``beat_llr_o``, so that the magnitude sum of ``cb_quant`` covers exactly E_r LLRs. The gather closes with the last beat of the segment.

   The beats are appended to a buffer of 64 LLRs in ``cb_rrec_walk``. A beat is requested only while the buffer has room for it and for every beat still on its way, so the request, once raised, stays up until it is granted. The walk takes up to eight LLRs a cycle in received order, once eight are held or the buffer holds all that the segment has left. It keeps the column j, the e index m of its next entry, the step T - i to the next row and the rows left in the column, so lane p lies at ``m + p(T - i) - p(p-1)/2``. A lane is valid while it is inside the triangle and below E_r, which makes the valid lanes of a column a prefix. When the column ends inside a group, the lanes after it take rows 0 onwards of the next column, whose e indices ``j + 1 + rT - r(r-1)/2`` are formed beside the first column's, so a group spans at most two columns. The side T is found when the pair starts by comparing E_r with every triangle number up to 128 x 129 / 2. An e index goes to its position by a mask with N - 1 (repetition), an add of N - E_r (puncturing) or unchanged (shortening).

   The group is registered, and in the next stage lanes that land on one position are merged into the first of them, which takes the sum of their LLRs. In the stage after that, every store entry adds the increment addressed to it to its own value in one cycle, so groups back to back on one entry need no forwarding. ``stored_o`` rises when the last group has been added.

   .. list-table::
      :header-rows: 1

      * - E_r
        - cycles from start to ``stored_o``
        - LLRs a cycle
      * - 8,192
        - 1,031
        - 7.9
      * - 1,000
        - 132
        - 7.6
      * - 100
        - 20
        - 5.0
      * - 32
        - 11
        - 2.9

   The figures are those of ``make test-cb-front`` with every gather request granted and a gather read latency of two cycles (seeds 2 and 5). A latency of three cycles adds one cycle. Short segments are dominated by the fixed latency of the gather and the three stages behind the walk. The recovery time depends on E_r alone, so a segment of 8,192 LLRs on N = 1024 is also stored after 1,031 cycles. Its last index row is written after 1,072 or 1,073 cycles, because the quantizer waits for the thresholds in image beat 0 and then writes 32 rows (table latency of one cycle, seeds 5 and 2). A candidate writes at most 16 rows, and its front-end cycles are those of version 1.1.

Set choice and quantizer
   ``cb_quant`` has the states ``StIdle``, ``StSum``, ``StCompare``, ``StCount``, ``StDecide``, ``StStop`` and ``StPrepare``. The magnitudes of a beat are summed in one register stage and accumulated in the next. Boundaries are scaled by 108 ahead of time, and the comparison ``16 S >= B x E`` is made with a shift by the aggregation level.

   For a UCI segment the comparison is ``16 S >= B x E_r``. One multiplier forms the fifteen products, one a cycle from the cycle after the start, with its operands and its product registered. The beat count does not tell the end of a segment, so the sum is complete once ``stored_i`` is high and the last beat has been added, and the compare also waits for the last product. A UCI segment never reads a stop bit and never stops.

   When the set was not forced and is mapped, ``StDecide`` moves to ``StStop``, which reads image beat 1 of the chosen bank through the table port as a single request. The bit position 20l + b is worked out when the pair starts, from the level (5 for PBCH) and the K bucket ``(K - 36) >> 3``. The returned bit is registered, and a set bit ends the pair with a done and ``stop_o`` high, without a copy or a quantizer pass. A clear bit returns to ``StDecide``, which then starts the copy. The stop read is made for every pair and never taken from a table-copy half, because a later pair may skip the copy of that half. With the store's read latency of two cycles and a grant at once, it adds five cycles to the front end of an unforced pair, which the decode of the pair ahead hides whenever the decode takes longer. The response of the stop read is neither counted as a copy row nor written to the table copy.

   In ``StPrepare`` the image beats 0 to 62 are fetched, unless the idle table half already holds the same bank with the same load serial, and the values are quantized a row a cycle once row 0 (the thresholds) has arrived and recovery has finished. Beat 1 is fetched with the others to keep the row counter simple, and the table copy drops it. A value counts the thresholds T_1 to T_7 it reaches, or T_1 to T_3 with a 3-bit set. The value +511 of a shortened position gets magnitude 7 in both modes, whatever the thresholds.

Code plan
   ``cb_plan`` has the states ``StFree``, ``StSetup``, ``StScan``, ``StTree`` and ``StReady``. A request for the code that either half already holds skips the build. The reuse key is A', the PBCH flag and the level for DCI, and A_s, E_r and the filler flag for a UCI segment, which fix K_r, N, the rate-matching mode, n_PC and n_PC^wm. A UCI request never reuses a DCI half, and the reverse. A new build works out n and the rate-matching mode in ``StSetup``, and for UCI also n_PC and n_PC^wm. For DCI and PBCH n stops at 9 (``code_n_log2``), and for UCI segments at 10 (``uci_n_log2``). Then ``cb_plan_frozen`` walks the 1,024-entry reliability sequence four ranks a cycle and takes the first K eligible channels (K_r + n_PC for UCI), dropping positions at or above N and pre-frozen positions, while ``cb_plan_info`` streams the interleaving pattern four entries a cycle into the idle info map. A UCI build leaves the info map alone, because the path reads UCI info leaves in index order. The scan copies n and E when it starts and works the code length and the pre-freezing limits of 3GPP TS 38.212 (Multiplexing and channel coding), section 5.4.1.1 out from them one cycle later, still a cycle before the first ranks are checked, so the build register and its buffer tree stay off the limit arithmetic. The limits take the floor of E/2 and E/4, which gives the ceilings of the specification for an odd E. For UCI the scan marks the last n_PC - n_PC^wm channels it takes as parity checks, and keeps the channel of fewest ones in its index among the first K_r taken (the first one on a tie) in a running register. After the scan one cycle moves that channel from the info mask to the parity-check mask when n_PC^wm = 1. When the segment has the filler bit, the lowest info position is then cleared, found by searching the info mask one block of 32 positions a cycle from position 0 up (a prefix over all positions in one cycle did not meet the clock after synthesis). A DCI build skips both steps. ``cb_plan_tree`` then classifies the nodes with a tree of pattern matches over all levels (rate-1, repetition and SPC up to 32 leaves) and writes one schedule entry a cycle. Parity-check positions count as neither info nor frozen in the matches, so no fast node holds one, and each becomes a ``NODE_PC`` leaf. The root is never terminal, which matters at N = 1024 with K_r = 1,023, where only u_0 is frozen. The size and class of the largest terminal node that starts at each leaf position are worked out from the masks, and both are registered before the walk begins, so each step of the walk only selects the node at its offset and adds its size. The checkpoint marks (DCI and PBCH only) and the last node are found by comparing the offset with the marked leaf above the node level, which needs no carry. A build is asserted to take under 600 cycles. The scan takes at most 256 of them and the walk one per node. In the unit test a build at N = 1024 takes 66 to 316 cycles (249 on average), a UCI build below N = 1024 at most 298, and a DCI or PBCH build at most 284, as before. A build at N = 1024 can therefore show in the start time of a segment whose decode ahead is shorter, such as a DCI decode that ends early. The longest schedule of a valid DCI or PBCH code has 50 entries. That of a valid UCI segment has 104 (A_s = 490 with E_r = 961, N = 1024), and 61 below N = 1024. ``make plan-uci-enumerate`` counts the schedule of every valid segment and fails unless the maximum is that one. Each half stores 128 entries, the power of two above it, so that every address the decoder presents after its last node is still inside the store, and a schedule longer than 104 is an assertion failure. Each half also holds the code class 3(n - 7) + r of its code, which is worked out from n and K while the scan runs, and 0 for UCI.

PE array
   ``cb_pe`` executes one operation a cycle for all active paths. An operation is an f or a g at one level and one chunk of up to 32 entries, so an operation of m outputs takes ceil(m/32) cycles and a depth-1 operation at N = 1024 takes 16. An operation can read the level that the previous cycle wrote, so a dependent operation issues in the next cycle. Each lane (``cb_pe_lane``) makes one lookup for each of its 32 PEs in a table of 2 x 64 entries, indexed by one sign bit and the magnitude pair. A PE decodes both magnitudes to one-hot and then their pair, so each select line of the index memory drives only a few gates. It reads the entry of the pair in both halves of the table and picks one with the sign bit last, because the sign bit depends on both signs and the partial sum, which arrive last. For a g operation the table is the g table of the depth and the sign bit is the agreement of the signs of a, b and the partial sum. For an f operation the f magnitudes are placed in both halves of the table with the half number as the sign, and the sign bit is that of a x b, so the entry already holds the f result. The merged table is formed once for all lanes, on the table side of the LUTs. A 3-bit set uses the same tables and lookups as a 4-bit set, and nothing is clamped. The result is written into the path's own copy of the index memory at the operation's level and into the lane's result register, which the path unit reads in the next cycle. Operations at the top level read the channel memory directly, the others read the parent level of the index memory. The top level is recognized by a depth of one, which the sequencer registers, so the plan's code size is not in front of the channel select.

Channel memory
   ``cb_pe_chan`` keeps two halves of 32 rows of 32 indices (1,024 indices each). ``cb_quant`` writes the idle half one row a cycle, with a 5-bit row address (``ChanRowW``). As in the table copy, the swap pulse exchanges the contents of the two halves, so the row selects read registers with no half select in front of them, and a write in the swap cycle lands in the half that becomes active. A depth-1 operation reads the chunk row of the first half of the code and the matching row of the second half, which starts at row N/64 (row 16 at N = 1024). The second-half row is read for every code size from 64 to 1,024, each with only the chunk bits that its size can use, and then picked by the code size. A 32-entry code is split within row 0.

Table copy
   ``cb_pe_tcopy`` keeps two halves, each with the f and g tables of the nine depths and the used 864 bits of the tail block (nine metric tables and the thresholds of the nine code classes). The mode flag, the quantizer thresholds and the stop bits are used only in ``cb_quant``, so beats 0 and 1 are dropped here. The halves are not selected on reading. Writes go to the idle registers, and the swap pulse exchanges the contents of the two halves, so that the tables reach the LUTs straight from registers. A write in the swap cycle lands in the half that becomes active. An operation at level λ reads the tables of depth n - λ. The image holds nine depth blocks, so the depth-10 operation of an N = 1024 code reads the f and g tables of depth 9, and the path unit takes the depth-9 metric table for it. The sequencer registers this depth (``op_depth_q``) beside the operation's level, so the table select in front of the LUTs decodes a register as it did with the level. Because every half holds the metric tables of all depths and the thresholds of all classes, a copy that is skipped for the same bank and load serial is right for a pair of any code class.

Index memory and lazy copy
   ``cb_pe_imem`` keeps one copy of levels 1 to 9 (1,022 indices) per path and one 3-bit pointer per path and level. Every level of 32 or more entries is stored in rows of 32, and an operation reads two rows and writes one row of each path in a cycle (128 bits a row), so the memory stays in registers. A path reads a level through its pointer and writes only its own copy, setting its pointer to itself. The level to read is selected by a one-hot of the operation level that the sequencer registers beside the level (``level_hot_q``), so the wide select tree starts at a register. The read level and the low chunk bits are decoded together to one select line per pair of rows (up to eight pairs at level 9), and each copy takes its two rows in one AND-OR over all levels. The pointer decode is thus kept apart from the heavy fanout of the level and chunk selects. A row pair past the chunk count of its level reads as zeros, and the chunk range assertion checks that no operation reads one. A fork copies the parents' pointers in one cycle, and no index is moved. Because a path writes its own copy while other paths may still point at it, an assertion tracks stale pointers and rows not written in the current decode, and fails on any read through them.

Sequencer
   ``cb_path_ctrl`` walks the node schedule with the states ``StIdle``, ``StIssue``, ``StResult``, ``StSort``, ``StApply``, ``StZero``, ``StDrain``, ``StSelect``, ``StRead`` and ``StDone``. For each node it issues the operations from the first g after the previous node down to the node's level (``StIssue``). Rate-0 nodes add penalty sums chunk by chunk, with the partial sum pipelined by one cycle, and commit without a fork. A parity-check leaf of a UCI code also commits from ``StZero`` without a fork. It waits until the post-decision walk of the node before has updated the parity bits, then every path adds the penalty of its own parity bit P_(n mod 5), taken from the held penalty sums of the leaf. Leaf and repetition nodes form 16 candidates from the two half-lane penalty sums of ``cb_path_pen``, added beside the base metric, and make one fork step. Rate-1 and SPC nodes make up to L - 1 (rate-1) or min(L, node size) - 1 (SPC) fork steps, each through the sorter. The first step needs only the two smallest magnitudes and the parity of each path, which ``cb_path_rank`` finds in the cycle the node's indices arrive. It counts the magnitudes and takes the parity over each of the six spans of 1 to 32 positions and picks the node's span last, so the lane mask is not in front of the counts. The order of the 8 least reliable positions, with their costs and the parity-corrected decisions, arrives two cycles later, during the first sort, and serves the later steps. Every fork step takes at most 4 cycles.

   Path metrics are 16 bits wide. A path pays at most one 6-bit table entry a bit, so its metric stays at or below 63 x N (64,512 at N = 1024), and an assertion checks every live metric against that bound. An N = 1024 code runs the same walk with a tenth level. Its root operation is the depth-1 operation of 16 chunks, and the fork steps are those of smaller codes.

   ``cb_path_ctrl`` holds the state machine, the path state of every slot (active flags, metrics, partial sums, order, flip costs and rate-0 sums), the sorter inputs and the result registers. Three sub-modules hold the rest.

   .. list-table::
      :header-rows: 1

      * - module
        - contents
      * - ``cb_path_ctrl_walk``
        - node index, leaf offset and info position of the walk, the operation's level (also one-hot), chunk and depth, the lane masks and the registered node level
      * - ``cb_path_ctrl_child``
        - the partial sums and flip costs of the children of every slot
      * - ``cb_path_ctrl_best``
        - the best active and best passing path, and their registers for the final choice

   While the sorter runs, the sequencer registers for every path the partial sums and the next flip cost that a child would take with either bit (``child_beta_q`` and ``child_delta_q``). A fork step then only selects them by the sorted parent and bit. In the first step of a node they are formed from the outputs of the order unit, because ``order_q`` and ``flip_q`` are loaded only one cycle before the sorted list arrives. An assertion checks at every fork step that the registered values still match their inputs.

   The penalty and order units read one metric table, a register in ``cb_path`` that is loaded with the table of the node's depth n - λ one cycle after the node is read from the plan. Depth 10, which only the leaves of an N = 1024 code reach, has no table of its own and takes that of depth 9. This is the same timing as the lane masks, so the table is in place when the node's first indices arrive, and it cannot change before the node commits. The three thresholds of the pair's code class are registered the same way, from the class of the active plan half, and change only at a swap.

Sorter
   ``cb_path_sort`` keeps the L best of 16 candidates. The candidate sums are added in front of its first register. Stage 1 compares every pair of candidates, with ties going to the lower index (the order of 2p + b). Stage 2 counts each candidate's rank and places rank s into slot s. The kept list appears two cycles after the candidates. An assertion checks every output against the candidates it came from.

Partial sums, decoded bits and CRC
   ``cb_path_psum`` keeps one copy of the left partial sums of levels 0 to 8 per path with a pointer per path and level, and forms the partial-sum input of a g chunk from the last node's decisions and the stored levels. Level 9, the left half of an N = 1024 root, is never combined and is not kept. ``cb_path_mem`` keeps the decoded info bits of each path in 129 segments of 8 bits with a pointer per path and segment, enough for the 1,023 info bits of a UCI segment, because a window of 8 bits can start at any bit and touch two segments. Each segment is a store of its own (``cb_path_mem_seg``) with the eight copies and the eight pointers of that segment. A path reads a segment by selecting one of the eight copies with its pointer, and writes the merged segment into its own copy, so a read never selects across the whole store. This keeps the module small enough for the equivalence checker to prove whole. ``cb_path_crc`` keeps a 24-bit accumulator, a fail flag and an 8-bit RNTI mask per path. For UCI, the low 11 bits of the accumulator are the CRC register, which takes the bits of a window as up to 8 division steps in one cycle, and five parity bits per path are toggled by the window's bits according to their leaf position modulo 5. A UCI path fails when its register is not zero, which is read only by the final choice. The register takes any number of windows, so a segment of 1,023 info bits at N = 1024 needs nothing more. In the info map, a CRC bit holds the one-hot of the accumulator bit it is checked against in place of a CRC column. The CRC bits of a window are checked side by side, each against its accumulator bit and the parity of the earlier info bits of the window that feed that bit. All three copy their parents' state (or pointers) on a fork, in the same cycle as the index memory.

   When a decode starts, ``cb_path_crc`` copies the PBCH flag and payload length of the plan and the RNTI count of the pair into registers of its own, and seeds every path one cycle later. The seed sets the accumulator to the start value of the payload length, which folds in the 24 leading ones of a DCI payload and is read from a table built at elaboration from the CRC columns, with an entry for every value of the 8-bit length. It also clears the fail flag and sets the RNTI mask to the pair's RNTIs, or to none for PBCH. The first commit or fork comes many cycles after the start, and an assertion checks that none meets the seed. The plan's code fields therefore drive only these copies, and the CRC flags depend on the window's lanes and decisions alone.

Post-decision checks
   After a node commits, ``cb_path_post`` converts each path's decisions to leaf bits and hands the node's info bits to the CRC and the decoded-bit memory in windows of 8 a cycle, reading the info map at the window base. Two stages behind the last window it samples the best metrics and checks for an early stop (every path failed, or the best metric above the checkpoint threshold of the pair's code class). The walk and the check overlap the operations of the next node. The sequencer waits only for the walk before its next fork or commit, and an early stop ends the decode whatever was forked since. The checks are skipped after the last node, and a UCI decode skips them all, because its CRC is known only after the last info bit. For UCI the info map is not read. The walk writes the bits at their bit index k (the walk counts info leaves from 1 when the segment has the filler bit) and tracks the leaf position modulo 5 of the window's first bit, which the walk of the node schedule keeps for each node's offset.

Rank and result
   After the last node the sequencer picks the best passing path, or the best path when none passes. ``cb_path_ctrl_best`` compares every pair of slots at once and gives ties to the lower slot. It then reads the winner's decoded bits one segment of 8 a cycle into the payload register of ``SegPayloadW`` = 1,024 bits and names the lowest RNTI left in its mask. The readout marks its valid lanes against a copy of K that ``cb_path_post`` takes while the path unit is idle. These lane flags are kept apart from those of the window walk, which only the CRC and the decoded-bit writes use. A UCI readout takes segments up to bit A_s - 1 (at most bit 1,011) and writes bit k of the decoded bits into payload bit k, except the filler bit, which stays 0. Every payload bit from A_s up is 0. A DCI or PBCH readout scatters the payload bits by their position in the info map and leaves every bit from 140 up at 0. Assertions check that every lane of a readout lies below A_s (or K) and within the decoded bits, that no UCI payload bit is set at or above the end of the readout so far, and that a DCI or PBCH readout finds no payload bit from 140 up. It names no RNTI. The cycle count runs from the first operation to the result.

Reset and clock
---------------

``rst_ni`` is asserted asynchronously and released through ``cb_reset_sync``, two flip-flops on ``clk_i``, and the synchronized reset goes to every unit. Every control register has an asynchronous reset, while memories and data registers that are qualified by a reset valid bit have none. After the release, ``cb_csr`` raises its ready signals one cycle later and ``cb_llr_in`` raises ``tready`` one cycle later, and ``cb_tbl`` and ``cb_out`` start no transfer until they are asked to. At ``cb_top`` the SDC declares ``rst_ni`` a false path, because there it feeds the synchronizer alone. A unit synthesized or laid out on its own takes the synchronized reset on ``rst_ni``, so its pin keeps the input delays of the other ports and its release is timed by the recovery and removal checks of the registers that it clears.

The block has one clock. Each core slice gates it for its own core through ``cb_clock_gate``, whose synthesis view is the ASAP7 clock-gate cell. A reset opens every gate, and the drain state and the gate enable are registers on the free clock. The test enable of the gate is tied low.

Timing and area
---------------

The guide Synthesis and layout, in the ``syn`` folder, lists the cells, registers, area and slacks of every unit and of both builds with the ``make synth`` call that measured each, and the layout results unit by unit. Its section Closing the plain report describes the changes that shortened the worst paths, such as the registered half sums of ``cb_path_pen``, the one-hot selects of the PE lanes and the index memory, and the side-by-side CRC checks. None of them changed a result or a cycle count.

The decoder cycle counts below were measured in simulation. They are the record's cycle count, from the first operation to the result.

.. list-table::
   :header-rows: 1

   * - figure
     - value
     - target
     - measured by
   * - full decode, N = 512, K = 164, L = 8
     - 569 to 579 cycles
     - 1,500
     - ``make core-test``, ``make test-cb-dec``, ``make top-test-b``, ``make top-long`` (seed 1)
   * - 64 such decodes on the small build, doorbell to last write response
     - 36,892 cycles at level 4, 37,532 at level 16
     - 110,000
     - ``make top-test-b`` and ``make top-long`` (seed 1)
   * - UCI segment with CRC11, N = 256 (A_s = 100, E_r = 256), L = 8
     - 340 cycles
     - none
     - ``make test-cb-path-uci``
   * - UCI segment with CRC11, N = 512 (A_s = 200, E_r = 512), L = 8
     - 624 cycles
     - none
     - ``make test-cb-path-uci``
   * - UCI segment with CRC6 and parity checks, N = 64 (A_s = 16, E_r = 60), L = 8
     - 126 cycles
     - none
     - ``make test-cb-path-uci``
   * - slowest UCI segment at L = 8 over A_s from 12 to 501 and E_r in steps of 9 up to 1,100
     - 815 cycles (A_s = 326, E_r = 511)
     - none
     - a sweep in the path testbench, not committed
   * - UCI segment with CRC11, N = 1024, L = 8, K_r = 65 (A_s = 54, E_r = 1,024)
     - 416 cycles
     - none
     - ``make test-cb-dec``, ``make test-cb-path-uci``
   * - the same, K_r = 511 (A_s = 500, E_r = 1,000)
     - 1,297 cycles
     - none
     - ``make test-cb-dec``, ``make test-cb-path-uci``
   * - the same, K_r = 864 (A_s = 853, E_r = 1,000, each segment of A = 1,706 and E = 2,000)
     - 1,265 cycles
     - none
     - ``make test-cb-dec``, ``make test-cb-path-uci``
   * - the same, K_r = 1,023 (A_s = 1,012, E_r = 1,050)
     - 999 cycles
     - none
     - ``make test-cb-dec``, ``make test-cb-path-uci``
   * - slowest N = 1024 segment at L = 8 over A_s from 54 to 1,012 in steps of 8 and ten E_r from 577 to 8,192
     - 1,458 cycles (A_s = 758, E_r = 1,000)
     - none
     - a sweep in the path testbench, not committed
