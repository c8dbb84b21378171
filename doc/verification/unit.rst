Unit testbenches
================

The frequency tracker (``pcr_cfo``) and the MSDD detector (``pcr_msdd``) have testbenches of their own in ``dv/unit``. Each drives the unit's ports directly with beats and compares every output beat with the unit-level functions of the reference model, which the testbench calls over DPI as each beat enters the unit. The MSDD testbench instantiates the detector twice, with ``POL`` = 0 and 1, and gives each polarization its own stream and its own envelope, so a detector that reads the wrong envelope fails.

Structure
---------

Stimulus comes from a xorshift generator inside the testbench, seeded from the test and the ``+SEED`` plusarg. Every simulator therefore sees the same beats, and a failing case can be replayed on the other simulator. The driver sends the valid beats of a test in order, with random bubbles and, in some tests, gaps longer than the unit's latency. A bubble carries random data and a random sideband, first flag and burst fields included, which the unit must ignore. The sideband of a valid beat has its burst fields at zero, as the continuous build delivers it. ``valid_i`` is low during reset, as it is inside the block, where the valid registers upstream are reset too.

At every rising edge out of reset the scoreboard samples the unit's inputs and outputs. A valid input beat is passed to the model, after a model clear when ``sb.first`` is set, and its expected output is due exactly ``LAT_CFO`` or ``LAT_MSDD`` edges later. At that edge ``valid_o`` must be high and the beat must match. ``valid_o`` high at any other edge, or unknown at any edge, is an error. Reset flushes the beats in flight, and the unit must then produce no output until the next beat.

.. list-table:: Output checks
   :header-rows: 1

   * - unit
     - field
     - rule
   * - both
     - ``sb_o``
     - equal to the ``sb_i`` of the same beat
   * - ``pcr_cfo``
     - ``polar_o.phase``
     - ``psi`` of the model, every symbol
   * - ``pcr_cfo``
     - ``polar_o.mag``, ``ring``, ``zero``, ``sat``
     - equal to the input
   * - ``pcr_cfo``
     - ``w_est_o``
     - see below
   * - ``pcr_msdd``
     - ``polar_o.phase``
     - ``d`` of the model, every symbol
   * - ``pcr_msdd``
     - ``polar_o.ring``
     - pass-1 ring of the model, every symbol
   * - ``pcr_msdd``
     - ``polar_o.mag``, ``zero``, ``sat``
     - equal to the input

The interface chapter fixes when a ``W_EST`` read at the ports shows the ``w`` of a beat, but not how that delay is split between the tracker and the register block. The testbench therefore accepts at each edge the ``w`` of any beat from the one on the output (or the last one that left it) to the newest one already registered by the unit. Before the first beat after reset only 0 is accepted. When no newer beat is in flight, as at the end of every test, this leaves exactly one value.

Two checks do not use the model. The tracker tests with a static offset require the model's ``w`` to lie within 2^14 (1/1024 Rs) of the true offset from beat 200 on (beat 150 in the offset tests and in ``cfo_middle_pairs``). The noise-free MSDD tests send a differentially coded constellation and check the unit against the sent data: the pass-1 ring must be the sent ring once a diagonal symbol has been seen since the clear, and the quadrant step decoded from ``d`` with the sent point's sub-point offset must equal the sent step when the symbol and its predecessor are not zero magnitude and every tap lies after the first diagonal symbol.

A test fails when any check fails, when no beat was compared, when a noise-free MSDD test checked no symbol against the sent data, or when the watchdog of 400,000 clocks expires. Every test prints ``TEST <name> PASSED`` or ``TEST <name> FAILED``, and the run ends with a line ``N passed, N failed`` and a non-zero exit status after any failure.

Stimulus
--------

The tracker testbench builds phases from a carrier phase accumulator of 32 bits per polarization, shared frequency and optional sweep, plus uniform phase noise. 16-QAM points sit at 128 LSB (inner and outer) and 204 and 52 LSB (middle) within a random quadrant, with the matching tentative ring. QPSK symbols get a random tentative ring, which the tracker must ignore. ``dphi`` is formed from the generated phases the way the converter forms it, with phase 0 before the first symbol of a run and for zero-magnitude symbols.

