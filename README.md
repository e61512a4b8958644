# Castlebar-SCL

Castlebar-SCL is a 5G NR downlink polar blind decoder in SystemVerilog. It decodes PDCCH candidates, PBCH and polar-coded UCI with CRC-aided successive-cancellation list decoding at list sizes 2, 4 and 8 on 4-bit (or 3-bit) LUT-quantized LLRs, for mother codes of up to 512 bits in the downlink and 1,024 bits for UCI. A host posts jobs over AXI4-Lite, streams the LLRs of a monitoring occasion or of UCI codewords over AXI4-Stream, and receives one 32-byte record per candidate-size pair, or a header slot and up to seven payload slots per UCI codeword, in a ring in host memory.

This is version 1.2. Version 1.1 added UCI decoding to release 1.0, and version 1.2 decodes UCI segments whose mother code has N = 1,024, so every UCI payload size from 12 to 1,706 bits decodes. The identification register reads 0xCB5C0102 (block 0xCB5C, version 1.2), as `sw/cb_regs.h` and `doc/interface.rst` give it. The DCI and PBCH results and cycle counts of release 1.0 are unchanged. `STATUS.IDLE` reads 1 whenever no AXI transaction is outstanding and no fill is open, whatever records wait, so a host that has set `CTRL.STOP` can reset the block once `IDLE` reads 1, and the reset drops the records that wait. Both builds are synthesized with more than 100 ps in the plain report, both netlists pass the top-level tests of `make netlist-sim`, and `make mutants-prove` passed as a whole on commit cea3b69, with the proofs of the record writer's rows repeated on its present RTL, while mutant m86 still has no proof (see the known issues). The table store now counts a decode's release of its table banks one cycle after the result hand-over, for timing, which no DCI or PBCH result or cycle count shows.

There are two builds of `cb_top`: the large build with four decoder cores, 144-unit LLR slots and 16 reorder entries, and the small build with one core, 64-unit slots and 4 reorder entries.

```
              AXI4-Lite                          AXI4 (128-bit master)
                  |                            read: images   write: records
                  v                                 ^                ^
  +---------------------------+              +-------------+   +-----------+
  | cb_csr  registers, staging|------------->|   cb_tbl    |   |  cb_out   |--> irq_o
  |   doorbell, interrupts    |   load/commit| 20 banks,   |   | 32-byte   |
  +---------------------------+              | CRC-32, map,|   | records,  |
        | staging   | doorbell               | ref counts  |   | ring      |
        v           v                        +-------------+   +-----------+
  +---------------------------+  snapshot         |  table rows       ^
  | cb_sched  job queue, pair |<------------------+                   | records in
  | dispatch, reorder buffer  |------------------------------------------+ pair order
  +---------------------------+                   |
        | pairs (with job context and snapshot)   |
        v                                         v
  +------------------------------------------------------------------+
  | cb_core (x NUM_CORES)                                             |
  |  cb_rrec  gather, channel and sub-block deinterleave, rate match  |
  |  cb_quant statistics, set choice, quantizer, table copy           |
  |  cb_plan  N, frozen set, node schedule, info map (two halves)     |
  |  cb_pe    8 lanes x 32 PEs, LUT f and g, index memory, lazy copy  |
  |  cb_path  metrics, fast nodes, sorter, partial sums, CRC, result  |
  +------------------------------------------------------------------+
        ^ gather
  +---------------------------+
  | cb_llr_in two slots, tags |<-- AXI4-Stream LLRs (16 x 8 bits a beat)
  +---------------------------+
```

## Documents

| document | content |
| --- | --- |
| `doc/interface.rst` | ports, registers, job staging, fills, table images and boundaries, records, interrupts, reset, requests that meet |
| `doc/decoder.rst` | the decoder algorithm, exactly enough for a bit-exact model |
| `doc/microarchitecture.rst` | how the units are built |
| `doc/verification.rst` | models, testbenches, make targets, coverage and the CI run |
| `doc/design_review.rst` | the review of the plan and the tests that cover each finding |
| `syn/README.rst` | constraints, synthesis, layout and netlist simulation, with their results |
| `tables/README.rst`, `dv/sweep/README.rst` | the table generator, the calibration and the accuracy, noise-only and false-alarm sweeps |
| `sw/cb_regs.h` | register header for software, with the calibrated set boundaries |
| `tools/README.rst` | the tools behind the make targets, with versions |

## Features

