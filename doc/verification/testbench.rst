Top-level testbench
===================

The top-level testbench drives ``pcr_top`` at 48 lanes in the continuous build. Stimulus comes from a channel model written in C, and every output beat is compared with the bit-exact reference model, which is called over DPI with the same input beats and APB accesses. Where a test states that decoding must be exact, the decoded nibbles are also compared with the nibbles that the channel model sent, which is a check that does not depend on the reference model.

The testbench is the module ``tb`` in ``dv/tb/pcr_tb.sv``. Its classes are in the package ``pcr_tb_pkg`` and the port bundle is the interface ``pcr_tb_if``. The file lists in ``dv/tb`` hold the sources for Verilator and for the simulator, and ``dv/tb/tests.txt`` holds the test list with one name and seed per line.

Structure
---------

.. list-table::
   :header-rows: 1

   * - class
     - function
   * - ``pcr_apb_driver``
     - APB4 accesses with a random idle gap of 0 to 3 clocks and random ``pprot``, one at a time under a lock shared by the test and the background reader
   * - ``pcr_stream_driver``
     - input beats from the channel model, with random bubbles where a test asks for them
   * - ``pcr_scoreboard``
     - reference model calls, output and APB comparison, decode and reliability checks
   * - ``pcr_env``
     - register shadows, run start and stop, reset, the background register reader and the end-of-test watchdog
   * - ``pcr_test`` and its subclasses
     - one class per test, selected by ``+TEST``

Drivers change the inputs at the falling clock edge. The scoreboard samples every port at each rising edge from an ``always`` block in ``tb``, before any register of the design updates. It counts rising edges from time 0, and this count is the edge number passed to the reference model. At each edge it calls ``pcr_model_beat_in`` for a valid input beat outside reset, then the APB function for an access that completes at that edge, and then collects every beat that ``pcr_model_beat_out`` returns.

Each expected beat carries the edge at which it must be sampled. The input beat that produced it is found at that edge minus the latency that the reference model gives, which is the latency of the interface chapter, and a missing input beat is an error. Every other latency and drain length in the tests is taken from the model as well, and ``latency`` compares it with ``LATENCY_CONT`` of the package. The run of each beat follows the start marker of the expected beat, and the ``ALIGN`` delays of the run are those written before the enable.

Checks
------

.. list-table::
   :header-rows: 1

   * - check
     - source of the expected value
   * - ``m_tvalid`` at exactly the expected edges, no beat missing or extra
     - reference model
   * - ``m_tdata``, ``m_tkeep``, ``m_tuser`` and ``m_tlast`` of every beat
     - reference model
   * - ``m_tkeep`` all ones, ``m_tlast`` low, no unknown bit on a valid beat
     - interface chapter
   * - ``m_tdata``, ``m_tkeep``, ``m_tuser`` and ``m_tlast`` zero while ``m_tvalid`` is low
     - interface chapter
   * - reliability 0 for a zero-magnitude symbol, its successor and symbol 0 of a run
     - algorithm chapter, from the sampled input and the run's delays
   * - reliability 0 for a saturated symbol
     - algorithm chapter, from the sampled input and the run's delays
   * - decoded nibble equals sent nibble, where the test asks for exact decoding, for QPSK from symbol 1 and for 16-QAM from L + 32 symbols after the first diagonal symbol that is neither zero magnitude nor saturated
     - channel model, start from the algorithm chapter
   * - ``pready`` low in the first clock of the access phase and high in the second
     - interface chapter
   * - ``prdata`` and ``pslverr`` zero while ``pready`` is low
     - interface chapter
   * - ``prdata`` of reads and ``pslverr`` of every access, including the reads that the background reader makes during traffic
     - reference model
   * - ``irq_o`` at every edge
     - reference model
   * - ``m_tvalid``, ``pready`` and ``irq`` low in reset
     - interface chapter
   * - ``BEAT_COUNT``, ``SAT_COUNT`` and ``ZERO_COUNT`` reads
     - the testbench's own tally of accepted input beats, with the edges of the counter rule

The counter tally adds a beat accepted at edge *t* from edge *t* + 3 on, lets a read that completes at edge *E* see the counts held after edge *E* - 2, and drops the beats whose increment falls at or before the edge of a clearing write. Which beats were accepted is taken from the reference model, and the counts of saturated and zero-magnitude symbols from the sampled input.

Where a test asks for it, a background reader reads the register map during traffic, from the first beat of a run until its last output beat has left. It takes every readable address once per round in a random order, with a gap of 0 clocks (60 %) or 1 to 5 clocks before each read, and it draws its gaps and order from a generator of its own, so that the stimulus of the test is the same with or without it. Each read is compared with the reference model like any other. A test that uses it requires at least one read of every address during traffic.

A test fails when any check fails, when fewer output beats or decoded nibbles were compared than the test requires, or when expected beats are still owed. The end of each test waits at most ``LATENCY_CONT`` + 64 clocks for owed beats, and a cycle watchdog stops any test after 400,000 clocks (``+CLOCKS`` changes it). Each run ends with the line ``TEST <name> PASSED`` or ``TEST <name> FAILED``, and a failed run exits with a non-zero status through ``$fatal``. The line covers the testbench's own checks. A failed assertion inside the design is reported by the simulator, which then exits with a non-zero status (Verilator stops at it), so the run fails even where the line says ``PASSED``. The file lists also compile the check modules of ``dv/formal/pcr_checks.f``, which are bound into the design, so their assertions run in every test (among them the rule that the first beat to reach the detectors after reset carries ``first``).

