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
     - C++ model with a C interface. It covers code parameters and frozen set, rate recovery, set choice, quantizer, the list decoder on 4-bit indices, and whole job records from staging words, a fill and a table snapshot. A UCI codeword's record is built from its segments' decodes, each with its own snapshot, and a segment can be ended as aborted or skipped. UCI segments decode at every N up to 1,024, with the depth-9 tables at depth 10 and up to 1,024 payload bits in a result (``CBM_SEG_PAYLOAD``). ``cbm_dpi_uci_pair`` returns the first 512 of them, as one result beat, and ``cbm_dpi_uci_pair_wide`` all 1,024. It is called through ctypes from Python and through DPI-C from the testbenches. Its constant tables are generated from py3gpp by ``gen_cbm_rom.py``.
   * - floating-point model
     - ``dv/model/float``
     - C++ CA-SCL decoder on d-domain LLRs, L from 1 to 8, with exact or min-sum f, and a ctypes binding. The exact f and the LLR metric compute log(1 + exp(-x)) with a series of their own instead of the math library, whose last bit can differ between CPUs, so a sweep counts the same errors on any machine.
   * - frame generator
     - ``dv/gen/cb_frames.py``
     - code parameters, payload padding, CRC with RNTI mask, polar encoding, rate matching, QPSK over AWGN, 8-bit scaling and rate recovery, with the reliability sequence, interleaving pattern and sub-block pattern read from the installed py3gpp package. UCI codewords (see below)
   * - table sets
     - ``tables/``
     - NumPy generator of the uniform and information-bottleneck table images, the image packer and reader, and the committed images and boundaries

The generator also encodes UCI codewords of A = 12 to 1,706 payload bits into E = 32 to 8,192 coded bits, as 3GPP TS 38.212 (Multiplexing and channel coding) section 6.3.1 specifies for polar-coded UCI. ``uci_params(a, e)`` gives the segmentation and each segment's code parameters, ``uci_sets(a, e, r)`` the info, parity-check and filler positions of segment r, ``uci_segment_bits`` a segment's bits c with its CRC6 or CRC11, ``uci_encode`` the E transmitted bits and ``uci_llrs`` their 8-bit LLRs over the same channel as the DCI frames. The CRC, the reliability sequence and the sub-block pattern come from py3gpp. Segmentation, N selection with ``n_max = 10``, pre-freezing, the parity-check bits (placed and valued by the cyclic shift register of 38.212 5.3.1.2, not by the position-mod-5 rule of the decoder algorithm document), bit selection, the channel interleaver and the concatenation are written in the generator from 38.212. Every segment with K_r + n_PC <= E_r is valid, N = 1,024 included. ``gen-check`` checks the channel interleaver, the parity-check positions and values, N selection and the CRCs against cases worked by hand, and decodes noise-free frames of every N from 32 to 1,024, every rate-matching mode, one and two segments and odd A with a hard-decision SC decoder of its own. At N = 1,024 it also compares repetition codewords with py3gpp's encoder at ``nmax = 10`` and its rate matching, with the channel interleaver undone, and the info set with py3gpp's ranking.

The UCI rules of the generator, of ``ref_uci.py`` and of the decoder algorithm document agree with the formulas of 3GPP TS 38.212, Multiplexing and channel coding (versions 17.13.0 and 19.3.0, as far as public copies could be read) for the mother code length (section 5.3.1), the bit selection (5.4.1.2), the sub-block and input interleaving patterns (5.4.1.1 and 5.3.1.1), the CRC6 and CRC11 polynomials (5.1) and the triangle side (5.4.1.3), and with the words of sections 5.2.1, 5.3.1.2, 5.4.1.1, 6.3.1.2.1, 6.3.1.3.1, 6.3.1.4.1 and 6.3.1.5, whose formulas no copy gives as text. The numbers in those formulas (the segmentation thresholds 1,013, 360 and 1,088, ``n_max = 10``, the CRC and parity-check ranges, the limit of 192, the pre-freezing limits and the loops of the channel interleaver) and the reliability sequence were therefore checked against public implementations only.

As the decoder algorithm document requires, the bit-exact model runs no stop check after the last node. ``cbm_set_terminate_on_last`` turns that check on for experiments.

Unit testbenches
----------------

Each testbench drives one unit and checks its outputs every cycle or every transaction against its reference. All but the RAM and sorter tests also reset the unit once in mid-traffic and make an access in the first cycle after that reset.

.. list-table::
   :header-rows: 1

   * - testbench
     - unit
     - reference and stimulus
   * - ``dv/tb/common/cb_ram_tb.sv``
     - ``cb_ram_sp``, ``cb_ram_2p``
     - array model, four shapes (flops, two deep tiles, three deep by two narrow tiles, a partly used padded tile)
   * - ``dv/tb/periph/cb_llr_in_tb.sv``
     - ``cb_llr_in``, both builds
     - slot model of the interface specification: normal, orphan, lost, overlong and partial fills, binding, release and gathers from up to four cores. Directed owed fills, ``OWED_CLEAR`` and eviction, then 400 random jobs with expiries checked against a reference of the fill claims
   * - ``dv/tb/periph/cb_sched_tb.sv``
     - ``cb_sched``, both builds
     - reference pair list from the rules for invalid pairs, fake cores with different latencies so that results finish out of order, header and full refusals, back-to-back jobs. A directed case gives a job a deadline of 131,056 cycles (0x1FFF0), whose low half makes the expiry sum carry into the high half at almost every acceptance cycle, and holds its first pairs in the cores, which must see their kill bits from the cycle after the expiry and not before. UCI jobs take their codewords from ``cb_sched_uci_ref.py``, which writes the segment count, validity and segment parameters of about 880 codewords (the edges of every range and of the segment rule, and random ones) from the bit-exact model. The testbench adds the fill rule, checks every dispatched descriptor and every reorder allocation of a UCI segment against them, and runs UCI header and ring refusals, a job of 256 pairs, codewords that end at the last LLR of a full slot or one LLR past it, random UCI jobs among downlink jobs, and expiries that fall between the two segments of a codeword. The fake cores give a UCI segment OK, CRC failure or no-table, with the fields and payload bits that the status allows. Each codeword must yield one record in codeword order, marked by ``rec_uci_o``. Its header slot is compared with the one that the model's ``cbm_uci_assemble`` builds through DPI (``cb_out_dpi.cpp``) from the segment results, with the cycle counts that each status allows added, and the payload of every OK or CRC-failure segment is read through the payload port, one row a cycle as ``cb_out`` reads it, and compared with the bits that its core returned. A fake core hands a segment above 512 bits over in two beats and drives the second beat whatever the kill mask says. The testbench fails when a second beat is not taken in the cycle after the first or a result without a payload is refused. Directed N = 1,024 cases sweep an abort over the eight cycles around the first beat on one core (a pair whose first beat was taken must keep its decoded result and full payload, and both outcomes must occur), release the results of every core at once and one cycle apart with each fake status on each pair (in the large build two payloads must meet and a result without a payload must arrive while a second beat is owed), and decode the longest payloads: A = 1,012 at E = 1,024 and 1,087, and two 853-bit segments of A = 1,705 and 1,706
   * - ``dv/tb/periph/cb_out_tb.sv``
     - ``cb_out``, and ``cb_sched_rob`` in front of it, 4 cores with 16 entries and 1 core with 4 entries
     - ring model and write slave checking the 4 KB, ring-end and space rules, a small ring across a 4 KB boundary, long responses, a job larger than the ring, ``STOP`` toggling, reset in a burst. A directed case runs a ring of 16 with ``RING_THRESH`` 12 and nine records unread, where the next eight must leave as a burst of 7, and every phase fails when a buffered record waits 12 cycles while the ring has room for it and nothing is outstanding. The UCI phases allocate downlink pairs and UCI segments in the reorder buffer and return made-up results from fake cores out of order, with junk in every field that the status clears. The expected UCI records come from the model's ``cbm_uci_assemble`` through DPI (``cb_out_dpi.cpp``): codewords of every slot count from 1 to 8, one and two segments, odd A with the filler, A out of range, and codewords with segments of two statuses. A decoded segment above 512 bits (A = 1,012 alone, two segments of 853 bits with and without the filler) is handed over in two beats, and the run fails without a two-beat result and a join of two such segments with the filler. Further phases run a ring of 16 slots with threshold 16 and 3-slot records, where only the ring-stall cause wakes the host, records split at the ring end and at a 4 KB boundary with the response of each record's last burst delayed by 40 cycles, and write backpressure with ``STOP`` toggling. The host reads a record only whole and fails when ``RING_WR`` stops inside one, ``RING_WR`` and ``RING_STALL`` are checked every cycle, and a UCI burst must hold one record only, split only at the ring end or a 4 KB boundary. ``burst_active_o`` is compared every cycle with the write slave's own count of open bursts, and must be high from the first cycle of an address to the burst's response and low otherwise. A directed case holds ``STOP`` from the first burst of a 12-record job on, so that this burst must end at its response while the records behind it wait with ``busy_o`` high, and then drains the job once ``STOP`` is cleared.
   * - ``dv/tb/periph/cb_csr_tb.sv``
     - ``cb_csr``, 4 cores and 1 core
     - register values from the register map, a scheduler model that answers doorbells by the refusal order of the interface specification, every ``CORE_STATUS`` state, ``OWED_CLEAR`` and ``ABORT`` pulses counted against the writes, the reserved ``JOB_DEADLINE`` bit, every doorbell result, staging writes lost to a full queue followed by a doorbell that must be refused with result 6, the codeword window, ``RING_SIZE`` from 0 to 15 with the values below 3 refused while a UCI job is live, the ``RING_STALL`` level, and a reset while a doorbell waits.
   * - ``dv/tb/plan/cb_plan_tb.sv``
     - ``cb_plan``
     - reference plans of every valid DCI and PBCH code and of about 4,400 sampled UCI segments from ``plan_ref.py``, offered in random order with repeats that hit the held halves, reset during a build. The DCI frozen sets are checked against the frame generator first. The UCI sets (info, parity-check and filler positions) are checked against a separate transcription of 3GPP TS 38.212, 5.3.1.2 that uses the row weights of G_N, and against the frame generator's ``uci_sets`` when it has them. The UCI sample holds every A from 12 to 19 with every E from 32 to 40, a few segments of every combination of N, mode, n_PC^wm, CRC length and filler, every segment with K_r from 505 at N = 512 and from 1,015 at N = 1024, 200 others with K_r from 505, the longest schedules of N = 512 and N = 1024, codewords with E up to 8,192, and random ones, and it must reach every N and mode pair that a valid segment can have. It also holds the edges of N = 1024: K_r of 64 and 65, E_r of 512, 513, 576 and 577 on both sides of the 9/16 rule, every mode, the filler bit, A = 1,012 with E = 1,024 and 1,087, A = 500 with E = 512 and A = 20 with E = 32. The code class of every DCI plan is compared, and every class must occur. After each fresh build the info and parity-check masks are compared with the reference. Both segments of eight odd-A codewords (four at N = 1024), in both orders, UCI segments next to DCI codes of equal N, K and E, and N = 1024 segments next to an N = 512 segment of the same A_s or a DCI code of equal K must each be built afresh. Eight plans, PBCH among them, are built and then dropped as for a killed pair. The active plan must stay intact, and the dropped plan must be reused at its next request. The tables that ``cb_plan_frozen`` and ``cb_plan_info`` build at elaboration (sub-block inverse, interleaving pattern with CRC columns) and the limit function for the DCI lengths and twelve E_r at N = 1024 are called through hierarchical references and compared with ``dv/tests/cases/plan/rom_tables.txt``, which ``plan_ref.py --rom`` writes (``make plan-rom``) and ``test-cb-plan`` checks against a fresh copy. ``make plan-uci-enumerate`` counts the schedule of every valid UCI segment in Python (775,161 distinct segments, about a minute) and fails unless the longest is the 104 entries that size the node store. It counts CRC11 segments by levels over all codes of one E_r at once, and checks that count against the plan walk on 450 segments.
   * - ``dv/tb/front/cb_front_tb.sv``
     - ``cb_rrec`` and ``cb_quant``
     - rate recovery, sub-block deinterleaving, set choice, stop bits and quantizer written in the testbench, random gather and table latencies and grants, boundaries placed on candidate magnitudes, bank reloads that change the load serial. Most images have stop bits, sparse or dense. A stopped pair must make exactly one table read and no copy or channel write, and the run fails unless stopped pairs, forced sets past a stop bit and shortened positions of 3-bit and 4-bit sets all occur. After 400 candidates come 400 tests of UCI segments, 15 % of them candidates again. The channel deinterleaver, rate recovery and saturation of a segment are written in the testbench from the decoder algorithm document, and the code of a valid (A, E) is compared with the package functions. The segments cover valid codewords, both segments of codewords with odd E (the second one starting on a unit boundary at times), E_r on a triangle number and one above, E_r = 8,192 on N = 32, and every N from 32 to 1,024 with repetition, puncturing and shortening driven directly. At N = 1024 there are also segments with up to eight repetitions (E_r up to 8,192), half of them of LLRs at ±127 so that a position sums eight LLRs to ±1,016 and must read as ±511, and valid codes with E_r of 512, 513, 576 and 577. After the random tests, one valid code is run on each side of these limits (E_r = 512 only below N = 1024, which the run checks). LLRs are zero, ±127, -128 (stored as -127, as the ingest does), small or random. One segment in ten is killed before its values are stored, half of them at a random cycle of the gather and half once the gather has closed. A killed segment must close its gather once, give no done, read no table and write no channel or copy row. Every row of recovered values that the quantizer reads is compared exactly with the reference, besides the indices written. Four segments (E_r of 8,192, 1,000, 100 and 32) then run with every gather request granted, and the run fails if the first two are recovered at under 4 LLRs a cycle. A last segment of E_r = 8,192 on N = 1024 with a loaded set prints the cycles from its start to its stored values, to its last index row and to the done. The run fails unless every N, puncturing, shortening, kills during and after the gather, saturated sums, LLRs that share a position in a column, eight different sets chosen from the sum, every mode at N = 1024, sums of eight at ±1,016 and both sides of each E_r limit all occur.
   * - ``dv/tb/pe/cb_pe_tb.sv``
     - ``cb_pe``
     - index-memory and LUT model in the testbench, random tables and channel indices, tree walks with random forks, writes in the swap cycle. The f and g tables are those of the operation's depth, and the metric tables of all depths and the thresholds of all classes are compared with the image in every cycle.
   * - ``dv/tb/path/cb_path_sort_tb.sv``
     - ``cb_path_sort``
     - selection sort with ties to the lower index, candidates with many equal metrics, every list size
   * - ``dv/tb/path/cb_path_mem_tb.sv``
     - ``cb_path_mem``
     - a full copy of every path's decoded bits in the testbench, copied whole at each fork. Each decode resets the pointers, writes windows of 1 to 8 bits at random offsets between forks that grow the list to L, and reads every active path into the payload. UCI readouts (A_s up to 1,012, with and without the filler bit) and DCI readouts (scattered payload positions, CRC bits among them) are compared on all 1,024 payload bits, and no bit from A_s up may be set. The run fails unless a decode writes all 1,023 bits
   * - ``dv/tb/path/cb_path_uci_tb.sv``
     - ``cb_path`` with ``cb_pe``, on UCI segments
     - a UCI list decoder in ``cb_path_uci_dpi.cpp``, written from the decoder algorithm document, that builds each segment's code and node schedule and encodes with the parity-check shift register of 38.212 5.3.1.2. CRC6 codes with parity checks at N = 32 to 256, CRC11 codes of every rate-matching mode, the filler bit, wrong CRC bits, A_s = 501, resets and aborts in mid-decode, and random segments (half of them noisy parity-check codes). At N = 1024 it runs K_r of 65, 511, 864 and 1,023, every rate-matching mode, the filler bit, a wrong CRC bit, a noise-only channel, a reset and an abort deep into a decode, and 20 random segments. The reference reads the depth-9 tables at depth 10. Status, metric and all 1,024 payload bits are compared, noiseless codewords must pass and fork steps must take at most 4 cycles
   * - ``dv/tb/dec/cb_dec_tb.sv``
     - ``cb_dec`` (plan, PE array and path unit)
     - bit-exact model through DPI-C with the committed table images, on clean, noisy and noise-only codes, checkpoint thresholds, an unlisted RNTI, resets in mid-decode and random codes and list sizes. Many cases replace the metric tables with one slope per depth. The checkpoint cases give thresholds to the pair's own code class and 0 to every other class, so that reading the wrong class stops the decode at its first checkpoint, and the run fails if no case stops at a threshold. It times every fork step by node class and fails past 4 cycles. After the N = 512 set, whose draws are kept as they were, it decodes N = 1024 segments: K_r of 65, 511, 864 and 1,023 clean and noisy, A = 1,012 with E = 1,024 and 1,087 and the other codes whose root would otherwise be one fast node, both segments with the filler bit, puncturing, shortening, E_r = 8,192, a noise-only channel and 16 random segments. It prints the largest decoder cycle count of each of the four K_r at L = 8, fails a count that reaches 4,095, where the 12-bit counter stops, and times the fork steps of these codes apart, with the same limit. It fails when the model cannot build an N = 1024 segment.

