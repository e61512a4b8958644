# Castlebar-SCL

Castlebar-SCL is a 5G NR downlink polar blind decoder in SystemVerilog. It decodes PDCCH candidates and PBCH with CRC-aided successive-cancellation list decoding at list sizes 2, 4 and 8 on 4-bit (or 3-bit) LUT-quantized LLRs, for mother codes of up to 512 bits. A host posts jobs over AXI4-Lite, streams the LLRs of a monitoring occasion over AXI4-Stream, and receives one 32-byte record per candidate-size pair in a ring in host memory.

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
  |  cb_rrec  gather, repetition, puncture, shorten, deinterleave     |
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
| `doc/interface.rst` | ports, registers, job staging, fills, table images, records, interrupts, reset, requests that meet |
| `doc/decoder.rst` | the decoder algorithm, exactly enough for a bit-exact model |
| `doc/microarchitecture.rst` | how the units are built |
| `doc/verification.rst` | models, testbenches and make targets |
| `doc/design_review.rst` | the review of the plan and the tests that cover each finding |
| `sw/cb_regs.h` | register header for software |
| `tools/README.rst` | the tools behind the make targets, with versions |

## Features

- AXI4-Stream ingest of 7-beat CCE units into two ping-pong slots, with fill tags and orphan handling.
- Job posting through a staging window and a doorbell, with range checks and a four-entry queue.
- Job deadlines and host abort: pairs not yet dispatched are reported as skipped, pairs in a core are ended by a kill mask, a job tag stays live until its last write response, and the fills of expired jobs are dropped through an owed-fill list.
- Core drain by a per-core online bit, with the core clock gated once the core is idle and restarted with an acknowledgement from the gated clock before it takes a pair.
- Pair enumeration in candidate then size order, invalid and no-table pairs reported without decoding, one pair dispatched a cycle to any free core, a table snapshot taken at dispatch, results released in pair order from a reorder buffer.
- Rate recovery for repetition, puncturing and shortening with sub-block deinterleaving, set choice from the candidate's mean magnitude, and a seven-threshold quantizer with a 3-bit mode.
- Code construction in hardware (N, frozen set with pre-freezing, iIL pattern, node schedule with rate-0, rate-1, repetition and SPC nodes), from constant tables generated out of the installed py3gpp package.
- 32 processing elements a path, LUT f and g and a metric table per depth, pointer-based lazy copy of indices, partial sums and decoded bits, a pipelined sorter, per-path CRC with RNTI masking, path-metric checkpoints with thresholds by code class, and CRC-based early termination.
- Table store of 20 banks with DMA image loading, CRC-32 check, staged commit by set mask, a generation counter and per-bank reference counts.
- Records written in bursts of up to eight with a space check against the host read index, and job-done and ring-threshold interrupts.

## Measured results

Figures are from the make targets named, at seed 1. Targets are the requirements' figures.