Decoded nibbles are compared from symbol 1 of each run on, because symbol 0 has no predecessor. A symbol whose aligned source lies before the run, a zero-magnitude symbol, and a symbol that the channel model marks as distorted are not compared. A test may also skip the first beats of each run, which is its settle point in the test table.

Channel model
-------------

The channel model (``dv/model/pcr_channel.c``) is deterministic for a given seed. It uses its own xoshiro256** generator and Box-Muller Gaussian samples, and needs only the C library.

.. list-table::
   :header-rows: 1

   * - function
     - effect
   * - ``pcr_channel_set_modulation``
     - 16-QAM or QPSK with the differential precoder of the algorithm chapter
   * - ``pcr_channel_set_scale``
     - amplitude in input LSB per unit, 100 for 16-QAM and 250 for QPSK by default
   * - ``pcr_channel_set_ring_weights``, ``pcr_channel_set_ring_pattern``
     - random rings with given weights, or a fixed ring sequence of up to 16 symbols, from the next beat on
   * - ``pcr_channel_set_spoil``
     - whether a distorted symbol also marks the symbols after it as not compared (on by default)
   * - ``pcr_channel_set_noise``
     - AWGN at a given Es/N0
   * - ``pcr_channel_set_phase``
     - carrier phase of each polarization and Wiener phase noise (linewidth times symbol period)
   * - ``pcr_channel_set_frequency``
     - static offset in Rs and linear chirp in Hz/s at Rs = 28.8 GBd
   * - ``pcr_channel_set_skew``
     - delay of each polarization in symbols, with zero samples ahead of the data
   * - ``pcr_channel_set_pol_gain``
     - amplitude factor of each polarization, so that one polarization can clip
   * - ``pcr_channel_force``
     - forces one symbol of the next beat (see below)
   * - ``pcr_channel_beat``
     - one input beat, quantized to 10 bits with saturation
   * - ``pcr_channel_sent``, ``pcr_channel_cartesian``
     - the sent nibble of each symbol of that beat, and the decision of a receiver that knows the carrier phase

Both polarizations share the frequency offset and the laser phase noise. A forced zero is an erasure at the transmitter, so the precoder holds its quadrant and the successor still carries its own data. For 16-QAM the symbol ahead of a forced zero in the same beat is sent on the outer ring, so that pass 1 of the detector has a diagonal reference next to the erasure. A forced corner sends an outer point and replaces it with the full-scale corner of its quadrant (511 or -512 in I and Q). It is compared only when the corner lies within 10 degrees of the point. A forced rail sets I to full scale and leaves Q. A rail, and a corner away from its point, mark the symbols of that polarization as not compared up to the next inner or outer symbol and for eight symbols after it, because the distorted symbol can serve as the pass-1 base until then. With spoiling switched off only the distorted symbol itself is left out. A forced outer symbol is sent on the outer ring without distortion.

Tests
-----