Core testbench
--------------

``dv/tb/core/cb_core_tb.sv`` runs one ``cb_core`` through a sequence of pairs written by ``gen_core_cases.py``. A sequence mixes clean, noisy, noise-only, all-zero, saturated and random candidates over every level, DCI sizes on both sides of every rate-matching switch, PBCH, all list sizes, forced sets, unmapped sets and banks with random tables that make every LUT entry and threshold matter. The testbench models the LLR slot and table store ports with a fixed read latency and random grants, and applies random backpressure on the result. It compares every result field but the cycle count with the model, checks that each released snapshot is the one dispatched with the pair, and counts gather completions per slot. At the end it prints the pairs per code class, the cycle statistics and the worst full decode at N = 512, K = 164, L = 8, which fails the run when it exceeds ``CORE_BUDGET`` (1,500). Sequences that once failed are kept in ``dv/tests/cases/core_*.txt`` and run by ``make core-saved``.

With ``+kill_percent=P`` (``make core-kill``, P = 35) the testbench kills P % of the pairs through ``kill_mask_i``. A killed pair gets its bit at a random cycle up to 80 or up to 1,500 cycles after dispatch, up to 300 cycles after its decode starts, in the cycle in which its decode hands over the result (``path_done``), or in a cycle in which its result is offered. The bit stays high until the pair's result is taken, as the scheduler holds it, and stray bits come and go on reorder indices that the core does not hold. Results may then arrive out of order, so each one is matched to its pair by the reorder index. An aborted result must have status 5, RNTI index 0xF, RNTI value, metric, set and payload 0, the generation of the pair's snapshot, a cycle count of 0 if the pair never reached the decoder and no more than the cycles since its decode started otherwise, and it must be offered within 32 cycles of the kill. A killed pair may instead report its normal result, compared with the model, only if that result reached the result register at most two cycles after the kill. Every result must come with exactly one snapshot release in the same cycle, and each pair's gather must close exactly once before the next pair is taken. Every pair that is not killed is compared with the model as before. The run fails unless front-end aborts, decoder aborts and normal results of killed pairs all occur.

``make core-slice`` builds the same testbench around ``cb_core_slice`` (``cb_core_slice_tb.sv`` defines ``CB_TB_SLICE`` and includes the core testbench). The online bit is driven in phases (steady on, steady off, toggled every cycle, random every cycle), and whenever a draining core is about to close its gate the bit is toggled every cycle for 16 cycles with a 30 % chance. Pairs are offered throughout, and 10 % of them are killed. Up to ``CORE_SLICE_RESETS`` (4) resets are applied while the core drains with a pair or sits offline, and the pairs they take are dropped from the scoreboard. The testbench checks the state sequence of the interface specification, that no pair is taken outside the online state, that the outputs are masked while offline or waking, that the gate closes only after a cycle with the bit clear and that the gated clock has no edge while offline. It fails unless gatings, wake-ups, drains ended by the bit, cycles waking with the bit clear, pairs offered while stopped, bit changes within two cycles of a gating edge and resets all occur.

``make core-checkpoint`` runs a sequence of its own. It loads the committed ib4 sets with the generated boundaries, then the ib3 sets, with the class-2 thresholds of the odd sets replaced by 0 at all three checkpoints, and gives each family 200 noise-only candidates of code class 2 (level 1, A = 77 to 84, so N = 128 and K = 101 to 108) at Es/N0 from -4 to 12 dB, with eight RNTIs, list sizes 2, 4 and 8, and half of the pairs forced to a random set. Every result is compared with the model as above. From the model's result of each pair the testbench sorts how the decode ended: stopped by its stop bit, at a checkpoint (a best metric tested there above the threshold of its set, class and checkpoint), on failed CRC bits, or at the last leaf. The run fails unless the model ends at least one pair at a checkpoint. The thresholds are replaced because the calibration sets none at its sample size (see the guide of the model sweeps), and with the committed images alone the model ends no pair at a checkpoint and the run fails. On seed 1 with the images of commit be619b6 the model ended 81 of the 400 pairs at a checkpoint, stopped 192 by their stop bits and ended 127 on failed CRC bits, and every result matched.

Each sequence also has a class phase. It decodes 21 pairs of all nine code classes at Es/N0 from 2 to 5 dB on one forced set, in an order in which neighbours differ in class. The set's image stops only the even classes, at low thresholds, and has tables of its own at every depth. After the first two pairs the core skips the table copy, because both halves hold the same bank and load serial (so 19 of the 21 pairs skip it). A core that kept the thresholds of the pair before would then differ from the model. The run fails unless some pairs of the phase stop at a threshold and some reach the end.

Two stop phases follow. Each loads a 4-bit image with every stop bit set (set 0), a 3-bit image with half of them set (set 1), and a 3-bit and a 4-bit image without stop bits (sets 2 and 3, and every set above). The boundaries send all-zero, noise-only and random candidates to sets 0 and 1 and clean ones to set 15. The phase repeats a decode, an unforced noisy candidate, a pair forced to set 2 and set 3 in turn, and another noisy candidate, of which a fifth are forced to set 0. Shortened codes at levels 1 and 2 are among them. The run fails unless stopped pairs, forced pairs past a stop bit, and forced 3-bit and 4-bit pairs on shortened codes at levels 1 and 2 all occur. A stopped pair must report 0 cycles, and a decode at least one.

The result port is also held low for 2 to 12 cycles now and then (``+stall_percent``, default 2). Without kills, up to eight stopped results are held on the port until the decode ahead of them has its result, so that both result registers are offered together. The run then fails unless some results leave ahead of an earlier pair and both registers are full while the port is held. With kills, 60 % of the killed pairs that the model stops get their bit while they read their stop bit or while their result waits unseen, and ``core-kill`` fails unless some of them come back aborted. A stopped result of a killed pair counts as finished when it is first offered. The saved sequences use the image format with the tail block, with one metric table for every depth and the same thresholds for every class, which ``upgrade_cases.py`` writes from an older case file.

UCI segments
~~~~~~~~~~~~

After its DCI pairs, every sequence of ``gen_core_cases.py`` has UCI phases, drawn from a random generator of their own so that the DCI pairs before them stay as they were. A UCI pair is a ``uci`` line of the case file with the codeword's A and E, the segment index r, the descriptor fields (A_s, filler, E_r and r x E_r) and the pair's first unit, slot, list size and forced set. The codeword's E LLRs are placed from its first unit, LLR j at unit first_unit + floor(j/108), byte j mod 108, and the rest of the last unit is random, so that a front end that reads past the segment differs from the model. When the testbench opens the file, it checks the descriptor fields against the model's ``cbm_uci_segment`` and fails on any difference, then takes the expected result from ``cbm_uci_decode_snapshot``. All 1,024 payload bits of a result are compared, for DCI pairs too, and the second 512 must be zero unless the result came in two beats. A UCI segment that is not decoded must report 0 cycles and make no gather read. ``make core-dry`` prints the model's expected result of every pair without the simulator, which is how you check a new sequence before the RTL runs it.

.. list-table::
   :header-rows: 1

   * - phase
     - codewords
   * - directed
     - every N from 32 to 512 with each rate-matching mode it allows, E_r on a triangle size T(T+1)/2 of the channel interleaver (T = 8, 14, 22, 31, 45, 90, 127) and one above, n_PC^wm 0 and 1 on both sides of E_r - K_r + 3 = 192, CRC6 and CRC11 (A = 19 and 20), A = 12, 19 and 20 at E = 1,087 and 1,088, A = 359 and 360 at E = 400, 1,087 and 1,088 (two segments for A = 360 at E = 1,088 and 1,089, and N = 1,024 for A = 360 at E = 1,087 and for A = 359 at 1,087 and 1,088), odd A with the filler and odd E, K_r = 512, E_r = 8,192 at N = 256 and 512, and every code with A from 12 to 19 and E_r from 32 to 40 (72 codes). The LLRs are clean, noisy, noise-only, all zero, saturated or random. Six codewords need N = 1,024 (A = 359 at E = 1,087 and 1,088, A = 360 at E = 1,087, A = 200 at E = 2,000, A = 1,013 at E = 1,100 and A = 1,706 at E = 8,192) and are decoded on random LLRs at L = 8.
   * - boundary
     - six codewords, one of two segments, whose sum of magnitudes makes 16 S / E_r an integer, with boundaries on each of those values and one above
   * - order
     - both segments of two odd-A codewords on the core in the order r = 0, 1, 1, 0, 0, and DCI and UCI pairs of equal N, K and E in turn (four codes, puncturing and shortening, N = 128 to 512), so that a plan of one kind is never reused for the other
   * - mixed
     - ``CORE_UCI_PAIRS`` (100) pairs of random codewords and DCI candidates side by side in each slot, segments of a codeword in random order

The run fails unless the UCI segments reach every N with every mode it allows, N = 1,024 included, CRC6 with n_PC^wm 0 and 1, CRC11, one and two segments, the filler, statuses OK, CRC failure and no-table, K_r = 512, E_r = 8,192 and E_r > 4N, where sums can pass 511 and saturate. ``core-kill`` and ``core-slice`` run the same sequence, so UCI pairs are also killed and drained. ``CORE_UCI_PAIRS=-1`` leaves the UCI phases out. The mixed phase draws codewords at N = 1,024 only now and then (about 3 %), so that its pairs stay as they were before N = 1,024 was decoded.

