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
- Rate recovery for repetition, puncturing and shortening with sub-block deinterleaving, set choice from the candidate's mean magnitude, and a seven-threshold quantizer with a 3-bit mode that reduces the channel quantizer alone (shortened positions keep magnitude 7, and the f, g and metric tables keep eight magnitudes).
- Stop bits by aggregation level and K bucket in every table image: a noise-only candidate whose mean magnitude picks a stopped set is reported as early-terminated without decoding, and its core takes the next pair at once.
- Code construction in hardware (N, frozen set with pre-freezing, iIL pattern, node schedule with rate-0, rate-1, repetition and SPC nodes), from constant tables generated out of the installed py3gpp package.
- 32 processing elements a path, LUT f and g and a metric table per depth, pointer-based lazy copy of indices, partial sums and decoded bits, a pipelined sorter, per-path CRC with RNTI masking, path-metric checkpoints with thresholds by code class, and CRC-based early termination.
- Table store of 20 banks with DMA image loading, CRC-32 check, staged commit by set mask, a generation counter and per-bank reference counts.
- Records written in bursts of up to eight with a space check against the host read index, and job-done and ring-threshold interrupts.

## Measured results

Figures are from the make targets named, at seed 1. Targets are the requirements' figures. The model sweeps use the committed ib4 (4-bit) and ib3 (3-bit) sets with the calibrated stop bits and termination thresholds.

| figure | target | measured | make target |
| --- | --- | --- | --- |
| full decode at N = 512, K = 164, L = 8, decoder cycles | at most 1,500 | 579 | `make core-test`, `make test-cb-dec` |
| fork step, from the node indices to the next operation, worst over node classes | at most 4 cycles | 4 | `make test-cb-dec` |
| kill bit of a pair held by a core to its aborted result on the core's result port | at most 32 cycles | 8 (14 at seed 2), with the result port held by the testbench | `make core-kill` |
| 64 such decodes on the small build, doorbell to last write response | at most 110,000 cycles | 36,892 | `make top-test` (throughput test) |
| 256 such decodes on the large build, doorbell to last write response | at most 110,000 cycles | 37,074 at level 4, 38,180 at level 16 | `make top-large-throughput` |
| noise-only decodes on the RTL at N = 512, K = 164, L = 8, mean share of a full decode | at most 40% | 0% at AL 4 (all candidates stopped), 82% at AL 8 (2,000 candidates each; 0% and 83% with 300 each on the committed images) | `make core-noise CORE_NOISE_PAIRS=2000`, `make core-noise` |
| noise-only share from the model, the six codes of the accuracy table | at most 40% | ib4: 43.7%, 0%, 72.7%, 0%, 73.0% and 81.8%; ib3: 43.3%, 0%, 72.3%, 0%, 73.7% and 0% (AL 2, 4, 8 at A = 12, 140; 20,000 candidates per code) | `make sweep-noise` |
| accuracy gap to floating-point CA-SCL at 1% block error, 4-bit mode, termination on (off) | at most 0.3 dB | 0.24 (0.13), 0.11 (0.11), 0.28 (0.28), 0.15 (0.15), 0.34 (0.34) and 0.23 (0.23) dB, met for 5 of 6 codes | `make sweep-accuracy` |
| accuracy gap, 3-bit mode, termination on (off) | at most 0.7 dB | 0.52 (0.34), 0.26 (0.26), 0.61 (0.61), 0.33 (0.33), 0.52 (0.52) and 0.53 (0.53) dB, met for 6 of 6 codes | `make sweep-accuracy` |
| accuracy gap with LLRs 1 dB below the stated scale, termination on | 0.3 dB (4-bit), 0.7 dB (3-bit) | 4-bit 0.34, 0.11, 0.40, 0.09, 0.48 and 0.20 dB; 3-bit 0.72, 0.23, 0.67, 0.32, 0.63 and 0.60 dB | `make sweep-accuracy` (both scales) |
| false alarms of the bit-exact model against the floating-point decoder, same eight RNTIs | at most 1.5 times | 1 (ib4) and 4 (ib3) against 5 over 1,200,000 noise-only candidates, ratios 0.20 (95% range 0 to 1.79) and 0.80 (0.16 to 3.72) | `make sweep-falsealarm` |
| RTL against the bit-exact model on the 12 accuracy points | every result equal on 2,000 frames a point | 24,000 frames, 0 mismatches, on the committed images | `make core-agree` |
| agreement of the floating-point model with py3gpp's decoder (L = 1, min-sum) | 500 of 500 frames | 500 of 500 | `make model-agree` |
| RTL line and branch coverage, both builds | 90% | 98.9% of lines and 98.0% of branches over both builds, every unit at 97.1% of lines or more; 16 of 17 cover points hit | `make coverage` |
| mutants | every one killed, proved equivalent or waived (at most two) | 45 rows: 39 killed, 4 proved equivalent, 2 waived | `make mutants`, `scripts/mutants.py run --ids ID`, `make mutants-prove` |
| small build after synthesis, slow corner, 2,604 ps | no negative slack | +64 ps in the plain report, +8 ps on the synthesis tool's layout estimate (527,438 cells), on commit 3f9700f, before the stop read and the module splits; `cb_core` alone gives +45 ps on the present RTL | `make synth TOP=cb_top SYNTH_BUILD=small`, `make synth TOP=cb_core` |
| large build after synthesis, slow corner, 2,604 ps | no negative slack | +40 ps in the plain report, +2 ps on the layout estimate (1,940,980 cells), on commit 3f9700f | `make synth TOP=cb_top SYNTH_BUILD=large` |
| synthesized netlist of the small build, from X in the simulator | passes one top-level test and leaves reset with every control output known | `smoke` and `dci` pass with every record equal to the RTL run, and the 14 control outputs are known from the fourth edge after each reset, on commit 3f9700f | `make netlist-sim` |
| layout of the units below `cb_core`, slow (WC) and fast (BC) corners | every net routed, no router DRC violation, no negative setup or hold slack, routed netlist equal to the RTL | all ten units below `cb_core` passed on the RTL of commit 3f9700f, smallest setup slack 236 ps (`cb_path`, WC), smallest hold slack 2.1 ps (`cb_tbl`, BC); `cb_quant`, `cb_path`, `cb_pe` and the split scheduler have changed since and were not laid out again; `cb_core`, `cb_core_slice` and `cb_top` not laid out | `make pnr`, `make pnr PNR_UNITS=<unit>` |