- AXI4-Stream ingest of 7-beat CCE units into two ping-pong slots, with fill tags and orphan handling.
- Job posting through a staging window and a doorbell, with range checks and a four-entry queue.
- Job deadlines and host abort: pairs not yet dispatched are reported as skipped, pairs in a core are ended by a kill mask, a job tag stays live until its last write response, and the fills of expired jobs are dropped through an owed-fill list.
- Core drain by a per-core online bit, with the core clock gated once the core is idle and restarted with an acknowledgement from the gated clock before it takes a pair.
- Pair enumeration in candidate then size order, invalid and no-table pairs reported without decoding, one pair dispatched a cycle to any free core, a table snapshot taken at dispatch, results released in pair order from a reorder buffer.
- Rate recovery for repetition, puncturing and shortening with sub-block deinterleaving, set choice from the candidate's mean magnitude, and a seven-threshold quantizer with a 3-bit mode that reduces the channel quantizer alone (shortened positions keep magnitude 7, and the f, g and metric tables keep eight magnitudes).
- Stop bits by aggregation level and K bucket in every table image: a noise-only candidate whose mean magnitude picks a stopped set is reported as early-terminated without decoding, and its core takes the next pair at once.
- Set boundaries, stop bits and checkpoint thresholds calibrated together for every K bucket (K = 36 to 164), aggregation levels 1 to 16 and PBCH, list sizes 2, 4 and 8, every code class, at the stated LLR scale and 1 dB below it (`make sweep-calibrate`). A threshold is set only where each calibration run has 9,000 correct decodes in its cell. One list of 15 boundaries serves every table family, because the host loads one list.
- Code construction in hardware (N, frozen set with pre-freezing, iIL pattern, node schedule with rate-0, rate-1, repetition and SPC nodes), from constant tables generated out of the installed py3gpp package.
- 32 processing elements a path, LUT f and g and a metric table per depth, pointer-based lazy copy of indices, partial sums and decoded bits, a pipelined sorter, per-path CRC with RNTI masking, path-metric checkpoints with thresholds by code class, and CRC-based early termination.
- Table store of 20 banks with DMA image loading, CRC-32 check, staged commit by set mask, a generation counter and per-bank reference counts.
- Records written in bursts of up to eight with a space check against the host read index and no burst across a 4 KB boundary, and job-done and ring-threshold interrupts.
- UCI jobs of up to 128 codewords, each with A from 12 to 1,706 and E from 32 to 8,192, split into one or two segments as 3GPP TS 38.212 (Multiplexing and channel coding) section 6.3.1 gives, with CRC6 or CRC11, parity-check bits and the channel interleaver. Each segment is a pair of its own and can decode on any core. Codewords that fail the range, fill or slot checks are reported invalid without decoding.
- A channel deinterleaver that walks the interleaver's triangle with incremental addresses, up to 8 LLRs a cycle, with exact sums saturated to ±511 at the readout.
- UCI code construction in hardware (N from K_r with n_max = 10, pre-freezing for any E, the parity-check positions with the minimum-row-weight one, the frozen filler bit) and decoding with parity-check leaves as dynamic frozen bits, five parity bits and a CRC register per path, and up to 1,012 payload bits a segment.
- Mother codes of N = 1,024 for UCI segments: a tenth decoding depth that reads the depth-9 tables, 1,024 recovered values and channel indices a core, ten index-memory stages, 1,024 decoded bits and partial sums a path, and segment payloads of up to 1,012 bits, which a core hands to the reorder buffer in two beats of 512 bits.
- UCI records of a header slot with each segment's status, metric, cycles, set and generation and ceil(A/256) payload slots with both segments joined and the filler bit removed. The ring is counted in 32-byte slots, `RING_WR` advances by whole records after their last write response, a ring-stall interrupt cause fires while a record waits for space, and a UCI doorbell is refused while the ring has fewer than 8 slots.

## Measured results

Figures are from the make targets named, at seed 1. The DCI and PBCH figures below were measured on the release 1.0 RTL (commit df596f4). Version 1.1 leaves every DCI and PBCH result and cycle count as it was: the core and decoder tests give the same results and cycle totals line for line, the full decode still takes 579 cycles and the small build's 64 decodes still take 36,892, while the sweeps, the large build's throughput run, synthesis and the netlist runs were not repeated on version 1.1. Version 1.2 leaves them as well. `make test-cb-dec` prints its version 1.1 lines unchanged, ahead of its new N = 1,024 cases. `make core-test` and `make core-kill` give every pair that is not at N = 1,024 the same result and cycle count as version 1.1, compared pair by pair with `dv/tb/core/compare_results.py`. Their sequence has always held 14 segments at N = 1,024, which version 1.1 reported invalid and version 1.2 decodes, so their status counts and totals differ from version 1.1, and one killed pair behind them (pair 467 of `core-kill`) ends 23 cycles earlier because its kill falls in another cycle of its decode. The full decode still takes 579 cycles, and the small build's 64 decodes still take 36,892 (`throughput` in `top-cov-b`). The floating-point model now computes its log-domain functions without the C library (see `dv/sweep/README.rst`). `sweep-accuracy`, `sweep-noise`, `sweep-falsealarm` and `sweep-uci`, repeated with it on commit f45b693 on two threads, gave the same figures. The calibration and the loss split were not repeated. Targets are the requirements' figures. The model sweeps use the committed ib4 (4-bit) and ib3 (3-bit) sets with the calibrated boundaries and stop bits. The committed images carry no checkpoint thresholds (see the known issues).

