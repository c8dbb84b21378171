Test plan
=========

The tests of both builds are measured by line and branch coverage of the RTL and by a set of cover points that name the cases the specification singles out. Every Verilator build of ``make test`` carries the coverage counters and the cover code, and every Verilator run of it writes a coverage file. ``make coverage`` merges these files and reports, so it does not build or run the tests a second time. It fails when a figure is below its target, when a cover point has a bin without a hit, when a run that counts failed or wrote no coverage, or when a coverage file cannot be read.

Measurement
-----------

Line coverage counts the source lines of ``rtl/`` that carry a statement. A line is hit when any block that contains it ran. Branch coverage counts every outcome of an ``if`` (the implicit ``else`` included), every ``case`` item and both arms of every ``?:``. Points are merged over instances, parameter sets and runs, so a line of ``pcr_cordic_lane`` is hit when one of its 96 instances ran it, and a line that only the burst build has is hit by the burst tests. The testbench, the reference model and the cover code are not counted.

The specification's target is 90 % of the lines and 90 % of the branches of the RTL as a whole. The report gives the figures per file, and ``$(BUILD)/coverage/holes.txt`` lists every line and branch outcome without a hit. ``scripts/coverage_report.py`` reads the coverage files, the cover point table and the exclusion table below, so a point or exclusion that is not in this document does not exist for the check.

Runs
----

Every Verilator run of ``make test`` counts: each test of ``dv/tb/tests.txt`` and ``dv/tb/tests_burst.txt`` with the seed of its list, the unit suites of the tracker, the MSDD detector and the preamble unit, each in one simulation, and the run of each suite from a random start state. The runs on the simulator count no coverage. A run that ``dv/known_failures.txt`` lists, or a unit suite with a listed test in it, stays out of the figures, because a failing run does not count. A run writes its file to ``$(BUILD)/test/coverage``, named after the run, and ``make test`` empties that folder before it starts.

``scripts/coverage_runs.py`` picks the files from the plan of ``make test``. A run is repeated by ``make coverage`` when its file is missing or older than its binary, or when its result in ``$(BUILD)/test/logs`` is not a pass. ``make coverage`` alone therefore runs every Verilator run once, and after ``make test`` in the same ``BUILD`` it only merges. Every repeated run must pass.

Tests for coverage
------------------

The tests below reach cases that the other tests leave out. They run in the top-level or burst testbench like the others, and the reference model checks every output beat, APB read and ``irq_o`` edge.