| figure | target | measured | make target |
| --- | --- | --- | --- |
| full decode at N = 512, K = 164, L = 8, decoder cycles | at most 1,500 | 579 | `make core-test`, `make test-cb-dec` |
| fork step, from the node indices to the next operation, worst over node classes | at most 4 cycles | 4 | `make test-cb-dec` |
| kill bit of a pair held by a core to its aborted result on the core's result port | at most 32 cycles | 6 | `make core-kill` |
| 64 such decodes on the small build, doorbell to last write response | at most 110,000 cycles | 36,892 | `make top-test` (throughput test) |
| 256 such decodes on the large build, doorbell to last write response | at most 110,000 cycles | 37,068 at level 4, 38,168 at level 16 | `make top-large-throughput` |
| noise-only decodes at N = 512, K = 164, L = 8, mean share of a full decode | at most 40% | 83% at AL 4 and at AL 8 (300 candidates each, committed ib4 sets) | `make core-noise` |
| noise-only share from the model, the six codes of the accuracy table | at most 40% | 67% to 83% (20,000 candidates per code) | `make sweep-noise` |
| accuracy gap to floating-point CA-SCL at 1% block error, 4-bit mode | at most 0.3 dB | 0.11 to 0.49 dB, met for 5 of 6 codes | `make sweep-accuracy` |
| accuracy gap, 3-bit mode | at most 0.7 dB | 0.58 to 1.82 dB, met for 1 of 6 codes | `make sweep-accuracy` |
| false alarms of the bit-exact model against the floating-point decoder, same eight RNTIs | at most 1.5 times | 5 (ib4) and 4 (ib3) against 5 over 1,200,000 noise-only candidates, too few to show the ratio | `make sweep-falsealarm` |
| RTL against the bit-exact model on the 12 accuracy points | every result equal on 2,000 frames a point | 24,000 frames, 0 mismatches | `make core-agree` |
| agreement of the floating-point model with py3gpp's decoder (L = 1, min-sum) | 500 of 500 frames | 500 of 500 | `make model-agree` |
| RTL line and branch coverage, both builds | 90% | 96.3% of lines, 97.4% of branches (cb_tbl lines 86.3%, cb_plan lines 87.2%), on the RTL of commit 1efdeef | `make coverage` |
| mutants | every one killed, proved equivalent or waived (at most two) | 34 killed, 4 proved equivalent, 2 waived | `make mutants`, `scripts/mutants.py run --ids ID`, `make mutants-prove` |
| small build after synthesis, slow corner, 2,604 ps | no negative slack | +64 ps in the plain report, +8 ps on the synthesis tool's layout estimate (527,438 cells, commit 3f9700f) | `make synth TOP=cb_top SYNTH_BUILD=small` |
| large build after synthesis, slow corner, 2,604 ps | no negative slack | +40 ps in the plain report, +2 ps on the layout estimate (1,940,980 cells, commit 3f9700f) | `make synth TOP=cb_top SYNTH_BUILD=large` |
| synthesized netlist of the small build, from X in the simulator | passes one top-level test and leaves reset with every control output known | `smoke` and `dci` pass with every record equal to the RTL run, and the 14 control outputs are known from the fourth edge after each reset | `make netlist-sim` |
| layout of the units below `cb_core`, slow (WC) and fast (BC) corners | every net routed, no router DRC violation, no negative setup or hold slack, routed netlist equal to the RTL | all ten units below `cb_core` pass on their present RTL, smallest setup slack 236 ps (`cb_path`, WC), smallest hold slack 2.1 ps (`cb_tbl`, BC); `cb_core`, `cb_core_slice` and `cb_top` not laid out | `make pnr`, `make pnr PNR_UNITS=<unit>` |

The accuracy codes are aggregation levels 2, 4 and 8 at A = 12 and A = 140, with 20,000 frames per point. The full model runs used four worker threads on a shared 8-core machine and took 1,300 s (`sweep-calibrate`), 908 s (`sweep-accuracy`), 67 s (`sweep-noise`) and 1,497 s (`sweep-falsealarm`) of wall time. The gaps per code and the calibration of the termination thresholds are in `dv/sweep/README.rst`. `make formal` proves the sorter at list sizes 2 and 4, the reorder buffer's order with none lost or duplicated across aborts and skips, and the bank reference counts with ended pairs (see `dv/formal/README.rst`).

## Building and testing

The test command is `.ci/run`. It installs the Python packages at pinned versions (py3gpp 0.6.0, NumPy 2.4.6 and SciPy 1.17.1) and runs `make ci` on as many jobs as there are cores, at most four. `make ci` runs the ROM package check, the format check, lint of both builds with Verilator `-Wall` and slang, the synthesis lint of both builds (`make elab`), coverage (`make coverage`), the proofs (`make formal`) and every self-checking test (`make test`), which includes the unit and core testbenches, the proof harnesses and the mutants in the simulator. The top-level CI sets of both builds run once, under Verilator with line and branch coverage, and those runs are the top-level tests. `make coverage` fails below 90% of RTL lines or branches, and `make formal` fails on a proof that fails, ends undecided or times out. Every simulation starts its design from random register and memory contents drawn from `SEED` (`RANDOM_INIT=0` turns that off). On a clean clone with an empty home folder and two cores (`taskset -c 0,1`), `.ci/run` ran for 40 minutes 8 seconds on a shared machine and failed at the first top-level set, whose first test fails from random initial state at the first clock edge in reset (a known issue described in `doc/verification.rst`), before lint, synthesis lint, the other two top-level sets and the coverage report had run. Single tests are make targets listed in `doc/verification.rst`. The simulator runs of the top-level sets (`top-test`, `top-large-test`) and the long runs (`core-long`, `core-agree`, `core-noise`, `top-long`, `top-abort-test`, `top-large-abort-test`, `top-large-throughput`, `test-cb-llr-in-seeds`, `mutants-prove`, the `sweep-*` targets, `synth`, `netlist-sim` and `pnr`) are outside CI. The tools behind the targets are described in `tools/README.rst`.