| figure | target | measured | make target |
| --- | --- | --- | --- |
| full decode at N = 512, K = 164, L = 8, decoder cycles | at most 1,500 | 579 | `make core-test`, `make test-cb-dec` |
| fork step, from the node indices to the next operation, worst over node classes | at most 4 cycles | 4 | `make test-cb-dec` |
| kill bit of a pair held by a core to its aborted result on the core's result port | at most 32 cycles | 8 (14 at seed 2), with the result port held by the testbench | `make core-kill` |
| 64 such decodes on the small build, doorbell to last write response | at most 110,000 cycles | 36,892 | `make top-test` and `top-cov-b` (`throughput`) |
| 256 such decodes on the large build, doorbell to last write response | at most 110,000 cycles | 37,074 at level 4, 38,180 at level 16 | `make top-large-throughput` |
| noise-only decodes on the RTL at N = 512, K = 164, L = 8, mean share of a full decode | at most 40% | 1% at AL 4 and 12% at AL 8, with the ib4 and the ib3 sets alike (2,000 candidates each, every result equal to the model's; ib4's stop bits stopped 1,980 and 1,705 of them) | `make core-noise CORE_NOISE_PAIRS=2000` |
| noise-only share from the model, the six codes of the accuracy table | at most 40% | ib4: 64.3%, 0.0%, 73.2%, 0.6%, 73.0% and 11.6%; ib3: 64.4%, 0.0%, 72.9%, 0.6%, 73.7% and 11.5% (AL 2, 4, 8 at A = 12, 140; 20,000 candidates per code), met for 3 of 6 | `make sweep-noise` (repeated on commit f45b693) |
| noise-only share from the model, one code in each K bucket without an accuracy code, at AL 2 and AL 8 | at most 40% | AL 2: met for 9 of 11 codes with ib4 (A = 28 at 69.2%, A = 44 at 55.2%) and 10 of 11 with ib3; AL 8: met for 2 of 11 with ib4 (79.5% to 96.0% for the rest) and 4 of 11 with ib3 | `make sweep-noise` (repeated on commit f45b693) |
| accuracy gap to floating-point CA-SCL at 1% block error, 4-bit mode, termination on (off) | at most 0.3 dB | 0.16 (0.16), 0.11 (0.11), 0.29 (0.29), 0.16 (0.16), 0.32 (0.32) and 0.30 (0.30) dB, met for 5 of 6 codes | `make sweep-accuracy` (repeated on commit f45b693) |
| accuracy gap, 3-bit mode, termination on (off) | at most 0.7 dB | 0.33 (0.33), 0.26 (0.26), 0.61 (0.61), 0.34 (0.34), 0.52 (0.52) and 0.50 (0.50) dB, met for 6 of 6 codes | `make sweep-accuracy` (repeated on commit f45b693) |
| accuracy gap with LLRs 1 dB below the stated scale, termination on | 0.3 dB (4-bit), 0.7 dB (3-bit) | 4-bit 0.19, 0.11, 0.37, 0.11, 0.47 and 0.22 dB; 3-bit 0.41, 0.23, 0.67, 0.34, 0.63 and 0.39 dB | `make sweep-accuracy` (both scales, repeated on commit f45b693) |
| false alarms of the bit-exact model against the floating-point decoder, same eight RNTIs | at most 1.5 times | 0 (ib4) and 5 (ib3) against 5 over 1,200,000 noise-only candidates (200,000 per code), ratios 0 (95% range 0 to 1.09) and 1.00 (0.23 to 4.35) | `make sweep-falsealarm` (repeated on commit f45b693) |
| RTL against the bit-exact model on the 12 accuracy points | every result equal on 2,000 frames a point | 24,000 frames, 0 mismatches, on the committed images | `make core-agree` |
| agreement of the floating-point model with py3gpp's decoder (L = 1, min-sum) | 500 of 500 frames | 500 of 500 | `make model-agree` |
| RTL line and branch coverage, both builds, top-level sets (the UCI sets among them) and the core-level runs, from random contents, version 1.2 (commit 461ab77, in its `.ci/run`) | 90% | 99.4% of lines and 98.6% of branches over both builds, every unit at 98.5% of lines and 96.9% of branches or more (99.4% and 98.5% from the top-level runs alone); 51 of 51 cover points hit. The same figures on commits fb0c786 and 29476f9. Version 1.1 (commit 4d9dd93): 98.9% and 98.3%, 38 of 38 | `make coverage` |
| mutants, version 1.2 (N = 1,024) | every one killed, proved equivalent or waived (at most two) | 93 rows: 82 killed, 8 proved equivalent, 2 waived and 1 survivor listed below (m86). The three `cb_top` rows (m99 to m101) run outside CI. m95 and m96 were run with `scripts/mutants.py run --units cb_tbl` on commit f95cc14, m97 with `--ids m97` on commit 4946788, and m98 with `--ids m98` on commit 54d5ef5. The whole `make mutants-prove`, which runs the four miters with their controls and the eqy proofs of m09, m25, m62 and m63, passed in 32 minutes 15 seconds on commit cea3b69 (`make -j2`), and m62 was proved again on the final deinterleaver walk. m51 and m59 left the table with `fe_invalid_q`. Version 1.1 (commit 4c018c6): 68 rows, 58 killed, 8 proved equivalent and 2 waived. | `make mutants`, `make mutants-prove`, `scripts/mutants.py prove ID` |
| small build after synthesis, slow corner, 2,604 ps, version 1.2 (commit d1a847c) | no negative slack, and at least 100 ps in the plain report | +242.1 ps in the plain report, 40 ps on the synthesis tool's layout estimate, 968,866 cells, 140,102 registers (commit 62bb3fd: +174.7 ps, 968,487 cells; version 1.1: +243 ps, 712,530 cells; release 1.0: +185 ps, 548,510 cells) | `make synth TOP=cb_top SYNTH_BUILD=small` |
| large build after synthesis, slow corner, 2,604 ps, version 1.2 (commit d1a847c) | as above | +155.4 ps in the plain report, 10 ps on the layout estimate, 3,610,154 cells, 508,369 registers (commit 4946788: +162.1 ps, 3,608,879 cells; version 1.1: +110 ps, 2,687,201 cells; release 1.0: +173 ps, 2,054,149 cells) | `make synth TOP=cb_top SYNTH_BUILD=large` |
| synthesized netlists of both builds, from X in the simulator, version 1.2 (both synthesized on commit d1a847c) | pass top-level tests and leave reset with every control output known | small: `smoke`, `dci`, `reset`, `regs`, `uci_alone`, `uci_reset` and `uci_long` pass; large: `smoke`, `reset`, `regs`, `uci_segments`, `uci_reset` and `uci_long` pass (`uci_long` decodes N = 1,024 segments, on all four cores at once in the large build); every testbench line about the tests equal to the RTL run; the control outputs known on every checked edge after each of 14 (small) and 13 (large) resets. Both netlists also pass `idle_stop` and `idle_ring`, which reset the block alone after `STATUS.IDLE` rises under `CTRL.STOP`. | `make netlist-sim` (`make netlist-sim-build` for each build), and `make netlist-sim-build NETLIST_SIM_TESTS=idle_stop,idle_ring` with `NETLIST_SIM_BUILD=large` for the large build |