The MSDD testbench builds ``psi`` the same way with a residual slope in LSB per symbol. Point magnitudes use ``d`` = 40 for polarization 0 and 50 for polarization 1, with ``ENV`` = 2.9954 ``d`` with 3 fraction bits, so that every noise-free point falls clear of the ring thresholds. The random tests draw ``psi``, ``rho``, the tentative ring and ``ENV`` (including 0 and 4095) uniformly.

Tests
-----

.. list-table:: Tracker tests (``tb_pcr_cfo``)
   :header-rows: 1

   * - test
     - stimulus and purpose
   * - ``cfo_static_qpsk``
     - noise-free QPSK at +0.03 Rs, 260 beats, bubbles, convergence check
   * - ``cfo_static_qam16``
     - noise-free 16-QAM at -0.05 Rs, middle-ring pairs masked, convergence check
   * - ``cfo_gear``
     - three runs with noisy phases and distinct gain pairs, ``GEAR_LEN`` = 9, 0 and 1
   * - ``cfo_bypass``
     - bypass with a non-zero ``INIT_OFFSET`` and a real offset, both modulations
   * - ``cfo_init_offset``
     - ``INIT_OFFSET`` = 0.3 Rs, offset 0.33 Rs, outside the blind range, convergence check
   * - ``cfo_init_offset_negative``
     - ``INIT_OFFSET`` = -0.42 Rs, offset -0.38 Rs, 16-QAM, convergence check
   * - ``cfo_clear_beat37``
     - clear on beat 37 with every setting changed, then runs of 1, 2 and 12 beats
   * - ``cfo_residual_slope``
     - linear frequency sweep of 0.0005 Rs per beat from -0.03 Rs
   * - ``cfo_bubbles``
     - the same 120 beats without and with bubbles and long gaps must give identical outputs
   * - ``cfo_zero_magnitude``
     - scattered zero-magnitude symbols, whole zero beats (no masked pair for 12 beats), QPSK with half the symbols zero
   * - ``cfo_wrap``
     - offset swept through +0.5 Rs, where ``W`` wraps at 28 bits, and ``INIT_OFFSET`` at -0.5 Rs and just below +0.5 Rs
   * - ``cfo_reset_in_flight``
     - reset while beats are in the unit, then a new run whose first beat arrives in the first clock after reset
   * - ``cfo_detector_fold``
     - phase noise of up to ±150 LSB, so many pairs fold across ±π/4 in the detector
   * - ``cfo_random_gains``
     - eight runs with random gain shifts 0 to 15, random ``GEAR_LEN`` and ``INIT_OFFSET``
   * - ``cfo_long_run``
     - 66,001 beats with ``GEAR_LEN`` = 40 and noisy phases, so a beat counter that wraps at 2^16 would bring the acquisition gains back
   * - ``cfo_gear_steps``
     - 16-QAM at 0.03 Rs sweeping by 0.0006 Rs per beat with gain shifts (1, 3) to (9, 15) and ``GEAR_LEN`` = 3 for 420 beats, then QPSK at -0.05 Rs sweeping by -0.0004 Rs per beat with shifts (5, 9) to (3, 7) and ``GEAR_LEN`` = 2, phase noise of ±30 LSB and 20 % bubbles, so the gains pass through every gear of a run
   * - ``cfo_chirp``
     - a sweep of ±0.0046 Rs per beat (80 GHz/us at 28.8 GBd), QPSK from 0 Rs and 16-QAM from 0.1 Rs, 300 beats each, with phase noise and 15 % bubbles
   * - ``cfo_seed``
     - rate seeds of both signs, a seed followed by a clear, two seeds on consecutive beats and a seed in bypass, with sweeping carriers and 25 % bubbles
   * - ``cfo_middle_pairs``
     - 16-QAM at 0.04 Rs with phase noise of ±6 LSB, ten beats of all rings and then 290 beats of middle-ring symbols alone, 15 % bubbles, convergence check, so the offset is held on middle pairs of the same sub-point
   * - ``cfo_middle_mix``
     - 16-QAM at -0.07 Rs with 97 % middle-ring symbols from the first beat and phase noise of ±20 LSB, then middle-ring symbols alone at 0.03 Rs with ``INIT_OFFSET`` 0.02 Rs away, phase noise of ±40 LSB that moves pairs across the detector window and 5 % zero-magnitude symbols, then a QPSK run, 10 % bubbles