The accuracy codes are aggregation levels 2, 4 and 8 at A = 12 and A = 140, with 20,000 frames per point. The stop bits and the checkpoint thresholds were calibrated together with one allowance of 0.1% of the correct decodes per code, list size and LLR scale (`make sweep-calibrate`, 435 s on six threads). The gaps per code, the stop bits per level and K bucket, the calibration, the loss split of AL 8, A = 12 (`make sweep-split`) and the run times are in `dv/sweep/README.rst`. `make formal` proves the sorter at list sizes 2 and 4, the reorder buffer's order with none lost or duplicated across aborts and skips, and the bank reference counts with ended pairs (see `dv/formal/README.rst`).

## Building and testing

The test command is `.ci/run`. It installs the Python packages at pinned versions (py3gpp 0.6.0, NumPy 2.4.6 and SciPy 1.17.1) and runs `make ci` on as many jobs as there are cores, at most four. `make ci` runs the ROM package check, the format check, lint of both builds with Verilator `-Wall` and slang, the synthesis lint of both builds (`make elab`), coverage (`make coverage`), the proofs (`make formal`) and every self-checking test (`make test`), which includes the unit and core testbenches, the proof harnesses, the model tests and the mutants. The top-level CI sets of both builds run once, under Verilator with line and branch coverage, and those runs are the top-level tests. `make coverage` fails below 90% of RTL lines or branches, and `make formal` fails on a proof that fails, ends undecided or times out. Unit and core simulations start their design from random register and memory contents drawn from `SEED` (`RANDOM_INIT=0` turns that off), and the top-level runs start from zero contents (see the known issues). On a clean clone with an empty home folder, `.ci/run` passed in 50 minutes 47 seconds on four jobs of the 8-core machine and in 70 minutes 30 seconds pinned to two cores (`taskset -c 6,7`, two jobs), the two runs side by side. Single tests are make targets listed in `doc/verification.rst`. The simulator runs of the top-level sets (`top-test`, `top-large-test`) and the long runs (`core-long`, `core-agree`, `core-noise`, `core-stop-time`, `top-long`, `top-abort-test`, `top-large-abort-test`, `top-large-throughput`, `top-planted`, `test-cb-llr-in-seeds`, `mutants-prove`, `eq-rtl`, the `sweep-*` targets, `synth`, `netlist-sim` and `pnr`) are outside CI. The tools behind the targets are described in `tools/README.rst`.

py3gpp 0.6.0 fixes N at 512, rate-matches by repetition only, builds the frozen set without pre-freezing, and decodes with SC and no list. The test-frame generator therefore wraps py3gpp's own tables and CRC and adds N selection, puncturing, shortening and pre-freezing per 38.212. Agreement with py3gpp's decoder is checked at list size 1 with min-sum.

