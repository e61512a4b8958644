Verification
============

The block is checked against a bit-exact transaction model written from the interface specification and the decoder algorithm document. The model predicts every field of every result record, except the cycle count. Unit testbenches that do not use the model carry their own reference, written from the same documents. A floating-point CA-SCL model and a frame generator built on py3gpp are the independent side, against which the code construction, rate recovery and decoding of the bit-exact model are checked. Every check prints its progress and ends with a pass or fail line, and a make target fails on any failure.

Models and generators
---------------------

.. list-table::
   :header-rows: 1

   * - part
     - location
     - content
   * - bit-exact model
     - ``dv/model/cbm``
     - C++ model with a C interface. It covers code parameters and frozen set, rate recovery, set choice, quantizer, the list decoder on 4-bit indices, and whole job records from staging words, a fill and a table snapshot. It is called through ctypes from Python and through DPI-C from the testbenches. Its constant tables are generated from py3gpp by ``gen_cbm_rom.py``.
   * - floating-point model
     - ``dv/model/float``
     - C++ CA-SCL decoder on d-domain LLRs, L from 1 to 8, with exact or min-sum f, and a ctypes binding
   * - frame generator
     - ``dv/gen/cb_frames.py``
     - code parameters, payload padding, CRC with RNTI mask, polar encoding, rate matching, QPSK over AWGN, 8-bit scaling and rate recovery, with the reliability sequence, interleaving pattern and sub-block pattern read from the installed py3gpp package
   * - table sets
     - ``tables/``
     - NumPy generator of the uniform and information-bottleneck table images, the image packer and reader, and the committed images and boundaries

As the decoder algorithm document requires, the bit-exact model runs no stop check after the last node. ``cbm_set_terminate_on_last`` turns that check on for experiments.

Unit testbenches
----------------

Each testbench drives one unit and checks its outputs every cycle or every transaction against its reference. All but the RAM, scheduler and sorter tests also reset the unit once in mid-traffic and make an access in the first cycle after that reset.

.. list-table::
   :header-rows: 1

   * - testbench
     - unit
     - reference and stimulus
   * - ``dv/tb/common/cb_fifo_tb.sv``
     - ``cb_fifo``
     - queue model, varying push and pop rates that run the FIFO full and empty
   * - ``dv/tb/common/cb_ram_tb.sv``
     - ``cb_ram_sp``, ``cb_ram_2p``
     - array model, four shapes (flops, two deep tiles, three deep by two narrow tiles, a partly used padded tile)
   * - ``dv/tb/periph/cb_llr_in_tb.sv``
     - ``cb_llr_in``, both builds
     - slot model of the interface specification: normal, orphan, lost, overlong and partial fills, binding, release and gathers from up to four cores
   * - ``dv/tb/periph/cb_sched_tb.sv``
     - ``cb_sched``, both builds
     - reference pair list from the rules for invalid pairs, fake cores with different latencies so that results finish out of order, header and full refusals, back-to-back jobs
   * - ``dv/tb/periph/cb_out_tb.sv``
     - ``cb_out``
     - ring model and write slave checking the 4 KB, ring-end and space rules, a small ring across a 4 KB boundary, long responses, a job larger than the ring, ``STOP`` toggling, reset in a burst
   * - ``dv/tb/plan/cb_plan_tb.sv``
     - ``cb_plan``
     - reference plans of every valid code from ``plan_ref.py``, which is checked against the frame generator first, offered in random order with repeats that hit the held halves, reset during a build
   * - ``dv/tb/front/cb_front_tb.sv``
     - ``cb_rrec`` and ``cb_quant``
     - rate recovery, sub-block deinterleaving, set choice and quantizer written in the testbench, random gather and table latencies and grants, boundaries placed on candidate magnitudes, bank reloads that change the load serial
   * - ``dv/tb/pe/cb_pe_tb.sv``
     - ``cb_pe``
     - index-memory and LUT model in the testbench, random tables and channel indices, tree walks with random forks, writes in the swap cycle
   * - ``dv/tb/path/cb_path_sort_tb.sv``
     - ``cb_path_sort``
     - selection sort with ties to the lower index, candidates with many equal metrics, every list size
   * - ``dv/tb/dec/cb_dec_tb.sv``
     - ``cb_dec`` (plan, PE array and path unit)
     - bit-exact model through DPI-C with the committed table images, on clean, noisy and noise-only codes, checkpoint thresholds, an unlisted RNTI, resets in mid-decode and random codes and list sizes. It times every fork step by node class and fails past 4 cycles.