.. list-table:: MSDD tests (``tb_pcr_msdd``)
   :header-rows: 1

   * - test
     - stimulus and purpose
   * - ``msdd_random_L<L>_<mod>``
     - uniform random ``psi``, ``rho``, ring and ``ENV`` with 10 % zero-magnitude symbols, for L = 1, 2, 4, 8 and both modulations
   * - ``msdd_dr02``
     - noise-free 16-QAM at L = 1 with the lane pattern inner, middle+, middle-, inner
   * - ``msdd_noise_free``
     - noise-free 16-QAM and QPSK runs for every L
   * - ``msdd_zero_taps``
     - noise-free runs with 20 to 40 % zero-magnitude symbols and whole zero beats, then a random run
   * - ``msdd_clear_beat23``
     - clear on beat 23 with modulation, L and envelope changed, then runs of 1, 2 and 15 beats
   * - ``msdd_bubbles``
     - the same 80 beats without and with bubbles and long gaps must give identical outputs
   * - ``msdd_middle_runs``
     - noise-free 16-QAM with runs of middle-ring symbols from half a beat to over three beats long between diagonal symbols, for every L
   * - ``msdd_residual_slope``
     - slopes of +3, -2 and +0.5 LSB per symbol at L = 8, 2 and 1
   * - ``msdd_reset_in_flight``
     - reset while beats are in the unit, then a new run whose first beat arrives in the first clock after reset
   * - ``msdd_noisy_L<L>_<mod>``
     - constellation with phase noise of ±24 LSB, magnitude noise of ±12 and a slope of 0.7 LSB per symbol
   * - ``msdd_outer_runs``
     - 16-QAM with 90 % outer symbols, noise-free and noisy, so that 16 outer taps give the largest pass-1 weight of 128
   * - ``msdd_start_lane``
     - noise-free runs of 6 beats for every L and both modulations, each opening on a random lane above 0 with random symbols ahead of it
   * - ``msdd_end_lane``
     - noise-free runs of 8 beats for every L and both modulations in which 30 % of the beats carry a random ``end_lane`` below ``LANES`` with full-amplitude symbols after it, and half of the 16-QAM runs open on a late lane
   * - ``msdd_saturated``
     - 30 % saturated symbols in random 16-QAM and QPSK runs, then 10 % in runs of middle-ring symbols

Running
-------

The tests are listed with their seeds in ``dv/unit/tests_cfo.txt`` and ``dv/unit/tests_msdd.txt``, which ``make test`` runs on both simulators. The file lists ``dv/unit/tb_pcr_cfo.f`` and ``dv/unit/tb_pcr_msdd.f`` are read from the repository root and find the unit's submodules in ``rtl``. A run takes ``+TEST=<name>`` to select one test (all tests run without it) and ``+SEED=<n>``. An unknown test name fails. The lane count is the ``LANES`` parameter of the testbench (48 by default, 4 for a quick run). The simulator command is the ``sim_run`` macro of ``tools/tools.mk`` with the model sources other than the self-test. With Verilator the model is compiled as C into ``libmodel.a`` first, because Verilator would compile it as C++::

    verilator --binary --timing --assert --x-initial unique --x-assign unique \
      -f dv/unit/tb_pcr_cfo.f build/vl/libmodel.a -LDFLAGS -lm \
      --top-module tb_pcr_cfo -GLANES=48 -Mdir build/vl/cfo -o Vtb_pcr_cfo
    build/vl/cfo/Vtb_pcr_cfo +TEST=cfo_gear +SEED=1 +verilator+rand+reset+2

Results
-------

No unit test is listed in ``dv/known_failures.txt``. The runs below were recorded with commit 82d84e0 and cover the tests of that commit, which were 15 tracker tests (up to ``cfo_long_run`` in the table above) and all 20 MSDD tests. They were not repeated for the tracker tests ``cfo_gear_steps``, ``cfo_chirp`` and ``cfo_seed`` (commit e1464ef) and ``cfo_middle_pairs`` and ``cfo_middle_mix`` (commit a8d0fe3), which bring the tracker list to 20, nor for the changes to the tracker and the detector since then. No result of the current commit is recorded here.