.. list-table::
   :header-rows: 1

   * - test
     - seed
     - stimulus
     - checks beyond the model comparison
   * - ``smoke``
     - 11
     - 16-QAM, L = 2, no noise, 20 % bubbles, 120 beats
     - exact decoding from beat 1
   * - ``reg_reset``
     - 1
     - reset values, all-ones writes, byte strobes, errored and read-only addresses, a 24-beat run
     - reset values and masks of the register map, ``pslverr`` with zero read data on unaligned, unmapped and burst-build addresses, read-only writes ignored, counters against the testbench's own tally, clear on write
   * - ``latency``
     - 2
     - single beats and short trains after idle, and the first beat of a run at the first edge it can arrive
     - first output at exactly ``LATENCY_CONT`` clocks, measured at the ports
   * - ``static_offset``
     - 3
     - no noise, both modulations, every L, ``INIT_OFFSET`` of 0, 0.12, -0.3 and 0.45 Rs with offsets of 0, +0.05, -0.08 and +0.1 Rs from it, 160 beats each
     - exact decoding from beat 1 at zero offset and from beat 64 otherwise
   * - ``wrap``
     - 4
     - 16-QAM, L = 2, no noise, chirp from 0.45 Rs through the wrap to -0.45 Rs over 1200 beats, ``INIT_OFFSET`` 0.45 Rs
     - exact decoding from beat 64, eight ``W_EST`` reads within 0.01 Rs of the channel
   * - ``zero_sat``
     - 5
     - no noise, up to four forced zeros and corners per beat and one whole beat of zeros, in 16-QAM at L = 2 and QPSK at L = 8, then a 16-QAM run that adds rails in I
     - exact decoding from beat 1 in the first two runs, ``SAT_COUNT`` and ``ZERO_COUNT`` against the testbench's own tally of the input
   * - ``bubbles``
     - 6
     - 16-QAM, L = 4, 20 dB, phase noise, ``ALIGN`` 5, run once without and once with 30 % bubbles
     - identical output beat sequences
   * - ``reset_mid``
     - 7
     - reset asserted between clock edges in mid-run, an ID read whose setup phase is the first clock after release, a new run with 7 symbols of skew
     - read completes normally with the ID value, registers at reset values, exact decoding of the new run from beat 8
   * - ``apb_midstream``
     - 8
     - ``GAIN``, ``INIT_OFFSET``, ``ALIGN`` and ``CTRL`` written during a 16-QAM run, then disable and enable again inside the drain with QPSK input
     - exact decoding of both runs, read-back values, ``STATUS`` active, draining and active again, the last beat of the first run at the edge of the disable write (*E*) and the first beat of the second run at the first valid beat from *E* + ``LATENCY_CONT`` + 3 on
   * - ``run_isolation``
     - 9
     - four runs of alternating modulation and L with offsets of 0.3, -0.3, 0.2 and -0.45 Rs, each enabled again inside the drain of the one before, so that they follow at the shortest guard, with 10 % bubbles
     - exact decoding of every run from beat 1, the edges of each handover as in ``apb_midstream``
   * - ``random``
     - 21, 22, 23, 26, 28
     - three runs each of random modulation, L, bypass, gains, skew and ``ALIGN``, ``INIT_OFFSET``, offset within 0.06 Rs of it, Es/N0 of 15 to 26 dB (9 to 26 dB for QPSK), phase noise and bubbles, with ten random APB accesses per run (reads of any register, counter clears, and writes of settings that keep the enable set)
     - none
   * - ``dr02``
     - 31
     - 16-QAM, L = 1, no noise, rings inner, middle+, middle-, inner repeated
     - exact decoding from beat 1
   * - ``dr03``
     - 32
     - 16-QAM with six in seven symbols on the middle ring, no noise, every L
     - exact decoding from beat 1
   * - ``dr04``
     - 33
     - 16-QAM, carrier phase 45 degrees, no noise, L = 1, 2 and 4
     - exact decoding from beat 1
   * - ``dr09``
     - 34
     - QPSK, L = 8, 12 dB, offset and chirp, runs of up to 12 bubbles
     - identical output beat sequences with and without bubbles
   * - ``dr10``
     - 35
     - 16-QAM, L = 8, 18 dB, 1500 beats
     - symbol error rate at most twice that of the known-carrier receiver plus 2e-4, ring error rate at most 1.5 times plus 2e-4, from beat 64
   * - ``dr13``
     - 36
     - QPSK, no noise, offsets of 0.06, -0.09, 0.11 and -0.03 Rs from ``INIT_OFFSET`` 0, one per L
     - exact decoding from beat 64
   * - ``dr14``
     - 37
     - 16-QAM, L = 1 and 4, no noise, a forced zero every 3 to 12 lanes
     - reliability 0 on each zero and its successor, exact decoding of every successor
   * - ``dr15``
     - 38
     - no noise, carrier phase 0, both modulations, full-scale corners on every 2 to 9 lanes and a rail in I every tenth beat
     - exact decoding around the corners
   * - ``drain_status``
     - 39
     - ``STATUS`` read back to back from the clock after a disable write, once while beats arrive and once after the stream stops, with an enable inside the drain
     - ``STATUS`` draining for half the drain or more
   * - ``ring_subsets``
     - 61
     - no noise, a lead-in of equally likely rings (8 beats, or 96 beats where the offset differs from ``INIT_OFFSET``), then 16-QAM of inner and middle, outer only and inner only, each at zero offset from ``INIT_OFFSET`` of 0.3, -0.4 and 0.45 Rs and at +0.08, -0.09 and -0.1 Rs from 0.1, -0.2 and 0 Rs, and QPSK at +0.1 Rs from 0.2 Rs and at -0.35 Rs
     - exact decoding from beat 1, or from beat 64 inside a 96-beat lead-in, register reads during traffic
   * - ``middle_only``
     - 62
     - as ``ring_subsets`` with middle-ring symbols only after the lead-in, at 0 Rs, at 0.3 Rs and at +0.08 Rs from -0.1 Rs
     - exact decoding, register reads during traffic
   * - ``saturation_exact``
     - 63
     - no noise, carrier phase 0, corners on every 2 to 9 lanes of either polarization or of polarization 0 only, zeros every 8 to 20 lanes and a rail in I every tenth beat, spoiling off, 16-QAM at L = 2 and 4 and QPSK at L = 8
     - exact decoding of every symbol that keeps its phase, reliability 0 on every saturated symbol, ``SAT_COUNT`` and ``ZERO_COUNT`` against the testbench's tally, register reads during traffic
   * - ``overdriven_pol``
     - 64, 66
     - no noise, polarization 0 at 1.25 times the amplitude, so that its outer points clip within 15 degrees of an axis: 16-QAM at carrier phases of 47 and 133 degrees with zero offset, where every outer point of polarization 0 clips, and at 20 degrees with 0.1 Rs
     - exact decoding of every symbol that is not saturated, reliability 0 on every saturated symbol, register reads during traffic
   * - ``ring_mix_lead``
     - 67
     - no noise, 24 runs with a lead-in of equally likely rings as in ``ring_subsets``. At each L there are five 16-QAM runs (inner and middle, middle only, outer only, inner only, inner and outer) at ``INIT_OFFSET`` of 0, 0.3, -0.45 and 0.44 Rs for L = 1, 2, 4 and 8, with offsets of -0.12, -0.06, 0, +0.07 and +0.12 Rs from it in rotation, and one QPSK run, at +0.12 Rs from 0.45 Rs, -0.12 Rs from -0.3 Rs, 0 Rs and +0.09 Rs from 0.2 Rs for L = 1, 2, 4 and 8
     - exact decoding from beat 1, or from beat 64 inside a 96-beat lead-in, register reads during traffic
   * - ``ring_mix_start``
     - 68
     - no noise, 18 runs of 16-QAM with two rings from the first beat (inner and middle, inner and outer, middle and outer), rings equally likely at L = 1 and 2 and points equally likely at L = 4 and 8. Each mix runs 200 beats at every L at zero offset from ``INIT_OFFSET`` of 0, 0.3, -0.45 and 0.2 Rs, and 250 beats at L = 2 with +0.1 Rs from -0.2 Rs and at L = 8 with -0.11 Rs from 0.45 Rs
     - exact decoding from beat 1 at zero offset and from beat 96 otherwise, register reads during traffic
   * - ``align_limits``
     - 71
     - no noise, zero offset, carrier phases of 25 and -40 degrees, 120 beats per run: 16-QAM at L = 2 with the tracker bypassed and ``ALIGN`` 47 on polarization 0 against a skew of 47 symbols on polarization 1, then QPSK at L = 4 with ``ALIGN`` 47 on polarization 1 against the same skew on polarization 0
     - exact decoding from beat 30
   * - ``gain_legal``
     - 72
     - ``GAIN`` writes with ``ACQ_KR`` equal to and below ``ACQ_KW``, ``TRK_KR`` below and equal to ``TRK_KW``, and such values merged through one byte strobe, the first of them in the clock after a reset, then legal writes through a strobe and whole, then a noise-free 16-QAM run at L = 2 and +0.04 Rs on the legal value 0x0010_E752 with two refused writes during it
     - ``pslverr`` on each refused write and ``GAIN`` unchanged after it, the legal values read back, exact decoding from beat 64
   * - ``saturated_roles``
     - 73
     - no noise, zero offset, spoiling off, corners forced on lanes 0, 1, 23, 46 and 47 of alternating polarizations from beat 2 on and on lanes 10 to 12 of every third beat, so that clipped symbols with a turned phase (20 to 30 degrees) are both ends of tracker pairs inside a beat and across its edge, taps of every pass and part of the envelope sample: QPSK at L = 1 and 8, 16-QAM at L = 1 and 8
     - exact decoding of every symbol that is not saturated, reliability 0 on every saturated symbol, register reads during traffic. Without noise a turned tap of up to 30 degrees does not change a decision, so the rule that keeps saturated symbols out of every estimate is checked only through the comparison with the model once the model carries it

