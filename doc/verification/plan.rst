Test plan
=========

The tests of both builds are measured by line and branch coverage of the RTL and by a set of cover points that name the cases the specification singles out. ``make coverage`` builds the top-level, burst and unit testbenches under Verilator with coverage counters, runs the tests listed below, merges the results and fails when a figure is below its target, when a cover point has a bin without a hit, when a run fails or writes no coverage, or when a coverage file cannot be read.

Measurement
-----------

Line coverage counts the source lines of ``rtl/`` that carry a statement. A line is hit when any block that contains it ran. Branch coverage counts every outcome of an ``if`` (the implicit ``else`` included), every ``case`` item and both arms of every ``?:``. Points are merged over instances, parameter sets and runs, so a line of ``pcr_cordic_lane`` is hit when one of its 96 instances ran it, and a line that only the burst build has is hit by the burst tests. The testbench, the reference model and the cover code are not counted.

The specification's target is 90 % of the lines and 90 % of the branches of the RTL as a whole. The report gives the figures per file, and ``$(BUILD)/coverage/holes.txt`` lists every line and branch outcome without a hit. ``scripts/coverage_report.py`` reads the coverage files, the cover point table and the exclusion table below, so a point or exclusion that is not in this document does not exist for the check.

Runs
----

Every test of ``dv/tb/tests.txt`` and ``dv/tb/tests_burst.txt`` runs once with the seed of its list, except the tests that ``dv/known_failures.txt`` lists for Verilator, which stay out because a failing run does not count. The unit suites of the tracker, the MSDD detector and the preamble unit run whole, each in one simulation. The runs from a random start state are not repeated under coverage. Runs go two at a time with ``JOBS=2``, and every run that does take place must pass and write its coverage file.

Tests for coverage
------------------

Two burst tests in ``dv/tb/pcr_tb_burst_cov.sv`` reach cases that the other tests leave out. They run in the burst testbench like the others, and the reference model checks every output beat, APB read and ``irq_o`` edge.

.. list-table::
   :header-rows: 1

   * - test
     - seeds
     - stimulus and checks beyond the model comparison
   * - ``burst_reports``
     - 56, 57
     - ``CTRL``, ``ALIGN`` and ``IRQ_EN`` written with the strobe of their field off, a QPSK burst whose ten payload symbols end in the sync beat, a burst with ``PAYLOAD_LEN`` 0, three reports held while ``IRQ_EN`` is cleared and set, clears of ``BURST_COUNT``, ``NOSYNC_COUNT`` and ``LOST_COUNT``, and a ``REPORT_POP`` write that completes at the edge of a push into the empty FIFO. ``CTRL.ENABLE`` survives the masked write, ``irq_o`` follows ``IRQ_EN``, the counters read 0 after the clear, and every report comes out once and in order.
   * - ``burst_reset_states``
     - 57
     - a reset while idle, a reset when the guard, the preamble, the sync search or the payload of a burst is at the output stage, and a reset in the drain after a disable. The ID read whose setup phase is the first clock after each reset completes normally, the FIFO is empty, and ``STATUS`` reads 0 after the last reset.

Cover points
------------

The cover code is in ``dv/tb/pcr_tb_cov.sv``. Its modules are bound into ``pcr_top``, ``pcr_cfo``, ``pcr_pream``, ``pcr_regs_fifo`` and ``pcr_ingress_gate``, so the unit testbenches contribute the points of their unit. They read ports and the signals between the units of ``pcr_top``, with two exceptions: the lanes of the gate-opening search in ``pcr_ingress_gate`` (``opening``), and the entry count of the report FIFO (``count_q``). A rename of these signals stops the coverage build.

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
     - burst-start beat at the ingress output and the input bubbles around it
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
   * - ``pcr_delay.sv``
     - ``sb_q[stage]    <= stage == PREAM_LAT + 1 ? merged : sb_q[stage-1];``
     - the condition is a constant of the stage loop, so each stage takes one arm only
   * - ``pcr_delay.sv``
     - ``assign sb_o    = PREAM_LAT == LAT_DELAY ? merged : sb_q[LAT_DELAY];``
     - the condition is a constant of the package
   * - ``pcr_ingress.sv``
     - ``function automatic int scale_digit(input int unsigned position);``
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

``make coverage`` on commit 6e69d11, built with ``-Wno-WIDTHEXPAND`` added because the burst testbench of that commit did not build without it, failed: 53 runs passed and 46 failed against the reference model (data of run beat 0 in most top-level tests, the edges of ``STATUS.GATE`` and ``BURST_COUNT`` in several burst tests, a tracker assertion in ``cfo_seed`` and 14 MSDD unit tests), and a failing run writes no coverage. The eleven runs that wrote coverage (ten top-level and burst tests and the preamble unit suite) give 1993 of 2026 lines (98.4 %) and 732 of 774 branches (94.6 %). It took 66 minutes on a shared machine, most of it in the five builds. The runs alone took about 10 minutes for the top-level and burst tests with ``JOBS=2`` and under 2 minutes for each unit suite.

The figures below were taken with ``scripts/coverage_report.py`` and the exclusions above from Verilator coverage runs of working versions of the RTL before that commit: 35 passing top-level and burst runs, and the tracker unit suite. The MSDD and preamble unit suites, the cover code and the two tests above were not part of these runs, so the figures are not a result of ``make coverage`` and do not count as one.