py3gpp 0.6.0 fixes N at 512, rate-matches by repetition only, builds the frozen set without pre-freezing, and decodes with SC and no list. The test-frame generator therefore wraps py3gpp's own tables and CRC and adds N selection, puncturing, shortening and pre-freezing per 38.212. Agreement with py3gpp's decoder is checked at list size 1 with min-sum.

## Known issues

| issue | reason |
| --- | --- |
| The early-termination target is missed: noise-only candidates take 83% of a full decode at N = 512, K = 164, L = 8 on the RTL and 67% to 83% in the model, against 40%. At each code's 1% point a noise-only candidate collects a smaller best metric than the tail of the correct decodes, so thresholds on the best metric by set and code class never stop it. A floor on the set (threshold 0 below the lowest set of correct decodes) reaches 24% to 46% at AL 2 but nothing at AL 4 and 8, whose code class it shares with AL 16, and it widened one 3-bit gap, so it stays off (`SWEEP_SET_FLOOR`). | the statistic needs an architecture change and a new review |
| The accuracy targets are missed after three table designs: the 4-bit gap is 0.49 dB at AL 8, A = 12, and the 3-bit gaps are 1.10, 1.27, 0.91, 1.55 and 1.82 dB at AL 2, A = 12, AL 4, A = 12 and 140, and AL 8, A = 12 and 140. | table design |
| The false-alarm target is not shown: 200,000 noise-only candidates per code gave 5 alarms for the floating-point decoder and 5 and 4 for the bit-exact model over the six codes, a ratio of 1.0 and 0.8 whose 95% range reaches about 4. | statistics |
| The termination thresholds end at most 0.1% of the correct calibration decodes, but up to 0.35% of the correct 3-bit AL 2, A = 12 frames at -1.5 dB in a separate run. Code class 2 (N = 128, K of 101 and up) has no calibration code and keeps its thresholds off, and L = 4 is not calibrated. | calibration frame count |
| Timing margins are thin in places: `cb_core` meets the plain synthesis report by 30 ps in its own run, and `cb_pe` and `cb_path` miss it by 126 ps and 140 ps in their own runs, on paths from inputs that a unit run charges the full input delay of `cb.sdc` (inside `cb_core` those inputs come from registers, and both builds meet it). The report moves between commits whose changes lie outside the worst path: the large build gave +169 ps on 1efdeef and +40 ps on 3f9700f, which only changed the owed-fill list of `cb_llr_in`, and the small build +31 ps on 78c1753 and -136 ps on 35347cb. | synthesis variation; the routed units have 236 ps or more |
| Layout and the equivalence check of the routed netlist have been run unit by unit up to `cb_pe`, but not on `cb_core`, `cb_core_slice` or either build of `cb_top`, so the gated core clock has no clock-tree timing yet. No DRC or LVS has been run with the PDK's rule decks. The synthesized netlist has run only the two small CI sets of top-level tests. | layout run time |
| The sorter proof at list size 8 did not finish within 20 minutes. Size 8 is covered by simulation of the same properties. The reorder-buffer proof runs at 2 cores and 4 entries, and the scheduler's own expiry and skip logic, and the cores' single release of an ended pair, are checked by simulation only. | proof run time |