Both ring-mix tests log each run with its number (from 0, in the order above), settings and error count.

The first test of the list also runs from a random initial state of ``pcr_top``.

Running
-------

The testbench is built once and the test is chosen at run time with ``+TEST=name`` and ``+SEED=n``. The reference model and the channel model are compiled as C. With Verilator::

    verilator --binary --timing --assert --x-initial unique --x-assign unique \
      -f dv/tb/top_verilator.f libmodel.a -LDFLAGS -lm --top-module tb -o Vtb
    Vtb +TEST=static_offset +SEED=3
    Vtb +TEST=smoke +SEED=11 +verilator+rand+reset+2

``libmodel.a`` holds every file of ``dv/model`` except the model self-test. The commands of the simulator, including the run from a random start state, are in the make include of ``tools/``, and ``make test`` runs the whole list on both simulators.

Results
-------

The tests that are expected to fail are listed in ``dv/known_failures.txt`` with their reasons, once for each simulator. For every top-level test on that list the reason states that the output of the design matches the reference model, so the failing check is a decode or error-rate check that the algorithm as specified does not meet.

.. list-table:: Known failures of the top-level tests
   :header-rows: 1

   * - test
     - seed
     - failing check
   * - ``dr10``
     - 35
     - symbol error rate at 18 dB above twice that of the known-carrier receiver, because the reference noise of the L = 8 detector and the tracker cost more than that
   * - ``middle_only``
     - 62
     - exact decoding from beat 137. The tracker holds the rate on middle-ring pairs, but pass 1 keeps the last diagonal anchor while the carrier phase drifts past the 26.6 degree sub-point margin.
   * - ``ring_mix_lead``
     - 67
     - exact decoding from about beat 103 in the middle-only runs at an offset from ``INIT_OFFSET``, for the same reason as ``middle_only``
   * - ``ring_mix_start``
     - 68
     - exact decoding in run 5 (middle and outer rings from the run start, L = 2). The refined envelope sample settles 12 to 16 % high for this mix, and outer symbols are taken for middle ones.

``dr02`` and ``overdriven_pol`` with seed 66, which failed their decode checks on the reference model before, were taken off the list with the refined envelope sample of the algorithm chapter ("Refined sample", commit 0fa549e). No result of the current commit is recorded in this chapter.

The paragraphs and the table below record earlier runs and do not describe the present design. The model figures are those of the three-pass detector of commit 70cf563. The design results were taken on the simulator with the seeds of the list, against the RTL of commit 1d92305 together with the uncommitted detector and formal-check changes that were in the working tree at that time. At that commit the design did not yet follow the envelope and burst-cut rules of the specification, so many tests failed on the comparison with the model. The tests ``ring_mix_lead``, ``ring_mix_start`` and ``align_limits`` did not exist then.

.. list-table::
   :header-rows: 1

   * - tests
     - result
     - first difference
   * - ``smoke``, ``reg_reset``, ``latency``, ``wrap``, ``run_isolation``, ``random`` (seed 23), ``dr03``, ``dr04``, ``dr09``, ``dr13``, ``drain_status``
     - pass
     -
   * - ``static_offset``, ``zero_sat``, ``bubbles``, ``reset_mid``, ``apb_midstream``, ``random`` (seeds 21, 22, 26 and 28), ``dr14``, ``dr15``, ``ring_subsets``, ``saturation_exact``, ``overdriven_pol`` (seed 64)
     - fail
     - data and reliability, because the 16-QAM envelope was not held from beat 6 and did not follow the decisions from beat ``K`` on, and unusable symbols were not replaced in the envelope samples (in ``ring_subsets`` a ``W_EST`` read differed first)
   * - ``dr02``, ``dr10``, ``middle_only``, ``overdriven_pol`` (seed 66)
     - fail
     - decode checks, which also failed on the reference model of that commit (see below)

To separate the specification from the design, every test was also run with a second instance of the reference model of commit 70cf563 in place of the design, in a scratch harness that is not part of the repository. Every test passed there except the following, whose decode checks failed on the algorithm as specified at that commit:

* ``dr02``: 7325 wrong nibbles. The blind mean of the repeated inner, middle+, middle-, inner pattern was 2.29 d, 24 % low, which put middle symbols above the tentative outer threshold. The decision-directed samples started at beat ``K`` and followed decisions that were partly wrong, so the envelope recovered slowly. In a 400-beat run of the same stimulus on that model, 238 nibbles from beat 100 on were wrong and none from beat 200 on, while each run of the test lasts 150 beats.
* ``middle_only``: errors from beat 37 of the first run. With no inner or outer symbol, the tracker of that commit had no pairs and ran on with the rate that it had after the lead-in, and pass 1 kept the anchor of the last diagonal symbol, so the phase drifted until the sub-point decisions flipped. Since commit a8d0fe3 the tracker measures the frequency on middle-ring pairs of the same sub-point in a beat without a diagonal pair, and the listed failure starts at beat 137.
* ``overdriven_pol`` with seed 66: 42 errors at the start of the run at 47 degrees. Clipping hits only outer points, so the substituted lanes of the blind sample held too few outer symbols and the envelope of the first beats was low. Seed 64 passed.
* ``dr10``: symbol error rate 1.27e-2 against 5.2e-4 for the known-carrier receiver.

Burst testbench
===============

The burst testbench drives ``pcr_top`` at 48 lanes with ``BURST`` = 1. It is the module ``tb_burst`` in ``dv/tb/pcr_tb_burst.sv``, with its classes in the package ``pcr_tb_burst_pkg`` (``dv/tb/pcr_tb_burst_pkg.sv``). It reuses the port bundle, the random generator, the APB and stream drivers and the environment of the continuous testbench. Its scoreboard extends ``pcr_scoreboard`` with the burst build of the reference model (``pcr_model_new(48, 1)``) and takes over the APB monitor, the idle-bus check and the counter tally. A model latency that differs from ``LATENCY_BURST`` of the package is reported as an error, and every check is timed by the model's latency.

At every rising edge the scoreboard compares ``irq_o`` with ``pcr_model_irq`` of the previous edge, compares the output ports with the next expected beat of the model, passes a valid input beat to the model and then the APB access that completes at that edge. Every delivered beat and every read is compared with the model, as in the continuous testbench. The background reader runs in every burst test, from the first queued beat until the last expected beat has left, over the whole register map of the burst build (27 addresses), and each test requires a read of every address during traffic, except the tests with short traffic, whose rows give the number of reads they require.

Checks against the channel
--------------------------

The burst channel records, for each lane of each driven beat, the burst it belongs to, the payload index and the sent nibble of both polarizations. ``ALIGN`` stays 0 in the burst tests, so lane ``j`` of an output beat is lane ``j`` of the input beat ``LATENCY_BURST`` edges earlier.

.. list-table::
   :header-rows: 1

   * - check
     - rule
   * - kept lanes
     - every lane in ``m_tkeep_o`` holds a payload symbol, and the payload indices of a burst arrive in order without a gap or a repeat
   * - decoded nibble
     - equal to the sent nibble from payload symbol 0 on, for every noise-free payload symbol that was sent before a cut
   * - start marker
     - set exactly on the beats that hold payload symbol 0
   * - reliability
     - 0 on every delivered symbol that was saturated at the input
   * - ``m_tlast_o``
     - set on the beat that holds the last payload symbol, and on every beat without kept lanes
   * - delivered count
     - each burst delivers the number of payload symbols its test requires
   * - reports
     - flags, ``REPORT_LOCK`` equal to 256 plus the lane of preamble symbol 0, and ``REPORT_OFFSET`` within 2^14 of the burst's offset where the test requires it

The gate thresholds of the tests (``GATE_OPEN`` 600, ``GATE_CLOSE`` 400, ``GATE_HOLD`` 47) open the gate on preamble symbol 0 of every burst whose power is at least 0.7, which is why the expected lock index is 256 plus the lane of that symbol. The guard noise of 3 LSB rms per component keeps the energy near 240, below both thresholds.

Burst channel
-------------

The burst channel (``dv/model/pcr_channel_burst.c``) queues bursts and segments and sends them one beat at a time, with guard after the queue runs dry. It uses its own xoshiro256** generator and needs only the C library.

.. list-table::
   :header-rows: 1

   * - function
     - effect
   * - ``pcr_burst_channel_set_modulation``, ``_set_scale``
     - 16-QAM (100 LSB per unit) or QPSK (250 LSB per unit)
   * - ``pcr_burst_channel_set_noise``, ``_set_linewidth``, ``_set_chirp``
     - AWGN at a given Es/N0, Wiener phase noise and a linear chirp, for the bursts queued afterwards
   * - ``pcr_burst_channel_set_guard``
     - guard noise in LSB rms per component, 0 for zeros
   * - ``pcr_burst_channel_set_ring_weights``
     - relative frequencies of the rings in the payload of the bursts queued afterwards, all zero for the uniform draw
   * - ``pcr_burst_channel_set_pol_gain``
     - amplitude factor of each polarization for the bursts queued afterwards
   * - ``pcr_burst_channel_add_burst``
     - a burst with its offset, carrier phase and power: the full format, part A followed by data where the sync word should be, or part A followed by data
   * - ``pcr_burst_channel_cut``
     - the burst falls silent after a given number of symbols, which closes the gate
   * - ``pcr_burst_channel_add_segment``
     - guard, a loud stretch of constant phase steps, or loud random data
   * - ``pcr_burst_channel_beat``
     - the next input beat
   * - ``pcr_burst_channel_burst``, ``_payload_index``, ``_sent``
     - burst, payload index and sent nibble of each lane of that beat
   * - ``pcr_burst_channel_lock``, ``_start``, ``_payload_start``, ``_offset``
     - per burst: the lock index, the symbol index of preamble symbol 0 and of payload symbol 0, and the offset