The requirements give no figure for UCI, so these are reported, not targets, apart from the deinterleaver's rate, which the specification sets. Decoder cycles count from the first operation to the result, as for DCI.

| UCI figure | measured | make target |
| --- | --- | --- |
| decoder cycles at L = 8, CRC11 code at N = 256 (A = 200, E = 256) | 356 | `make core-uci-measure` |
| decoder cycles at L = 8, CRC11 code at N = 512 (A = 200, E = 500; A = 501, E = 512 with K_r = 512) | 618; 487 | `make core-uci-measure` |
| decoder cycles at L = 8, parity-check code at N = 64 (A = 12, E = 64; A = 19, E = 56) | 133; 165 | `make core-uci-measure` |
| deinterleaver, LLRs a cycle from the start to the stored values, every request granted (at least 4) | 7.95 at E_r = 8,192, 7.58 at 1,000, 5.00 at 100 and 2.91 at 32 with a gather read latency of two cycles (seeds 2 and 5), and 7.94, 7.52, 4.76 and 2.67 with three (seed 1) | `make test-cb-front SEED=2`, `make test-cb-front` |
| gap of the bit-exact model to floating-point CA-SCL at 1% codeword error, 4-bit (3-bit), for A = 16, E = 72 (parity-check code at N = 64), A = 200, E = 500 (CRC11 at N = 512) and A = 401, E = 1,151 (two segments), 20,000 codewords a point | 0.19 (0.46), 0.21 (0.46) and 0.17 (0.52) dB; with LLRs 1 dB below the stated scale 0.21 (0.48), 0.21 (0.48) and 0.15 (0.38) dB, all within the DCI limits of 0.3 and 0.7 dB | `make sweep-uci SWEEP_THREADS=2` (commit 3b52731, repeated with the same figures on f45b693) |
| RTL against the bit-exact model, 2,000 codewords of each of the three sweep codes with the ib4 and the ib3 sets, each at the model's 1% point | 0 mismatches over 16,000 segments | `make core-agree CORE_AGREE_POINTS= CORE_AGREE_JOBS=1` (commit 2ce3631) |
| RTL against the bit-exact model, 2,000 codewords at each of three further UCI points (A = 12, E = 64; A = 200, E = 500; A = 401, E = 1,101 in two segments) with the ib4 sets | 0 mismatches over 8,000 segments, with 24,000 DCI frames also equal | `make core-agree` (commit bb82e24) |
| UCI jobs at the ports, every record checked against the model | 30 tests pass on the small build and 29 on the large build (all but `uci_index_wrap`) at seed 1 (commit 952ac10, in its `.ci/run`). The 13 tests of version 1.1 also passed in the simulator at seeds 2 and 3 (ten of them also at 4) | `top-cov-uci` and `top-cov-ucilarge` in CI, `make top-uci` in the simulator |
| record writer: no record over an unread slot, `RING_WR` never past an unacknowledged record | proved by k-induction at depth 3 with rings of 1, 4, 8 and 32,768 slots, all five covers reached | `make formal` (`formal-out-*`) |
| decoder cycles at L = 8, N = 1,024 segments with K_r = 65 (A = 54, E = 1,024), 511 (A = 500, E = 1,000), 864 (A = 1,706, E = 2,000, each segment) and 1,023 (A = 1,012, E = 1,087) | 416, 1,297, 1,265 and 999 | `make core-n1024-measure` |
| front end of an N = 1,024 segment at E_r = 8,192 (A = 200), every request granted, from the start to the stored values and to the last channel row written | 1,032 and 1,075 cycles | `make test-cb-front` |
| start of an N = 1,024 segment's decode after the end of a 133-cycle DCI decode ahead of it on the same core | 42 to 53 cycles, and 941 at E_r = 8,192, where the gather alone takes about 1,030 | `make core-n1024-measure` |
| gap of the bit-exact model to floating-point CA-SCL at 1% codeword error, 4-bit (3-bit), N = 1,024, for A = 54, E = 1,024 (K_r = 65), A = 489, E = 1,000 (K_r = 500, shortening) and A = 1,706, E = 2,048 (two segments of K_r = 864), 20,000 codewords a point | 0.52 (0.64), 0.13 (0.36) and 0.13 (0.22) dB; with LLRs 1 dB below the stated scale 0.36 (0.66), 0.13 (0.34) and 0.12 (0.20) dB. The 4-bit gap of K_r = 65 is above 0.3 dB (see the known issues) | `make sweep-uci-1024 SWEEP_THREADS=3` (commit 2f8ca2d) |
| RTL against the bit-exact model at those three N = 1,024 codes, 2,000 codewords each at the model's 1% point with the ib4 and the ib3 sets | 0 mismatches over 16,000 segments (ib4 on commit b0773c1, ib3 on commit f45b693, with 14, 12, 6 and 10 segment errors with ib3 in the model and the RTL alike) | `make core-agree` (ib3 points alone: `CORE_AGREE_POINTS= CORE_AGREE_UCI_POINTS='54/1024/3/-7.15 489/1000/3/2.15 1706/2048/3/6.20'`) |
| N = 1,024 segments at the core's ports, every result against the model, with the two-beat hand-over, kills in each cycle around it and one-beat results without a payload | 57 results, 12 of them two-beat, every planned case reached | `make core-n1024` (in CI), and 385 results with 90 two-beat ones in `make core-n1024-long` |