Core testbench
--------------

``dv/tb/core/cb_core_tb.sv`` runs one ``cb_core`` through a sequence of pairs written by ``gen_core_cases.py``. A sequence mixes clean, noisy, noise-only, all-zero, saturated and random candidates over every level, DCI sizes on both sides of every rate-matching switch, PBCH, all list sizes, forced sets, unmapped sets and banks with random tables that make every LUT entry and threshold matter. The testbench models the LLR slot and table store ports with a fixed read latency and random grants, and applies random backpressure on the result. It compares every result field but the cycle count with the model, checks that each released snapshot is the one dispatched with the pair, and counts gather completions per slot. At the end it prints the pairs per code class, the cycle statistics and the worst full decode at N = 512, K = 164, L = 8, which fails the run when it exceeds ``CORE_BUDGET`` (1,500). Sequences that once failed are kept in ``dv/tests/cases/core_*.txt`` and run by ``make core-saved``.

Top-level testbench
-------------------

``dv/tb/top/cb_top_tb.sv`` drives ``cb_top`` in its small build through all four interfaces and checks every record against the model's job API, with the job's staging words, the fill that the job binds and the table store of the generation the record reports. Host memory (``cb_top_tb_mem.sv``) applies random ready, latency, gaps and SLVERR injection, and checks every AXI4 rule the interface specification states for the block's bursts. A host model drains the ring on ``JOB_DONE`` or ``RING_THRESH``. The encoded frames in ``dv/tests/cases/top/frames.txt`` were written by ``make top-frames`` with the frame generator.

.. list-table::
   :header-rows: 1

   * - tests
     - content
   * - ``regs``, ``unaligned``, ``meet``
     - reset values, masks, strobes, unlisted and unaligned addresses, W1C, a read and a write close together ordered by acceptance
   * - ``smoke``, ``dci``, ``dci3``, ``pbch``, ``extremes``, ``tables``
     - decoding across levels, sizes, rate-matching modes, list sizes, RNTI counts, overlapping candidates, 4-bit and 3-bit sets, all-zero and saturated LLRs, forced sets
   * - ``invalid``, ``doorbell``
     - every invalid-pair and no-table case, every doorbell refusal, 256 pairs, a full queue, orphan fills
   * - ``ring``, ``thresh``, ``back_to_back``
     - ring wrap across 4 KB, a job larger than the ring drained on the threshold, four jobs staged while others decode
   * - ``race``, ``errors``
     - boundary writes, loads and commits while jobs decode, image read and CRC errors, no free bank, write response errors, bad fills
   * - ``reset``, ``stop``
     - reset in a record burst, a table read and a fill, each followed by an access in the first cycle after the synchronizer, and ``CTRL.STOP`` with a reset of the block alone
   * - ``random``
     - random jobs, fills, ring sizes and thresholds with backpressure everywhere
   * - ``throughput``, ``throughput16``
     - 64 full decodes (N = 512, K = 164, L = 8) at level 4 or 16, checked against 110,000 cycles from the doorbell to the last write response and against 1,500 decoder cycles

Make targets
------------

``make ci`` runs ``rom``, ``lint``, ``elab`` and ``test``. The ``.ci/run`` script installs py3gpp 0.6.0 and NumPy, prints the tool versions and runs ``make ci``.