Every test was run on both simulators at ``LANES`` = 48 and 4 with seed 1, and from a random start state with seed 5. Both simulators printed the same test lines, with the same numbers of compared beats. Both suites also passed with seeds 2 to 16 on the simulator, alternating between 48 and 4 lanes, and with seeds 2 to 4 and 6 at 48 lanes on Verilator from a random start state. A suite ran in a few seconds on either simulator, and the Verilator build at 48 lanes took about two minutes.

.. list-table:: Unit results at commit 82d84e0
   :header-rows: 1

   * - testbench
     - LANES
     - simulator
     - Verilator
   * - ``tb_pcr_cfo``
     - 48
     - 15 passed, 0 failed
     - 15 passed, 0 failed
   * - ``tb_pcr_cfo``
     - 4
     - 15 passed, 0 failed
     - 15 passed, 0 failed
   * - ``tb_pcr_msdd``
     - 48
     - 20 passed, 0 failed
     - 20 passed, 0 failed
   * - ``tb_pcr_msdd``
     - 4
     - 20 passed, 0 failed
     - 20 passed, 0 failed

Preamble unit
-------------

The preamble unit (``pcr_pream``) has the testbench ``tb_pcr_pream`` in ``dv/unit``, built like the two above. It drives converter beats of both polarizations and compares ``event_o`` at every rising edge. The event of a valid beat is due exactly ``PREAM_LAT`` edges after the beat enters, with the value of ``pcr_pream_model_beat_close``, and ``event_o`` must be zero at every other edge. The whole ``burst_sb_t`` is compared, so a field that the unit does not own must stay zero. The model is cleared with the beat's ``preamble_th``, ``sync_th``, ``sync_timeout`` and ``rate_seed`` when ``sb.first`` is set, and it takes the opening lane of that beat. It also takes the close lane of a beat with ``gate_close`` set, and a clock with ``cut_i`` set after a burst start calls ``pcr_pream_model_cut``. After reset and before the first burst-start beat no event is expected.

The stimulus is a symbol stream built from the burst format: guard of random phases, part A, part B with the sync word, and 16-QAM data with sub-point offsets of 0 and ±76 LSB. A carrier of 32 bits per polarization with a shared offset and sweep, uniform phase noise, random zero-magnitude symbols and, per polarization, random saturated symbols with a phase error of their own are added, and ``dphi`` and the zero and saturation flags are formed as the converter forms them. The opening symbol can lie anywhere in the burst-start beat, with guard ahead of it, and ``open_lane`` of the burst-start beat gives its lane. Other beats carry a random ``open_lane``, which the unit must ignore. Valid beats carry random envelopes and random ingress fields (``gate_close_lane`` and ``sat_count``), which the unit must ignore, and the settings of their burst. ``gate_close`` is set only on the beat that holds a gate close of the test, with the lane of the closing symbol, and never on a burst-start beat. A test ends a run by setting ``cut_i`` in the clock after the last beat of the run and then waits ``LAT_CORDIC`` to ``LAT_CORDIC`` + ``PREAM_LAT`` clocks, as the drain would, before the next beat. Bubbles carry random data and a random sideband.

Besides the comparison with the model, some tests require the events that their stimulus must produce, for example a seed and a sync for every clean burst, or the sync on a given lane.