Each burst starts its carrier afresh, with its own offset, phase and quadrant 0, so nothing of one burst carries into the next. The payload is precoded from the quadrant of the last sync symbol and its nibbles follow the transmitter convention of the algorithm chapter.

Tests
-----

.. list-table::
   :header-rows: 1

   * - test
     - seed
     - stimulus
     - checks beyond the model comparison
   * - ``burst_basic``
     - 41
     - three noise-free 16-QAM bursts, L = 2, offsets 0.05, -0.1 and 0.15 Rs, 960 payload symbols
     - exact decoding, three reports, ``BURST_COUNT`` 3, ``NOSYNC_COUNT`` 0, input counters against the testbench's own tally
   * - ``burst_lane47``
     - 42
     - preamble symbol 0 on lane 47 in two bursts of each modulation
     - exact decoding, lock 303
   * - ``burst_back_to_back``
     - 43
     - eight bursts at the minimum guard of 192 symbols, offsets alternating in sign with steps of 0.2 Rs, random power
     - exact decoding of every burst, each report with its own lock and offset
   * - ``burst_lookalike``
     - 44
     - twelve loud stretches of constant phase steps, random data and part A alone between noise
     - no output beat, one no-sync report per gate opening, ``NOSYNC_COUNT`` equal to ``BURST_COUNT``
   * - ``burst_reset_mid``
     - 45
     - reset in the payload of a burst, an ID read whose setup phase is the first clock after reset, the rest of the burst, then a new burst
     - ID read back, empty FIFO, nothing of the interrupted burst, exact decoding of the next, ``BURST_COUNT`` 1, 12 reads during traffic
   * - ``burst_gate_close_preamble``
     - 46
     - bursts cut after 20, 100 and 200 symbols, then a normal burst
     - no output, no-sync reports with lock 0, ``NOSYNC_COUNT`` 3
   * - ``burst_gate_close_payload``
     - 47
     - bursts with ``PAYLOAD_LEN`` 3000 cut after 700 and 1234 payload symbols
     - exact decoding up to the cut, one empty closing beat with ``m_tlast_o`` per burst, truncated reports
   * - ``burst_sync_timeout``
     - 48
     - QPSK bursts without the sync word and with part A alone, ``SYNC_TIMEOUT`` 250, then a normal burst
     - two no-sync reports, ``NOSYNC_COUNT`` 2
   * - ``burst_fifo_full``
     - 49
     - 19 short QPSK bursts without a pop, then a ``REPORT_POP`` write completing at the edge that stores the report of the last burst
     - ``LOST_COUNT`` 2, reports of bursts 1 to 15 in order, the last report stored with the lost flag
   * - ``burst_regs_midburst``
     - 50
     - ``CTRL``, ``GAIN``, thresholds and ``INIT_OFFSET`` written in the preamble, ``PAYLOAD_LEN`` written while the burst before delivers its payload
     - each burst delivers the length set before its start, exact decoding
   * - ``burst_bubbles``
     - 51
     - three bursts with 22 dB Es/N0, phase noise and a chirp of 8e15 Hz/s, sent without and with 35 % bubbles in runs of up to six
     - identical output beats and reports
   * - ``burst_seed``
     - 52
     - two bursts at +0.2 Rs with ``INIT_OFFSET`` 0, 16-QAM with the rate seed and QPSK without
     - exact decoding from payload symbol 0, ``W_EST`` in the payload and ``REPORT_OFFSET`` within 2^14 of 0.2 Rs
   * - ``burst_ring_subsets``
     - 53
     - noise-free 16-QAM payloads of 3000 symbols with inner and middle, middle only, outer only, inner only and all rings at 0.25, -0.25, 0.17, -0.22 and -0.08 Rs, then three QPSK bursts at the first three offsets
     - exact decoding from payload symbol 0, reports with lock and offset
   * - ``burst_disable_cut``
     - 54
     - a disable whose last accepted beat lies in the payload, in part A and between the seed window and the sync word, each time with the enable set again after the drain while the cut burst is still loud, then a normal burst
     - payload cut: every accepted payload symbol delivered, one empty closing beat, a truncated report with its lock. Preamble and sync search: nothing delivered, a no-sync report. The rest of the cut burst ignored, the next burst exact, ``BURST_COUNT`` 2
   * - ``burst_clipped_pol``
     - 55
     - polarization 0 at 1.25 times the amplitude in three noise-free 16-QAM bursts (0 Rs at 47 degrees, where every outer point of part A clips, 0.2 Rs and -0.15 Rs), then at 1.5 times in two QPSK bursts
     - exact decoding of every payload symbol that is not saturated, reliability 0 on every saturated one, reports
   * - ``burst_reports``
     - 56, 57
     - QPSK at L = 2: writes whose byte strobes leave ``CTRL``, ``ALIGN`` and ``IRQ_EN`` alone, a 10-symbol payload that ends in the sync beat, an empty payload, a burst without the sync word and two normal bursts whose reports wait while ``IRQ_EN`` is cleared and set again, clears of the burst counters, and a ``REPORT_POP`` write to the empty FIFO that meets the push of the next report
     - no ``pslverr`` on the partial writes, ``CTRL.ENABLE`` kept, 10 and 0 symbols delivered, ``irq_o`` following ``IRQ_EN``, ``NOSYNC_COUNT`` 1 and every burst counter 0 after its clear, the report that meets the pop kept
   * - ``burst_reset_states``
     - 57
     - 16-QAM at L = 4 with the rate seed, ``PAYLOAD_LEN`` 600: reset while idle, with the guard, the preamble, the sync search and the payload of a burst at the output stage, and inside the drain of a disable that follows a whole burst
     - ID read in the first clock after each reset, empty FIFO, exact decoding and ``BURST_COUNT`` 1 for the whole burst, ``STATUS.DRAINING`` in the drain and ``STATUS`` 0 after the reset, 12 reads during traffic
   * - ``burst_ring_mix``
     - 58
     - noise-free 16-QAM bursts with 2000 payload symbols, six at each L (inner and middle, middle only, outer only, inner only, inner and outer, middle and outer) at offsets of ±0.05, ±0.15 and ±0.25 Rs in an order shifted for each L, with the rate seed at L = 2 and 8
     - exact decoding from payload symbol 0, 2000 symbols delivered per burst, reports with lock and offset
   * - ``burst_qpsk_offsets``
     - 59
     - noise-free QPSK bursts with 2000 payload symbols, six at each L at offsets of 0.25, -0.2, 0.1, -0.25, 0 and 0.2 Rs rotated by one for each L, with the rate seed at L = 1 and 4
     - exact decoding from payload symbol 0, 2000 symbols delivered per burst, reports with lock and offset
   * - ``burst_short_payload``
     - 60
     - eight noise-free 16-QAM bursts, L = 2, no rate seed, ``PAYLOAD_LEN`` 24, at offsets from -0.2 to 0.15 Rs in steps of 0.05 Rs, preamble symbol 0 on lanes 3, 8 and so on to 38, then for each ``PAYLOAD_LEN`` of 1, 2, 47, 48 and 49 five 16-QAM bursts whose last payload symbol falls on lanes 0, 1, 23, 46 and 47, at L = 1, 2, 4, 8 and 1 and random offsets within ±0.2 Rs, then two groups (L = 1 and 4) of five bursts with 47 payload symbols of inner and middle 16-QAM points ending on lanes 0, 1, 23, 39 and 46, each followed by 48 outer-ring data symbols at the burst's frequency and 42° off its carrier
     - exact decoding from payload symbol 0, every payload symbol delivered, reports with lock and offset. A copy of the model whose detector takes taps after the last payload symbol, which is not kept, differed from the RTL on 6 output beats of the last groups
   * - ``burst_start_lanes``
     - 64
     - noise-free bursts whose gate opens on preamble symbol 0 on lanes 0, 1, 23, 46 and 47, five 16-QAM bursts at L = 8 and five QPSK bursts at L = 2 with the rate seed, ``PAYLOAD_LEN`` 96, random offsets within ±0.24 Rs
     - exact decoding from payload symbol 0, 96 symbols delivered per burst, reports with lock and offset
   * - ``burst_saturated_roles``
     - 65
     - noise-free bursts with polarization 0 at 1.5 times the amplitude (16-QAM, outer points clip) or 4.5 times (QPSK), two bursts of 600 payload symbols per run at L = 1 and 8, random start lanes and offsets within ±0.2 Rs
     - exact decoding of every symbol that is not saturated, reliability 0 on every saturated symbol, more than 1000 saturated payload symbols, reports with lock and offset
   * - ``burst_open_lanes``
     - 61
     - one noise-free 16-QAM burst with preamble symbol 0 on each of the 48 lanes, in an order drawn from the seed, L = 2 with the rate seed, ``PAYLOAD_LEN`` 96, random offsets within ±0.2 Rs, sent in groups of eight so that the reports fit in the FIFO
     - exact decoding from payload symbol 0, 96 symbols delivered per burst, reports with lock and offset
   * - ``burst_out_of_range``
     - 62
     - two 16-QAM bursts at 0.05 Rs, L = 2 with the rate seed, ``PAYLOAD_LEN`` 4800. The first has a chirp of 3e16 Hz/s (30 GHz/us), which moves the carrier by about 0.18 Rs between the seed and the end of the payload.
     - 4800 symbols delivered per burst, ``REPORT_FLAGS`` 9 (valid and tracker out of range) with the lock of the first burst, a normal report for the second. Decoding is compared with the model only, for both bursts.
   * - ``burst_hold_back_to_back``
     - 66
     - ``GATE_HOLD`` 100, ``PAYLOAD_LEN`` 300 and ``SYNC_TIMEOUT`` 400, 16-QAM at L = 8 without the rate seed, ``INIT_OFFSET``, ``IRQ_EN`` and the gains at reset, one beat per clock: 400 guard symbols, noise-free bursts at +0.2 Rs and -0.2 Rs separated by the minimum guard of 192 symbols, 600 guard symbols, then a disable. The first burst closes the gate about 130 symbols into the guard.
     - both bursts decoded exactly and reported with their lock and offset, ``BURST_COUNT`` 2, ``NOSYNC_COUNT`` 0, 8 reads during traffic
   * - ``burst_close_seed_edge``
     - 67
     - ``GATE_CLOSE`` 65535, so that the gate closes ``GATE_HOLD`` + 1 symbols after it opens, ``PAYLOAD_LEN`` 200, L = 8, no rate seed, ``INIT_OFFSET`` 0. One run each for ``GATE_HOLD`` 100, 126 and 127: 384 guard symbols, then a burst at +0.25 Rs and carrier phase 0 with preamble symbol 0 on lane 0, silent with zero guard from burst symbol 112 on, so that the gate stays shut when it is armed again on symbol 144 and the tracker measures nothing after the burst. Part A is detected on symbol 51 and e = 128, so the close falls before e, one symbol before it and on it.
     - one no-sync report with lock 0 and ``REPORT_OFFSET`` within 2^14 of 0, ``REPORT_FLAGS`` 0x03 before e and 0x0B on e, ``W_EST`` afterwards within 2^14 of 0 before e and of 0.25 Rs on e, ``BURST_COUNT`` 1, ``NOSYNC_COUNT`` 1, 6 reads during traffic
   * - ``burst_close_tracker``
     - 68
     - as ``burst_close_seed_edge`` with ``GATE_HOLD`` 60 and 90, which put the close into beat 1 after the detection and a beat ahead of the seed, and the burst silent from symbol 64 on, because the gate is armed again on symbol 96
     - as ``burst_close_seed_edge`` before e: ``REPORT_FLAGS`` 0x03 and ``W_EST`` within 2^14 of 0
   * - ``burst_disable_search``
     - 69
     - the burst of ``burst_close_seed_edge`` with ``GATE_CLOSE`` 400 and ``GATE_HOLD`` 47, a disable after burst beat 1, which holds the detection, while the stream waits, the enable set again after the drain, then burst beats 2 to 8 with a pause after beats 3, 5 and 8, the rest of the burst, and a normal burst at -0.1 Rs after 600 guard symbols
     - ``W_EST`` within 2^14 of 0 at each pause, nothing delivered and a no-sync report (0x03, lock 0, ``REPORT_OFFSET`` within 2^14 of 0) for the cut burst, the next burst exact with its report, ``BURST_COUNT`` 2, ``NOSYNC_COUNT`` 1, 12 reads during traffic