## Implementation

The block is implemented on ASAP7 with one 384 MHz clock (2,604 ps) from one config and SDC in `syn/`. Both builds are synthesized whole (figures above). The block is far past 40,000 cells, so layout goes unit by unit, and the decoder core is laid out whole inside its clock-gated slice (`cb_core_slice`, 883,732 cells after synthesis). Inside the block every unit gets the synchronized reset on the asynchronous clear of its control registers, so each unit layout times the release of `rst_ni` with recovery and removal checks, and only `cb_top` keeps a false path on it. The table below gives the layouts at the slow (WC) and fast (BC) corners on commit 36ed4e7, whose RTL is that of the version 1.2 closure, with `cb_out` on d1a847c, which holds the record writer's burst window output, `cb_llr_in` on 4088893, which differs from 36ed4e7 only in its hold repair margin, and `cb_core_slice` on 670d996, whose RTL of the slice is that of 36ed4e7. The repair steps of the flow keep a margin of 20 ps for setup and 8 ps for hold (16 ps for hold in `cb_tbl`, `cb_llr_in` and `cb_core_slice`), at 50 % utilization (40 % for `cb_core_slice`). In every row every net is routed with no router DRC violation, no setup, hold, recovery or removal slack is negative at either corner, and the equivalence checker proved the routed netlist equal to its RTL. `syn/README.rst` has the cell counts, run times, worst paths, reset paths and hold repair, and the clock-gate report.