.. list-table::
   :header-rows: 1

   * - target
     - checks
     - in ``make ci``
   * - ``rom``
     - the ROM package regenerates identically from py3gpp
     - yes
   * - ``lint``
     - Verilator ``-Wall`` and slang on the small and the large build, waivers in ``rtl/lint/verilator.vlt``
     - yes
   * - ``elab``
     - synthesis lint of both builds: no latch, combinational loop, undriven or multiply driven net
     - yes
   * - ``model-test``
     - model tables against py3gpp, then the model's code construction and rate recovery against the frame generator, set choice, 1,000 high-SNR frames, extreme and noise-only candidates, checkpoints, job records and the committed sets
     - yes
   * - ``gen-check``
     - frame generator against py3gpp encoding, info set, CRC, code lengths, rate matching and recovery
     - yes
   * - ``float-check``
     - floating-point model on noiseless frames of every mode, an unlisted RNTI, list gain and noise-only candidates
     - yes
   * - ``model-agree``
     - floating-point model at L = 1 against the py3gpp decoder on 500 AWGN frames
     - yes
   * - ``tables-check``
     - images regenerate identically, layout, CRC-32 and decoding through the committed sets
     - yes
   * - ``test-cb-fifo``, ``test-cb-ram``, ``test-cb-out``, ``test-cb-llr-in-small``, ``test-cb-llr-in-large``, ``test-cb-sched-small``, ``test-cb-sched-large``, ``test-cb-plan``, ``test-cb-front``, ``test-cb-pe``, ``test-cb-path-sort``, ``test-cb-dec``
     - the unit testbenches above
     - yes
   * - ``core-test``, ``core-saved``
     - the core testbench on a sequence of about 300 pairs (``CORE_PAIRS``) and on the saved sequences
     - yes
   * - ``mutants``
     - each one-line RTL mutant in ``dv/mutants/table.tsv`` whose unit is in CI, applied to a copy of the RTL and run against the test named in its row, failing on a survivor without a waiver (``mutants-all`` runs every row)
     - yes
   * - ``top-test``
     - the top-level CI set in two runs, ``top-test-a`` and ``top-test-b``, which ``make -j2`` overlaps
     - yes
   * - ``core-long``
     - 3,000 pairs on each of four seeds, with gather and table latencies of 1 to 3
     - no
   * - ``top-smoke``, ``top-long``
     - the smoke test alone, and ``throughput16`` with a 40-job ``random`` run
     - no
   * - ``core-verilator``, ``top-verilator``
     - the core and top-level testbenches built with Verilator
     - no
   * - ``synth``
     - synthesis of one unit or build with area and timing reports
     - no

Running one test
----------------

Every simulation target except ``core-long`` takes ``SEED`` (default 1), and the generated inputs of a seed go into the build folder. For example, you run the PE array test on seed 7 with ``make test-cb-pe SEED=7``, and the core test on 1,000 pairs of seed 3 with ``make core-test SEED=3 CORE_PAIRS=1000``. ``BUILD_DIR`` moves the build folder.

The top-level targets select their tests with the ``+tests=`` plusarg. To run single tests, print the command with ``make -n top-smoke SEED=5`` and run it with ``+tests=NAME,NAME``. ``+random_jobs=N`` and ``+watchdog=CYCLES`` set the size of the random test and the cycle limit of each test.

To start the registers of a unit from random values, set ``SIM_RANDOM_INIT`` as the tool notes in ``tools/`` describe. No target does so by default.

Current results
---------------

The runs below were made on the committed design with seed 1.

.. list-table::
   :header-rows: 1

   * - run
     - outcome
   * - ``make rom lint elab``
     - pass, both builds
   * - the model, generator, table and unit targets of ``make test``
     - pass
   * - ``make core-test``, ``make core-saved``
     - pass, worst full decode 579 cycles
   * - ``make top-test-b``
     - 9 of 9 tests pass
   * - ``make top-test-a``
     - 11 of 11 tests pass
   * - ``make top-long``
     - pass
   * - ``make mutants``, ``make core-long``, ``make core-verilator``, ``make top-verilator``
     - not run

Not yet verified
----------------

* The large build is checked by ``lint``, ``elab`` and the unit tests of ``cb_llr_in`` and ``cb_sched``, but no testbench runs ``cb_top`` with four cores. The target of 256 decodes in 110,000 cycles is therefore not measured.
* Core drain, job abort and the job deadline are not built, so ``CORE_ONLINE``, ``ABORT``, ``JOB_DEADLINE`` and ``IRQ_STATUS.ABORTED`` are tested only as registers, and the aborted and skipped statuses never occur.
* The accuracy targets (block error rate against the floating-point decoder over 20,000 frames a point), the false-alarm rate over 200,000 noise-only decodes and RTL agreement on 2,000 frames per point have no make target yet.
* The early-termination share on noise-only candidates is printed by ``core-test`` but not checked. At seed 1 it is 81 % of a full decode, with the testbench's table images, which mostly disable the checkpoints. A measurement with the committed sets has not been made.
* ``model-agree`` compares at L = 1 on repetition codes and PBCH only, because the py3gpp decoder works at N = 512 without pre-freezing. The list decoders of both models are compared with no outside implementation.
* The mutants of ``cb_csr``, ``cb_tbl`` and ``cb_top`` are run only by ``mutants-all``, not by the ``mutants`` target of CI.
* There are no coverage or formal targets, no run from random initial state in CI, no simulation of a synthesized netlist and no layout or equivalence check.