A test fails when a check fails, when fewer output beats or nibbles were compared than it requires, or when expected beats are still owed after ``LATENCY_BURST`` + 64 clocks.

Running
-------

The file lists ``dv/tb/burst_sim.f`` and ``dv/tb/burst_verilator.f`` hold the sources with the burst RTL, and ``dv/tb/tests_burst.txt`` the test list. With Verilator::

    verilator --binary --timing --assert --x-initial unique --x-assign unique \
      -f dv/tb/burst_verilator.f libmodel.a -LDFLAGS -lm --top-module tb_burst -o Vtb_burst
    Vtb_burst +TEST=burst_basic +SEED=41

Results
-------

No simulator run of a burst test is listed in ``dv/known_failures.txt``. The Verilator runs of the burst tests that the README's known-issues table names are listed, because they pass on the simulator only since fixes that came after the last Verilator build of the burst testbench. ``burst_short_payload`` (seed 60) and ``burst_long_lead`` (seed 63) left the list when their simulator runs passed. They had failed on the fast envelope gain of burst beats 2 to 6 and on a ``W_EST`` read before the first burst after reset. ``burst_clipped_pol`` was taken off the list with the refined envelope sample of the algorithm chapter (commit 0fa549e), which the burst build uses for 16-QAM on a polarization whose beat holds a saturated symbol. No result of the current commit is recorded in this chapter.