| unit | size | setup slack WC | hold slack BC | recovery slack WC | removal slack BC | make target |
| --- | --- | --- | --- | --- | --- | --- |
| `cb_csr` (small and large build parameters) | full | 1,207.9 ps and 1,195.0 ps | 8.0 ps and 8.4 ps | 1,667.6 ps and 1,788.9 ps | 15.7 ps and 29.2 ps | `make pnr PNR_UNITS=cb_csr`, with `PNR_BUILD=large` |
| `cb_tbl` (small and large) | full | 411.3 ps and 85.9 ps | 14.4 ps and 14.7 ps | 1,520.9 ps and 1,565.5 ps | 84.2 ps and 72.8 ps | `make pnr PNR_UNITS=cb_tbl`, with `PNR_BUILD=large` |
| `cb_out` | full | 429.5 ps | 7.6 ps | 1,771.7 ps | 52.4 ps | `make pnr PNR_UNITS=cb_out` |
| `cb_sched` (small and large) | full | 622.3 ps and 256.7 ps | 5.5 ps and 6.6 ps | 1,387.3 ps and 993.0 ps | 51.2 ps and 66.6 ps | `make pnr PNR_UNITS=cb_sched`, with `PNR_BUILD=large` |
| `cb_llr_in` | full | 718.8 ps | 2.8 ps | 1,814.3 ps | 49.0 ps | `make pnr PNR_UNITS=cb_llr_in` |
| `cb_rrec` (188,034 cells) and `cb_quant` | full | 466.6 ps and 542.5 ps | 8.0 ps and 7.6 ps | 692.5 ps and 1,566.2 ps | 171.0 ps and 40.1 ps | `make pnr PNR_UNITS=<unit>` |
| `cb_plan` (95,578 cells) | full | 664.7 ps | 7.8 ps | 1,257.9 ps | 109.8 ps | `make pnr PNR_UNITS=cb_plan` |
| `cb_pe` (320,553 cells) | full | 214.2 ps | 5.2 ps | 1,227.7 ps | 122.4 ps | `make pnr PNR_UNITS=cb_pe` |
| `cb_path` (266,745 cells), proved equal to its RTL as a whole | full | 282.0 ps | 7.4 ps | 602.1 ps | 61.5 ps | `make pnr PNR_UNITS=cb_path` |
| `cb_core_slice` (one core with its clock gate, 883,732 cells, 1,193,113 after routing) | full | 36.7 ps | 10.6 ps | 309.6 ps | 112.6 ps | `make pnr PNR_UNITS=cb_core_slice PNR_CORES=4 EQ_WALL_S=6000` on commit 670d996 |

The worst setup path of `cb_core_slice` runs from the input `pair_i` through 31 hold buffers to the code size of a UCI segment, and its margin is thin (see the known issues). Its gated clock is timed through the clock tree and the clock-gate cell (enable slack +1,272 ps setup, +524 ps hold, 123,284 of the 123,287 registers behind the gate). The worst setup path of most units starts at an input, which a unit run charges the full input budget of the SDC. The smallest hold margin is that of `cb_llr_in`, 2.8 ps on a RAM write-data input, where an independent timing of the same routed layout with OpenSTA (`make pnr-reset-sta PNR_UNIT=cb_llr_in`) gives 2.98 ps. `cb_top` has no layout.

## Building and testing

The test command is `.ci/run`. It installs the Python packages at pinned versions (py3gpp 0.6.0, NumPy 2.4.6, SciPy 1.17.1 and importlib-resources 7.1.0) and runs `make ci` on as many jobs as there are cores, at most four. `make ci` runs the ROM package check, the format check, lint of both builds with Verilator `-Wall` and slang, the synthesis lint of both builds (`make elab`), coverage (`make coverage`), the proofs (`make formal`) and every self-checking test (`make test`), which includes the unit and core testbenches, the proof harnesses, the model tests and the mutants. The top-level CI sets of both builds are built once each under Verilator with line and branch coverage and run as several processes with a share of the tests each (three shares for each small set, five for the small UCI set, eight for the large set and seven for the large UCI set), and their coverage is merged with core-level runs of the `core-test` and `core-n1024` sequences under Verilator (`core-cov`). The Verilator runs of the sets are the top-level tests of CI. The two coverage builds compile on four jobs of their own beside make's job slots. `make coverage` fails below 90% of RTL lines or branches, and `make formal` fails on a proof that fails, ends undecided or times out. Every simulation, the top-level sets included, starts its design from random register and memory contents drawn from `SEED` (`RANDOM_INIT=0` turns that off). `.ci/run` passed on four jobs of the 8-core machine in the runs of the table below. The time pinned to two cores was not measured (see the known issues). Single tests are make targets listed in `doc/verification.rst`. The simulator runs of the top-level sets (`top-test`, `top-large-test`) and the long runs (`core-long`, `core-agree`, `core-noise`, `core-stop-time`, `top-long`, `top-abort-test`, `top-large-abort-test`, `top-large-throughput`, `top-planted`, `test-cb-llr-in-seeds`, `mutants-prove`, `eq-rtl`, the `sweep-*` targets, `synth`, `netlist-sim` and `pnr`) are outside CI. The tools behind the targets are described in `tools/README.rst`.

| commit | RTL and tests | machine | `.ci/run` time |
| --- | --- | --- | --- |
| 29476f9 | present, on a clean clone with an empty home folder | shared with an OpenSTA timing of the core slice layout, a loss-split sweep and mutant runs | 2,812 s, with 99.4% of lines, 98.6% of branches and 51 of 51 cover points |
| 952ac10 | the present RTL, before `idle_flight`, the layout check test and the mutant scheduling, on a clean clone with an empty home folder | shared with a layout of the core slice, the netlist simulation of the large build and other runs | 3,907 s, with 99.4% of lines, 98.6% of branches and 51 of 51 cover points |
| 6349d23 | version 1.2 after its closure | otherwise idle | 1,132 s |
| 461ab77 | those of 6349d23 | shared with a synthesis of the large build and a netlist simulation | 1,464 s |
| e0abe6b | version 1.2 as landed | otherwise idle | 1,212 s |
| f8bcd5f | version 1.2, before e0abe6b | shared with another run | 1,624 s |
| 83f9c1f | version 1.1 | idle | 1,982 s |
| 1372754 | release 1.0 | idle | 1,402 s |