.. list-table::
   :header-rows: 1

   * - test
     - seeds
     - stimulus and checks beyond the model comparison
   * - ``align_limits``
     - 71
     - a 16-QAM run at L = 2 with the tracker bypassed and ``ALIGN.DELAY0`` at 47, then a QPSK run at L = 4 with ``ALIGN.DELAY1`` at 47, each on a channel whose other polarization is 47 symbols late. Decoding is exact from beat 30.
   * - ``burst_reports``
     - 56, 57
     - ``CTRL``, ``ALIGN`` and ``IRQ_EN`` written with the strobe of their field off, a QPSK burst whose ten payload symbols end in the sync beat, a burst with ``PAYLOAD_LEN`` 0, three reports held while ``IRQ_EN`` is cleared and set, clears of ``BURST_COUNT``, ``NOSYNC_COUNT`` and ``LOST_COUNT``, and a ``REPORT_POP`` write that completes at the edge of a push into the empty FIFO. ``CTRL.ENABLE`` survives the masked write, ``irq_o`` follows ``IRQ_EN``, the counters read 0 after the clear, and every report comes out once and in order.
   * - ``burst_reset_states``
     - 57
     - a reset while idle, a reset when the guard, the preamble, the sync search or the payload of a burst is at the output stage, and a reset in the drain after a disable. The ID read whose setup phase is the first clock after each reset completes normally, the FIFO is empty, and ``STATUS`` reads 0 after the last reset.
   * - ``burst_open_lanes``
     - 61
     - 48 noise-free 16-QAM bursts of 96 payload symbols, with preamble symbol 0 on each lane once, in an order drawn from the seed, and offsets drawn from -0.2 Rs to 0.2 Rs. Every payload symbol is delivered once and decoded exactly, and every report is complete, with the offset within the testbench tolerance.
   * - ``burst_short_payload``
     - 60
     - eight noise-free 16-QAM bursts of 24 payload symbols at offsets -0.2 Rs to 0.15 Rs in steps of 0.05 Rs, then payloads of 1, 2, 47, 48 and 49 symbols whose last symbol falls on lanes 0, 1, 23, 46 and 47, then two groups of five 47-symbol payloads of inner and middle symbols, each followed by full-power outer-ring data 42° off its carrier, which keeps the gate open. Decoding must be exact from payload symbol 0.
   * - ``burst_fifo_corners``
     - 63
     - a pop of the empty report FIFO, after which ``LOST_COUNT`` is 0 and the FIFO is empty, then two noise-free QPSK bursts of 96 payload symbols with a pop write timed so that it meets the push of the second report while the first is stored. ``LOST_COUNT`` stays 0 and the one report left is that of the second burst.
   * - ``burst_long_lead``
     - 63
     - the same as ``burst_fifo_corners`` with 100 guard beats ahead of the first burst after reset. A ``W_EST`` read in that guard must return the reset value, which the burst chapter keeps until the first burst-start beat has passed the tracker.
   * - ``burst_out_of_range``
     - 62
     - a burst of 4800 payload symbols under a chirp of 30 GHz/us, which moves the carrier by about 0.18 Rs between the seed and the end of the burst, then the same burst without chirp. The first report has the out-of-range flag and the second does not. Decoding is not checked, since the tracking gains are not designed for this chirp.

Cover points
------------

The cover code is in ``dv/tb/pcr_tb_cov.sv``. Its modules are bound into ``pcr_top``, ``pcr_cfo``, ``pcr_pream``, ``pcr_regs_fifo`` and ``pcr_ingress_gate``, so the unit testbenches contribute the points of their unit. They read the ports of the unit they are bound into and, in ``pcr_top``, the signals between its units. No point reads a register inside a unit:

- The entry count of the report FIFO is counted again from ``push_i``, ``pop_i`` and ``dropped_o``, where a pop of an empty FIFO changes nothing.
- The gate-opening lane is not a port of ``pcr_ingress_gate``. The gate rule of the burst chapter runs on the gate inputs (``estimate_i``, ``gate_i``, cleared by ``clear_i`` and by ``restart_i`` on a valid beat), and each lane at which it opens is sampled at the next ``open_o``. A gate that opened without a lane from this rule samples nothing, so a disagreement shows as a bin without a hit.
- An edge of ``irq_o`` is put down to ``IRQ_EN`` when a write to ``IRQ_EN`` with strobe 0 changed its value at the edge of the change or in the two clocks before it, and to the report FIFO otherwise.

Each point is a coverpoint or a plain cross of a covergroup, named as covergroup type and item, and every bin of it must be hit. Verilator numbers the bins of an array bin from 0, so ``lane[5]`` is lane 5 and ``ahead[0]`` is the first bin of its range.