``make core-uci-measure`` decodes noiseless codewords one at a time at L = 8, with every grant and the result port always ready: parity-check codes at N = 64, CRC11 codes at N = 256 and 512, a CRC6 code with E_r = 8,192, both segments of a codeword of A = 361, and the DCI code at N = 512, K = 164 at levels 8 and 16. It prints the mean and worst decoder cycles of each code (the record's cycle count) and the front end's rate, as E_r divided by the cycles from the pair's acceptance to the gather's done (``gather_done_o``, the end of the LLR reads) and to the decode start (the core's ``dec_start_q``, after the front end, the plan and the table copy). The core's ports show no other end of the front end, so the rate to the decode start is a lower bound. The target fails on a mismatch, an assertion or when the DCI decode takes other than ``CORE_DCI_CYCLES`` (579) cycles. On seed 1 it gave the figures below, six decodes a code, every result equal to the model's.

.. list-table::
   :header-rows: 1

   * - code
     - N
     - decoder cycles
     - LLRs a cycle to the gather's done
     - LLRs a cycle to the decode start
   * - A = 12, E = 64 (CRC6, 3 parity checks)
     - 64
     - 133
     - 8.0
     - 0.8
   * - A = 19, E = 56 (CRC6, 3 parity checks)
     - 64
     - 165
     - 7.0
     - 0.8
   * - A = 100, E = 240 (CRC11)
     - 256
     - 357
     - 7.3
     - 2.7
   * - A = 200, E = 256 (CRC11)
     - 256
     - 356
     - 7.5
     - 2.7
   * - A = 12, E = 8,192 (CRC6, n_PC^wm = 1)
     - 256
     - 174
     - 8.0
     - 7.8
   * - A = 200, E = 500 (CRC11)
     - 512
     - 618
     - 7.7
     - 4.2
   * - A = 501, E = 512 (CRC11, K_r = 512)
     - 512
     - 487
     - 7.9
     - 4.0
   * - A = 361, E = 1,101, both segments (CRC11, E_r = 550)
     - 512
     - 632 and 633
     - 7.6
     - 4.4
   * - DCI A = 140 at levels 8 and 16 (K = 164)
     - 512
     - 579
     - 14.4 and 14.9
     - 7.7 and 10.9

At small E_r the time to the decode start is that of the plan build, not of the LLRs.

On the RTL of commit bb82e24 every result of ``core-test``, ``core-kill``, ``core-slice``, ``core-saved``, ``core-agree-smoke``, ``core-uci-measure`` and the UCI points of ``core-agree`` at seed 1 equals the model's, with no assertion failing, and the DCI decode at N = 512, K = 164, L = 8 still takes 579 cycles. The earlier RTL of commit 0fdc731 gave the same results, also for ``core-test`` at seed 2, ``core-kill`` at seed 3 and ``core-long`` at seed 11 (3,312 pairs), and so did ``core-agree`` and ``core-verilator`` on commit 240e199, except that the path unit's assertion ``crc_lane_one_hot`` failed on those commits in the UCI decodes of ``core-uci-measure`` and ``core-agree``. The assertion checks the CRC marks of the plan's info entries, which the interface leaves undefined for a UCI segment, so it applies to DCI and PBCH decodes only. ``dv/tests/cases/core_uci_crc_lanes.txt`` keeps two UCI segments that decode before any DCI pair for ``core-saved``, because the core sequences decode DCI pairs first. ``cut_case.py`` writes any pairs of a case file, with the banks, snapshot and slot they see, to a case file of their own, and ``+trace`` prints the cycle in which each pair is taken and its result handed over.

With the UCI phases ``core-test`` takes 75 s and ``core-slice`` 54 s on seed 1 (``core-test`` took 24 s without them), so they stay in the shared sequence. ``core-slice-icg`` runs the DCI pairs alone (``CORE_UCI_PAIRS=-1``), because the UCI phases triple the time of the sequence, as in ``core-test``.

Segments at N = 1,024
~~~~~~~~~~~~~~~~~~~~~

Every sequence checks the result port as the interface specification gives it (Core result port). The testbench raises ``result_ready_i`` in the cycle after a first beat is taken, as the reorder buffer does, and checks the following:

* A beat with ``pay_more`` is taken only for a UCI segment with A_s above 512 and status OK or CRC failure, and such a result never comes as one beat. No other beat has ``pay_more`` or ``pay_second``.
* The second beat is offered in the cycle after the first was taken, with ``pay_second`` set, ``pay_more`` clear, the same reorder index and every field but the payload equal to the first beat's.
* The snapshot is released with the second beat and never with the first.
* A first beat that waits for ready stays unchanged until it is taken, unless its pair's kill bit is high.
* A decode that lasts more than 4,103 cycles from ``dec_start_q`` to its result reports the saturated cycle count 4,095.

The two payload halves are joined and compared with the model as one result. ``make core-n1024`` (in CI, about 60 pairs) runs a sequence of its own, written by ``gen_core_cases.py --n1024 short``. It loads the banks of ``core-test`` and leaves set 13 unloaded in its snapshots.

.. list-table::
   :header-rows: 1

   * - phase
     - pairs
   * - directed
     - K_r = 65 and 64 at E = 1,024 (N = 1,024 and 512), K_r = 65 punctured at E = 800, K_r = 1,023 (A = 1,012 at E = 1,024 and 1,087), A = 500 at E = 512 and A = 20 at E = 32, E_r = 512 and 513 at K_r = 289, E_r = 513 at K_r = 288, E_r = 576 and 577 at K_r = 100, K_r/E_r on 9/16 and one below (K_r = 297 and 296 at E_r = 528), E_r = 8,192 at N = 1,024 with saturated LLRs and with crossing sums (below), K_r = 511 shortened at E = 1,000 on all-zero LLRs, A = 600 on noise, both segments of A = 1,013 at E = 1,100 (with the filler) and of A = 1,706 at E = 2,000 and 8,192
   * - plan reuse
     - A_s = 153 at E_r = 864 and 1,728 (N = 1,024), the DCI code A = 140 at levels 8 and 16 (the same K and E at N = 512) and A_s = 153 at E_r = 512 (N = 512), in turn and then in the reverse order, with repeats, then the segments of A = 1,013 in the order r = 0, 1, 1, 0
   * - hand-over
     - A = 600 at E = 1,000 (A_s = 600) once for each plan of the table below, and A = 1,012 at E = 1,087 and A = 54 at E = 1,024 forced to the unloaded set

In the crossing sums every position of an N = 1,024 code gets eight LLRs. At half the positions the first five in received order agree with the code bit and the last three oppose it, all at magnitude 127, so that the exact sum is 254 but a sum saturated while it accumulates would end at 130. The other positions sum small values, and 4 % of all positions are flipped, so that the metric depends on the magnitudes. The pair is forced to a uniform 4-bit set.

A pair's plan is given by a ``handover`` line after it in the case file.

.. list-table::
   :header-rows: 1

   * - plan
     - testbench action
     - required outcome
   * - ``kill-early``
     - kill 20 to 200 cycles after the decode starts
     - aborted, one beat
   * - ``kill-before``
     - hold ready low for 2 to 8 cycles while the first beat waits, kill in the last of them
     - aborted, or both beats unchanged
   * - ``kill-beat1``
     - hold ready low for 2 to 8 cycles, then kill in the cycle in which the first beat is taken
     - both beats, equal to the model
   * - ``kill-beat2``
     - kill in the cycle of the second beat
     - both beats, equal to the model
   * - ``kill-after``
     - raise the finished pair's kill bit for 2 to 6 cycles after its second beat
     - nothing further on that index
   * - ``hold``
     - hold ready low for 4 to 20 cycles before the first beat
     - the first beat unchanged while it waits

The run fails unless two-beat results, cycles with a held first beat, an aborted result with A_s above 512, and each kill at its planned cycle all occur. The case file's ``need`` lines name the codes and statuses that the model must give its pairs (for example ``N=1024 shortening``, ``E_r=577 N=1024``, ``N=1024 status no-table`` and ``no-table with A_s > 512``), and the run fails on a name that no pair reaches.

``make core-n1024-long`` runs the full sequence (``--n1024 full``): every directed codeword also in the other five LLR kinds with random list sizes and forced sets, the hand-over plans on three codewords (A = 600, A = 1,012 and a segment of A = 1,706), every N from 32 to 1,024 with each mode it allows in every LLR kind, and ``CORE_N1024_PAIRS`` (100) pairs of random codewords at N = 1,024. It runs the sequence once as it is and once with 35 % of the pairs killed as in ``core-kill``.

``make core-n1024-measure`` decodes noiseless codewords at N = 1,024 and L = 8 one at a time, each also behind a level-1 DCI decode (A = 12, N = 128, taken just before it), with every grant and the result port always ready. It prints the decoder cycles (the record's count and, as tb cycles, those from ``dec_start_q`` to the result register), the front end's LLRs a cycle as ``core-uci-measure`` does, and for the pairs behind the DCI decode the start gap, the cycles from the end of the DCI decode (``path_done``) to the segment's decode start.

On seed 1 it gave the figures below, six decodes a code (twelve for the two segments), every result equal to the model's. The level-1 DCI decode ahead takes 133 cycles.

.. list-table::
   :header-rows: 1

   * - code
     - decoder cycles
     - LLRs a cycle to the gather's done
     - LLRs a cycle to the decode start
     - start gap behind the DCI decode
   * - A = 54, E = 1,024 (K_r = 65)
     - 416
     - 7.8
     - 5.4
     - 45
   * - A = 500, E = 1,000 (K_r = 511, shortening)
     - 1,297
     - 7.9
     - 5.4
     - 42
   * - A = 1,706, E = 2,000, both segments (K_r = 864, E_r = 1,000)
     - 1,265
     - 7.8
     - 5.4
     - 42
   * - A = 1,012, E = 1,087 (K_r = 1,023)
     - 999
     - 7.8
     - 5.3
     - 53
   * - A = 200, E = 8,192 (K_r = 211, E_r = 8,192)
     - 836
     - 8.0
     - 7.6
     - 941

The record's cycle count is two below the testbench's count from ``dec_start_q`` to the result register in every code. Behind the DCI decode the segment starts 42 to 53 cycles after that decode ends, because its front end and plan take longer than the 133 cycles of the decode. At E_r = 8,192 the gather alone takes about 1,030 cycles, so the decoder waits 941 cycles.

On the merged RTL of commit b0773c1 at seed 1, every result of ``core-n1024``, of both runs of ``core-n1024-long``, and of ``core-test``, ``core-kill``, ``core-slice``, ``core-saved``, ``core-agree-smoke`` and ``core-uci-measure`` equals the model's, with no assertion failing. Against version 1.1 (commit ab016c5), ``core-test`` gives the same result and cycle count for each of its 584 pairs that are not at N = 1,024, and ``core-kill`` for all of them but one aborted pair (pair 467, 241 cycles against 264), whose kill falls at another point of its decode because the segments at N = 1,024 ahead of it now decode. ``core-uci-measure`` and ``core-agree-smoke`` print the same tables as on version 1.1, the DCI decode at N = 512, K = 164, L = 8 included at 579 cycles.

To compare two runs pair by pair, give ``CORE_RESULTS=FILE`` to ``core-test``, ``core-kill``, ``core-n1024`` or ``core-n1024-long``, which then write one line a result. ``compare_results.py BEFORE AFTER --cases CASES`` lists the pairs whose results differ, leaving out segments at N = 1,024.

Top-level testbench
-------------------

``dv/tb/top/cb_top_tb.sv`` drives ``cb_top`` through all four interfaces and checks every record against the model's job API, with the job's staging words, the fill that the job binds and the table store of the generation the record reports. Its parameters ``NUM_CORES``, ``SLOT_UNITS`` and ``ROB_ENTRIES`` select the build, and each target passes those of the small or the large build from the build list of the Makefile. Host memory (``cb_top_tb_mem.sv``) applies random ready, latency, gaps and SLVERR injection, and checks every AXI4 rule the interface specification states for the block's bursts. A register read or a record beat with an unknown bit fails. A host model drains the ring on ``JOB_DONE`` or ``RING_THRESH``. The encoded frames in ``dv/tests/cases/top/frames.txt`` were written by ``make top-frames`` with the frame generator, the corner frames of the code tests in ``dv/tests/cases/top/code_frames.txt`` by ``make top-code-frames``, and the frames of the bucket test in ``dv/tests/cases/top/bucket_frames.txt`` by ``make top-bucket-frames``.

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
     - 64 full decodes a core (N = 512, K = 164, L = 8) at level 4 or 16, checked against 110,000 cycles from the doorbell to the last write response and against 1,500 decoder cycles
   * - ``tbl_beats``, ``tbl_banks``
     - image loads with a read error on one beat (beats 0, 1, 15, 16, 31, 47, 62 and 63) and with a CRC-32 mismatch in the first byte, the last byte and the stored CRC, each of which must leave the staged images alone and return its bank, and an image with bytes 1012 to 1023 set, which must load. A commit with nothing staged, even sets mapped and odd sets staged under set choice, every bank in use, a staged image replaced by a second load, and a commit while a single decode runs. The replaced bank must stay in use while that decode runs and be free again once it has finished
   * - ``tbl_bank_exhaust``, ``tbl_commit_dispatch``
     - every bank in use, commits of the sets that in-flight decodes read while their records wait behind a held write channel, and ``TBL_LOAD`` retried until the freed banks are taken again. A refusal must be NO_BANK, a load must be accepted once the burst addresses of the records of every decode dispatched before the commit have been accepted, no load may be accepted while every freed bank is still held by such a decode, and each loaded set must land in a freed bank. A commit swept across the dispatch cycle of a pair that reads the committed set, with the same checks
   * - ``rom_tables``
     - the CRC functions of ``cb_tbl`` and the plan tables of core 0, built at elaboration, called through hierarchical references. The CRC is compared with a byte-wise CRC-32 in the testbench, which must itself reproduce the CRC stored in two generated images, and the plan tables with ``dv/tests/cases/plan/rom_tables.txt``. The test cannot run on a netlist.
   * - ``stop_fill``, ``ring_space``
     - ``STATUS.IDLE`` held at 0 under ``CTRL.STOP`` until a paused fill's tlast is taken, and a ring of 16 with ``RING_THRESH`` 12 that completes a 17-pair job only if a burst is shortened to the free entries
   * - ``idle_stop``, ``idle_ring``
     - ``STATUS.IDLE`` under ``CTRL.STOP`` with records waiting in the block: six pairs decoded after ``STOP`` is written in the cycle after their fill's tlast, and a full ring of 8 slots with 12 records behind it. ``IDLE`` must read 1 within the bound below, and then the job must complete once ``STOP`` is cleared, or the block alone is reset and must write nothing of the lost job and decode the next one
   * - ``idle_flight``
     - ``STATUS.IDLE`` under ``CTRL.STOP`` written while a table read burst, a fill with gaps or a record burst with a held write response is in flight. ``IDLE`` must read 0 until the transfer completes and 1 within the bound below after it, nothing may start under ``STOP``, the interrupted load must finish once ``STOP`` is cleared, and the fills and records must match the model. It runs in the small build's set A
   * - ``spec_details``
     - details of the interface specification at the ports: every ready low up to the third rising edge after ``rst_ni`` rises and the first transfer of every port taken at the fourth, at six release timings, reads of the staging and codeword windows answered OKAY with 0, writes to staging offsets without a word ignored with OKAY, ``OVERFLOW`` and ``PARTIAL_UNIT`` set by one fill, table loads read from the address held at the ``TBL_LOAD`` write, a job of invalid pairs completed and a valid last pair waiting with its queue entry free while every core is offline, the queue entry of a decoding job freed by its last dispatch, ``STATUS`` bit 10 and the lock of the ring registers from the dispatch or report of a pair to its record's write response, clearing writes against the events of a write response, and fills dropped whole when they started by the ``OWED_CLEAR`` or eviction that removed their claim
   * - ``abort_queued``, ``abort_active``, ``abort_backpressure``, ``abort_sweep``, ``deadline_reuse``
     - abort of a queued job, of the active job in its gather, its decode and after its last dispatch, aborts swept across the doorbell and the fill's tlast, waiting records kept under write backpressure, and a deadline expiring after the queue entry was reused. The last record of an aborted job must be written within 8 + 32 + S + 6R cycles of the abort on a fast write channel, where S is the number of skipped records and R the number not yet written
   * - ``scoreboard``
     - the aborted and skipped record checks on crafted records, which must accept every allowed record and reject each broken rule
   * - ``regs_abort``, ``owed``, ``tag_reuse``, ``refusal_order``
     - access rules of ``ABORT``, ``OWED_CLEAR`` and ``CORE_STATUS``, owed fills, refusals with results 4, 5 and 6 in the specified order, ``OWED_CLEAR`` and eviction of the oldest owed claim
   * - ``drain``, ``drain_abort``, ``reset_abort``
     - drain of one and of every core under traffic, the online bit changed around the drain, a deadline with every core offline, abort with drain, and reset during a drain and an abort
   * - ``code_mix``, ``code_first``, ``code_class``
     - consecutive pairs that change A', N, PBCH and DCI, CRC pass and fail, and the code class edges K = 56/57 and 100/101 at every N in both directions, jobs that change list size, RNTI count and forced set, and the first pair after a quiet reset and after a reset in mid-traffic for six extreme codes. Each test counts the changes between consecutive decoded pairs in pair order (the order on the core in the small build) and fails if one it names occurs fewer than twice
   * - ``deadline_edges``, ``deadline_dispatch``, ``deadline_queue``
     - deadlines of 1 to 40 cycles, aborts 5 to 14 cycles after the doorbell against them, deadlines found by bisection that land on the last dispatch and the first result, deadlines on the first record's write address, the reserved bit and the largest deadline, a deadline written in the cycle before the doorbell, and a deadline landing on the doorbell of a job that reuses the expired job's queue entry
   * - ``claim_order``
     - ordered fill claims with earlier and later claims on one tag aborted, fills arriving late and after those of later jobs, a claim aborted with its fill in a slot or streaming in, and an orphan fill
   * - ``deadline_stall``, ``deadline_drain``
     - deadlines expiring while records wait for the write channel or for a write response, with the reorder buffer full, with one core offline, draining or waking
   * - ``live_tags``
     - one-pair jobs posted behind held write responses until the queue stays full, so that every job tag that the block can hold is live, a new tag refused on the full queue (result 2), and after one response every tag still live refused (result 4) and the freed tag accepted again
   * - ``ring_page``
     - a ring of 16 records with a 4 KB boundary at slot 8, where the host frees the ring with the writer stalled 7 down to 1 records below the boundary and eight records ready, so that each next burst must end at the boundary

For a job with a deadline or an abort, each record must equal the model's, or be aborted with the model's pair identity, A' and generation and the fixed fields that the interface specification gives, or be skipped with those fixed fields. Skipped records must close their job. Every other job must match the model exactly. ``IRQ_STATUS.ABORTED`` must be set exactly when an aborted or skipped record was written since it was cleared. The deadline tests add three checks for a job with a deadline of D cycles. A decoded record that was not aborted must report at most D decoder cycles, an aborted one at most D + 32, and no record whose burst address was accepted less than D cycles after the doorbell may be aborted or skipped.

The UCI tests apply these rules to each segment, and ``uci_deadline_rules`` applies the last two to UCI records. No record whose first burst went out before the expiry may have an aborted or skipped segment, and the job's last record must be answered within 8 + 32 + S + Σ(2s + 6) cycles of the expiry, where S is the number of skipped segments and the sum runs over the records of s slots whose first burst had not gone out at the expiry. The N = 1,024 tests (``uci_long`` and those after it in ``dv/tb/top/README.rst``) decode codewords of one and two segments at N = 1,024 in both builds, give them unmapped sets, sweep deadlines and aborts across their front end and the hand-over of their two-beat results, abort them under write backpressure and reset the block while they run. The host memory checks every record burst against ``RING_RD`` as the block can have seen it, which a write changes from the cycle after both its address and its data were accepted.

After the records of every test, the testbench polls ``STATUS`` until no core is busy, for at most 1,000 cycles, because a core whose pair was aborted in its front end may finish the code construction that it had started, as the interface specification allows. ``abort_active`` reaches that case.

Where the interface specification leaves a detail open, the tests take the following reading. An owed claim leaves the owed-fill list when its fill has been taken, so ``STATUS`` bit 11 must clear after the late fill's tlast. The deadline sweeps take it that the block runs the same job on the same complete fill from idle cores in the same cycles up to its expiry. A pair's outcome can then only move from skipped to aborted to complete as the deadline grows, and each sweep fails if it does not. The sweeps check the premise by comparing the record addresses of a run with the largest deadline against a run without one. The interface specification counts a deadline from the doorbell and an abort from the cycle in which its write is performed, which is at the earliest the cycle after the write's acceptance, and gives no latest cycle for either. The tests allow each a fixed delay of up to 8 cycles, so an abort accepted N cycles after the doorbell must end a job as the deadline N + K does, for one K from -8 to 8. The table tests take it that a decode holds its bank at least until its doorbell plus its decoder cycle count, less 8 cycles, because the hand-over of its result is not visible at the ports. A claim whose fill was dropped as an orphan may or may not be owed, so ``claim_order`` writes ``OWED_CLEAR`` before it uses that fill tag again. The bound above allows 8 cycles for an ``ABORT`` write to be performed after its acceptance and for a record to reach the write channel. The interface specification gives no delay from quiet ports to ``STATUS.IDLE`` either. ``idle_stop`` and ``idle_ring`` require it in every ``STATUS`` read whose address is accepted 8 cycles or more after the latest of the last handshake or tlast at the ports, the acceptance of the ``STOP`` write plus 8 cycles for it to be performed, and the read that showed the decodes done. ``IDLE`` does not wait for pending records (``STATUS`` bit 10), as its row in the register map states. ``idle_flight`` applies the same bound once a table read burst, a fill or a record burst that was in flight at the ``STOP`` write has completed. It takes ``STOP`` to be in force from the cycle after the ``STOP`` write's response, as ``spec_details`` does. ``spec_details`` takes a register write to be performed no later than the cycle in which its own response is taken. An event between the write's acceptance and that cycle can then fall on either side of the write, and the test prints its outcome without judging it. The test also takes the last pair of a job to be dispatched at least its decoder cycle count before its record's write address, and allows 24 cycles more for the ``STATUS`` read that shows the freed queue entry.

The tests run in the following sets. CI runs the two small-build sets, the large-build set and the UCI set of each build under Verilator with coverage (``top-cov-a``, ``top-cov-b``, ``top-cov-large``, ``top-cov-uci`` and ``top-cov-ucilarge``, see Verilator build and coverage), and ``top-test``, ``top-large-test`` and ``top-uci`` run the same tests in the simulator.

.. list-table::
   :header-rows: 1

   * - target
     - build
     - tests
     - in ``make ci``
   * - ``top-test``, ``top-cov-a``, ``top-cov-b``
     - small
     - every test above but ``throughput16``, ``ring_space``, ``abort_sweep``, ``deadline_reuse`` and ``deadline_drain``, together with ``stop_mix``, ``stop_commit``, ``stop_abort``, ``stop_backpressure``, ``stop_forced``, ``bucket`` and ``mode_alternate`` of ``dv/tb/top/README.rst``, in two runs of 33 and 25 tests (``TOP_TESTS_A`` and ``TOP_TESTS_B``, run by ``top-test-a`` and ``top-test-b`` in the simulator)
     - under Verilator
   * - ``top-large-test``, ``top-cov-large``
     - large
     - ``smoke``, ``dci``, ``back_to_back``, ``random`` (6 jobs), ``invalid``, ``reset``, ``ring_space``, ``abort_sweep``, ``deadline_reuse``, ``drain``, ``abort_active``, ``code_mix``, ``code_first``, ``code_class``, ``deadline_edges``, ``deadline_dispatch``, ``deadline_queue``, ``claim_order``, ``deadline_stall``, ``deadline_drain``, ``stop_mix``, ``stop_commit``, ``stop_abort``, ``stop_backpressure``, ``stop_forced``, ``mode_alternate``, ``rom_tables``, ``tbl_beats``, ``tbl_banks``, ``live_tags``, ``ring_page``, ``bucket``, ``tbl_bank_exhaust``, ``tbl_commit_dispatch``, ``idle_stop``, ``idle_ring``, ``spec_details``, and ``owed``, ``doorbell`` and ``errors``, which reach the cover points ``OwedEviction``, ``OrphanWhileWaiting`` and ``Overflow`` of ``cb_llr_in`` in this build too (``TOP_TESTS_LARGE``)
     - under Verilator
   * - ``top-uci``, ``top-cov-uci``, ``top-cov-ucilarge``
     - both
     - every UCI test of ``dv/tb/top/README.rst`` but ``uci_commit_sweep``, whose sweep ``uci_commit_second`` repeats, with the N = 1,024 tests among them (``TOP_TESTS_UCI`` and ``TOP_TESTS_UCI_LONG``), one simulator run each in ``top-uci``, and in shares with a cycle watchdog of 3,000,000 under Verilator. The large build's set leaves out ``uci_index_wrap``, which took 670 s there and checks the ring writer, which is the same in both builds
     - under Verilator
   * - ``top-abort-test``
     - small
     - ``regs_abort``, ``abort_queued``, ``abort_active``, ``abort_backpressure``, ``owed``, ``tag_reuse``, ``refusal_order``, ``drain``, ``drain_abort``, ``deadline_edges``, ``deadline_dispatch``, ``deadline_queue``, ``claim_order``, ``deadline_stall``, one simulator run each
     - no
   * - ``top-large-abort-test``
     - large
     - ``abort_sweep``, ``deadline_reuse``, ``abort_active``, ``abort_queued``, ``drain``, ``drain_abort``, ``deadline_edges``, ``deadline_dispatch``, ``deadline_queue``, ``claim_order``, ``deadline_stall``, ``deadline_drain``, one simulator run each
     - no
   * - ``top-large-throughput``
     - large
     - ``throughput`` and ``throughput16``, 256 decodes each, about two CPU minutes
     - no
   * - ``top-long``
     - small
     - ``throughput16`` and a 40-job ``random`` run
     - no
   * - ``top-smoke``
     - ``TOP_BUILD`` (small)
     - ``smoke``
     - no

Port checks
-----------

Every unit except the clock gate carries concurrent assertions written with the macros of ``rtl/include/cb_assert.svh``. Synthesis and Yosys leave them out. A failing assertion reports an error, which makes the simulator run and its make target fail, and the Verilator builds compile them with ``--assert``. Most are disabled while the unit's reset is low.

``cb_top`` checks its own ports against the rules of the interface specification. Each rule concerns what the block drives, alone or in a handshake, and none is asserted on the inputs from the host or the stream source alone. Its bookkeeping (responses owed on the register port, the accepted write address and its length, the data beats of the burst, the outstanding read burst and whether a fill is open) is kept in registers that exist only in simulation.

.. list-table::
   :header-rows: 1

   * - assertions
     - rule
   * - ``NoReadyInReset``, ``NoValidInReset``, ``NoIrqInReset``
     - Every ready and valid that the block drives, and ``irq_o``, are low while the synchronized reset is low, that is while ``rst_ni`` is low and for the two synchronizer cycles after it rises. These three are not disabled by reset.
   * - ``TreadyKnown``, ``AxilAwreadyKnown``, ``AxilWreadyKnown``, ``AxilBvalidKnown``, ``AxilArreadyKnown``, ``AxilRvalidKnown``, ``AwvalidKnown``, ``WvalidKnown``, ``BreadyKnown``, ``ArvalidKnown``, ``RreadyKnown``, ``IrqKnown``
     - Every ready and valid that the block drives, and ``irq_o``, is known in every cycle with ``rst_ni`` high.
   * - ``AxilBPayloadKnown``, ``AxilRPayloadKnown``, ``AwPayloadKnown``, ``WPayloadKnown``, ``ArPayloadKnown``
     - The payload of every offered response, address or data beat is known.
   * - ``AxilBHeld``, ``AxilRHeld``, ``AwHeld``, ``WHeld``, ``ArHeld``
     - An offered register response, burst address or write beat stays offered and unchanged until it is taken.
   * - ``AxilBAfterWrite``, ``AxilRAfterRead``, ``AxilWritesOwed``, ``AxilReadsOwed``
     - A register write response is offered only while an accepted address and an accepted data beat wait for one, and a read response only while an accepted read address does. At most two writes and one read wait for a response.
   * - ``AwShape``, ``ArShape``, ``WStrobeFull``
     - Every burst is INCR of 16-byte beats and at most 16 beats long, and every write strobe is set.
   * - ``AwInPage``, ``ArInPage``
     - No burst crosses a 4 KB boundary.
   * - ``AwOneOutstanding``, ``WOneOutstanding``, ``ArOneOutstanding``
     - No write address or write data of a new burst is offered before the write response of the last one, and no read address before the last beat of the previous read burst.
   * - ``WHasAddress``, ``WLastOnLastBeat``
     - Write data is offered only with its address offered or accepted, and a burst has exactly AWLEN + 1 beats with WLAST on the last.
   * - ``BAfterBurst``, ``RAfterRead``
     - A write response is taken only after the burst's address and last data beat were accepted, and read data only while a read burst is outstanding.
   * - ``AwNotWhenStopped``, ``ArNotWhenStopped``, ``FillNotWhenStopped``
     - No record burst, table read burst or fill starts while ``CTRL.STOP`` is set.
   * - ``IdleNoWrite``, ``IdleNoWriteOwed``, ``IdleNoRead``, ``IdleNoFill``, ``IdleHeldWhenStopped``
     - While ``STATUS.IDLE`` is 1, no burst address or data is offered, no write or read burst waits for its response or data and no fill is open. Once it is 1 with ``CTRL.STOP`` set, it stays 1 in the next cycle.

``make top-planted`` shows that the checks can fail. It applies each deliberate test bug of ``dv/tests/cases/top/planted.tsv`` to a copy of the RTL in ``build/toptb/planted``, runs the named tests of the small build on the copy, and counts the bug as caught when the run fails and its log holds the row's message. The target fails on a bug that is not caught. The bugs are one-line changes: a burst length one beat longer than the data sent (``WLastOnLastBeat``), ``awready`` and ``tready`` raised in reset (``NoReadyInReset``), a write response held after it was taken (``AxilBAfterWrite``), an unknown ``irq_o`` (``IrqKnown``), a write strobe cleared (``WStrobeFull``), a burst address moved to 32 bytes below a 4 KB boundary (``AwInPage``), a record burst started under ``STOP`` (``AwNotWhenStopped``), a read address offered during the read burst (``ArOneOutstanding``) a read address that moves while it waits (``ArHeld``), and the 4 KB term dropped from the burst size of ``cb_out``, which ``ring_page`` must catch through the host memory's 4 KB check (``crosses 4 KB``). At seed 1 all eleven are caught, and the target took three and a half minutes. The 4 KB row reported a crossing burst in each of the seven steps of ``ring_page``. It is not part of ``make ci``. The burst length bug was also run by hand in a Verilator build of the small testbench with ``smoke``, and ``WLastOnLastBeat`` fired there too.

Dropping the 4 KB limit from the burst size in ``cb_out`` (row ``page_limit_dropped``) is caught by ``ring_page`` and by ``test-cb-out`` (``NoPageCross`` and the testbench's own 4 KB check), each run once on the same copy at seed 1. The older tests ``ring`` and ``doorbell`` miss it at seed 1, because none of their bursts reaches a 4 KB boundary with more records ready than fit below it.

Verilator build and coverage
----------------------------

The simulator counts no line coverage, so the top-level testbench is also built with Verilator, and CI runs the top-level sets there. Tasks are compiled as functions of their own (``-fno-inline-funcs``), because with inlining the whole test runner became one coroutine that the C++ compiler did not finish in 20 CPU minutes. The C++ is compiled at ``-O1``, except the code that runs only at time zero (the files that Verilator marks as slow), which is compiled without optimization because that takes about a quarter less compile time. The rest stays at ``-O1``, because ``-O2`` saved no processor time beyond the noise of a shared machine in the shares ``top-cov-b-2`` and ``top-cov-uci-3`` (median of three runs each 118 s against 121 s, and 63 s against 68 s, with identical coverage data), while the small build took 600 s to compile against 440 s. Verilator splits the C++ into files of up to 100,000 statements, because every file loads the precompiled header of the whole model (128 MB in the large build), which costs close to a second of compile time a file. Each coverage build compiles on ``TOP_COVERAGE_COMPILE_JOBS`` (4) jobs of its own beside those of make, because under make's job server the large build, the longest chain of ``make ci``, was left with one job while short tests held the others. The build of ``make top-verilator`` takes its compile jobs from the calling make under ``make -j``, and otherwise ``TOP_VERILATOR_JOBS`` (2) sets them. ``make top-verilator`` builds ``TOP_BUILD`` without coverage and runs ``smoke`` (``TOP_VERILATOR_TESTS`` picks others).

``make coverage`` builds the small and the large testbench with ``--coverage-line --coverage-user``, once each, and runs the five CI sets in shares. Each share is a simulator process of its own with a data file of its own, so that ``make -j`` spreads a set over several jobs and no single run holds up the others. ``top-cov-a``, ``top-cov-b``, ``top-cov-large``, ``top-cov-uci`` and ``top-cov-ucilarge`` run every share of their set, and a single share runs as ``top-cov-<set>-<n>`` (``top-cov-large-2``, for example).

.. list-table::
   :header-rows: 1

   * - target
     - build
     - tests
     - shares
   * - ``top-cov-large``
     - large
     - ``TOP_TESTS_LARGE``, 6 random jobs
     - 8
   * - ``top-cov-a``
     - small
     - ``TOP_TESTS_A``
     - 3
   * - ``top-cov-b``
     - small
     - ``TOP_TESTS_B``, 6 random jobs
     - 3
   * - ``top-cov-uci``
     - small
     - ``TOP_TESTS_UCI``
     - 5
   * - ``top-cov-ucilarge``
     - large
     - ``TOP_TESTS_UCI`` but ``uci_index_wrap``
     - 7

Every share but the last names its tests (``TOP_COV_large_1`` and so on in ``dv/tb/top/test.mk``), and the last share of a set runs every test of the set that no other share names. A test added to a set therefore always runs, in the last share, until it is moved. The tests of a share run in the order of their set. The shares were balanced by the run time of each test and are listed longest first, so that make starts them first. To balance them again, you move names between shares. Each result line shows the seconds since its share started, and each share's pass line gives its wall and user time.

Version 1.2 added to the UCI sets the eight tests that had run only in the simulator, ``uci_commit_second`` in place of ``uci_commit_sweep``, and nine new tests, six of them at N = 1,024. The times below were taken at seed 1 with ``make -j2`` on a machine shared with other runs (load about 17 on 8 processors), on the same builds before and after the change, with the tests and shares of each. Wall times on such a machine vary by a factor of two from run to run, so the user times are the better guide.

.. list-table::
   :header-rows: 1

   * - set
     - before
     - after
   * - ``top-cov-uci``
     - 13 tests in 3 shares, 96 s wall, 153 s user
     - 30 tests in 5 shares, 484 s wall, 557 s user (252 s and 452 s in an earlier run with 7 shares on a lighter load)
   * - ``top-cov-ucilarge``
     - 13 tests in 4 shares, 384 s wall, 479 s user
     - 29 tests in 7 shares, 1,187 s wall, 1,712 s user (1,101 s and 1,693 s in an earlier run of all 30 tests on a lighter load, of which ``uci_index_wrap`` took 670 s)
   * - ``top-cov-large``
     - 7 shares
     - one more share, ``top-cov-large-8``, of 156 s wall and 125 s user

By the seconds between result lines on the lighter load, the longest tests are ``uci_index_wrap`` (115 s in the small build), ``uci_commit_second`` (41 s small, 259 s large) and ``uci_abort_cores`` (43 s small, 158 s large).

These runs are the top-level tests of ``make ci``. Each passes ``+verilator+error+limit+1000``, because Verilator otherwise stops at the first ``$error``. A share fails unless it exits with status 0, prints a PASS line for every one of its tests, prints no ``%Error`` or ``%Fatal`` line (every failed assertion prints one) and writes its data file. A share without tests fails too. Its log is ``build/toptb/coverage/<set>-<n>.log``. A build is made again only when an RTL or testbench source or one of its flags changes.

Some logic of the core units cannot be reached from the top-level ports, or not in every cycle (a kill in the cycle of a second beat or after it, which the reorder buffer never sends), so ``make coverage`` also runs the core testbench twice. ``core-cov`` (``dv/coverage/test.mk``) builds it once under Verilator with the options of the top-level coverage builds, random start included, and runs two case files at ``SEED``. ``core-cov-test`` runs the case file of ``core-test`` (``CORE_PAIRS`` pairs, with whatever UCI phases the case generator adds), and ``core-cov-n1024`` runs the short N = 1,024 sequence of ``core-n1024``, which alone has the planned holds and kills around the two-beat hand-over and the N = 1,024 segments forced to an unloaded set. Each run fails like a share: on an exit status other than 0, an ``%Error``, ``%Fatal`` or ``MISMATCH`` line, no ``cb_core_tb: PASSED`` line, no summary line with 0 mismatches, or no data file. The build and each run's log and data file are in ``build/coverage/core``.

The target then merges the data files of every share and of both core runs and runs ``dv/coverage/coverage_report.py``, which prints and writes ``build/toptb/coverage/report.txt`` in four sections: lines and branches by unit and in total, the same table for the top-level shares alone, the exclusions, and the cover points, each with the sets and core runs whose data reached it. Lines are the source lines of the lcov file. Branches are the if, else, conditional-operator, case-item and else-if points. Every file is taken by its path from the repository root, because each testbench names the RTL by a path of its own (``dv/tb/top/../../../rtl`` and ``dv/tb/core/../../../rtl``), and each line and branch point is counted once over all instances of every build and testbench. A point counts as hit when any run hit it. The testbenches and the RAM macro models are not counted. The target fails when a share or a core run fails, when the line or the branch total is below 90 %, or when a section cannot be made (no data, an exclusion that matches no counted line, a listed cover point that is not in the data). The annotated sources are written to ``build/toptb/coverage/annotated``.

Exclusions are listed in ``dv/coverage/exclusions.tsv``, one function a row with its file and the reason. A row excludes the lines from ``function`` to ``endfunction``. The eight rows are constant functions that build ROM tables at elaboration (in ``cb_rrec``, ``cb_plan_frozen``, ``cb_plan_info``, ``cb_path_crc`` and ``cb_tbl``) or are called only by such functions. The UCI CRC terms of ``cb_path_crc`` (``uci_terms``), added in version 1.2, are the latest of them. They run before time zero, so no test can reach their lines.

The figures below are from ``make coverage`` in ``.ci/run`` on commit fb0c786 (version 1.2, seed 1, top-level runs from random contents). The run on commit 461ab77, after the registered release, the pairwise walk sum and the two new table tests, gave the same totals in percent (99.4 % of lines, 98.6 % of branches) and hit every cover point, with 4,569 of 4,595 lines (``cb_rrec`` 513 of 518 and ``cb_tbl`` 204 of 206 at 99.0 %, both with more lines than before) and 1,584 of 1,607 branches. They merge all 26 shares of the five sets, every one of which passed, and both core runs. Both totals are above 90 %, and the lowest unit is ``cb_llr_in`` at 98.5 % of lines and ``cb_rrec`` at 96.9 % of branches. The top-level shares alone reach every line and branch point of the table but two lines of ``cb_core`` and one line and one branch of ``cb_path``, which only the core runs reach.

.. list-table::
   :header-rows: 1

   * - unit
     - lines hit
     - branches hit
   * - ``cb_core``
     - 214/217 (98.6 %)
     - 94/96 (97.9 %)
   * - ``cb_csr``
     - 212/212 (100.0 %)
     - 92/92 (100.0 %)
   * - ``cb_llr_in``
     - 260/264 (98.5 %)
     - 96/99 (97.0 %)
   * - ``cb_out``
     - 310/313 (99.0 %)
     - 134/136 (98.5 %)
   * - ``cb_path``
     - 1,104/1,106 (99.8 %)
     - 349/355 (98.3 %)
   * - ``cb_pe``
     - 187/188 (99.5 %)
     - 54/55 (98.2 %)
   * - ``cb_plan``
     - 394/394 (100.0 %)
     - 131/131 (100.0 %)
   * - ``cb_quant``
     - 269/271 (99.3 %)
     - 118/120 (98.3 %)
   * - ``cb_rrec``
     - 501/506 (99.0 %)
     - 154/159 (96.9 %)
   * - ``cb_sched``
     - 836/840 (99.5 %)
     - 254/255 (99.6 %)
   * - ``cb_tbl``
     - 182/184 (98.9 %)
     - 70/71 (98.6 %)
   * - ``cb_top``
     - 31/31 (100.0 %)
     - 17/17 (100.0 %)
   * - shared wrappers (``rtl/common``)
     - 35/35 (100.0 %)
     - 21/21 (100.0 %)
   * - all units
     - 4,535/4,561 (99.4 %)
     - 1,584/1,607 (98.6 %)

The small build misses only ``KillBetweenBeats`` and ``KillAfterSecondBeat`` of the cover points, which no top-level run can reach (see Cover points). In the run on commit fb0c786 the report names ``top-cov-a`` and ``top-cov-large`` as the sets that reach each of the three points of ``cb_llr_in`` below. The tests ``owed``, ``doorbell`` and ``errors`` of set A reach the cover points ``OwedEviction``, ``OrphanWhileWaiting`` and ``Overflow`` of ``cb_llr_in``, so the large build's set runs them too, in its last share (``top-cov-large-8``). The overflowing fill of ``errors`` is sized by the slot of the build, so that it overflows the large build's slot as well.

Version 1.1 (commit 4d9dd93, five sets and the core-test run) gave 4,425/4,473 lines (98.9 %) and 1,575/1,602 branches (98.3 %). Release 1.0 (commit 1372754, three sets, before the UCI logic) gave 3,339/3,364 lines (99.3 %) and 1,220/1,238 branches (98.5 %). On commit 7bc97dc the core build took 66 s of processor time in Verilator and 376 s to compile, and its run 52 s. In the version 1.2 run, ``core-cov-test`` took 75 s of processor time (598 results) and ``core-cov-n1024`` 20 s (57 results).

Cover points
------------

The cover points of the test plan are the cover properties of the RTL in the table below. ``make coverage`` reads this table and reports each point as hit when its property held in some cycle of some instance in either build, and as missed otherwise. A missed point is reported and does not fail the target. A cover property that is not in the table is reported as unlisted. The cover runs of the proofs (Formal proofs) reach their own cover points, and there an unreached point fails.

.. list-table::
   :header-rows: 1

   * - unit
     - cover point
     - condition
     - reached by (seed 1)
   * - ``cb_out``
     - ``PageSplit``
     - a burst shortened to end at a 4 KB boundary
     - ``top-cov-b``, ``top-cov-large``
   * - ``cb_out``
     - ``RingEndSplit``
     - a burst shortened to end at the ring end
     - ``top-cov-b``, ``top-cov-large``
   * - ``cb_out``
     - ``SpaceLimited``
     - a burst shortened to the free ring space
     - ``top-cov-b``, ``top-cov-large``
   * - ``cb_out``
     - ``UciPageSplit``
     - a UCI record burst shortened to end at a 4 KB boundary
     - ``top-cov-uci``, ``top-cov-ucilarge``
   * - ``cb_out``
     - ``UciRingEndSplit``
     - a UCI record burst shortened to end at the ring end
     - ``top-cov-uci``, ``top-cov-ucilarge``
   * - ``cb_out``
     - ``UciWaitsForSpace``
     - a held UCI record waits for ring space before its first burst
     - ``top-cov-uci``, ``top-cov-ucilarge``
   * - ``cb_out``
     - ``UciHeaderOnlyRecord``
     - a UCI record of one slot (header only) taken for writing
     - ``top-cov-uci``, ``top-cov-ucilarge``
   * - ``cb_out``
     - ``UciTwoSlotRecord``
     - a UCI record of 2 slots taken for writing
     - ``top-cov-uci``, ``top-cov-ucilarge``
   * - ``cb_out``
     - ``UciFiveSlotRecord``
     - a UCI record of 5 slots taken for writing
     - ``top-cov-uci``, ``top-cov-ucilarge``
   * - ``cb_out``
     - ``UciLongestRecord``
     - a UCI record of ``UciMaxSlots`` slots, the longest, taken for writing
     - ``top-cov-uci``, ``top-cov-ucilarge``
   * - ``cb_llr_in``
     - ``OwedFillDropped``
     - a fill on an owed tag dropped at its start
     - ``top-cov-a``, ``top-cov-b``, ``top-cov-large``, ``top-cov-uci``, ``top-cov-ucilarge``
   * - ``cb_llr_in``
     - ``ClaimDropsSlot``
     - a dropped claim frees the slot that holds its fill
     - ``top-cov-a``, ``top-cov-b``, ``top-cov-large``
   * - ``cb_llr_in``
     - ``ClaimDropsFill``
     - a dropped claim discards the fill streaming in
     - ``top-cov-a``, ``top-cov-large``
   * - ``cb_llr_in``
     - ``OwedEviction``
     - a new owed claim with the owed-fill list full
     - ``top-cov-a``
   * - ``cb_llr_in``
     - ``OrphanAtBind``
     - an unbound fill dropped as orphan at a bind
     - ``top-cov-a``, ``top-cov-large``
   * - ``cb_llr_in``
     - ``OrphanWhileWaiting``
     - an unbound fill dropped while the head job waits for another tag
     - ``top-cov-a``
   * - ``cb_llr_in``
     - ``Overflow``
     - a fill longer than its slot
     - ``top-cov-a``
   * - ``cb_sched``
     - ``InvalidPair``
     - an invalid pair leaves the pair register
     - ``top-cov-a``, ``top-cov-b``, ``top-cov-large``, ``top-cov-uci``, ``top-cov-ucilarge``
   * - ``cb_sched``
     - ``DispatchStallOnRob``
     - a pair waits for a free reorder entry
     - ``top-cov-a``, ``top-cov-b``, ``top-cov-large``, ``top-cov-uci``, ``top-cov-ucilarge``
   * - ``cb_sched``
     - ``TwoSlotsBound``
     - both LLR slots bound
     - ``top-cov-a``, ``top-cov-b``, ``top-cov-large``, ``top-cov-uci``, ``top-cov-ucilarge``
   * - ``cb_sched``
     - ``SkippedPair``
     - a pair of an expired job leaves as skipped
     - ``top-cov-a``, ``top-cov-b``, ``top-cov-large``, ``top-cov-uci``, ``top-cov-ucilarge``
   * - ``cb_sched``
     - ``ExpiryAtDispatch``
     - a job expires in the cycle of a dispatch
     - ``top-cov-a``, ``top-cov-b``, ``top-cov-large``
   * - ``cb_sched``
     - ``UnboundSkip``
     - an expired head job skipped before it binds a fill
     - ``top-cov-a``, ``top-cov-b``, ``top-cov-large``, ``top-cov-uci``, ``top-cov-ucilarge``
   * - ``cb_sched``
     - ``UciSegmentDispatch``
     - a UCI segment dispatched to a core
     - ``top-cov-uci``, ``top-cov-ucilarge``
   * - ``cb_sched``
     - ``UciJobLive``
     - a UCI job live (``uci_live_o`` asserted)
     - ``top-cov-uci``, ``top-cov-ucilarge``
   * - ``cb_sched_live``
     - ``Full``
     - every live job tag in use
     - ``top-cov-a``, ``top-cov-large``
   * - ``cb_sched_uci``
     - ``OneSegmentCodeword``
     - a valid codeword of one segment emitted
     - ``top-cov-uci``, ``top-cov-ucilarge``
   * - ``cb_sched_uci``
     - ``TwoSegmentCodeword``
     - the second segment of a two-segment codeword emitted
     - ``top-cov-uci``, ``top-cov-ucilarge``
   * - ``cb_sched_uci``
     - ``InvalidCodeword``
     - an invalid codeword emitted
     - ``top-cov-uci``, ``top-cov-ucilarge``
   * - ``cb_sched_uci``
     - ``StagesFull``
     - the walk, check, segment and raw stages all hold an entry
     - ``top-cov-uci``, ``top-cov-ucilarge``
   * - ``cb_core``
     - ``UciCrc6``
     - a UCI segment with CRC6 starts
     - ``core-cov-test``, ``top-cov-uci``, ``top-cov-ucilarge``
   * - ``cb_core``
     - ``UciCrc11``
     - a UCI segment with CRC11 starts
     - ``core-cov-n1024``, ``core-cov-test``, ``top-cov-uci``, ``top-cov-ucilarge``
   * - ``cb_core``
     - ``UciPcWithoutWeight``
     - a CRC6 segment with parity-check bits and n_PC^wm = 0 starts
     - ``core-cov-test``, ``top-cov-uci``, ``top-cov-ucilarge``
   * - ``cb_core``
     - ``UciPcWithWeight``
     - a segment with n_PC^wm = 1 starts
     - ``core-cov-test``, ``top-cov-uci``, ``top-cov-ucilarge``
   * - ``cb_core``
     - ``UciRepetition``
     - a UCI segment with repetition starts
     - ``core-cov-n1024``, ``core-cov-test``, ``top-cov-uci``, ``top-cov-ucilarge``
   * - ``cb_core``
     - ``UciPuncture``
     - a UCI segment with puncturing starts
     - ``core-cov-n1024``, ``core-cov-test``, ``top-cov-uci``, ``top-cov-ucilarge``
   * - ``cb_core``
     - ``UciShorten``
     - a UCI segment with shortening starts
     - ``core-cov-n1024``, ``core-cov-test``, ``top-cov-uci``, ``top-cov-ucilarge``
   * - ``cb_core``
     - ``UciFiller``
     - a UCI segment with the filler bit starts
     - ``core-cov-n1024``, ``core-cov-test``, ``top-cov-uci``, ``top-cov-ucilarge``
   * - ``cb_core``
     - ``UciMaxN``
     - a UCI segment at N = 1,024 starts
     - ``core-cov-n1024``, ``core-cov-test``, ``top-cov-uci``, ``top-cov-ucilarge``
   * - ``cb_core``
     - ``UciMaxNRepetition``
     - an N = 1,024 segment with repetition decoded (status OK or CRC failure)
     - ``core-cov-n1024``, ``core-cov-test``, ``top-cov-uci``, ``top-cov-ucilarge``
   * - ``cb_core``
     - ``UciMaxNPuncture``
     - an N = 1,024 segment with puncturing decoded
     - ``core-cov-n1024``, ``core-cov-test``, ``top-cov-uci``, ``top-cov-ucilarge``
   * - ``cb_core``
     - ``UciMaxNShorten``
     - an N = 1,024 segment with shortening decoded
     - ``core-cov-n1024``, ``core-cov-test``, ``top-cov-uci``, ``top-cov-ucilarge``
   * - ``cb_core``
     - ``UciMaxNWithoutPayload``
     - an N = 1,024 segment ends without a payload: aborted in the front end or the decoder, or without a table
     - ``core-cov-n1024``, ``top-cov-uci``, ``top-cov-ucilarge``
   * - ``cb_core``
     - ``TwoBeatResult``
     - the second beat of a two-beat result taken
     - ``core-cov-n1024``, ``core-cov-test``, ``top-cov-uci``, ``top-cov-ucilarge``
   * - ``cb_core``
     - ``FrontWaitsForSecondBeat``
     - an aborted or stopped front-end result waits while the second beat is offered
     - ``top-cov-uci``
   * - ``cb_core``
     - ``KillBeforeFirstBeat``
     - a kill of the pair after its two-beat decode has finished and before its first beat is taken
     - ``core-cov-n1024``, ``top-cov-uci``, ``top-cov-ucilarge``
   * - ``cb_core``
     - ``KillAtFirstBeat``
     - a kill of the pair in the cycle its first beat is taken
     - ``core-cov-n1024``, ``top-cov-uci``, ``top-cov-ucilarge``
   * - ``cb_core``
     - ``KillBetweenBeats``
     - a kill of the pair in the cycle of its second beat
     - ``core-cov-n1024``
   * - ``cb_core``
     - ``KillAfterSecondBeat``
     - a kill of the pair's reorder index in the cycle after its second beat
     - ``core-cov-n1024``
   * - ``cb_sched_rob``
     - ``TwoRowPayloadWrite``
     - the second beat written to the second payload row of its entry
     - ``top-cov-uci``, ``top-cov-ucilarge``
   * - ``cb_sched_rob``
     - ``KillHeldForSecondBeat``
     - an expired entry not killed because it owes its second beat
     - ``top-cov-uci``, ``top-cov-ucilarge``

In the runs on commits fb0c786 and 461ab77 (seed 1, every share), all 51 points were hit. ``KillBetweenBeats`` and ``KillAfterSecondBeat`` are reached by ``core-cov-n1024`` alone, because the reorder buffer never kills an entry that owes its second beat or is done (``KillHeldForSecondBeat`` is that case on its side). A kill in those cycles can only come from the core testbench, which sends one as the interface specification allows. ``Full`` of the live-tag list is reached by ``live_tags`` in sets A and large.

Random initial state
--------------------

Every simulation in ``make ci`` starts the registers and memories of its design from random contents drawn from ``SEED``, so that a register that is read before it is reset or written gives a wrong result instead of an unknown that the checks may let pass. ``RANDOM_INIT=0`` turns this off, and ``TOP_RANDOM_INIT=0`` turns it off for the top-level runs under Verilator alone.

In the simulator, each test target names the modules that it drives (``random_start`` in the Makefile, for example ``cb_sched``, ``cb_rrec cb_quant`` or ``cb_top``), and every instance of them, with everything below, runs in two states from random values, RAM macro models included. The testbench stays in four states. A name that no source declares stops make, because the simulator would ignore it. The netlist runs (``netlist-sim``) name no module, so a netlist still starts from X. Under Verilator the whole model starts from random values, the testbench included (``--x-initial unique``, with ``+verilator+rand+reset+2`` and ``+verilator+seed+SEED`` at run time). The coverage builds of the top-level sets take the same options.

A reset that is low from time zero has no falling edge, so a register that starts from random contents keeps them up to the first clock edge in reset, where the hardware would have cleared it as soon as reset was low. The testbenches of ``cb_out``, ``cb_sched`` and ``cb_top`` therefore start with reset high and drop it 0.5 ns later, before the first clock edge. The top-level testbench drops the reset of its AXI peers at the same time. The reset tests still make their access in the first cycle after reset.

In ``cb_top`` the units take their reset from the synchronizer ``u_reset_sync``, whose output register starts from random contents too. Where it starts at 0, the units see no falling edge of their reset, and the simulator applies that reset only at their first clock edge. Before then their random outputs reach the checks that are not turned off by reset: the port checks of the testbench and of ``cb_top`` at the first edge, and the address check ``AddrInRange`` of the table store RAM at the first and the second edge in the large build. Read from the RTL (not traced in a waveform), the second edge is the first edge of a core whose clock gate started closed, because the core's registers see no clock edge before the gate opens, while its masked outputs are enabled from the first edge. The testbench therefore forces the synchronizer's register high from time zero to 0.25 ns, so that dropping the reset at 0.5 ns gives every register of the block a falling edge of its reset, as a reset at power-up does. No check was changed, and every check runs from the first clock edge. The netlist runs leave this step out, because the netlist has no register of that name and starts from X.

.. list-table::
   :header-rows: 1

   * - test
     - unit
     - failure in reset from random contents
     - status
   * - ``test-cb-out``
     - ``cb_out``
     - ``event output high in reset`` (``evt_job_done_o`` or ``evt_write_err_o``)
     - passes with the reset dropped after time zero
   * - ``test-cb-sched-small``, ``test-cb-sched-large``
     - ``cb_sched``
     - ``job queue not empty in reset``, ``busy or pending in reset``, and in the large build ``pair or record offered in reset``
     - passes with the reset dropped after time zero
   * - ``top-verilator`` (``smoke``), small build
     - ``cb_top``
     - ``a ready is high during reset or its synchronizer cycles``, ``a valid is high during reset or its synchronizer cycles``, ``NoReadyInReset``, ``NoValidInReset``, ``NoIrqInReset``
     - passes with the reset dropped after time zero and the synchronizer started high
   * - ``top-verilator`` (``smoke``), large build
     - ``cb_top``
     - ``AddrInRange`` of ``u_tbl.u_store`` at the first and the second edge, in a run whose port checks skipped the first edge
     - passes with the reset dropped after time zero and the synchronizer started high

With the reset dropped after time zero, every unit and harness simulation of ``make ci`` and ``core-test``, ``core-kill``, ``core-slice`` and ``core-saved`` passed from random contents at seeds 1, 2, 3 and 4 (``make test-cb-out SEED=N`` and so on, one target at a time). ``core-slice-icg``, ``core-agree-smoke`` and ``core-noise-smoke`` passed at seed 1, the only seed run. The top-level sets from random contents are given below (Top-level sets from random contents).

The top-level test ``rom_tables`` and the plan unit testbench also call the constant functions of ``cb_tbl``, ``cb_plan_frozen`` and ``cb_plan_info`` at run time and check the tables that they return against independent references. Those functions are in the exclusions all the same, so the figures count neither their lines nor these calls. The other uncovered lines are unreachable ``default`` arms of state machines and the failure arms of internal consistency checks.

``make plan-coverage`` builds the plan unit testbench under Verilator with the same coverage options, runs it once and writes the annotated sources and ``report.txt`` into ``build/plan/coverage``. It is not part of ``make ci``. The report keeps the exclusions of the plan's files and lists the cover points of the other units as missing. With N = 1024 plans in the test it gave ``cb_plan`` 99.7% of its lines and 99.2% of its branches at seed 1, in about five minutes, and only the ``default`` arm of the state machine was left.

Top-level sets from random contents
-----------------------------------

The three top-level CI sets were run once from random contents at seeds 1, 2 and 3 outside CI, on the testbench, RTL and makefiles of commit 06a94ac, at most two runs at a time on a shared machine. Each run is given under Verilator, as CI runs it, and in the simulator. The Verilator binaries were built by ``make top-verilator TOP_BUILD=small`` and ``TOP_BUILD=large``, which take the random-start options but not the coverage options, and were run with the tests and plusargs of ``top-cov-a``, ``top-cov-b`` and ``top-cov-large`` and the seed's ``+verilator+seed`` and ``+seed``. The simulator runs are ``make top-test-a``, ``top-test-b`` and ``top-large-test`` with ``SEED=N``, which start ``cb_top`` from random contents. A run passes when it exits with status 0, prints a PASS line for every test of its set and prints no error line. The times are wall-clock times on a machine that other jobs were loading, so they show only the size of each run. The test counts are those of the sets at that commit, which now hold 32, 25 and 40 tests.

.. list-table::
   :header-rows: 1

   * - set
     - seed 1
     - seed 2
     - seed 3
   * - ``TOP_TESTS_A`` (27 tests), small build, Verilator
     - pass, 516 s
     - pass, 288 s
     - pass, 223 s
   * - ``TOP_TESTS_B`` (22 tests, 6 random jobs), small build, Verilator
     - pass, 444 s
     - pass, 307 s
     - pass, 203 s
   * - ``TOP_TESTS_LARGE`` (29 tests, 6 random jobs), large build, Verilator
     - pass, 2,104 s
     - pass, 2,116 s
     - pass in two runs: the first was stopped after its first 21 tests had passed with no error line, and the other 8 tests then passed in a run of their own from random contents at the same seed, 401 s
   * - ``top-test-a``, simulator
     - pass, 64 s
     - pass, 73 s
     - pass, 58 s
   * - ``top-test-b``, simulator
     - pass, 44 s
     - pass, 96 s
     - pass, 73 s
   * - ``top-large-test``, simulator
     - pass, 470 s
     - pass, 349 s
     - pass, 402 s

Formal proofs
-------------

Four invariants are proved with SymbiYosys at small sizes, each on one unit inside a harness (``dv/formal/<name>/*_fv.sv``) that drives the unit as its neighbours may and checks it against its own bookkeeping. Yosys reads the RTL unchanged through ``read_slang``. Every proof starts from reset, and reset may be asserted again in any cycle.

.. list-table::
   :header-rows: 1

   * - proof
     - unit and size
     - mode
     - depth
   * - ``sort-paths2``, ``sort-paths4``
     - ``cb_path_sort`` with 2 or 4 paths, 16-bit metrics
     - k-induction
     - 5
   * - ``rob-prove``
     - ``cb_sched_rob`` with 2 cores and 4 entries
     - k-induction
     - 3
   * - ``tbl-prove``
     - ``cb_tbl`` with 2 cores and at most 3 snapshots in flight
     - k-induction
     - 3
   * - ``out-prove``, ``out-prove-ring1``, ``out-prove-ring4``, ``out-prove-ring32k``
     - ``cb_out`` with a ring of 8 slots, of 1 and 4 slots (downlink records only) and of 32,768 slots
     - k-induction
     - 3
   * - ``out-cover``
     - ``cb_out`` with a ring of 8 slots
     - cover
     - 36
   * - ``sort-cover``, ``rob-cover``, ``tbl-cover``
     - as above, sorter with 4 paths
     - cover
     - 6, 12 and 8

List sorter
   For any candidates and any list size L from 1 to the number of paths, two cycles later the sorter keeps min(L, valid candidates) slots. Each kept slot names a distinct valid candidate with its own metric, the slots are in strictly increasing order of (metric, 2p + b), and no dropped valid candidate goes ahead of a kept one. Together these fix the output.

Reorder buffer
   The harness allocates pairs in job and pair order, as the scheduler does. Jobs may carry deadlines and may be aborted in any cycle, also in the cycle of an allocation or of a result hand-over, and every pair of a job that has expired is allocated as skipped. Cores return one result to each live entry, in any order and from two cores in the same cycle, and may return status aborted once the entry's job has expired. Every record leaves in job and pair order with the context and result of its own allocation, so none is lost or duplicated and each pair yields exactly one record. The skipped records of a job are the tail of its records, and a result that arrived before the expiry, or in its cycle, leaves unchanged. ``kill_mask_o`` is set only for allocated entries of an expired job that wait for their result, from the cycle after the expiry until the result arrives. A record is never offered before its result has arrived and is offered in the cycle after its result arrives once it is the oldest. It leaves in any cycle in which ``rec_ready_i`` is high. A refused record stays offered and unchanged, also across an expiry, ``free_o``, ``pending_o``, ``waiting_o`` and ``probe_hit_o`` agree with the harness's shadow queue, and an allocation never lands on a live entry. Pairs may also be one-segment UCI codewords whose decoded results are handed over in one or two beats. The second beat is taken in the cycle after the first, a result without a payload is taken at once, each payload beat writes its own row, and the kill mask bit of an entry stays clear between its two beats, so an expiry after the first beat leaves the decoded record.

Table store reference counts
   The harness holds each snapshot taken at ``snap_take_i`` until a core releases it. A held pair can be ended in any cycle, as a kill ends it, and is then released once like a finished pair, also in the cycle of a take, a commit or another release. A release is counted in the next cycle, so the harness holds each released snapshot for one more cycle. Every bank's reference count equals the number of held snapshots that map the bank, the free-bank flag is set exactly when a bank is unmapped, not staged and held by no snapshot, a load never takes a bank that is mapped or held, and the store is never written in such a bank. Image reads are answered by a slave model with free data, response and timing.

Record writer
   A burst never writes a slot that the host has not read: from its address to its response, its last slot is at most 2^RING_SIZE slots past ``RING_RD``. ``RING_WR`` equals the acknowledged slot index, or the first slot of the UCI record that holds that index, so it moves only at a response and never past a record whose bursts are not all acknowledged. Bursts start at the issue index, cross neither the ring end nor a 4 KB boundary, and a burst that holds a slot of a UCI record holds no other record. The harness offers downlink and UCI records of every slot count, moves ``RING_RD`` forward by any amount up to ``RING_WR``, and changes the ring only while the unit is idle, as the register block does. ``dv/formal/README.rst`` lists every property.

The harnesses also carry invariants on the unit's internal state (``fv_inv_*``), which are proved along with the rest. The proofs leave out the following:

* The sorter at 8 paths, the size of the shipped decoder, because its proof did not finish within 20 minutes. Its properties are checked only in the harness simulation ``test-fv-sort-8``.
* The reorder buffer at more than 2 cores and 4 entries. The harness simulation also runs at 4 cores and 16 entries.
* The scheduler's side of an expiry. The harness skips every later pair of an expired job by itself, as the scheduler must, so that the scheduler does this is left to its own testbench. That a core ends a killed pair within 32 cycles and releases its snapshot exactly once is not proved either, because no core is in the harnesses.
* Table store counts above 3, because at most 3 snapshots are in flight. The 6-bit counts overflow only past 63 references.
* The table store contents, because the RAM macros are replaced by a model with free read data, and more than 2 cores.

Yosys takes only immediate assertions and single-expression ``assert property``, so each rule is written twice in the harness: as a proof property (``fv_*``) and as a concurrent SVA property with implications, delays and ``$past`` (``sva_*``). The harness simulations ``test-fv-sort-2``, ``test-fv-sort-4``, ``test-fv-sort-8``, ``test-fv-rob``, ``test-fv-rob-large`` and ``test-fv-tbl`` run both sets in the simulator under random stimulus with one reset in mid-traffic, and each fails when too few events reached its checks. The record writer's simulations ``test-fv-out``, ``test-fv-out-small`` and ``test-fv-out-large`` (rings of 8, 4 and 32 slots) do the same from a single reset at the start. They are part of ``make test``.

Every proof property (``fv_*``, with the invariants ``fv_inv_*``) is a clocked ``assert property`` outside the ``ifdef FORMAL`` blocks of its harness, so the simulator also runs each one as a concurrent assertion in the harness simulations, next to the ``sva_*`` twins. Only the reset assumption (``fv_reset_start``) and the cover statements are left to the proofs. Every proof property has a twin except ``fv_last`` of the reorder buffer and the ``fv_inv_*`` invariants.

``make formal`` runs every harness simulation and every proof, and is part of ``make ci``. It prints the result, mode, depth and run time of each proof. The depth is the induction depth of a proof and the bound of a cover run. A proof that fails, ends undecided or runs longer than ``FORMAL_TIMEOUT`` (1,500 s), after which it is stopped, fails the target. In the measured CI run (Make targets) every proof passed, ``sort-paths2`` in 3 s, ``sort-paths4`` in 105 s, ``rob-prove`` in 306 s and ``tbl-prove`` in 372 s, and the cover runs in 2 s, 7 s and 31 s. ``make formal-tbl-prove`` runs one proof alone. Logs and counterexample traces are kept in ``build/formal/<name>``.

Model sweeps
------------

``cb_sweep`` (``dv/sweep``) measures the accuracy, early-termination and false-alarm targets on the models alone. It links the bit-exact and the floating-point model and encodes its own frames, and ``check_frames.py`` first checks its rate-matched bits against the frame generator. Frames are QPSK over AWGN, Es/N0 is the SNR axis, and both decoders run at L = 8 with the same RNTI list. The bit-exact model gets the LLRs times 8, rounded and saturated to 8 bits, and picks its set from the committed boundaries. A block error is a wrong payload, a failed CRC or the wrong RNTI. The 1 % point of a curve is interpolated on log BLER between the two SNR points around it.

The bit-exact model has no clock, so ``cb_sweep`` estimates the cycles of a decode from the node schedule (672 cycles for a full decode at N = 512, K = 164, L = 8). The early-termination share that the requirements name is the one that the core testbench measures.

.. list-table::
   :header-rows: 1

   * - target
     - run
     - fails when
     - in ``make ci``
   * - ``sweep-smoke``
     - encoder check, 300 accuracy frames a point at level 8, A = 140, 2,000 noise-only frames at level 8, A = 12, Es/N0 0 dB, a 200-frame loss split and a 200-frame calibration run
     - the encoder differs from the generator, a run does not complete, or the calibration run exceeds an allowance. A missed target is printed only
     - yes
   * - ``sweep-accuracy``
     - ``SWEEP_FRAMES`` (20,000) frames a point for levels 2, 4 and 8 at A = 12 and 140, 4-bit and 3-bit sets
     - a gap exceeds 0.3 dB (4-bit) or 0.7 dB (3-bit), or a curve does not cross 1 %
     - no
   * - ``sweep-noise``
     - ``SWEEP_NOISE_FRAMES`` (20,000) noise-only candidates a code at its float 1 % point, 8 RNTIs
     - the estimated share exceeds 40 %
     - no
   * - ``sweep-falsealarm``
     - ``SWEEP_ALARM_FRAMES`` (200,000) noise-only candidates a code through both decoders, 8 RNTIs
     - the bit-exact model has more than 1.5 times the float decoder's false alarms, or the share exceeds 40 %
     - no
   * - ``sweep-calibrate``
     - calibrates the boundaries, stop bits and thresholds C1 to C3 and regenerates the table images
     - a run does not complete or exceeds its allowance
     - no

Mutants
-------

``scripts/mutants.py`` keeps one-line RTL faults in ``dv/mutants/table.tsv``, each with its old and new text and the test that must catch it. The first draw gave 30 rows, 15 in control logic and 15 in the datapath. ``mutants.py draw`` shuffles the logic lines of ``rtl/top``, ``rtl/front`` and ``rtl/core`` once with ``shuf`` on a seeded stream, and gives each drawn line the first operator of a fixed list that applies (relational flip, logical swap, condition inversion, constant off by one, bit flip, operator swap). A line whose mutant does not compile in both builds is skipped. Later draws only add rows, and a row leaves the table only when its line is gone or it no longer builds. A draw can be kept to chosen files (``--paths``) and to the lines new or changed since a revision (``--since``). Rows m32 to m41 were drawn that way with seed 2, five control and five datapath, from the lines of the abort, owed-fill and drain logic in ``cb_sched``, ``cb_sched_rob``, ``cb_sched_claim``, ``cb_sched_live``, ``cb_sched_stage``, ``cb_llr_in``, ``cb_csr``, ``cb_core`` and ``cb_core_slice`` changed since the commit that specified that logic. The core slice rows are checked by ``core-slice``. Rows m48 to m61 were drawn with seed 3, six control and six datapath, from the lines of ``cb_rrec``, ``cb_rrec_walk``, ``cb_quant``, the ``cb_plan`` and ``cb_path`` files and ``cb_core`` that changed for UCI segments since the commit that added the UCI types to the shared package. The lines of m49, m50 and then m60 were rewritten soon after they were drawn, so those rows left the table and m60, m61 and m62 were drawn in their place. Of these rows, m51, m52, m54, m59 and m61 were run when they were drawn and killed, and m62 survived and was proved equivalent. Rows m63 to m74 were drawn with seed 4, six control and six datapath, from the lines of ``cb_csr``, ``cb_out``, ``cb_sched``, ``cb_sched_rob``, ``cb_sched_stage`` and ``cb_sched_uci`` changed for UCI jobs since release 1.0. None of them fell on ``cb_csr``. Rows m75 to m91 were drawn for version 1.2 in three draws. Seed 5 drew five control and five datapath rows (m75 to m84) from the lines of ``rtl/front``, ``rtl/core`` and ``rtl/top`` that changed for N = 1,024 since version 1.1 (commit ab016c5). Seed 6 drew three control and three datapath rows (m85 to m90) from the lines of ``cb_rrec_walk``, ``cb_quant`` and ``cb_path_crc`` changed since the seed 3 draw, which hold the rework of the deinterleaver walk, the quantizer's boundary products and the path CRC. All six fell on the walk, which holds 38 of the 48 candidate lines, against 2 in the quantizer and 10 in the path CRC. Seed 7 drew from the lines of ``cb_csr`` changed since release 1.0. Only four of them are candidates, none of them control, so it added one datapath row (m91) and no control row. The 17 new rows are eight control and nine datapath. Because the seed 6 draw put no row on the quantizer's boundary products or the path CRC, two more draws took those files one at a time, over the same lines (changed since the seed 3 draw). Seed 8 drew from ``cb_quant``, where m78 already holds one of the two candidate lines and the other is a datapath line, and added m92. Seed 9 drew two rows from ``cb_path_crc``, m93 in the datapath and m94 on the file's only control candidate line. Seed 10 drew one datapath and one control row (m95 and m96) from the lines of ``cb_tbl`` changed since commit 839f78d, which hold the registered release and the count trees. m95 turns an addition of the count tree into a subtraction and m96 inverts the valid bit of the registered release. Both were killed by ``top-test`` when they were drawn, through the assertion ``release_no_underflow``. Seed 12 drew from the lines of ``cb_out`` changed since commit 4ee6475, the lines of the burst window output ``burst_active_o`` that ``STATUS.IDLE`` follows. Its assignment is the only candidate line, because the port and the window checks are not logic lines, so the draw gave one control row (m98) and no datapath row. The idle line of ``cb_top`` changed with it but was not drawn. Three rows were written on it by hand instead (m99 to m101), each a wrong form of the line that a designer could write. m99 takes the record writer's busy flag ``out_busy``, which also feeds ``STATUS`` bit 10, in place of its burst window. m100 leaves out the table read (``dma_active``). m101 takes the table loader's busy flag ``load_busy`` (``STATUS`` bit 8) in place of the table read. Their operators, ``signal`` for one signal in place of another and ``term`` for a term left out, are not in the list of the draw.

A row finds its line by its old text. The table's line number is taken when that line holds the text, and otherwise the nearest line with the same text, so a row whose line number has fallen behind can land on another line with the same text. When you change an RTL file, move the line numbers of its rows to the lines they were drawn on. Two rows had moved that way by version 1.1. m29 was drawn on the boundary shadow arm of the register block's write check, but its line number had come as close to the owed-clear arm, which has the same text, and it ran there. The formatter had aligned the line of m28, the clear of ``evt_loaded_o`` in every cycle out of reset, so its old text named only the reset arm, and it ran there. m29 now names its own line again, and m28 was redrawn on its aligned line with the same bit flip. A note in the waiver column that begins with ``redrawn:`` says why a row's text changed. It is not a waiver and excuses no survivor. Every row now names the line that holds its text, traced from the commit that last set the row's line through every later change of its file. The later rework of the deinterleaver walk, the quantizer's boundary products and the path CRC, and the UCI cover points, changed no row's drawn line, so no other row was redrawn and none left the table. Version 1.2 moved the lines of 31 rows. Each was traced from its version 1.1 line through the change of its file and keeps its mutation on its present line, and the controls of m41 and m68 moved with their lines. The N = 1,024 core dropped ``fe_invalid_q`` from ``cb_core``, so the lines of m51 (the plan drop on a retire) and m59 (the reset of ``fe_invalid_q``) are gone and both rows left the table. Every other row still builds.

``make mutants`` first runs each named test on an unchanged copy of the RTL, then applies each row to a copy of its own and runs its test there, with a timeout of ten times the baseline run and at least 60 s. It runs ``MUTANT_JOBS`` (3) rows at a time, never two rows of the same test, because the runs of one test share their build folder. A row whose test fails while compiling its own model (a compiler error or crash in the log) gets the status ``build-error``, which is no kill, so the check fails on it. It fails on a row that is not killed and has no waiver, and on more than two waivers. A row marked equivalent or known issue is not counted as a waiver. Every unit with rows is in CI except ``cb_top``, whose rows run only in ``make mutants-all``. Rows of ``cb_csr`` drawn from version 1.2 on are checked by the register block's own test (``test-cb-csr-small``). m91 survived ``top-test``, which never writes the smallest ring size that a live UCI job allows, and the unit test kills it in about a second.

``mutants.py prove ID`` proves a survivor equivalent to the original. A row with a planted control in ``dv/formal/mutants/controls.tsv`` is proved in a miter of its module: m37 in ``cb_core_slice``, m41 in ``cb_sched``, m64 in ``cb_out`` and m68 in ``cb_sched_uci``. There the original and the mutated module run side by side from reset, with the blocks around the mutated register cut to free outputs shared by both copies, and their outputs and the inputs of every cut block are compared in every cycle. The proofs are unbounded. ``mutants.py prove ID --control`` runs the same miter on the control, a planted change of the same register, which it must report as a difference. The scope, clock model, cut points and engine of each miter are given in its row's note in the table. Other rows are compared whole with eqy. ``make mutants-prove`` runs, outside CI, the four miter proofs with their controls and the eqy proofs of m09, m25, m62 and m63 with one job each. A miter proof is stopped after 1,200 s (m41 after 2,700 s) and an eqy proof after 2,400 s, and a proof that is stopped fails the target.

The scheduler miter reads the model of the reorder buffer's register-file macro, which the large build's parameters need, compares ``rec_uci_o`` and holds the reorder buffer's UCI flags equal in both copies, without which its induction fails at the small build. The payload read port is tied off and ``pay_data_o`` is not compared, so the proof of m41 does not cover the UCI payload path.

The table has 93 rows. On the version 1.2 RTL, ``make mutants`` gave rows m01 to m91 the status below, and the miter proofs were run again where their modules had changed. Rows m92 to m94 were committed before they ran and were then run alone (``mutants.py run --ids``), one row at a time. Rows m95 and m96 ran with the other ``cb_tbl`` row, m28, on commit f95cc14 (``mutants.py run --units cb_tbl --jobs 2``), and all three were killed. Row m97 was drawn with seed 11 from the lines of ``cb_rrec_walk`` changed since commit d064e5a, which hold the pairwise sum of the merged lanes and offered no control line, and ``test-cb-front`` killed it in 9 s (``mutants.py run --ids m97``). Row m98 flips the state test of ``burst_active_o``, and ``test-cb-out`` killed it in 2 s (``mutants.py run --ids m98``) through its every-cycle comparison of the window with the write slave's open bursts and the assertions ``NoBurstOutsideWindow`` and ``WindowClosesAtResponse``. The other eleven ``cb_out`` rows ran again on commit 54d5ef5 (``mutants.py run --units cb_out``), and each kept its status.

.. list-table::
   :header-rows: 1

   * - outcome
     - rows
   * - killed
     - 82
   * - proved equivalent by eqy
     - m09 (node size at level 5), m25 (ring space at ``used`` equal to ``ring_size``), m62 (push count cast one bit wider in the UCI walk's buffer fill), m63 (next slot count cast one bit wider in the ring-stall limit)
   * - proved equivalent in a miter
     - m37 (reset value of ``wake_ack_q`` in ``cb_core_slice``, by PDR with ``cb_core`` cut and both clocks modelled), m41 (reset value of ``pair_expired_q`` in ``cb_sched``, by k-induction at depth 3 in both builds, with the reorder buffer kept and the staging, claim, live-tag and candidate-RAM blocks cut), m64 (reset value of ``burst_uci_q`` in ``cb_out``, by k-induction at depth 3), m68 (reset value of ``inflight_second_q`` in ``cb_sched_uci``, by PDR). Each reset value is overwritten before the logic reads it.
   * - waived
     - m30 (the reset value of ``force_set_q`` is overwritten at every start before it is read), m45 (``front_lock_q`` is read only with ``front_valid_q``, which resets to 0)
   * - survivor, listed as a known issue
     - m86 (the room of the column after a double step in the deinterleaver walk, one short)

All three new rows were killed by their unit tests. m92 subtracts the high part of a boundary product in the quantizer, and ``test-cb-front`` failed its quantized index and table copy checks (18 s). m93 takes the CRC feedback from one register below the top, and ``test-cb-dec`` lost its noiseless CRC11 codewords (14 s). m94 lets a CRC lane update without its valid, and ``test-cb-dec`` lost its parity-check codewords (14 s).

Rows m99 to m101 run ``top-idle-test``, which builds the small testbench under Verilator from the mutated copy of the RTL and runs ``idle_stop``, ``idle_ring`` and ``idle_flight``. The three rows ran with ``mutants.py run --ids "m99 m100 m101" --jobs 2`` and one compile job each (``TOP_VERILATOR_JOBS=1``), and all three were killed. m101 was killed in 498 s by ``idle_flight``, whose table load waits under ``STOP`` with no read outstanding. There the mutant's ``IDLE`` read 0 past the bound and fell back to 0 under ``STOP``, because ``load_busy`` stays high from a ``TBL_LOAD`` write until the image check ends. In that run m99 and m100 ran at the same time in the shared build folder and their compiles failed, which the script then counted as kills. They were run again on commit 8c2baf2, one at a time as the script now runs them and with the build-error rule above, with two compile jobs (``TOP_VERILATOR_JOBS=2``). m99 was killed in 309 s. Its ``IDLE`` stayed 0 under ``STOP`` while records waited, and all three tests failed. m100 was killed in 244 s by the assertion ``IdleNoRead`` of ``cb_top``, which failed from the table loads at the start of the first test, before ``STOP`` was set.

The baseline of ``top-idle-test`` took 568 s with one compile job and 237 s with two, almost all of it the compile, and a row 244 to 498 s. That is too long for CI, so ``cb_top`` is not in ``MUTANT_UNITS`` and rows m99 to m101 run only in ``make mutants-all``. ``cb_top`` in ``MUTANT_UNITS`` would bring in these three rows and no other.

m86 survives because it is equivalent on every legal segment, as far as analysis and a model of the walk show, but it has no proof. In a double step the walk passes over a whole column that ends inside the group. After each double step every later room of the mutant is one shorter, so the mutant can only reject the last LLRs of the segment, from index E_r - 1 down. A double step needs a next column of at most seven LLRs, because the present column still holds a lane of the group. For E_r of 67 or more the triangle's side T is at least 12 and its last filled row is row 7 or later, so every column up to the one that holds LLR E_r - 1 holds at least eight LLRs and the first double step comes after that column. ``dv/mutants/walk_rooms.py`` (``make mutants-walk-rooms``, about a minute) covers what this argument leaves open, the later double steps and E_r from 32 to 66. It models the walk's registers and checks as the RTL sets them and compares every group of the original and the mutant for each E_r from 32 to 8,192. Every group is the same, and the original walk takes each LLR exactly once. The model was checked by hand against a Verilator build of the walk alone, original and mutant, which took every E_r from 32 to 1,023 at N = 1,024 with shortening and its LLRs as fast as the buffer allowed. Every group of both matched the model's. Below 32, which the walk's input check ``SegmentLengthInRange`` rejects, the groups of E_r = 22 differ. A sweep of every E_r from 32 to 300 through ``test-cb-front`` also left the mutant alive, so no legal test can kill it.

The miter ``dv/formal/mutants/cb_rrec_walk.sby`` holds the walk's input checks as assumptions and reports its control as a difference in 38 s, but PDR left the proof undecided after 1,500 s. With the engine changed to k-induction (smtbmc with yices, depth 20) and no helper invariant, the induction step failed in 61 s on a state that no reset reaches, because nothing in the miter ties the walk's position and rooms to E_r. An inductive helper would have to bound the rooms of every later column against the LLRs still ahead. Such helpers were written, tying the walk's position, rooms and ``left_q`` to E_r and bounding the mutant's room lag by the margin of the last entry of each later column, and they hold in the model for every E_r from 32 to 8,192. The solvers did not decide their induction step (k-induction with bitwuzla, stopped after 20 and 30 minutes, and the invariant on ``left_q`` alone with the others assumed, stopped after 300 s to 400 s with bitwuzla, yices and PDR), so they are not in the miter. m86 is therefore not in ``MUTANT_PROOFS``. It is listed in the README's known issues, which lets ``make mutants`` pass, and it must be proved or redrawn before the release.

.. list-table::
   :header-rows: 1

   * - proof on the version 1.2 RTL
     - result
   * - m37 proof and control
     - equivalent in 1 s, control difference found in 1 s
   * - m41 proof at the small build and control
     - equivalent in 31 s, control difference found in 8 s
   * - m41 proof at the large build
     - equivalent in 1,670 s
   * - m64 proof and control
     - equivalent in 18 s, control difference found in 4 s
   * - m68 proof and control
     - equivalent in 8 s, control difference found in 2 s
   * - m09, m25, m62 and m63 (eqy, one job)
     - equivalent in 362 s, 601 s, 442 s and 486 s
   * - m86 proof and control
     - undecided after 1,500 s, control difference found in 38 s. k-induction at depth 20 without a helper invariant failed its induction step in 61 s.

The whole ``make mutants-prove`` passed on commit cea3b69 in 32 minutes 15 seconds under ``make -j2`` (2,773 s of processor time), and the times in the table above, except those of m86, are from that run. The pairwise sum of the deinterleaver walk changed ``cb_rrec_walk`` after that run, so ``mutants.py prove m62`` was run again on the RTL of commit f799c76, which holds it, and proved m62 equivalent in 637 s. The record writer gained its burst window output after that run, so the proofs of its rows were run again on the RTL of commit 214f2c4: ``make mutants-prove-m64`` proved m64 equivalent in its miter in 60 s, ``make mutants-control-m64`` found its control in 10 s, and ``make mutants-prove-m25`` and ``make mutants-prove-m63`` proved those rows with eqy in 841 s and 846 s. No other proof covers a module that changed after cea3b69. The large-build proof of m41 ran beside the other proofs for most of it. An earlier run of the four miter proofs alone, one at a time on commit 839f78d, passed in 32 minutes 22 seconds, with the large-build proof of m41 in 1,843 s.

``make mutants`` took 15 minutes 18 seconds on the 83 rows with two rows at a time (``MUTANT_JOBS=2``, 1,823 s of processor time), while other jobs held the 8-core machine at a load average of about 20. The ``top-test`` baseline took 170 s, and the longest rows were the ``core-slice`` rows (m33 and m37, 98 s and 66 s) and the two ``top-test`` rows (m28 and m29, 79 s and 96 s). The first run on the 83 rows, with m91 still on ``top-test`` (142 s), took 13 minutes 38 seconds at a lower load. CI runs three rows at a time. On version 1.1 the 68 rows took 18 minutes 46 seconds with three rows at a time on a more heavily loaded machine. The large-build proof of m41 took 1,843 s on version 1.1, beyond the 1,200 s limit that ``make mutants-prove`` gives other proofs, which is listed in the README's known issues.

The LLR ingest test fails after 100,000 cycles of a wait on ``tready`` or on an active fill and counts the loop steps of its random owed run, so that a mutant that stalls the unit (m32, m34 and m39) is killed and not timed out. The core slice test fails when a core leaves ``StWaking`` after fewer than two cycles, which kills m33. The file-list rewrite for copied RTL leaves define lines alone, so that ``core-slice`` runs on a mutant.

Make targets
------------

``make ci`` runs ``rom``, ``format``, ``lint``, ``elab``, ``coverage``, ``formal`` and ``test``. Under ``make -j`` the longest chains start first, in this order: the large coverage build with the shares of its set, the small coverage build with the shares of sets A and B, ``mutants``, the proofs ``tbl-prove`` and ``rob-prove``, and ``core-slice-icg``. ``test`` runs every target marked yes below, the mutants included. No simulation runs twice in one ``make ci``: the harness simulations belong to both ``formal`` and ``test``, and the top-level CI sets run once, under Verilator, for ``test`` and ``coverage`` alike. The pair sequences of ``core-test`` and ``core-n1024`` run twice, in the simulator and under Verilator for ``core-cov``. Only the baseline runs of the mutants (Mutants) repeat tests on an unchanged copy of the RTL. The DPI code of each unit and core testbench (its own C++ file with the bit-exact model) is built once into a shared library in ``build/dpi``, which every run of that testbench loads, instead of being compiled again by the simulator on every run. The ``.ci/run`` script installs py3gpp 0.6.0, NumPy and SciPy, prints the tool versions and runs ``make ci`` on as many jobs as there are cores, at most four.

On a clean clone of commit 1372754 with an empty home folder and nothing else running on the 8-core machine, ``.ci/run`` passed in 23 minutes 22 seconds on four jobs (1,397 s for ``make ci``, 120 minutes of processor time), with the top-level sets from random contents and the shares described above. The time pinned to two cores has not been measured on this layout. With 120 minutes of processor time it cannot come under an hour. On version 1.2, the landed commit e0abe6b passed in 1,212 s on four jobs of the idle machine, and commit 6349d23, with the registered release, the pairwise walk sum and the two new table tests, passed in 1,132 s on four jobs of the idle machine (1,464 s for the same tests on 461ab77 beside a synthesis of the large build and a netlist simulation). Earlier, before the shares, ``.ci/run`` took 50 minutes 47 seconds on four jobs (commit b3a5ba2) and 70 minutes 30 seconds pinned to two cores (commit 5325046), the two runs side by side, with ``top-cov-large`` as the long pole.

``make -j4 ci`` on commit 8c3a3c8 (seed 1, top-level runs from zero contents), on an empty build folder, passed in 66 minutes 41 seconds with 113 minutes of processor time. Other jobs held the 8-core machine at a load average of 12 to 25 throughout, so that time is no measure of CI on an idle machine. The processor times of the longest jobs are in the table below. The large build took 16 minutes in Verilator and 32 minutes to compile, mostly on a single job while short tests held the other slots, so the coverage builds now compile on jobs of their own. Note also that make starts a target whose prerequisites finish during its pass over the targets only on its next pass, so in that run the small shares started 8 minutes after their build and ``core-slice-icg`` 14 minutes after its pair sequence, once every short test had been started. The run on an idle machine is given above.

.. list-table::
   :header-rows: 1

   * - job
     - processor time
   * - large coverage build (Verilator, then compile)
     - 262 s, then 1,155 s
   * - small coverage build (Verilator, then compile)
     - 75 s, then 415 s
   * - ``top-cov-large``, 7 shares
     - 68 s to 228 s each, 1,360 s in all
   * - ``top-cov-a`` and ``top-cov-b``, 3 shares each
     - 41 s to 144 s each, 491 s in all
   * - ``mutants`` (two processes)
     - 1,216 s
   * - ``formal-tbl-prove``, ``formal-rob-prove``, ``formal-sort-paths4``
     - 391 s, 316 s, 95 s
   * - ``core-slice-icg`` (two threads)
     - 269 s
   * - merge and report of ``coverage``
     - 4 s

.. list-table::
   :header-rows: 1

   * - target
     - checks
     - in ``make ci``
   * - ``rom``
     - the ROM package regenerates identically from py3gpp
     - yes
   * - ``format``
     - every RTL file is as Verible formats it
     - yes
   * - ``lint``
     - Verilator ``-Wall`` and slang on the small and the large build, waivers in ``rtl/lint/verilator.vlt``
     - yes
   * - ``elab``
     - synthesis lint of both builds: no latch, combinational loop, undriven or multiply driven net
     - yes
   * - ``model-test``
     - model tables against py3gpp, then the model's code construction and rate recovery against the frame generator, set choice, 1,000 high-SNR frames, extreme and noise-only candidates, checkpoints, job records and the committed sets. UCI segments are checked against a Python reference encoder and list decoder, at N = 1,024 on parameters worked from 38.212 (K_r = 65 and 1,023, E_r of 512, 513, 576 and 577, K_r/E_r at 9/16, both segments of A = 1,013, 1,705 and 1,706), sums of eight saturated LLRs at E_r = 8,192, 30 frames against the reference decoder with random tables and whole records
     - yes
   * - ``gen-check``
     - frame generator against py3gpp encoding, info set, CRC, code lengths, rate matching and recovery, and its UCI encoding against worked cases and an SC decoder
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
   * - ``test-pnr-check``
     - the layout sign-off check (``syn/pnr_check.py``) on small hand-made report sets in ``dv/tests/cases/pnr_check``. The good set must pass and every other set must fail, among them a negative or unparsable slack at either corner, a missing recovery and removal line, a worst setup or hold slack larger than the recovery or removal slack, unrouted nets, DRC violations, a missing report and any equivalence result but a lone pass. A summary over several units must fail when one of them failed.
     - yes
   * - ``test-cb-ram``, ``test-cb-out``, ``test-cb-out-small``, ``test-cb-csr-small``, ``test-cb-csr-large``, ``test-cb-llr-in-small``, ``test-cb-llr-in-large``, ``test-cb-llr-in-evict``, ``test-cb-sched-small``, ``test-cb-sched-large``, ``test-cb-plan``, ``test-cb-front``, ``test-cb-pe``, ``test-cb-path-sort``, ``test-cb-path-mem``, ``test-cb-path-uci``, ``test-cb-dec``
     - the unit testbenches
     - yes
   * - ``test-fv-sort-2``, ``test-fv-sort-4``, ``test-fv-sort-8``, ``test-fv-rob``, ``test-fv-rob-large``, ``test-fv-tbl``, ``test-fv-out``, ``test-fv-out-small``, ``test-fv-out-large``
     - the proof harnesses in the simulator
     - yes
   * - ``core-test``, ``core-saved``
     - the core testbench on a sequence of about 300 DCI and PBCH pairs (``CORE_PAIRS``) followed by the UCI phases (``CORE_UCI_PAIRS``), and on the saved sequences
     - yes
   * - ``core-kill``, ``core-slice``
     - the same sequence with 35 % of the pairs killed, and through the core slice with drains, wake-ups and resets
     - yes
   * - ``core-n1024``
     - the short N = 1,024 sequence with the two-beat hand-over plans, described under Segments at N = 1,024
     - yes
   * - ``core-slice-icg``
     - the ``core-slice`` test with the synthesis view of the clock-gate wrapper and the PDK's own model of its cell
     - yes
   * - ``core-agree-smoke``
     - the core testbench on 50 AWGN frames at each of the 12 accuracy points and 50 codewords at each of the three UCI codes of ``make sweep-uci`` (``CORE_AGREE_UCI_SMOKE_POINTS``: A = 16 and A = 200 with the ib4 sets, the two-segment code A = 401 with the ib3 sets)
     - yes
   * - ``core-noise-smoke``
     - the core testbench on 18 noiseless and 60 noise-only candidates at level 8, A = 140, L = 8, with the committed ib4 sets, reporting the noise-only cycle share
     - yes
   * - ``core-checkpoint``
     - the core testbench on 200 noise-only candidates of code class 2 for each of the committed ib4 and ib3 families (``CORE_CHECKPOINT_PAIRS``), described under Core testbench
     - yes
   * - ``top-cov-a``, ``top-cov-b``, ``top-cov-large``, ``top-cov-uci``, ``top-cov-ucilarge``
     - the top-level CI sets of both builds under Verilator with coverage, each in several shares
     - yes
   * - ``core-cov``, ``core-cov-test``, ``core-cov-n1024``
     - the pair sequences of ``core-test`` and ``core-n1024`` under Verilator with coverage, one run each
     - yes
   * - ``coverage``
     - the shares of the five sets above and ``core-cov``, then the line, branch and cover point report
     - yes
   * - ``formal``
     - the proofs and their harness simulations
     - yes
   * - ``test-cb-regs``
     - compiles the register header with every warning as an error, checks the image layout (no overlap, tail block ending at bit 864, CRC word clear), field access and code classes against the interface specification and the decoder algorithm document, and reads every field of the committed images through the header, comparing each with the table generator's image reader
     - yes
   * - ``sweep-smoke``
     - short runs of the model sweeps
     - yes
   * - ``mutants``
     - every row of the mutant table whose unit is in CI (90 of the 93 rows, all but the three of ``cb_top``)
     - yes
   * - ``core-long``
     - 3,000 pairs on each of four seeds, with gather and table latencies of 1 to 3
     - no
   * - ``core-dry``
     - prints the model's expected result of every pair of the ``core-test`` sequence (or of ``CORE_DRY_CASES``) without the simulator, and the pairs per code, so that you can check a new sequence before the RTL runs it
     - no
   * - ``core-uci-measure``
     - decoder cycles at L = 8 of UCI codes at N = 64, 256 and 512 and of the DCI code at N = 512, K = 164, and the front end's LLRs a cycle, described under UCI segments. It fails when the DCI decode takes other than 579 cycles.
     - no
   * - ``core-n1024-long``
     - the full N = 1,024 sequence, once as it is and once with 35 % of the pairs killed
     - no
   * - ``core-n1024-measure``
     - decoder cycles at L = 8 of N = 1,024 segments with K_r = 65, 211 (E_r = 8,192), 511, 864 and 1,023, the front end's LLRs a cycle, and the start gap behind a DCI decode
     - no
   * - ``core-stop-time``
     - one job of 12 full decodes at level 4, K = 164, L = 8 (``CORE_STOP_TIME_PAIRS``), alone and with a stopped pair after each decode, with every grant and the result port always ready. It prints the cycles from the first pair in to the last result out of both jobs and fails if the stopped pairs add any.
     - no
   * - ``core-agree``
     - 2,000 AWGN frames at each of the 12 accuracy points (levels 2, 4 and 8 at A = 12 and 140, 4-bit and 3-bit sets), and 2,000 codewords at each of 12 UCI points (``CORE_AGREE_UCI_POINTS``): the three codes of ``make sweep-uci`` (A = 16 and E = 72, a parity-check code at N = 64; A = 200 and E = 500, CRC11 at N = 512; A = 401 and E = 1,151, two segments at N = 512, each counted on its own) and the three codes of ``make sweep-uci-1024`` (``CORE_AGREE_N1024_POINTS``: A = 54 and E = 1,024, K_r = 65; A = 489 and E = 1,000, K_r = 500; A = 1,706 and E = 2,048, both segments with K_r = 864), each with the ib4 and the ib3 sets at the model's 1% point of that code and set, every result compared with the model. With the three ib4 points at N = 1,024 alone (``make core-agree CORE_AGREE_POINTS= CORE_AGREE_UCI_POINTS='$(CORE_AGREE_N1024_POINTS)' CORE_AGREE_JOBS=1``, while that list held only them, 489 s on a busy machine) it found 0 mismatches in 8,000 segments on commit b0773c1, with block errors of 17 and 20 in 2,000 at A = 54 and A = 489 and of 9 and 10 at the two segments of A = 1,706, model and RTL alike. The A = 1,706 point ran at 6.10 dB, and an earlier run at 6.00 dB also gave 0 mismatches (16 and 17 block errors). With the three ib3 points at N = 1,024 alone (``make core-agree CORE_AGREE_POINTS= CORE_AGREE_UCI_POINTS='54/1024/3/-7.15 489/1000/3/2.15 1706/2048/3/6.20' CORE_AGREE_JOBS=2``, 215 s on a busy machine) it found 0 mismatches in 8,000 segments on commit f45b693, with block errors of 14 and 12 in 2,000 at A = 54 and A = 489 and of 6 and 10 at the two segments of A = 1,706, model and RTL alike. It found 0 mismatches in 24,000 frames at seed 1, again on the images calibrated over every K bucket (commit e2bccbe, ``CORE_AGREE_JOBS=2``, 767 s), and on the images without checkpoint thresholds (commit 85097ec, ``CORE_AGREE_JOBS=3``, 290 s). With the UCI points it found 0 mismatches in 24,000 DCI frames and 8,000 UCI segments (commit 240e199, ``CORE_AGREE_JOBS=2``, 852 s), though the three UCI simulations failed on a path unit assertion, described under UCI segments. On commit bb82e24 the three UCI simulations passed with the same 8,000 results (block errors at the four segments 18, 27, 28 and 15 of 2,000, model and RTL alike). On commit 2ce3631 the six UCI simulations (``make core-agree CORE_AGREE_POINTS= CORE_AGREE_JOBS=1``, which leaves out the DCI points, 528 s) found 0 mismatches in 16,000 segments, with block errors of 21, 16, 11 and 5 (ib4) and 23, 19, 6 and 11 (ib3) in 2,000 at the segments of A = 16, A = 200 and the two of A = 401, model and RTL alike. The DCI points were not run again on that commit.
     - no
   * - ``core-noise``
     - the same at levels 4 and 8, A = 140, with 300 noise-only candidates each (``CORE_NOISE_PAIRS``) on the ib4 and on the ib3 sets, one simulation a code and family, ``CORE_NOISE_JOBS`` (2) at once. A share above 40 % is reported, and only a mismatch or a failed run fails. With 2,000 candidates a code (``make core-noise CORE_NOISE_PAIRS=2000``, seed 1, on the images of commit be619b6, 52 s on two jobs) the noise-only decodes took 1 % of a full decode at level 4 and 12 % at level 8 with both families, every result equal to the model.
     - no
   * - ``top-test``, ``top-large-test``, ``top-smoke``, ``top-long``, ``top-large-throughput``
     - the top-level sets above in the simulator
     - no
   * - ``top-planted``
     - every deliberate test bug of the port checks is caught by its check
     - no
   * - ``core-verilator``, ``top-verilator``
     - the core and top-level testbenches built with Verilator, without coverage
     - no
   * - ``top-idle-test``
     - ``idle_stop``, ``idle_ring`` and ``idle_flight`` on the small build under Verilator, built from the RTL under ``RTL_ROOT``, the test of mutants m99 to m101
     - no
   * - ``sweep-accuracy``, ``sweep-noise``, ``sweep-falsealarm``, ``sweep-calibrate``
     - the model sweeps
     - no
   * - ``mutants-all``
     - every row of the mutant table, whatever its unit, the ``cb_top`` rows m99 to m101 included
     - no
   * - ``mutants-prove``
     - the miter proofs of m37, m41, m64 and m68 and their controls, and the eqy proofs of m09, m25, m62 and m63
     - no
   * - ``mutants-walk-rooms``
     - the walk groups of m86 against the original in a model of the walk, for every E_r from 32 to 8,192
     - no
   * - ``synth``
     - synthesis of one unit or build with area and timing reports
     - no
   * - ``netlist-sim``, ``netlist-sim-build``, ``netlist-sim-long``, ``netlist-sim-fault``
     - top-level tests on the synthesized netlists of both builds (``smoke``, ``dci``, ``reset``, ``regs``, ``uci_alone``, ``uci_reset`` and ``uci_long`` on the small build, and ``smoke``, ``reset``, ``regs``, ``uci_segments``, ``uci_reset`` and ``uci_long`` on the large one), from X, with the control outputs checked after every reset, the two small CI sets on one netlist, and a planted reset fault in a copy of the netlist that the check must find
     - no
   * - ``pnr``
     - synthesis, layout and equivalence of the routed netlist, unit by unit
     - no

Running one test
----------------

Every simulation target except ``core-long`` takes ``SEED`` (default 1), and the generated inputs of a seed go into the build folder. For example, you run the PE array test on seed 7 with ``make test-cb-pe SEED=7``, and the core test on 1,000 pairs of seed 3 with ``make core-test SEED=3 CORE_PAIRS=1000``. ``BUILD_DIR`` moves the build folder. The sweeps take ``SWEEP_SEED``, ``SWEEP_THREADS`` and ``SWEEP_FAMILY`` (``ib`` or ``uniform``) instead.

The top-level targets select their tests with the ``+tests=`` plusarg. To run single tests, print the command with ``make -n top-smoke SEED=5`` and run it with ``+tests=NAME,NAME``. ``+random_jobs=N`` and ``+watchdog=CYCLES`` set the size of the random test and the cycle limit of each test. ``TOP_BUILD=large`` switches ``top-smoke`` and ``top-verilator`` to the large build.

Every simulation target starts its design from random contents drawn from ``SEED`` (Random initial state). ``RANDOM_INIT=0`` starts the registers unknown in the simulator and at zero under Verilator instead.

Measured results
----------------

The figures of the requirements' targets, with the make target behind each, are in the results table of the README. Figures of single tests are given with the tests above.

CI runs every test at seed 1. The targets below were also run at seeds 2, 3, 4 and 5, one seed at a time with ``make -k -j2 SEED=N``.

.. list-table::
   :header-rows: 1

   * - targets
     - seeds 2, 3 and 4
     - seed 5
   * - ``top-test-a``, ``top-test-b``, ``top-large-test``, ``top-abort-test``, ``top-large-abort-test``, ``test-cb-sched-small``, ``test-cb-sched-large``, ``test-cb-dec``, ``test-cb-plan``, ``test-cb-pe``, ``core-test``, ``core-slice``, ``core-kill``
     - pass
     - pass

The LLR ingest test runs at many seeds with ``make test-cb-llr-in-seeds``, which runs it at seeds 1 to 40 in both builds and fails if any seed fails. ``LLR_IN_SEED_FIRST`` and ``LLR_IN_SEED_LAST`` set the range, and the logs go to ``build/llr_in_seeds``. The target is not part of CI. On the RTL of this guide every seed from 1 to 40 passes in both builds.

The testbench empties the slots before its directed owed cases, binding the older unbound fill first so that no orphan is raised. The random owed run drives the head job's wait as a scheduler does and compares the slots and the owed-fill list tag by tag after every step, each bind and the orphan count with a reference of the fill claims. In the reference, the fills of a tag that no job has bound belong, in arrival order, to the open claims on that tag in doorbell order, and an evicted claim is dropped from that order as the interface specification gives it. After the first difference the run stops comparing and fails. Add ``+claim_trace`` to the simulator command (print it with ``make -n``) to list every claim, fill start, bind and orphan error of the random owed run.

Evictions occur at small seeds 4, 5 and 28 and large seeds 3, 28 and 40. At small seeds 4 and 28 and large seed 3 the evicted claim is ahead of another owed claim on its tag. Each owed entry keeps the queue position of its job, and an eviction moves every owed claim that was behind the evicted one up by one fill, so the later claim takes the next fill of the tag. A block that kept the evicted claim's place would let that fill pass and drop the next one. ``make test-cb-llr-in-evict``, part of CI, runs small seed 4 and large seed 3.

Not yet verified
----------------

* The gated clock of a core is simulated with the PDK's model of the clock-gate cell (``core-slice-icg``) and in the netlists of both builds (``netlist-sim``). The layouts of ``cb_core_slice``, which time the gated clock through its clock tree and the clock-gate cell, and what they leave open are given in the guide Synthesis and layout. ``cb_top`` has not been laid out.
* The early-termination target is met on the RTL at N = 512, K = 164, L = 8 (``make core-noise CORE_NOISE_PAIRS=2000``) but missed in the model at every A = 12 code of the accuracy table (64.3 % to 73.7 %), at AL 2 with A = 28 and 44 (69.2 % and 55.2 % with ib4) and at nine of the eleven AL 8 bucket codes of ``sweep-noise`` with ib4 (79.5 % to 96.0 %).
* The committed images have no checkpoint thresholds, because the calibration at 300 frames a point reaches no cell with the 9,000 correct decodes that a threshold needs. ``core-checkpoint`` therefore loads thresholds of its own to end class-2 decodes at a checkpoint.
* The 4-bit accuracy target is missed at AL 8, A = 12 (0.32 dB, the same with termination off), and at LLRs 1 dB smaller at AL 4 and AL 8 with A = 12 (``make sweep-accuracy``, 20,000 frames a point). The 3-bit target is met at every code and both scales.
* The false-alarm target is shown for ib4 (0 alarms against 5, 95 % range of the ratio 0 to 1.09) but not for ib3 (5 against 5, range 0.23 to 4.35), because neither decoder gives enough alarms in 200,000 noise-only candidates per code (``make sweep-falsealarm``).
* The sorter is proved at 2 and 4 paths only. At 8 paths its properties are checked in simulation. The reorder-buffer proof covers the scheduler's expiry and skip behaviour only as its harness drives it.
* ``model-agree`` compares at L = 1 with min-sum on repetition codes and PBCH only, because py3gpp 0.6.0 works at N = 512 without pre-freezing and decodes with SC and no list. The list decoders of both models are compared with no outside implementation.
* The netlist runs start from X, not from random contents. The netlists of both builds of version 1.2 have run the tests that ``netlist-sim`` lists, ``uci_long`` with its N = 1,024 segments among them, and ``idle_stop`` and ``idle_ring``. The two small CI sets ran on an older netlist of the small build (``netlist-sim-long``), and the abort, long, UCI and large-build sets have not run on a netlist.