py3gpp 0.6.0 fixes N at 512, rate-matches by repetition only, builds the frozen set without pre-freezing, and decodes with SC and no list. The test-frame generator therefore wraps py3gpp's own tables and CRC and adds N selection, puncturing, shortening and pre-freezing by 3GPP TS 38.212 (Multiplexing and channel coding) sections 5.3.1 and 5.4.1. py3gpp also has no code block segmentation, no parity-check bits and no channel interleaver, so the generator writes these for UCI from sections 5.2.1, 5.3.1.2 and 5.4.1.3 of the same specification. Agreement with py3gpp's decoder is checked at list size 1 with min-sum.

## Known issues

| issue | reason |
| --- | --- |
| Early termination misses 40% in the model at every A = 12 code (64.3% to 73.7%), at AL 2 with A = 28 and 44 (ib4, 69.2% and 55.2%) and at AL 8 with A = 28 to 116 (ib4, 79.5% to 96.0%). The RTL point (N = 512, K = 164, L = 8) meets it. These noise-only candidates pick sets that correct decodes of the same code also pick near the 1% point, so no boundary can separate them and no stop bit can be set. The overlap per level and K bucket is in the comment lines of `tables/termination.txt` and in `dv/sweep/README.rst`. | the mean-magnitude statistic cannot separate these codes |
| The committed images have no checkpoint thresholds. A threshold is set only where every calibration run has 9,000 correct decodes in its cell, so that the largest metric seen bounds the 0.1% allowance, and the calibration at 300 frames a point reaches no cell with that many. Thresholds set from the largest of a few hundred metrics had ended 0.6% of the correct decodes of AL 2, A = 12 and cost that code 0.34 dB. Early termination therefore rests on the stop bits and the CRC test. | calibration run time |
| The 4-bit accuracy target is missed at AL 8, A = 12 (0.32 dB, the same with termination off). With LLRs 1 dB below the stated scale, 4-bit misses at AL 4 and AL 8 with A = 12 (0.37 and 0.47 dB). | table design |
| The false-alarm target is not shown for the 3-bit sets: the ratio is 1.00, but with 5 alarms over 1,200,000 candidates its 95% range reaches 4.35. The harness flags ib3 at AL 4, A = 12 (3 alarms against 1). | statistics |
| Below a code's 1% point, at LLRs 1 dB smaller, the stop bits end many frames that would decode (at AL 8, A = 140, -3.5 dB, ib4 fails 97.6% of frames with termination on and 20.0% with it off). The calibration holds the allowance only at and above the 1% point, as specified, so a demapper with a larger scale error loses DCIs there. | calibration range |
| The calibration used 300 frames a point, not 800, and its byte-for-byte repeat was run on the earlier threshold rule only (the boundaries and stop bits it gave are unchanged since). | calibration run time |
| `cb_core_slice` meets setup at WC by only 36.7 ps, on the path from the input `pair_i` through 31 hold buffers to `u_core.fe_uci_n_log2_q[0]`, at 40 % utilization, in one run with the flow's default placement seed. A unit run launches its inputs on the ideal clock, so every input path gets hold buffers for the slice's whole clock insertion delay (about 350 ps at BC), and its setup slack moves with the routed clock tree. The estimate after global routing gave the path 150.3 ps, and the routed tree reached its register 117 ps earlier than estimated. OpenSTA on the same routed netlist gives 55.1 ps (`make pnr-reset-sta PNR_UNIT=cb_core_slice`). At 50 % utilization (commit 36ed4e7) the same path missed by 93.9 ps, and hold missed by 0.6 ps. About 187,000 hold buffers are placed, some 86 % of them one or two in front of register inputs, because the 50 ps clock uncertainty applies to hold as well. Input delays on a virtual clock with the insertion delay of the top level would remove the cause, but they change the constraints of every unit and rest on a clock tree of `cb_top`, which has no layout. | input delays on the ideal clock, no layout of `cb_top` |
| `cb_top` has no layout, and no DRC or LVS has been run with the PDK's rule decks. | layout run time, no ASAP7 sign-off deck in the flow |
| The equivalence checker gave no answer within 1,800 s for the scheduler before and after its split into sub-modules (`make eq-rtl`). A SymbiYosys miter of the two versions passed k-induction at depth 3 at both builds' parameters. The timing changes to `cb_pe`, the path sequencer, `cb_plan_tree` and `cb_path_post` were checked by the tests and assertions only, not by `eq-rtl`. | proof run time, new ports |
| The sorter proof at list size 8 did not finish within 20 minutes, so size 8 is only simulated with the same properties. The reorder-buffer proof runs at 2 cores and 4 entries, and the scheduler's own expiry and skip logic, and the cores' single release of an ended pair, are checked by simulation only. | proof run time |
| The 3-bit points of `make core-agree` sit 0.14 to 1.26 dB above the bit-exact model's 1% block-error point, where the model fails 0 to 10 of 2,000 frames, so the 3-bit half of the agreement run compares few failing decodes. The 4-bit points sit within 0.24 dB of that point and fail 13 to 25 frames. | the points are not the present model's 3-bit 1% points |
| The netlists start from X only, not from random contents, and have run `smoke`, `dci`, `reset`, `regs`, `uci_alone`, `uci_reset` and `uci_long` (small) and `smoke`, `reset`, `regs`, `uci_segments`, `uci_reset` and `uci_long` (large), and `idle_stop` and `idle_ring` on both. Only the control outputs are checked for known values after reset, not the address and data outputs. No routed netlist and no run with timing from SDF has been simulated. | netlist simulation run time |
| The CI time pinned to two cores was not measured on the release commit or on versions 1.1 and 1.2. `make ci` takes 120 minutes of processor time, so on two cores it cannot come under an hour. | processor time of the CI sets, and the time taken by the release runs |
| `cb_llr_in` meets hold at BC by only 2.8 ps, the smallest margin of the unit layouts, on a path from a register to the write data of a RAM macro, whose hold time is 50 ps. Its hold repair aims at 16 ps, and routing took 13 ps of that. OpenSTA on the same routed netlist and parasitics gives 2.98 ps (`make pnr-reset-sta PNR_UNIT=cb_llr_in`), and the layout with the default 8 ps margin had 1.6 ps from the router. `cb_tbl` missed hold at BC by 1.19 ps with the default 8 ps repair margin on the RTL of version 1.1, on a path from `rd_bank_i` to a RAM enable, and passed only with a margin of 16 ps. Each layout figure comes from one run with the flow's default placement seed. | hold repair margin |
| The layout check counts a net as routed when it has any wire, so an open inside a partly routed net would not be found. No PDK DRC or LVS was run on any unit. | no ASAP7 sign-off deck in the flow |
| `make synth` and `make elab-large` of a unit other than `cb_top` at the large build need the unit's own parameter names in `PARAMS_large` on the command line. Only the layout flow takes them from `syn/pnr_units.mk`. | the builds are defined for `cb_top` |
| The deinterleaver takes 8 LLRs a cycle in its walk, but short segments carry its fixed latency: from the start to the stored values, E_r = 32 takes 11 cycles (2.9 LLRs a cycle) and E_r = 100 takes 20 (5.0), against at least 4 a cycle averaged over a codeword. Longer segments reach 7.6 (E_r = 1,000) and 7.95 (E_r = 8,192). These are the figures of `make test-cb-front` with a gather read latency of two cycles (seeds 2 and 5), and a latency of three (seed 1) takes one cycle more. | gather latency and the walk's three pipeline stages |
| Synthesis of the decoder core alone with the UCI logic (`make synth TOP=cb_core`) missed the plain report by 112 ps on the loop of the deinterleaver walk in one run of version 1.1 and met it by 115 and 169 ps in two others. The walk now decides each group from registered lane checks. At N = 1,024 the core met it by 157 ps (898,409 cells), with the worst path in the frozen-set search of the plan. | synthesis results vary between runs |
| Mutant m86 (the room of the column after a double step in the deinterleaver walk) survives `test-cb-front` and has no proof after two attempts. It can only change the checks of the last LLRs of a segment, and for E_r of 67 or more the first double step comes after the column of LLR E_r - 1. A model of the walk's registers and checks gives the same groups for the original and the mutant at every E_r from 32 to 8,192 (`make mutants-walk-rooms`), so no legal test kills it. Its miter proof was undecided after 1,500 s with PDR, and k-induction without a helper invariant failed its induction step. A second attempt added helper invariants that tie the walk's position, rooms and remaining count to E_r and bound the mutant's room lag, which hold in the model at every E_r, but the solvers did not decide the induction step within 20 and 30 minutes. | no proof of m86 |
| The miter proof of mutant m41 at the large build's parameters (4 cores, 16 reorder entries) takes about 1,700 to 1,850 s, beyond the 1,200 s limit that `make mutants-prove` gives every other proof, so the target gives m41 2,700 s. The scheduler miter ties off the reorder buffer's payload read port and does not compare `pay_data_o`, so the proof of m41 does not cover the UCI payload path. | proof run time |
| The 4-bit gap to floating-point CA-SCL of the N = 1,024 code with K_r = 65 (A = 54, E = 1,024) is 0.52 dB at the stated LLR scale and 0.36 dB 1 dB below it, above the 0.3 dB of the DCI codes. The same K_r at N = 512 has 0.23 dB. The depth-10 operations read the depth-9 tables, and the sets were designed for DCI codes near their own signal levels (a probe forcing set 1 in place of the chosen set 2 gave 12 errors against 32 in 3,000 codewords), so the loss cannot yet be split between the shared tables and the set choice. The 3-bit curve of K_r = 500 flattens near 0.6% between 2.25 and 3.0 dB, where the chosen set moves from 9 to 10. | table design for N = 1,024 codes |
