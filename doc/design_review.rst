Design review
=============

The architecture plan was reviewed before design work by reviewers who had no part in it and were given only the requirements and the plan. They worked concrete cases through it, recomputed its budgets with the 38.212 tables, and reported only faults they could show with a failing case. The plan was fixed as below before any RTL was written. Each finding names the test or run that covers it. Test names are targets or top-level tests described in the verification guide.

.. list-table::
   :header-rows: 1
   :widths: 30 8 37 25

   * - failing case
     - severity
     - fix
     - covered by
   * - 1. A job's last pair is dispatched, its queue entry becomes the free tail, the host stages the next job into it, and a record of the earlier job then takes the new job's tag and RNTI value.
     - high
     - Every pair carries its job context (tag, list size, RNTI list and count, size entry, last-pair flag) through the core into its reorder entry. Nothing reads the queue entry after the pair leaves it.
     - top-level ``back_to_back``, ``test-cb-sched-small`` and ``test-cb-sched-large``
   * - 2. A ring of 16 records with read index 0, write index 14 and eight records ready: an 8-record burst overwrites unread records or runs past the ring. Bursts in flight make the same error without a wrap.
     - high
     - An issue index that advances on the address, a space check of issue minus read plus n against the ring size, and bursts split at the ring end and at 4 KB.
     - top-level ``ring``, ``test-cb-out``
   * - 3. A pair is dispatched at one generation, the host then rewrites a set-choice boundary, and the pair picks a different set from the model of its generation.
     - high
     - The 15 boundaries are shadow registers loaded at a commit, which increments the generation, and they travel in the dispatch snapshot.
     - top-level ``race``
   * - 4. At N = 512, K = 164, L = 8 the first checkable CRC bit comes past half of the decode, so noise-only decodes that stop on CRC failure alone use about 85% of the cycles, against the 40% target.
     - high
     - Path-metric checkpoints at N/4, N/2 and 3N/4 with per-set thresholds in the table image, with the CRC test kept as the later stage.
     - ``sweep-noise`` measures the share in the model, and ``core-noise`` on the RTL (``sweep-study``, which compares checkpoint statistics, was not run on the committed images). The committed images carry no checkpoint thresholds, and the target is missed at some codes in the model (see the README's known-issues list).
   * - 5. A core decodes a pair with a 4-bit set while its front end prepares the next pair with a 3-bit set, and the next pair decodes with the wrong metric table and clamping.
     - medium
     - Each half of the core-local table copy also holds the metric table, mode and termination thresholds, and swaps with the channel memory and the plan.
     - top-level ``tables``, ``core-test``
   * - 6. A fill arrives, its job is refused, the next job takes that fill, and every later job decodes the previous occasion's LLRs with no error.
     - high
     - A fill tag on ``tuser`` and in the job header, orphan fills dropped with an input error, and a fill never split.
     - top-level ``doorbell``, ``test-cb-llr-in-small`` and ``test-cb-llr-in-large``
   * - 7. A 128-record ring and a 256-pair job: records stall at 128 unread, job-done waits for the last record, and no interrupt tells the host to read.
     - high
     - A ring-threshold interrupt on unread records.
     - top-level ``thresh``, ``test-cb-out``
   * - 8. A reset arrives after 5 of 16 beats of a record burst, the peer takes the next burst's data for the missing beats, and the block waits for a response forever. DMA reads and a partial fill have the same problem.
     - high
     - ``rst_ni`` is the interface reset of all four interfaces, so the peers are reset with the block. A stop bit with an idle status lets the host quiesce the block before a reset of the block alone.
     - top-level ``reset`` and ``stop``
   * - 9. One core's PE array with programmable f and g tables is over 200,000 cells as one layout unit.
     - medium
     - The PE array is built from eight lane modules plus its memories, and layout goes unit by unit.
     - ``make pnr PNR_UNITS=cb_pe`` lays out ``cb_pe`` alone (320,553 cells after synthesis at version 1.2, see the guide Synthesis and layout).
   * - 10. Four cores gathering level-16 candidates share one buffer port and one table port, so the last front end takes about 720 cycles against an 810-cycle decode.
     - medium
     - The table copy is skipped when the idle half already holds the same bank and load serial.
     - top-level ``throughput`` on the small build and ``make top-large-throughput`` on the large build.

Second revision
---------------

The plan was revised for tables chosen by depth, thresholds by code class, abort and drain, and reviewed again in the same way by one reviewer who had only the requirements and the revised plan.

.. list-table::
   :header-rows: 1
   :widths: 30 8 37 25

   * - failing case
     - severity
     - fix
     - covered by
   * - 11. Small build, a level-8 candidate with K = 164, 64 and 84 on one set. The third pair lands in a half of the table copy that holds the first pair's class, skips the copy because bank and load serial match, and decodes with the wrong class's thresholds.
     - high
     - Each half of the table copy holds the thresholds of every code class, and the decoder selects them by the class of its own pair.
     - the class phase of ``core-test`` (21 pairs of all nine classes on one set, 19 skipped copies)
   * - 12. Job A (tag 3) has pairs in the cores and job B (tag 3) is queued, so an abort of tag 3 also skips B. An abort in the cycle of the last dispatch finds the pair in neither the queue nor the reorder buffer.
     - high
     - A doorbell naming a live tag is refused. The abort sets the expiry of the job's queue entry and of its reorder entries to the current cycle, with a bypass to a pair dispatched in that cycle.
     - top-level ``tag_reuse`` and ``abort_sweep``, the abort sweep of ``test-cb-sched-small`` and ``test-cb-sched-large``, ``formal-rob-prove``
   * - 13. Job A (fill tag 6) is aborted before its fill arrives. Fill 6 then becomes an orphan with an input error, or a new job with fill tag 6 decodes A's LLRs.
     - high
     - Fills are matched to claims in doorbell order. An expired job's claim stays on an owed-fill list, its fill is dropped without an error, a doorbell naming an owed tag is refused, and ``OWED_CLEAR`` empties the list.
     - top-level ``owed``, the owed cases and the random claim run of ``test-cb-llr-in-small`` and ``test-cb-llr-in-large``
   * - 14. Core 1 is offline and the host sets its online bit. Dispatch sees the frozen ready flop and hands over a pair before the gated clock runs, so the pair is lost. Gating in the cycle of a result hand-over freezes the valid high.
     - high
     - Online, draining, offline and waking states. The gate closes only when the core holds no pair and every output handshake is low, outputs are masked while the gate is closed, and pairs are taken only after an acknowledgement from a flop on the core's own clock.
     - ``core-slice`` (the online bit toggled in every cycle around gating), top-level ``drain`` and ``drain_abort``
   * - 15. Two mirrored merges of equal cost compute one unit in the last place apart on two CPUs, and a clean checkout generates different images.
     - medium
     - Every decision of the table generator is taken in integer arithmetic with a fixed order and ties broken by index, the few floating-point inputs are rounded once to a grid with a checked margin, and NumPy is pinned.
     - ``tables-check``, and five generator runs with different thread counts and CPU feature settings that gave identical bytes (tables README)

Cases of a further review
-------------------------

A separate review read the plan and the requirements and reported six cases. Each was turned into a test or run on the design.

.. list-table::
   :header-rows: 1
   :widths: 30 8 37 25

   * - failing case
     - severity
     - outcome
     - covered by
   * - 1. Large build, ring of 16 and threshold 12. Nine records are unread, eight more are ready, and a burst of eight does not fit. Unread stays below the threshold and the job hangs.
     - high
     - The record writer shortens a burst to the free ring entries, so a ready record is never held back while one entry is free.
     - ``test-cb-out`` (ring-space phase), top-level ``ring_space`` on the large build
   * - 2. A level-2 code at N = 256 and a level-8 code at N = 512 share a set, and one threshold per checkpoint cannot serve both.
     - high
     - Thresholds by code class (N and a K range), calibrated per class.
     - ``sweep-calibrate``, ``sweep-noise``, the class phase of ``core-test``
   * - 3. The queue is full, staging writes get SLVERR, a job's last pair is dispatched, and the doorbell accepts a job that carries the previous job's header.
     - high
     - A staging write that got SLVERR since the previous doorbell makes the next doorbell refused (result 6).
     - ``test-cb-csr-small``, ``test-cb-csr-large``, top-level ``refusal_order``
   * - 4. Stage tables chosen by node size read raw channel indices at N = 256 and second-level indices at N = 512, and one metric table ignores depth.
     - medium
     - f, g and metric tables by depth from the channel.
     - ``test-cb-pe``, ``test-cb-dec``, ``core-test``, ``tables-check``
   * - 5. Four level-8 pairs on four idle cores free their queue entry at once, the deadline held there is lost, and the decodes run to their end.
     - high
     - The expiry travels into every reorder entry, which lives until the record leaves.
     - top-level ``deadline_reuse`` on the large build, ``test-cb-sched-large``, ``formal-rob-prove``
   * - 6. The host sets STOP while a fill is paused after 70 beats, IDLE is reported, and a reset splits the fill so that later CCEs are decoded from wrong LLRs.
     - high
     - IDLE also requires that no fill is open, including one whose source pauses.
     - top-level ``stop_fill``

Third revision
--------------

The plan was revised for stop bits and the 3-bit mode as a channel quantizer, and reviewed again in the same way.

.. list-table::
   :header-rows: 1
   :widths: 30 8 37 25

   * - failing case
     - severity
     - fix
     - covered by
   * - 16. Level 2 at K = 164 (E = 216, N = 256) shortens d216 to d255, which the front end sets to magnitude 7. With the clamp gone, magnitude 7 reaches the depth-1 f and g of a 3-bit set, whose tables were built for magnitudes 0 to 3.
     - high
     - The 3-bit sets are designed for channel classes 0 to 3 and 7, and their f, g and metric tables keep eight magnitudes at every depth.
     - top-level ``mode_alternate`` (shortened codes at levels 1 and 2 in 3-bit sets, clean frames required to decode), and the 3-bit points of ``sweep-accuracy`` at level 2, A = 140
   * - 17. A level-8 noise candidate at K = 164 has the mean magnitude of K = 124 frames of the same code class at their 1% point, so a mask keyed by code class cannot stop noise at the largest DCI size without losing those frames.
     - high
     - Stop bits by level and by K bucket of eight values in every image.
     - ``core-noise`` on the RTL at AL 4 and AL 8, K = 164, and the per-code shares of ``sweep-noise``. Top-level ``stop_mix`` checks the level and bucket indexing against the specification
   * - 18. A level-16 DCI 0.5 dB above its 1% point, from a demapper whose noise estimate is 1.5 dB high, falls into a stopped set.
     - high
     - The interface specification states the LLR scale, and the stop bits and thresholds are calibrated at that scale and at LLRs 1 dB below it.
     - ``sweep-accuracy``, which runs every code at the stated scale and at LLRs 1 dB below it, with termination on and off
   * - 19. The mask and three checkpoints, each allowed to lose 0.1% of frames, add up to 0.4%.
     - medium
     - One allowance of 0.1% per code, shared by the stop bits and the checkpoints and calibrated together.
     - ``sweep-calibrate``, and ``sweep-accuracy``, which reports every gap with termination on and off
   * - 20. A stopped pair that waits in the front end for the decode ahead of it saves little, because the next pair's front end waits with it.
     - medium
     - The front end hands the stopped result over at once and takes the next pair, and the reorder buffer restores pair order.
     - top-level ``stop_mix`` (on one core, 8 full decodes with a stopped pair after each against the decodes alone), ``stop_backpressure`` and ``stop_abort``, and ``core-stop-time`` (12 decodes with and without 12 stopped pairs between them)

The plan was revised for UCI decoding (parity-check bits, CRC6 and CRC11, segmentation, the channel interleaver and records counted in ring slots), and reviewed again in the same way.

.. list-table::
   :header-rows: 1
   :widths: 30 8 37 25

   * - failing case
     - severity
     - fix
     - covered by
   * - 21. A = 12, E = 36 (K = 18, n_PC = 3). 38.212 gives N = 32 with repetition from K = 18, while K + n_PC = 21 gives N = 64 with shortening, so the frozen set, the parity-check positions and the LLR mapping belong to another code and every such codeword fails.
     - high
     - N and the puncture or shorten choice come from K_r alone, as the decoder algorithm document states.
     - ``core-test`` (every code with A from 12 to 19 and E_r from 32 to 40, each checked against the model), ``test-cb-plan`` (the same codes against the plan reference), ``gen-check`` and ``model-test`` (A = 12, E = 36 gives N = 32 with repetition)
   * - 22. A = 361, E = 1,100 on one core. The two segments have equal N, K and E, so segment 1 reuses segment 0's plan with its filler position frozen, and a_180 is forced to 0. A UCI pair can also reuse a DCI plan of equal N, K and E, with its interleaving map and 24 CRC bits.
     - high
     - The plan's reuse key holds the job kind, A_s, E_r and the filler flag, which fix N, K_r, the rate-matching mode, n_PC and n_PC^wm, and the DCI key as before. A UCI request never reuses a DCI plan, and the reverse.
     - ``core-test`` (both segments of two odd-A codewords in the order 0, 1, 1, 0, 0, and four UCI codes taking turns with DCI pairs of equal N, K and E, on one core), ``test-cb-plan`` (both segments of odd-A codewords, and UCI codes next to DCI codes of equal N, K and E, each pair requested in turn in either order, every request checked for a fresh build)
   * - 23. A 16-slot ring, threshold 16, records of 3 slots. After five records 15 slots are unread, the sixth needs 3 free slots, the unread count stays below the threshold and no interrupt comes. A ring smaller than one record can never write.
     - high
     - A ring-stall interrupt cause is raised while the next record waits for space, and a UCI doorbell is refused while the ring has fewer than 8 slots.
     - top-level ``uci_ring_stall`` and ``uci_ring_refuse`` on both builds, ``test-cb-out`` (the same ring with 3-slot records, which hangs without the cause), ``test-cb-csr-small`` and ``test-cb-sched-small`` (refusals at ``RING_SIZE`` 0, 1 and 2)
   * - 24. A 3-slot record at the last slot of the ring is split, the first burst's response moves ``RING_WR`` past the header, and the host reads a header whose payload slots still hold the previous lap.
     - medium
     - ``RING_WR`` and the unread count advance by a whole record after the write response of its last burst.
     - top-level ``uci_split`` on both builds (``RING_WR`` read back to back while records split at the ring end and at 4 KB, the second burst's response delayed), ``test-cb-out``, the proofs ``formal-out-prove`` (8 slots), ``formal-out-prove-ring1``, ``formal-out-prove-ring4`` and ``formal-out-prove-ring32k`` (1, 4 and 32,768 slots), and their simulation twins ``test-fv-out``, ``test-fv-out-small`` and ``test-fv-out-large`` (8, 4 and 32 slots)
   * - 25. Segment 0 is dispatched with generation 7 in the cycle of a commit and segment 1 a cycle later with generation 8, or the two segments' sums fall on either side of a boundary. One set and generation field misreports a segment.
     - medium
     - Each segment has its own status, metric, cycles, set and generation in the UCI record header.
     - top-level ``uci_commit_second`` (a commit swept across the cycles between the two dispatches and then across the second segment's dispatch) and ``uci_sets`` on both builds, every record checked against the model at each segment's own generation
   * - 26. A = 20, E = 8,000 gives N = 256 and is valid, but it needs 75 units and the small build's slot has 64.
     - medium
     - The interface specification states the slot limit (6,912 LLRs in the small build, 15,552 in the large one), beyond which a codeword is invalid.
     - top-level ``uci_invalid`` on both builds, ``test-cb-sched-small`` and ``test-cb-sched-large`` (a codeword ending at the last LLR of a full slot and one ending one LLR past it)

The plan was revised for N = 1,024 UCI segments (a tenth decoding depth that reads the depth-9 tables, doubled core memories, and 1,024-bit reorder payloads handed over in two beats), and reviewed again in the same way. The reviewer confirmed the range of codes that reach N = 1,024, the metric bound, the memory sizes and the record sizes, and did not compute cycle counts or node schedules.

.. list-table::
   :header-rows: 1
   :widths: 30 8 37 25

   * - failing case
     - severity
     - fix
     - covered by
   * - 27. An N = 1,024 segment forced to a set that was never loaded reports no-table from the front end without a payload, so a reorder entry that waits for two payload halves never completes and every later record stalls. An abort whose expiry falls between the two halves ends a pair whose result is already complete.
     - high
     - The two beats are one indivisible hand-over. The reorder buffer holds its payload port for that core over both beats and completes the entry at the second. A kill after the first beat does not end the pair, and a result without a payload, or with 512 payload bits or less, is one beat with zeros in the record.
     - ``core-n1024`` (the two beats checked against the model, kills well before, just before, at and between the beats and after them, a first beat held by ``result_ready_i``, no-table through a forced unloaded set), ``test-cb-sched-small`` and ``test-cb-sched-large`` (an abort swept across the hand-over, several cores handing over at once), ``test-cb-out``, ``formal-rob-prove`` (``fv_second_taken``, ``fv_unpaid_taken``, ``fv_pay_row``, ``fv_kill_owed``), and top-level ``uci_long_notable``, ``uci_long_abort``, ``uci_abort_cores`` and ``uci_long_backpressure`` on both builds
   * - 28. A = 1,012 with E from 1,024 to 1,087 gives K_r = 1,023 at N = 1,024 with only u_0 frozen, so the root would be one SPC node of 1,024 leaves reading the channel memory at a depth that has no tables. A = 20 with E = 32 and A = 500 with E = 512 do the same at N = 32 and 512.
     - high
     - The root is always a generic node, as the decoder algorithm document states for every UCI code.
     - ``core-n1024`` and ``test-cb-dec`` (A = 1,012 with E = 1,024 and 1,087, A = 500 with E = 512 and A = 20 with E = 32, each against the model), ``test-cb-path-uci`` (A = 1,012 with E = 1,050 and 1,087 and A = 501 with E = 512, against its reference decoder), ``test-cb-plan`` (the same codes against the plan reference), ``model-test``, and top-level ``uci_long`` on both builds
   * - 29. At E_r = 8,192 on N = 1,024 a position sums eight LLRs, up to ±1,016, and "exact sums" and "10-bit values" give different indices once a threshold passes 511.
     - low
     - Sums stay exact while they accumulate and are saturated to ±511 at readout.
     - ``test-cb-front`` (eight saturated LLRs on one position, every recovered value compared), ``core-n1024`` (E_r = 8,192 with saturated LLRs, and a case whose exact sum differs from one saturated while it accumulates), ``model-test``, and top-level ``uci_long`` (large build, E_r = 8,192 with saturated LLRs)