.. list-table:: Cover points
   :header-rows: 1

   * - point
     - bins
     - sampled
   * - ``settings_cg.modulation``
     - 16-QAM, QPSK
     - first beat of every run or burst at the ingress output
   * - ``settings_cg.lsel``
     - L = 1, 2, 4, 8
     - as above
   * - ``settings_cg.modulation_x_lsel``
     - every modulation at every L
     - as above
   * - ``settings_cg.bypass``
     - tracker bypass off and on
     - as above
   * - ``settings_cg.delay0``
     - alignment of polarization 0 at 0, between, and at the limit of 47
     - as above
   * - ``settings_cg.delay1``
     - the same for polarization 1
     - as above
   * - ``align_write_cg.clamp0``
     - ``ALIGN.DELAY0`` written above the limit
     - APB write completing
   * - ``align_write_cg.clamp1``
     - ``ALIGN.DELAY1`` written above the limit
     - APB write completing
   * - ``gear_cg.gear``
     - acquisition gains, the gear change, tracking gains after the change, tracking gains only (``GEAR_LEN`` 0)
     - every beat at the tracker input, counted from the first beat or from the beat after a seed
   * - ``gear_cg.restart``
     - acquisition restarted by a seed
     - as above
   * - ``open_cg.lane``
     - gate opening on each lane of a beat
     - gate opening in ``pcr_ingress_gate``
   * - ``sync_cg.lane``
     - last sync symbol on lane 0, on an inner lane, on lane ``LANES`` - 2 and on lane ``LANES`` - 1, where payload symbol 0 falls into the next beat
     - sync event at the preamble unit output
   * - ``burst_cg.gate_close``
     - gate closing in the preamble (before the seed), in the sync search and in the payload
     - every beat at the egress input
   * - ``burst_cg.search_end``
     - search ended by the sync word, by the timeout and by the gate
     - as above
   * - ``report_cg.kind``
     - complete, no sync, truncated report
     - report push
   * - ``report_cg.out_of_range``
     - report with the tracker out of range
     - report push
   * - ``fifo_cg.push``
     - push into an empty, a partly filled and a full FIFO (a lost report)
     - push without a pop
   * - ``fifo_cg.pop``
     - pop of an empty FIFO, of the last report and of a report with more behind it
     - pop without a push
   * - ``fifo_cg.push_meets_pop``
     - push and pop in one clock with the FIFO empty, partly filled and full
     - push with a pop
   * - ``fifo_cg.lost``
     - report dropped
     - push or pop
   * - ``irq_cg.cause``
     - ``irq_o`` raised by a report and by ``IRQ_EN``, lowered by the last pop and by ``IRQ_EN``
     - change of ``irq_o``
   * - ``bubble_cg.distance``
     - an input bubble 1 to ``LATENCY_BURST`` - 1 clocks ahead of the burst-start beat and as many behind it, so that it meets the beat at every stage of the pipeline
     - burst-start flag of the ingress sideband, which trails its beat by ``LAT_SIDEBAND`` clocks, and the input bubbles around the beat it belongs to
   * - ``reset_cg.state``
     - reset asserted while idle, active and draining
     - falling edge of ``rst_ni`` after the first release
   * - ``burst_reset_cg.state``
     - reset asserted between bursts, in the preamble, in the sync search and in the payload
     - as above, with the burst phase at the egress input

Exclusions
----------