.. list-table::
   :header-rows: 1

   * - file
     - lines
     - branches
   * - ``pcr_cfo``
     - 144/148
     - 72/74
   * - ``pcr_cfo_detector``
     - 271/271
     - 112/113
   * - ``pcr_cfo_tracker``
     - 140/145
     - 91/96
   * - ``pcr_cordic``, ``pcr_cordic_lane``
     - 122/122
     - 46/46
   * - ``pcr_delay``
     - 22/22
     - 6/6
   * - ``pcr_egress``
     - 103/106
     - 41/45
   * - ``pcr_ingress``, ``pcr_ingress_compress``
     - 276/276
     - 90/91
   * - ``pcr_ingress_gate``
     - 105/108
     - 38/40
   * - ``pcr_mem``
     - 3/3
     - 4/4
   * - ``pcr_msdd``, ``pcr_msdd_norm``
     - 284/299
     - 84/89
   * - ``pcr_pream`` and its submodules
     - 305/305
     - 89/90
   * - ``pcr_regs``
     - 209/212
     - 116/123
   * - ``pcr_regs_fifo``
     - 14/14
     - 15/15
   * - ``pcr_slice``
     - 143/148
     - 51/56
   * - total
     - 2141/2179 (98.3 %)
     - 855/888 (96.3 %)

The lines and branches without a hit, by cause:

.. list-table::
   :header-rows: 1

   * - file
     - hole
     - cause
   * - ``pcr_regs``
     - clears of ``BURST_COUNT``, ``LOST_COUNT`` and ``NOSYNC_COUNT``, writes to ``CTRL``, ``ALIGN.DELAY1`` and ``IRQ_EN`` with the strobe of the field off
     - no test did it, ``burst_reports`` now does
   * - ``pcr_egress``
     - ``PAYLOAD_LEN`` of 0, a payload that ends in the sync beat
     - no test did it, ``burst_reports`` now does
   * - ``pcr_egress``
     - burst symbol index and lock held at 2^16
     - needs a burst longer than 65536 symbols, or a sync word after symbol 65535 of the burst
   * - ``pcr_pream_seed``
     - symbol position held at ``POS_HOLD``
     - needs a burst that runs more than 65664 symbols past the detection
   * - ``pcr_ingress``
     - ``REPORT_SAT`` held at 65535
     - needs 65535 saturated symbols in one burst (683 clipped beats)
   * - ``pcr_ingress_gate``
     - quiet count held at its maximum
     - needs 2^17 quiet symbols (2731 beats of guard)
   * - ``pcr_slice``
     - margin shifts 1 to 4 and the reliability clamp
     - no test drives an envelope with its top four bits set, and no margin reached the clamp
   * - ``pcr_cfo``, ``pcr_cfo_tracker``, ``pcr_msdd``, ``pcr_msdd_norm``
     - a few lines each
     - these units changed after the runs, so the lines no longer match the source

The runs that passed at commit 6e69d11 (``latency``, ``wrap``, ``dr04``, ``dr13``, ``burst_basic``, ``burst_lane47``, ``burst_reset_mid``, ``burst_regs_midburst``, ``burst_seed``, ``burst_sync_timeout`` and the preamble unit suite) hit every bin of ``sync_cg.lane`` and of ``settings_cg.modulation``, ``settings_cg.lsel``, ``settings_cg.modulation_x_lsel``, ``gear_cg.gear`` and ``gear_cg.restart``. The other points had bins without a hit, most of which the failing tests and the two tests above are written to reach:

.. list-table::
   :header-rows: 1

   * - point
     - bins without a hit
   * - ``settings_cg.bypass``, ``settings_cg.delay0``, ``settings_cg.delay1``, ``align_write_cg.clamp0``, ``align_write_cg.clamp1``
     - bypass on, alignment between and at the limit, writes above the limit
   * - ``open_cg.lane``
     - 32 of 48 lanes
   * - ``burst_cg.gate_close``, ``burst_cg.search_end``, ``report_cg.kind``
     - gate closing in the preamble and the sync search, search ended by the gate, truncated report
   * - ``report_cg.out_of_range``
     - the only bin, since no test drives the tracker Rs/8 away from its seed
   * - ``fifo_cg.push``, ``fifo_cg.pop``, ``fifo_cg.push_meets_pop``, ``fifo_cg.lost``
     - push into a full FIFO, pop of an empty FIFO, every push meeting a pop, lost report
   * - ``irq_cg.cause``
     - both edges by ``IRQ_EN``
   * - ``bubble_cg.distance``
     - 4 bins ahead and 19 bins behind the burst-start beat
   * - ``reset_cg.state``, ``burst_reset_cg.state``
     - reset while idle and in the drain, and in the preamble, sync search and payload at the output stage

The two tests for coverage were run only in the simulator, on the committed RTL before they were added. ``burst_reset_states`` with seed 57 and ``burst_reports`` with seeds 57 and 58 passed their own checks and the model comparison. ``burst_reports`` with seed 56 failed: a ``STATUS`` read completing at edge 89, at the opening of the gate, returned 0x1 where the model gives 0x5, so the block and the model place the ``STATUS.GATE`` edge one clock apart. In the same runs the tracker assertion ``gear_thermometer_a`` failed, as it did in every burst test on that RTL. Under coverage on Verilator at commit 38b8532, seed 57 of both tests passed and seed 56 of ``burst_reports`` failed in the same way. The two passing runs hit every bin of ``reset_cg.state`` and ``burst_reset_cg.state`` and the empty bin of ``fifo_cg.push_meets_pop``, but not the bins of ``irq_cg.cause`` for ``IRQ_EN``, although ``irq_o`` followed ``IRQ_EN`` in the test, so the edge attribution of that covergroup is to be checked.

The bins ahead of the burst-start beat are also hit by the idle input before the first burst of a test, so they say less than the bins behind it.
