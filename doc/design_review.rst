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
     - The checkpoints are built and tested against the model (``core-test``, ``core-saved``, ``test-cb-dec``). The thresholds are not yet calibrated, so the 40% target is not yet measured with them. The known-issues list in the README carries this.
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
     - Synthesis of ``cb_pe`` alone gives about 274,000 cells. Layout has not been run.
   * - 10. Four cores gathering level-16 candidates share one buffer port and one table port, so the last front end takes about 720 cycles against an 810-cycle decode.
     - medium
     - The table copy is skipped when the idle half already holds the same bank and load serial.
     - top-level ``throughput`` on the small build. The four-core contention case needs the large build, whose top-level test is not yet written.