Checker code is excluded as a class: every line inside an ```ifndef SYNTHESIS`` block and every call of the assertion macros of ``rtl/pcr_assert.svh``. The lines below are excluded one by one, each matched by its text in the file named.

.. list-table:: Exclusions
   :header-rows: 1

   * - file
     - line
     - reason
   * - ``pcr_cordic.sv``
     - ``if (polar_o[pol][lane].zero && (polar_o[pol][lane].phase != '0 || polar_o[pol][lane].mag != '0))``
     - checker logic of the assertion ``ZeroPolar`` outside ```ifndef SYNTHESIS``, taken only when the assertion fails
   * - ``pcr_cordic.sv``
     - ``if (!(polar_o[pol][lane].ring inside {RING_INNER, RING_MIDDLE, RING_OUTER}))``
     - checker logic of the assertion ``RingLegal``, taken only when the assertion fails
   * - ``pcr_cordic_lane.sv``
     - ``function automatic logic [ANGLE_W-1:0] arctangent(input int unsigned step);``
     - called with the constant stage number only, so it is evaluated during elaboration
   * - ``pcr_cordic_lane.sv``
     - ``if (rounded > (SCALED_W - MAG_SHIFT)'(MAG_MAX)) mag_o = MAG_MAX;``
     - unreachable: the largest input vector (-512, -512) gives a magnitude of 485, below ``MAG_MAX`` of 511
   * - ``pcr_ingress_scale.sv``
     - ``function automatic int digit(input int unsigned position);``
     - called from parameters and generate conditions only, so it is evaluated during elaboration
   * - ``pcr_ingress.sv``
     - ``default: run_d = RUN_IDLE;``
     - the run state has three legal values, and the fourth encoding cannot be reached
   * - ``pcr_ingress.sv``
     - ``if (delay_clamped[pol] > DELAY_W'(DELAY_MAX)) delay_clamped[pol] = DELAY_W'(DELAY_MAX);``
     - acts only below 48 lanes, because at 48 lanes the register block already clamps ``ALIGN`` to 47
   * - ``pcr_slice.sv``
     - ``function automatic int unsigned ones_below(input int unsigned factor,``
     - called with constants only, so it is evaluated during elaboration

Results
-------

The figures below are those of ``make coverage`` after ``make test`` in a clean clone of commit 16c909e, run with the commands of CI. The target failed on three cover points and met both targets of lines and branches. The points were ``fifo_cg.pop`` (no pop of the empty FIFO), ``fifo_cg.push_meets_pop`` (no push meeting a pop with 1 to 15 reports stored) and one bin of ``bubble_cg.distance``. The first two are reached by ``burst_fifo_corners``. The bin of ``bubble_cg.distance`` could not be hit, because the cover code took the burst-start flag of the ingress sideband for that of the beat at the ingress output, while the sideband trails its beat by ``LAT_SIDEBAND`` clocks, so the missing bin was the burst-start beat itself. The cover code now measures from the beat the flag belongs to.

.. list-table::
   :header-rows: 1

   * - file
     - lines
     - branches
   * - ``pcr_amp``
     - 57/57
     - 25/25
   * - ``pcr_cfo``
     - 86/86
     - 35/35
   * - ``pcr_cfo_detector``
     - 192/192
     - 61/61
   * - ``pcr_cfo_tracker``
     - 94/94
     - 45/45
   * - ``pcr_cordic``
     - 57/61
     - 25/27
   * - ``pcr_cordic_lane``
     - 61/61
     - 25/25
   * - ``pcr_delay``
     - 22/22
     - 6/6
   * - ``pcr_egress``
     - 135/135
     - 53/55
   * - ``pcr_ingress``
     - 213/213
     - 76/77
   * - ``pcr_ingress_compress``
     - 6/6
     - 0/0
   * - ``pcr_ingress_envelope``
     - 130/131
     - 79/81
   * - ``pcr_ingress_gate``
     - 184/184
     - 64/65
   * - ``pcr_mem``
     - 3/3
     - 4/4
   * - ``pcr_msdd``
     - 207/209
     - 56/58
   * - ``pcr_msdd_decide``
     - 23/23
     - 9/9
   * - ``pcr_msdd_norm``
     - 94/100
     - 38/44
   * - ``pcr_msdd_refine``
     - 39/42
     - 9/12
   * - ``pcr_msdd_thresholds``
     - 32/32
     - 8/8
   * - ``pcr_pream``
     - 14/14
     - 2/2
   * - ``pcr_pream_compress``
     - 24/24
     - 2/2
   * - ``pcr_pream_detect``
     - 95/95
     - 28/28
   * - ``pcr_pream_seed``
     - 112/112
     - 35/36
   * - ``pcr_pream_sync``
     - 63/63
     - 19/19
   * - ``pcr_regs``
     - 217/217
     - 125/126
   * - ``pcr_regs_fifo``
     - 14/14
     - 15/15
   * - ``pcr_slice``
     - 144/149
     - 51/56
   * - ``pcr_substitute``
     - 15/15
     - 4/4
   * - total
     - 2333/2354 (99.1 %)
     - 899/925 (97.2 %)

``pcr_msdd_refine`` (75.0 % of its branches) and ``pcr_msdd_norm`` (86.4 %) are below 90 % on their own. Their holes are the case items of the ring-weight functions of the detector, listed in ``$(BUILD)/coverage/holes.txt``. The detector calls these functions for every tap, and why the counters record no hit in them was not investigated. The target applies to the RTL as a whole.

The coverage counters and the cover code make every Verilator run slower. On the top-level testbench the Verilator CPU time went from 2.9 s to 5.9 s for ``smoke``, from 4.3 s to 8.4 s for ``latency`` and from 10.3 s to 28.0 s for ``random`` (seed 21), measured against a build without coverage from the RTL of an hour earlier. The coverage build of the top-level testbench took 51 minutes of wall time with ``JOBS=2`` at a load average of 20 to 36, and a build without coverage was not timed on the same RTL.

CI run time
-----------

``.ci/run`` runs the six CI steps in one make with ``-j`` set to the number of cores. ``test`` is the first goal, because make hands out free job slots to the goals in the order given and the Verilator builds of ``test`` lie on the longest path. The steps share the job slots: lint and the elaboration checks are one job per build and lane count, the proofs and the Verilator compiles are jobs of sub-makes that join the same slots, and the test runner, the mutant runner and the performance targets take a slot for every run beyond their own. ``coverage`` starts when ``test`` has finished, because it reads the coverage files of the test runs.

``make test`` runs the plan in groups, one make job each. The group of a suite (``burst``, ``top``, ``cfo``, ``msdd``, ``pream``) builds the Verilator binary of that suite and then runs its Verilator runs on it. The group ``other`` holds the model self-test, the performance targets and every simulator run, none of which needs a long build, so they go on while the binaries build. A failed build fails the runs of its own group only. The burst group comes first, because its build and its runs take longest. The last step of ``make test`` reports every run of the plan in plan order. ``make coverage`` uses the same binaries and coverage files and builds or runs nothing more when ``make test`` has passed in the same ``BUILD``.

A Verilator binary is built in two steps. Verilator writes the C++ code, and a sub-make compiles it with compilers taken from the job slots. Verilator packs its files into compile units, by default one unit of each kind per compiler, and with three compilers each compiler of a 48-lane testbench took up to 3 GB. The top-level and burst testbenches are packed into 32 units of each kind (``VL_GROUPS``) and the unit testbenches into 8 (``VL_UNIT_GROUPS``), because Verilator leaves the 70 to 100 files of a unit testbench unpacked at 32. A build of the cfo unit testbench in 8 units passed both Verilator runs of its suite. The verilation of the top-level or burst testbench takes up to 5 GB, so these two take one lock in turn (``build/verilator.lock``), while the verilation of a unit testbench took 0.4 to 0.7 GB (``cfo``, ``pream``) and does not wait.

The compile was measured on the pream unit testbench with two compilers, at a load average of 17 to 30 from other jobs. Its verilation took 65 to 75 s of CPU time in every form. A 48-lane build in the new form has not been measured, so the memory of its compilers is not known. In a run of ``make test`` in the unpacked form both Verilator runs of the suite passed and wrote their coverage files.

.. list-table::
   :header-rows: 1

   * - packing
     - compile units
     - compile CPU time
     - largest process
   * - 2 units of each kind, Verilator's default for two compilers
     - 4
     - about 230 s
     - 1.56 GB
   * - 8 units of each kind
     - 10
     - 240 s
     - 0.81 GB
   * - unpacked, as at 32 units
     - 99
     - about 306 s
     - 0.81 GB

The simulator runs on one thread per run, since the runs already go side by side on every core. On the loaded development machine the ``smoke`` test of the top-level testbench took 9 to 10 s of CPU time and 0.4 to 0.5 GB with one thread, and 22 s and 0.9 GB with the simulator's default thread count, at a longer wall time. The pream unit suite took 8.2 s against 11.8 to 16.5 s of CPU time.

A performance target runs its independent points side by side, the offsets of ``capture`` and ``burst_capture``, the seeds and sweeps of ``chirp``, ``acquisition`` and ``burst_chirp``, and the two modulations of ``penalty``, whose threshold searches depend on their own earlier points. The points are printed in the order of a sequential run, and since every point has a fixed seed the output must be the same.

The times below were taken on the development machine of 8 cores and 24 GB, shared with other jobs that held the load average between 9 and 35 and at times left less than 1 GB of memory free. They are wall times unless stated, and they grow with the load, so they compare a step with itself on the same machine rather than give the time on a free one.

.. list-table::
   :header-rows: 1

   * - step or run
     - one after another
     - side by side, the performance targets on 2 job slots
   * - ``make lint``, eight tool runs, load average 9 to 20
     - 463 s
     - not timed
   * - ``capture``, 54 points
     - 1,021 s
     - 332 s, output the same
   * - ``acquisition``, 4 points
     - 64 s
     - 43 s, output the same
   * - ``burst_capture``, 24 points
     - 96 s
     - 79 s, output the same
   * - ``chirp``, 48 points
     - 853 s
     - 955 s, output the same, at a higher load than the run one after another
   * - ``burst_chirp``, 8 points
     - 1,052 s
     - 273 s, output the same
   * - ``penalty``, two threshold chains
     - stopped unfinished
     - 1,040 s, the thresholds of ``doc/performance.rst``
   * - the 26 burst runs on the simulator
     - 2,224 s, 652 s of CPU time
     - 1,432 s with 2 at a time, the longest run (``burst_fifo_corners``) 506 s
   * - ``make formal``, 14 proof files, 2 job slots
     -
     - 3,592 s, 1,322 s of CPU time, every proof passed

The burst runs had the isolation checkers bound, those 2 at a time with an earlier form of the gate's checker that read the gate's own copies of its flags. In the run one at a time ``burst_ring_subsets`` reached the runner's limit of 600 s after its first line of output, and it passed in 96 s when repeated alone, so a load like this one can push a run past that limit. The performance outputs were compared line by line with those of the sequential code of the same model, all but the line that gives the elapsed time. The sequential ``penalty`` run was stopped before it finished, and the thresholds of the parallel one were compared with the table of ``doc/performance.rst`` only.

A clean ``.ci/run`` of commit 9272c8e, the schedule before the changes above, was stopped after 56 minutes on the development machine at a load average of 35 to 60 from other jobs, which gave it about one core on average (2,956 s of CPU time in its last 50 minutes). Every step but ``test`` had started within the first minute, while ``test`` waited 20 minutes for a job slot. The results are below. Times are minutes and seconds of wall time from the start of the make, at that load.

.. list-table::
   :header-rows: 1

   * - step
     - start and end
     - result
   * - ``elab``
     - 0:00 to 11:13
     - passed
   * - ``mutants``
     - 0:00 to 40:14
     - passed, 27 killed, row 30 proved, rows 16 and 35 waived
   * - ``formal``
     - 0:00, stopped
     - 12 of 14 proofs passed, from 12 s (``isolation_egress_clear``) to 2,839 s (``cfo_wrap``), and ``latency_burst`` and ``latency_cont`` were stopped undecided after about 25 minutes
   * - ``lint``
     - 0:20, stopped
     - three runs passed, the 48-lane continuous run after 3,006 s with 376 s of CPU time. The 48-lane burst run was stopped by the kernel when the machine ran out of memory.
   * - ``test``
     - 19:45, stopped
     - no run started. The top-level verilation had run 34 minutes with about 230 s of CPU time, and the four other builds waited on the lock, each holding a job slot.
   * - ``coverage``
     - not reached
     -

A clean ``.ci/run`` of the new schedule on commit ``7f372e2``, on the same machine, with two synthesis runs and three proofs of a later commit beside it during its first 40 minutes, passed in 3,868 s, against the specification's 30 minutes. The Verilator builds started 12 minutes in, behind the lint, formal and mutant steps that took the job slots first. The compile of the burst testbench then took 25 minutes and that of the top-level testbench 21 minutes, for much of that time with two compiler processes, and make reported at its end that only 3 of its 8 job tokens had come back, so one of the runners keeps tokens that it takes. Both are open.

A clean ``.ci/run`` on commit ``0e23fd0``, with an empty HOME and the machine mostly to itself, passed in 2,238 s of CI steps. The Verilator builds of the burst and top-level testbenches started 3 minutes in and were done 22 and 25 minutes after their verilation started, the mutants, proofs and lint ran beside them, and make again reported 3 of its 8 job tokens returned.

Before that run the figure was estimated as follows. The 8-core time is at least the longer of two figures: the CPU time of all steps divided by 8, and the chain of the burst verilation, its compile, its Verilator runs and the merge of ``coverage``.