``burst_hold_back_to_back``, ``burst_close_seed_edge``, ``burst_close_tracker`` and ``burst_disable_search`` were run on the simulator with the seeds of the list and the model of the present specification. Against the RTL of commit 86c006e all four failed. ``burst_hold_back_to_back`` delivered and reported the first burst only (``BURST_COUNT`` 1), ``burst_close_seed_edge`` read ``REPORT_FLAGS`` 0x0B and ``W_EST`` 0x400000 with ``GATE_HOLD`` 100 and 126, ``burst_close_tracker`` read ``W_EST`` 0x400000 with ``GATE_HOLD`` 60 and 90, and ``burst_disable_search`` read ``W_EST`` 0x400000 at every pause. With the gate armed at its close (commit ff02fc4) ``burst_hold_back_to_back`` passed, and with the preamble search also ended at a gate close and at the cut of a run (commit 3cffe4d) all four passed, on the simulator and on Verilator 5.052.

The following paragraphs record earlier runs and do not describe the present design. They name only the tests that were run, and ``burst_ring_mix``, ``burst_qpsk_offsets``, ``burst_short_payload``, ``burst_open_lanes`` and ``burst_out_of_range`` did not exist then.

Against the same RTL as the top-level runs (commit 1d92305 with the uncommitted changes named there) on the simulator, ``burst_basic``, ``burst_reset_mid``, ``burst_sync_timeout``, ``burst_gate_close_payload``, ``burst_regs_midburst`` and ``burst_seed`` passed. ``burst_lane47``, ``burst_lookalike``, ``burst_back_to_back``, ``burst_gate_close_preamble`` and ``burst_fifo_full`` failed on reads during traffic, where ``BURST_COUNT`` counted a burst start and ``STATUS.GATE`` followed the gate earlier than at *t* + 9 and *t* + 8. ``burst_bubbles``, ``burst_ring_subsets`` and ``burst_clipped_pol`` failed on data and reliability (envelope rules), and ``burst_disable_cut`` failed because no closing beat and no report followed a disable. On Verilator 5.052, ``burst_lookalike``, ``burst_disable_cut`` and ``burst_ring_subsets`` gave the same results with the first differences at the same edges against the same RTL, as did ``burst_basic``, ``burst_fifo_full`` and ``burst_clipped_pol`` against the RTL of commit f8fb6b4. The continuous tests ``ring_subsets``, ``saturation_exact``, ``overdriven_pol`` (seed 64) and ``dr15`` gave the same results on Verilator as on the simulator against the RTL of commit 1d92305, with the same first differences and the same numbers of compared beats, nibbles and reliabilities.

In the runs recorded with commit 70dbfb9, with the reference model in place of the design, every burst test passed except ``burst_clipped_pol``, whose decode check failed on the algorithm as specified at that commit. In the burst at 0 Rs and 47 degrees every outer point of part A on polarization 0 clips, so the substituted lanes of the blind samples held inner symbols only. The envelope of the preamble was about half its value, and the payload decisions that the decision-directed samples then followed were wrong.