## Known issues

| issue | reason |
| --- | --- |
| The early-termination target is missed on the RTL at AL 8: noise-only candidates at N = 512, K = 164, L = 8 take 82% of a full decode at AL 8 and 0% at AL 4. In the model the target is missed at AL 2, 4 and 8 with A = 12 (43.7% to 73.7%) and for ib4 at AL 8, A = 140 (81.8%). At A = 12 the noise-only candidates and the correct decodes near the 1% point pick the same sets, and at AL 8, A = 140 the ib4 noise-only candidates pick set 4, where correct calibration decodes used up the allowance, so no stop bit can be set there. | the mean-magnitude statistic cannot separate these codes; a different statistic needs an architecture change and a new review |
| The 4-bit accuracy target is missed at AL 8, A = 12 by 0.04 dB (0.34 dB, after a second design of ib4 sets 0 and 1 that narrowed it from 0.49 dB). `make sweep-split` puts 0.04 dB of the gap in the channel quantizer and 0.42 dB in the f, g and metric tables (measured before that second design). With LLRs 1 dB below the stated scale, 4-bit misses at AL 2, 4 and 8 with A = 12 (0.34, 0.40 and 0.48 dB) and 3-bit at AL 2, A = 12 (0.72 dB). | table design |
| The false-alarm target is not shown: the ratios are below 1.5, but with 5 float alarms over 1,200,000 candidates their 95% ranges reach above it. The harness flags ib3 at AL 4, A = 12 (3 alarms against 1). | statistics |
| The stop bits and thresholds hold the 0.1% allowance on the calibration frames only. At the nominal scale the termination moves the 1% point of AL 2, A = 12 by 0.11 dB (4-bit) and 0.18 dB (3-bit). K buckets without a calibration code (the calibrated ones are AL 1 buckets 0, 1, 3 and 6, AL 2 to 16 buckets 0, 1, 3, 6, 11 and 16, and PBCH) have no stop bits. Code class 2 has no thresholds, and L = 4 is not calibrated. | calibration frame count and run time |
| The top-level tests start from zero register contents, not random ones (`TOP_RANDOM_INIT=0`). Verilator applies an asynchronous reset that is already low at time zero only at the first clock edge, and where the reset synchronizer starts at 0 the units see no falling edge, so their random outputs reach the port checks at that edge. Starting the testbench's reset high and dropping it after time zero, and Verilator's initial edges, did not remove it. Unit and core tests start from random contents. | simulation of an asynchronous reset at time zero |
| `.ci/run` took 50 minutes 47 seconds on four jobs and 70 minutes 30 seconds on two pinned cores, against the half-hour aim, the two runs side by side. The long pole is the large build's top-level set under Verilator with coverage (its build and 29 tests in one run). | CI run time |
| Timing is not closed on the present RTL: both builds were last synthesized on commit 3f9700f (+64 ps small, +40 ps large), before the stop read, the unclamped tables and the module splits. `cb_core` alone meets by 45 ps on the present RTL. `cb_pe` and `cb_path` missed their own runs by 126 ps and 140 ps on input paths that a unit run charges the full input delay of `cb.sdc`, and the report moved by up to 167 ps between commits whose changes lay outside the worst path. | synthesis not rerun this round |
| Layout and the equivalence check of the routed netlist were run unit by unit up to `cb_pe` on the RTL of commit 3f9700f, not on the present RTL of `cb_quant`, `cb_path`, `cb_pe` and `cb_sched`, and not on `cb_core`, `cb_core_slice` or `cb_top`, so the gated core clock has no clock-tree timing. No DRC or LVS has been run with the PDK's rule decks. The synthesized netlist has run only the small build's CI sets. | layout run time |
| The equivalence checker gave no answer within 1,800 s for the scheduler before and after its split into sub-modules (`make eq-rtl`). A SymbiYosys miter of the two versions passed k-induction at depth 3 at both builds' parameters, and the path sequencer's split was proved equivalent by the equivalence checker in both directions. | proof run time |
| The sorter proof at list size 8 did not finish within 20 minutes, so size 8 is only simulated with the same properties. The reorder-buffer proof runs at 2 cores and 4 entries, and the scheduler's own expiry and skip logic, and the cores' single release of an ended pair, are checked by simulation only. | proof run time |
| The cover point `cb_sched_live.Full` (every live job tag in use) is missed by the CI sets. | no test fills the live-tag list |
| Dropping the 4 KB limit from the record bursts is caught by `test-cb-out` but not by the top-level CI sets at seed 1, whose bursts never reach a 4 KB boundary with more records ready than fit below it. | test gap |