.. list-table:: Preamble unit tests (``tb_pcr_pream``)
   :header-rows: 1

   * - test
     - stimulus and purpose
   * - ``pream_detect``
     - four clean bursts at 0, 0.12, -0.2 and 0.249 Rs, each must seed and sync
   * - ``pream_seed``
     - six bursts with chirp, phase noise up to ±40 LSB and guard ahead of the opening symbol, with and without the rate seed
   * - ``pream_sync_lanes``
     - the last sync symbol on lanes ``LANES`` - 1, 0, 1, ``LANES``/2 and ``LANES`` - 2, with ``SYNC_TH`` = 128 so the sync falls on that lane exactly
   * - ``pream_timeout``
     - no sync word with ``SYNC_TIMEOUT`` of 0, 1, 77 and 1000, a threshold out of reach cut off by the next burst start
   * - ``pream_lookalike``
     - one burst start followed by stretches of constant phase steps, noise and data, part A without part B, then a real burst
   * - ``pream_zero``
     - 2 to 14 % zero-magnitude symbols in the bursts, then two whole zero beats
   * - ``pream_bubbles``
     - the same two bursts without and with 40 % bubbles and gaps longer than the unit must give the same events
   * - ``pream_clear_mid``
     - a burst start during detection, during the mean window and during the sync search of the burst before
   * - ``pream_reset_in_flight``
     - reset with beats in the unit, beats without a burst start after it, and a burst whose first beat comes in the first clock after a reset
   * - ``pream_clipped``
     - four bursts with polarization 0 saturated on 40 % and on every symbol with a phase error of up to ±100 LSB, both polarizations saturated without phase error, and both saturated on 30 % with noise and chirp, each must seed and sync
   * - ``pream_seed_cancel``
     - no sync word, part A detected at ``g`` + 51 and ``SYNC_TIMEOUT`` of 0, 12, 13, 14 and 40, so the no-sync event falls before, on and after the seed symbol ``g`` + 128, with three seeds and five no-sync events in all
   * - ``pream_gate_close``
     - ten noise-free bursts with ``PREAMBLE_TH`` = 100 and ``SYNC_TH`` = 128, so part A is detected on burst symbol 51, ``e`` is 128 and the sync falls on 255. The gate closes on symbol ``LANES`` + 2, 70, 101, 127, 128, 200, 254, 255, 300 and 600, which is before the detection, before, on and after ``e``, before, on and after the sync, and after the no-sync of the last burst, which has no sync word. The preamble goes on after the close. Two bursts with ``SYNC_TH`` = 0 put the sync on 116 and the close on 120 into two beats and into one beat, so that only the second close ends the search. A burst without a close follows. The test requires 8 seeds, 5 syncs and 1 no-sync.
   * - ``pream_cut``
     - five bursts whose run ends after the beat that holds burst symbol 30, 80, 140, 200 or 270, with the rest of each burst in the next run without a burst start, then a normal burst, 10 % bubbles. Only the seeds and syncs up to the last beat of a run may come, and the test requires 4 seeds, 2 syncs and no no-sync.
   * - ``pream_end_random``
     - twelve bursts with random thresholds, timeouts, rate seed, offsets, chirp, noise and zero symbols, 80 % of them with the sync word, a gate close on a random symbol from ``LANES`` to 700 in 60 % of them and a cut after a random symbol up to 700 in 30 %, with 20 % bubbles and 3 % long gaps
   * - ``pream_random``
     - ten bursts with random thresholds, timeouts, offsets, chirp, noise, zero symbols and bubbles

The testbench holds two benches, one at ``LANES`` = 48 and one at 12 lanes, because the 64-symbol detection window reaches more than two beats back only on a bus narrower than 32 lanes. The runs of the 12-lane bench carry the suffix ``_lanes12`` (``pream_detect_lanes12``).

The tests are listed in ``dv/unit/tests_pream.txt`` and the sources in ``dv/unit/tb_pcr_pream.f``.

With the preamble unit that ends its search at a gate close and at a cut, the pream suite passed 30 of 30 runs (the 15 tests on both benches) on the simulator and on Verilator, each from the normal and from a random start state. Against the unit before that change the six runs of ``pream_gate_close``, ``pream_cut`` and ``pream_end_random`` failed.

Earlier, against the preamble unit of commits ec2b8e1, a26bab2 and 39bec72 (``PREAM_LAT`` = 8) every test passed on the simulator at ``LANES`` = 48 and 4 with seed 1, with seeds 2 (4 lanes) and 3 (48 lanes), and from a random start state (start-state seed 7), and on Verilator at 48 lanes with seed 1 and from a random start state with seed 5. These runs predate the 12-lane bench (commit fbe7f91) and the two later changes to the detection and seed stages (commits 75b3f64 and 537435a).
