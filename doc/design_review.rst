Design review
=============

The plan was reviewed twice before the RTL was written, by reviewers who saw only the requirements and the plan and worked concrete cases through it. Every finding is listed below with the fix adopted and the test or run that covers it. Tests named ``dr*``, ``reset_mid``, ``apb_midstream`` and ``bubbles`` are top-level tests in ``dv/tb/tests.txt``, tests named ``burst_*`` are top-level tests of the burst build in ``dv/tb/tests_burst.txt``, tests named ``cfo_*``, ``msdd_*`` and ``pream_*`` are unit tests, and all of them run in ``make test``. Targets named ``make ...`` are measured on the bit-exact model.

Architecture review
-------------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DR-01
     - A burst at +0.2 Rs: the offset seed reaches the derotator after part B, the blind tracker locks 0.25 Rs away and the sync search finds nothing.
     - serious
     - A delay line between the converters and the tracker, a seed from a power-of-two window, and a sync search on the preamble unit's own estimate.
     - ``burst_seed``, ``burst_basic``, preamble unit tests
   * - DR-02
     - 16-QAM, no noise, L = 1, symbols inner, middle+, middle-, inner: pass 1 has no diagonal tap for the third symbol and the fourth is 53° off.
     - serious
     - Pass 1 anchors on the most recent diagonal symbol at any distance, across beats.
     - ``dr02``, ``msdd_dr02``, ``msdd_middle_runs``
   * - DR-03
     - A middle-ring constant of 18.4° biases every middle tap by 8.1°.
     - serious
     - ±76 LSB (26.57°) in the MSDD and the slicer.
     - ``dr03``
   * - DR-04
     - An envelope from the mean of \|I\| and \|Q\| depends on the carrier phase, so at 45° middle points slice as outer.
     - serious
     - Rotation-invariant magnitude estimate within 1.4 %.
     - ``dr04``, model self-test
   * - DR-05
     - Back-to-back bursts: the egress reads the tracker and counters after the next burst has cleared them.
     - serious
     - Per-burst results ride the end-of-burst beat.
     - ``burst_back_to_back``
   * - DR-06
     - The envelope restart of the next burst reaches the slicer while the previous burst is still in flight.
     - serious
     - Thresholds and flags travel with each beat as sideband. In the continuous build the envelope of each beat travels with it.
     - ``bubbles``, ``random``, ``burst_back_to_back``
   * - DR-07
     - Detector outputs in flight at a clear land after it and pull the next burst's tracker.
     - serious
     - Measurements from beats before a clear are discarded.
     - ``cfo_clear_beat37``, ``cfo_reset_in_flight``, ``apb_midstream``, ``burst_back_to_back``
   * - DR-08
     - A modulation write between the slicer and the egress splits a burst between two settings.
     - serious
     - An active copy of the settings latched at the run or burst start travels with the beats.
     - ``apb_midstream``, ``burst_regs_midburst``
   * - DR-09
     - One bubble changes the ramp phase and the bits, because updates were bound to clocks.
     - serious
     - Every cross-beat state updates on valid beats only.
     - ``dr09``, ``bubbles``, ``cfo_bubbles``, ``msdd_bubbles``
   * - DR-10
     - Slicing 16-QAM by magnitude alone costs 3.7 dB.
     - serious
     - Ring thresholds by angular bin, scaled by the envelope, following the Cartesian boundaries.
     - ``dr10``
   * - DR-11
     - A sweep of 80 GHz/µs through a 5-clock loop leaves a large residual and long error runs.
     - serious
     - Absolute measurements, a one-beat recursion, an 8-beat fold reference extrapolated by the rate, two gain sets.
     - ``make chirp``, ``cfo_residual_slope``
   * - DR-12
     - The rate seed from part A is noisy at ``SNR_ref``.
     - serious
     - Rate seed enabled by register.
     - preamble unit tests of the seed with and without rate; the acquisition target with the rate seed set is given in the capture analysis
   * - DR-13
     - The 96-input sum and the update do not fit a 5-clock loop.
     - minor
     - Carry-save trees with one final adder, fold reference latency of 8 beats counted in the capture analysis.
     - ``dr13``, ``make synth``
   * - DR-14
     - The symbol after a zero-magnitude symbol is decided against phase 0 with full reliability.
     - minor
     - Zero-magnitude symbols are left out of every reference and anchor, and they and their successors get reliability 0.
     - ``dr14``, ``zero_sat``, ``msdd_zero_taps``, ``cfo_zero_magnitude``
   * - DR-15
     - The input -512 overflows a 10-bit negation.
     - minor
     - Pre-rotation on 11 bits, magnitude scaling stated.
     - ``dr15``, ``zero_sat``, model self-test
   * - DR-16
     - Averaging over the diagonal taps needs division by 3, 5, 6 or 7.
     - minor
     - Normalization by a shift-add reciprocal table.
     - ``msdd_random_*``, ``make elab`` (no divider)
   * - DR-17
     - Gate closing during the preamble, reset in mid-burst and a report push meeting a pop were not worked through.
     - open
     - The burst chapter states each outcome: no-sync report and no payload, a reset that drops the burst in flight without a report, and a pop that goes before a push at the same edge.
     - ``reset_mid``, ``burst_gate_close_preamble``, ``burst_reset_mid``, ``burst_fifo_full``

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - R2-1
     - 16-QAM, L = 8, ``SNR_ref``: an equal-weight reference and taps classed by magnitude alone push the BER above the 2e-3 acquisition target.
     - serious
     - Taps weighted 1, 4 and 8 by ring, normalized by the reciprocal table. Pass 2 weights each tap by its pass-1 ring, decided with the slicer's phase-dependent boundaries.
     - ``make lookahead``, ``make review``, ``msdd_noisy_L8_qam16``
   * - R2-2
     - After a seed, fold references formed before it pull the tracker to an alias Rs/4 away.
     - serious
     - The seed acts as a clear whose reference is the seed, bound to its beat (burst chapter).
     - ``burst_seed``
   * - R2-3
     - A masked sum over a fixed shift is not an absolute measurement, so the stale reference enters the loop and a sweep leaves a bias.
     - serious
     - The sum is normalized by the reciprocal of the pair count and the fold reference is extrapolated by the rate to the measured beat.
     - ``cfo_residual_slope``, ``make chirp``
   * - R2-4
     - Writing ``PAYLOAD_LEN`` for the next burst ends or extends the current one.
     - serious
     - Every burst setting joins the active copy latched on the burst-start beat (burst chapter).
     - ``burst_regs_midburst``

Changes after the reviews
-------------------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - C-1
     - Test ``dr10`` (16-QAM, L = 8, 18 dB, no offset) gave a symbol error rate of 1.7e-2 against 6.4e-4 for Cartesian decisions with the carrier known. Middle-ring symbols taken for outer ones by the magnitude thresholds entered the pass-1 reference 26.6° off, pass 1 had too few diagonal taps in a window of L symbols, and pass 2 inherited the wrong sub-points.
     - serious
     - The pass-1 window is 16 symbols whatever L, and the tentative outer threshold lies at 3.88 d, closer to the outer ring than midway.
     - ``dr10``, ``make lookahead``
   * - C-2
     - A lane delay above LANES - 1 cannot be formed from two beats at four lanes.
     - minor
     - The delay is limited to min(47, LANES - 1).
     - model self-test at four lanes

Review of the changed estimator
-------------------------------

The three-pass detector, the stepped tracker gears and the rate term of the ramp were reviewed by one reviewer who saw only the requirements and the algorithm, capture and performance chapters. The reviewer worked the arithmetic by hand and in throw-away scripts and ran no project model or test.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - E-1
     - Counted by the chapters alone, the tracker's one-beat update needs 28-bit adders and the path from a beat's folds to ``REF`` eight beats later needs 11 to 13 stages, against one adder of 24 bits per stage and 8 clocks.
     - serious
     - The tracker holds ``W + 7R`` in carry-save form and cuts its adders into 7-bit parts (tracker chapter of the microarchitecture). With the later retiming of the loops both builds meet the clock in ``make synth``.
     - ``make synth``, tracker unit tests
   * - E-2
     - A sweep of 80 GHz/µs from symbol 0 with an ideal measurement leaves a residual of up to 0.042 Rs in the first 34 beats, against a detector tolerance of about 0.008 Rs, whatever the acquisition pair, because the 8-beat lag alone gives 0.037 Rs before the rate is learned.
     - serious
     - Not fixed. The capture analysis now states the tolerance and the window. A frequency-aided detector or a shorter lag is needed, and the chirp targets are listed as missed.
     - ``make chirp``, ``make burst_chirp``
   * - E-3
     - The envelope lag ``K`` was given as 46 beats from an MSDD latency of 10, while the MSDD has 17 stages, so the text and the formula disagree and the output bits depend on which is used.
     - serious
     - ``K`` is a package constant of 64 beats, independent of the unit latencies, and elaboration stops when the decision loop no longer fits inside it, so a retiming changes no output bit.
     - model self-test, top-level tests
   * - E-4
     - Pass 1 needs 8 to 9 stages and passes 2 and 3 about 8 each at one adder per stage, against 6, 5 and 5.
     - minor
     - The RTL splits the windows, weights and normalization over its stages in carry-save form (19 stages since the total weight of passes 2 and 3 got a stage of its own) and meets the clock in the detector alone.
     - synthesis of ``pcr_msdd`` alone
   * - E-5
     - ``S * m`` and ``e * m`` multiply by a factor that depends on the data, which the rule for constant products does not cover.
     - minor
     - The RTL forms both as a sum of shifted copies selected by the bits of ``m``, and no multiplier is inferred.
     - ``make elab``, ``make synth``
   * - E-6
     - The capture chapter analysed a recursion that compares the measurement with the prediction, but the specified one compares it with ``W(n-1)``, so its poles and its stability condition (``kr > kw``) differ. A ``GAIN`` of (7, 6) grows without bound.
     - minor
     - The capture chapter gives the poles of the specified recursion and the legal ``GAIN`` range. What the block does with an illegal value is not specified or tested.
     - ``make capture``
   * - E-7
     - The known-carrier chain reaches 2e-3 at 16.36 dB, so the burst target leaves 0.61 dB, and the serial detector at L = 8 costs about that alone.
     - serious
     - The target stands, and the loss budget in the performance chapter shows where the margin goes. ``acquisition`` meets it for 16-QAM with 1.77e-3 on the worse seed, 11.6 % below the limit.
     - ``make genie``, ``make acquisition``, ``make review``
   * - E-8
     - The performance chapter gave two figures for one configuration and quoted stale figures in two sections.
     - minor
     - The chapter was rewritten from one run of every target.
     - ``make perf``
   * - E-9
     - Below L = 8 the look-ahead figure compares windows of 16 and 8 symbols with a serial detector of L taps.
     - minor
     - The chapter says that the figure measures window length there.
     - ``make lookahead``
   * - E-10
     - The tracker sections do not define the state after a seed.
     - minor
     - The burst chapter defines it (seed binding), which the reviewer did not read.
     - ``cfo_seed``, ``burst_seed``
   * - E-11
     - A burst starting on lane 47 passes lanes 0 to 46 of guard noise into the pass-1 taps, the tracker's first beat and the first decided envelope sample.
     - minor
     - Fixed with R-5. The lanes ahead of the gate-opening symbol enter no estimate, exactly as if they had zero magnitude (burst chapter).
     - ``burst_lane47``, ``burst_start_lanes``, ``burst_open_lanes``
   * - E-12
     - The invariant of exact noise-free decoding has no stated start for an offset away from ``INIT_OFFSET``.
     - minor
     - Fixed with R-7. The algorithm chapter states beat 64 for a static offset within ±0.12 Rs of ``INIT_OFFSET`` with the reset ``GAIN``, and payload symbol 0 in the burst build for a static offset within ±0.25 Rs. The tests start their check there.
     - ``static_offset``, ``ring_subsets``
   * - E-13
     - Clipped QPSK symbols and clipped middle-ring symbols could still enter references.
     - minor
     - A clipped 16-QAM symbol takes class middle, so it stays out of the tracker's pairs and the pass-1 reference, and every clipped symbol gets reliability 0. Clipped QPSK symbols and clipped middle-ring taps of passes 2 and 3 are kept out by the fix of R-6.
     - ``saturation_exact``, ``overdriven_pol``, ``burst_clipped_pol``
   * - E-14
     - The anchor starts at phase 0, while diagonal symbols at carrier phase 0 lie at 128, the worst start.
     - minor
     - Not changed. The symbols it affects precede the first decoded symbol of the run (L + 9 after the first diagonal one).
     - ``dr02``, ``smoke``
   * - E-15
     - The capture chapter gave 0.037 Rs as the worst lag error on the sweep, against a simulated peak of 0.042 Rs.
     - minor
     - The chapter quotes the simulated peak.
     - ``make chirp``

Review of the landed design
---------------------------

A read of the landed RTL, testbench and documents found the faults below. Each was fixed at its cause, with a test that failed on the design before the fix.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - L-1
     - A noise-free 16-QAM payload of inner and middle symbols alone decodes wrongly, because the envelope is the mean magnitude, which sets the ring thresholds right only when the three rings are equally likely.
     - serious
     - The blind sample of 16-QAM is refined inside its own beat by two steps that classify each usable symbol against thresholds from the sample before and weight it by its ring, so two rings of any mix in which inner symbols take part set the amplitude from the first beat. After the blind start the envelope follows a sample formed from the slicer's decided rings, applied ``K`` beats later and bound to its beat. Middle and outer symbols alone at the run start still leave the sample 12 to 16 % high, and inner alone is the same signal as outer alone at a third of the amplitude. A run with middle-ring symbols alone keeps the pass-1 anchor of its last diagonal symbol while the phase drifts.
     - ``dr02``, ``ring_subsets``, ``ring_mix_start``, ``ring_mix_lead``, ``middle_only``, ``burst_ring_subsets``, ``burst_ring_mix``
   * - L-2
     - Saturated and zero-magnitude symbols moved the thresholds of their beat.
     - serious
     - Every unusable symbol takes the magnitude of the nearest usable lane above it in both envelope samples, so no divider is needed.
     - ``dr15``, ``saturation_exact``
   * - L-3
     - The saturation flag changed no output, so the deliberate fault of the wrong polarization's flag survived.
     - minor
     - A saturated symbol takes class middle, so it never enters the tracker's pairs or the pass-1 reference, and it gets reliability 0. Its own magnitude counts in the thresholds of the refinement steps but not in the sample, so outer points that clip no longer pull the envelope low, and in the burst build a beat with a clipped symbol takes the refined sample instead of the plain mean.
     - ``overdriven_pol``, ``burst_clipped_pol``, mutant row 5
   * - L-4
     - The ring threshold factors were written twice, in opposite orders.
     - minor
     - One table in the package serves the detector and the slicer.
     - ``make lint``, top-level tests
   * - L-5
     - The end of a burst cut by a disable was not specified at the egress.
     - serious
     - A burst in its payload ends with an empty closing beat with ``m_tlast_o`` and a truncated report, a burst in its preamble or sync search with a no-sync report, in the slot after the last accepted beat.
     - ``burst_disable_cut``, ``make formal`` (latency)
   * - L-6
     - The model applied ``BURST_COUNT`` and ``STATUS.GATE`` at other edges than the specification, and the tests read them only after quiet.
     - minor
     - The model follows the burst chapter, and every burst test reads every readable register at random times during traffic and compares it with the model.
     - every burst test
   * - L-7
     - The synthesis lint read only the continuous build.
     - minor
     - The burst build is read through a wrapper top in ``syn/`` that sets ``BURST``.
     - ``make elab``
   * - L-8
     - The burst gate missed 600 MHz by 208 ps (energy compare) and 144 ps (state), and the tracker's rate path by 14.6 ps.
     - serious
     - The gate's sums, compare, lane positions and state each have a stage, and the tracker's ``W + 7R`` stays in carry-save form. A second round split the decided envelope sample, the detector's total weights, the preamble detection and seed, the APB decode and the gate's count compare, and gave the frequency unit's adders parallel-prefix carries. The gate's count loop was then rebuilt around a registered gap, and both builds meet the clock in ``make synth``.
     - ``make synth``
   * - L-9
     - ``pcr_ingress.sv`` had 916 lines.
     - minor
     - The envelope, the decided sample, the substitution and the scaling are modules of their own.
     - ``make lint``
   * - L-10
     - A stand-in put the model in place of the design in the burst testbench.
     - minor
     - The stand-in and its file list are removed.
     - ``make test``

Second review of the landed design
----------------------------------

A second read of the landed RTL, tests and documents found the cases below. Rows whose fix is specified but not yet built in a unit name the known issue that lists them.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - R-1
     - A ``W_EST`` read during 100 guard beats ahead of the first burst after reset returned 0xffa06742 where the model gave 0. The burst chapter defined ``w`` only from a burst-start beat on, and the RTL let the tracker run on guard from reset and show its ``w``.
     - minor
     - The burst chapter now states that ``W_EST`` keeps its reset value until the first burst-start beat after reset has passed the tracker, as the model did, and that every accepted beat updates it from then on. The tracker holds its ``W_EST`` register until the first beat that carries ``first`` has reached its output stage.
     - ``burst_long_lead``
   * - R-2
     - The last two symbols of a noise-free 24-symbol 16-QAM payload decoded wrongly. The burst envelope ran with the fast gain on burst beats 2 to 6, each beat taking its own sample. A payload that ended early in beat 5 or 6 put the guard after its last symbol into that sample, 38 guard lanes of 48 pulled the envelope about 20 % low, the middle-ring symbols of the beat took the outer class, and as diagonal taps 26.6° off they turned the pass-1 estimate of the symbols after them.
     - serious
     - The burst build runs the fast gain on beats 2 and 3 only, which lie inside the preamble whenever the gate opens within the first 64 preamble symbols, so no load or fast sample holds payload or guard. The lanes after the last payload symbol are kept out of every estimate that acts on the payload or the report (burst chapter).
     - ``burst_short_payload`` (payloads of 1, 2, 24, 47, 48 and 49 symbols ending on lanes 0, 1, 23, 46 and 47), with the envelope of the four-pass branch
   * - R-3
     - The burst build missed 600 MHz by 46.5 ps over 30 endpoints after two rounds of retiming. The worst path was the gate's count loop, which compared the count register with a table entry per lane, and the report counters were among the rest.
     - serious
     - The gate holds the gap between ``GATE_HOLD`` and the count, decodes it to the reached lane and selects the next gap among sums formed a clock ahead from registers. The counters of the register block add at their low eight bits and increment the upper bits beside that sum. The tracker's rate seed, the preamble seed and the envelope refinement are not changed here.
     - ``make synth`` (``syn/README.rst``), every burst test through the gate's assertions against a plain walk of the rules
   * - R-4
     - Burst isolation was proved for the egress and the slicer only, and the egress proof assumed that no cut of a disable is on its way at a burst start. A burst that opens on the last beat before a disable has its own cut behind its first beat, so that assumption does not hold in general.
     - serious
     - Single-copy isolation properties for the burst registers of the ingress, the gate's count, the detection and sync search state of the preamble unit and the egress state, each proved at four lanes and bound as concurrent SVA into every burst test. A proof on the whole burst build that no cut reaches the egress in the slot of a beat, so a cut on its way at a burst start belongs to that burst, and the egress miter shares such cuts between its copies instead of excluding them. The gate's energy history is kept on purpose and has no miter. Single-copy properties in the same pattern cover the tracker (restart values, the reference history read only from the same burst, the loop restart, the gears, the ramp and ``W_EST``), the MSDD anchor and windows, the delay line (every beat leaves as it entered) and the ingress envelope with its queue of decided-ring samples. The decided-ring envelope of ``pcr_amp`` and the sample unit of the envelope hold no state from beat to beat. The preamble seed and fit have properties of the same kind (beat count and fit anchor from the opening lane, detection and seed only after a detection beat of the same burst, the window sum restarted by that beat, the fit sums cleared at the first beat and restarted by the first part, the rotator history read only within the burst, and the no-sync cancel of a late seed limited to the burst). The window sum is kept across the first beat on purpose, because no seed reads it before the detection beat restarts it.
     - ``make formal`` (``isolation_ingress``, ``isolation_gate``, ``isolation_pream``, ``isolation_egress_clear``, ``isolation_cut``, ``isolation_egress``, ``isolation_cfo``, ``isolation_msdd``, ``isolation_delay``, ``isolation_envelope``, ``isolation_seed``, ``isolation_seed_event``), every burst test and the preamble unit tests of ``make test``
   * - R-5
     - In a burst starting on lane 47, lanes 0 to 46 of the burst-start beat brought guard into the first beat's taps, tracker pairs, preamble agreements and envelope sample. The seed and the second envelope load hid it at the ports, so the noise-free tests passed.
     - minor
     - The lanes ahead of the gate-opening symbol enter no estimate, exactly as if they had zero magnitude (burst chapter). The sideband carries the opening lane to the tracker, the detector, the envelope update, ``pcr_amp`` and the preamble unit, which use it.
     - ``burst_start_lanes``, ``burst_open_lanes``, ``burst_lane47``
   * - R-6
     - Clipped QPSK symbols and clipped middle-ring taps of passes 2 and 3 still entered the tracker's pairs and the detector's taps, although the envelope left them out.
     - minor
     - Only usable symbols enter an estimate (algorithm chapter, flags). A saturated symbol keeps only its place as the quadrant reference of its successor. The tracker and the detector follow the rule. The preamble unit takes a saturated pair only when neither polarization has a clean one, and the other polarization stands in otherwise (burst chapter). The earlier rule, which kept saturated symbols in the preamble's agreements, lost part A detection of a QPSK burst at +0.14 Rs with one polarization clipped at 4.5 times, because the clipped points snap to the diagonals.
     - ``saturated_roles``, ``burst_saturated_roles``, ``saturation_exact``, ``burst_clipped_pol``, ``pream_clipped``
   * - R-7
     - The specification gave no start symbol for exact decoding at an offset from ``INIT_OFFSET``, and the tests started their check at beat 96 by choice.
     - minor
     - The algorithm chapter states beat 64 for a static offset within ±0.12 Rs of ``INIT_OFFSET`` with the reset ``GAIN``, and payload symbol 0 in the burst build for a static offset within ±0.25 Rs. The tests start their check there.
     - ``static_offset``, ``dr13``, ``ring_subsets``, ``ring_mix_lead``, ``gain_legal``, every burst test with exact decoding
   * - R-8
     - The scoreboard checked 16-QAM from L + 1 symbols after the first diagonal symbol, while the specification promises L + 9, so a check could fail on behaviour that the specification allows.
     - minor
     - The scoreboard starts where the specification does (L + 9 then, L + 32 with the four-pass detector) and leaves saturated symbols out when it looks for the first diagonal symbol.
     - every continuous test with exact decoding
   * - R-9
     - A ``GAIN`` value with a rate shift not above its frequency shift makes the tracker ring or diverge, and its outcome was unspecified.
     - minor
     - Such a write, whole or merged through the byte strobes, is refused with ``pslverr_o`` and ``GAIN`` keeps its value (interface chapter). The register header has ``PCR_GAIN_LEGAL``.
     - ``gain_legal``, model self-test
   * - R-10
     - A clean CI run took 2,518 s and later 1,434 s on 8 cores with its steps one after another, and the coming tests and stages would push it past 30 minutes.
     - minor
     - The CI steps run side by side under one ``-j`` and share its job slots with the test runner, the mutant runner and the performance targets, whose independent points run side by side with the same output. Lint and the elaboration checks run per build. Each Verilator binary is built once per suite. The simulator compiles in every run and keeps nothing in its cache folder, so its parallel runs share nothing there.
     - ``.ci/run``, ``doc/verification/plan.rst`` (CI time)
   * - R-11
     - ``pcr_ingress_envelope.sv`` had 664 lines of logic, past the house limit of about 600.
     - minor
     - The blind and refined samples moved to ``pcr_ingress_sample.sv``, and the lagged return and the update stay in ``pcr_ingress_envelope.sv``. The update adders now see only registered selects, which took the envelope alone from -156.5 ps to +20.5 ps in a synthesis of the unit.
     - ``make lint``, every top-level test
   * - R-12
     - Noise-free bursts with a static offset reported ``REPORT_OFFSET`` 0.001 to 0.004 Rs away from the channel (in ``burst_seed`` ``w`` stayed within 5e-5 Rs through the payload and moved by 0.0018 Rs on the end-of-burst beat). The tracker applies the measurement of a beat to that same beat, and the guard after the last payload symbol formed pairs of random phase steps in the measurement of the end-of-burst beat. With the rate seed the applied loop is in its acquisition pair (3, 7) there, so an eighth of that measurement reached ``w`` and the report. The burst chapter forbade it, but the measurable symbols of the algorithm chapter left out only the lanes ahead of the gate opening, and the model and the RTL followed them.
     - serious
     - The algorithm chapter leaves the symbols after the last payload symbol in its beat, and the closing beat of a truncated burst, out of the measurable symbols. The burst chapter gives the tracker's payload window, which repeats the egress's rules, and the model and ``pcr_cfo`` build it. The preamble seeds and the gains are not changed.
     - the eleven burst tests that had listed the report offset as a known failure, the model self-test (tracker against its copy with end lanes)
   * - R-13
     - ``burst_seed`` read ``W_EST`` 40 clocks after it began to send. By the 41-clock delay of the burst chapter that read shows a guard beat ahead of the first burst, so the QPSK run saw the tracker of the previous run drifting on guard, 0.0044 Rs off. The 16-QAM run passed only because snooped reads held the access back until the payload.
     - minor
     - The test reads once the beat that ``W_EST`` shows lies five beats into the first payload, found from the channel position, and checks that the read completed before the end of that payload.
     - ``burst_seed``
   * - R-14
     - In ``burst_disable_cut`` with the disable in the payload, the cut burst of 4,000 payload symbols had ended before the enable that follows the drain, near burst symbol 4,840. The enable fell on the start of the next burst, and the gate, which waits for quiet after an enable, ignored that burst (``BURST_COUNT`` 1). The RTL and the model agreed with the burst chapter.
     - minor
     - The cut burst carries 6,000 payload symbols, and the test checks that the enable comes while the cut burst is still loud.
     - ``burst_disable_cut``
   * - R-15
     - In ``burst_disable_cut`` with the disable in part A, a ``W_EST`` read in the guard after the enable returned 0x0007f28d where the model gave 0x0008273d. The model cleared the converter's predecessor at the start of a run in the burst build. The algorithm chapter takes the predecessor of lane 0 from the previous valid beat, and in the burst build only a burst start clears it, as the RTL does. The model with the predecessor kept gave the RTL's value.
     - minor
     - The model keeps the converter's predecessor when a run starts in the burst build.
     - ``burst_disable_cut``
   * - R-16
     - ``burst_regs_midburst`` wrote ``PAYLOAD_LEN`` for the next burst once the current payload had reached the output, ``LATENCY_BURST`` clocks after the input. With guards of 1,200 symbols the write of 300 completed after the burst-start beat of burst 2, so burst 2 kept the length 2000 and ended truncated, as the burst chapter specifies, and the write for burst 1 was in time by a few clocks only.
     - minor
     - Guards of 2,880 symbols, and the test checks that each write completes at least a beat ahead of the burst it is meant for.
     - ``burst_regs_midburst``

Review of the frequency and look-ahead redesign
-----------------------------------------------

One reviewer read the requirements and the revised plan and worked cases with small floating-point scripts, not with the bit-exact model. The table gives each case with the fix that the specification adopted.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - FR-1
     - A window centred on beat ``n`` needs later beats, while the latency is fixed in clocks. Twenty beats back to back and the same beats with a bubble after each reach the derotator with different numbers of later beats measured, so the bits differ for the same valid beats.
     - serious
     - No estimate uses a beat after the one it derotates. The symbols wait in the tracker for the 13 clocks that their own beat's measurement, both loops and the ramp take, so beat ``n`` is derotated with ``w(n)``, which uses beats up to and including ``n``, and a bubble changes no output.
     - ``bubbles``, ``burst_bubbles``, ``make formal`` (latency)
   * - FR-2
     - A fold about a lagging reference pulls each measurement towards it: 0.004 to 0.006 Rs at a lag of 0.037 Rs, and more than 0.02 Rs at 0.08 Rs, so the tolerance of the loop is nearer 0.045 Rs than Rs/8 and a window fed by the measurements inherits the bias.
     - serious
     - Each beat's pairs are folded again about the beat's own first mean, which leaves 0.001 Rs at a lag of 0.037 Rs and 0.003 Rs at the sweep's peak lag of 0.064 Rs (capture analysis). The reference loop keeps slow gains, and the capture margin is stated against the bias.
     - ``make chirp``, ``make capture``, capture analysis (``fold_bias``)
   * - FR-3
     - Previous burst at 0, this one at +0.2 Rs. Part A beats ahead of the seed are folded about the cleared reference and read -0.05 Rs, so an estimator history filled from them is wrong by a quarter of Rs per aliased beat.
     - serious
     - The seed loads both loops and the 13 beats of reference history from the preamble's data-aided estimate, which is unambiguous over ±Rs/2, and no measurement of a beat ahead of the seed reaches the state after it.
     - ``make acquisition`` (offsets 0, +0.2, 0 and -0.2 Rs in turn), model self-test (+0.2 Rs from ``INIT_OFFSET`` 0)
   * - FR-4
     - Minimum guard of 4 beats with a window of 8 later beats: the last beats of a burst would average guard and the next burst, and a single-copy isolation proof would be false by construction.
     - serious
     - No window reaches past the beat being derotated, and a burst start clears both loops, the reference history, the gears and the preamble sums. Lanes ahead of the gate-opening symbol and saturated symbols enter no tracker pair. In the preamble unit they enter no pair either, and the other polarization stands in, unless both polarizations are saturated.
     - ``burst_back_to_back``, ``burst_lane47``, ``make acquisition``
   * - FR-5
     - Four passes with 16-symbol windows before ``k`` give 1.72e-3 bypassed, and the tracker's factor of 1.16 at that time takes ``review`` to 1.995e-3, with no margin that 3 M bits resolve.
     - serious
     - The look-ahead and the tracker are budgeted together, with the tracker's share at ``SNR_ref`` at 1.08 or less for 16-QAM in the continuous build. The specified detector has four passes, centred 16-symbol windows in passes 2 and 3 and no tap limit, and gives 1.715e-3 bypassed and 1.964e-3 with the present tracker (factor 1.15). With a share of 1.08 that is about 1.85e-3, three times the scatter between seeds below the limit. Windows of 16 symbols before ``k`` were rejected, because they lose more than the three-pass detector at a residual of 0.003 Rs.
     - ``make review``, ``make acquisition``, ``make penalty``, ``make genie``
   * - FR-6
     - The rate seed from the difference of two 32-symbol half means has a standard deviation four to five times that of a quadratic fit to the accumulated phase over the rest of part A.
     - minor
     - The rate seed is a quadratic fit over the 96 part-A symbols ``g + 33 .. g + 128`` after the gate opening, formed by constant-weight sums over two lane-rotated virtual beats. Its standard deviation is about a quarter of that of the half means (capture analysis).
     - ``make burst_chirp``

Review of the zero-lag tracker and the four-pass detector
---------------------------------------------------------

The tracker's specification (algorithm chapter, sections Frequency tracker, Ramp and derotation and Pipeline, the capture analysis, the preamble seeds of the burst chapter and the latency and gain registers of the interface chapter), the detector's specification (sections Ingress and MSDD and the loss budget of the performance chapter) and the landed chapters were read, and the cases were worked by hand and in throw-away NumPy scripts of the loop equations with exact measurements and the capture analysis' fold-bias table, so no project model, test or make target was run and no figure below comes from the bit-exact model.

.. list-table::
   :header-rows: 1
   :widths: 14 7 37 26 16

   * - case
     - severity
     - failing case
     - fix or reason for none
     - test or run that covers it
   * - seed with a wrong rate, fit window in part B
     - serious
     - The burst chapter reports that the 96-symbol fit window reached part B in 3 of 128 QPSK bursts at SNR_ref. A part-B step deviates from the part-A step by ±256 LSB on each polarization. One part-B step at the end of the window moves ``r_seed`` by 7.9e-4 Rs per beat whatever its sign. When the first sync bits are equal (the shift register read from its top bit) five steps move it by 1.1e-2 Rs per beat (``w_seed`` by 0.013 Rs) and the 33 steps of detection at burst symbol 128 by 4.8e-2 Rs per beat (``w_seed`` by 0.072 Rs). Over random words, 15 steps give a median of 1.3e-2 Rs per beat, so the bit order does not save the case. Because ``REF(n) = W0 + (n - m - 1)*r_seed`` for 13 beats, a rate error of 1.1e-2 alone puts the reference 0.13 Rs off by beat ``m + 13``, beyond the Rs/8 alias, so the burst is lost whatever the gains.
     - The fit window is fixed to the gate opening (``g + 33 .. g + 128``) instead of the detection, so it lies inside part A whenever the gate opens between 32 symbols before and 63 symbols after the first preamble symbol, whatever ``kd``. A late detection delays the seeds to ``kd + 64`` and costs ``W0`` a lag of ``kd - g - 64`` symbols of rate, not a part-B step. In the bursts of ``acquisition`` (256 per modulation, traced with an instrumented copy of the model that is not kept) the gate opened on preamble symbol 0 in every burst, QPSK detected part A as late as preamble symbol 96, and a window of 96 symbols after ``kd`` would have reached part B in 2 of the 256 QPSK bursts.
     - model self-test (opening on lane 40, late detection), ``pream_seed_cancel``, ``burst_chirp``
   * - seed with a wrong rate, noise only
     - serious
     - The reference loop runs (7, 15) from the seed, because the burst reset value of ``GAIN`` (0x0000_F762) has ``GEAR_LEN`` 0, so only it corrects a rate error in ``r_seed``, with a time constant of 256 beats. Static offset, exact measurements, rate error ``dR`` in the seed: the reference lags by 0.031 Rs at ``dR`` = 3.4e-4 Rs per beat (the seed's own standard deviation in the capture analysis), 0.062 Rs at 6.8e-4 and 0.091 Rs at 1.0e-3, each near beat 200 after the seed. With the two-fold bias table, ``dR`` = 1.0e-3 holds the applied frequency more than 0.008 Rs off for 275 beats in 16-QAM and for 1,034 beats in QPSK (peak 0.060 Rs). The QPSK lag passes the table's last row of 0.10 Rs, so that case was extended towards the alias by interpolation.
     - ``GAIN`` resets to 0x0040_F762 in the burst build too, so the reference loop runs (2, 6) from the seed with ``GEAR_LEN`` 64, which keeps the lag at 0.014 Rs for ``dR`` = 1.0e-3. The capture analysis gives the lag. On the model, with the fit and the ungeared reference loop ``burst_chirp`` lost 2 of 8 QPSK bursts whose rate errors were 2 to 3 standard deviations, and with the gears it held all 16.
     - ``burst_chirp``, ``acquisition``
   * - envelope lag after the merge
     - serious
     - The tracker's chapters state ``LATENCY_CONT`` = 55 and ``ENV_LAG`` = 64, and the detector's state 45 and 72. With ``LAT_CFO`` = 13 and ``LAT_MSDD`` = 25 together the latency is 61 clocks (71 in the burst build). In the burst build the slicer decides beat ``m`` no earlier than 5 + 13 + 10 + 13 + 25 + 1 = 67 clocks after the beat is accepted, and beat ``m + 64`` reaches the envelope update within the 5 ingress stages, at most 69 clocks after it. That leaves at most 2 clocks for the return and the 48-lane sum of ``ud``, so K = 64 stops elaboration or forces a retiming that the specification does not give.
     - State one ``ENV_LAG`` and one latency pair in the merged specification, derived from the merged stage counts with the return path of the decided sample counted. K also sets how long the 16-QAM envelope is held, so the figures must be measured with the merged value.
     - ``make elab``, ``latency``, ``make formal`` (latency), ``acquisition``
   * - reset value of ``CTRL.RATE_SEED`` in the burst build
     - minor
     - ``CTRL`` resets to 0x0000_000C, so the burst build runs without the rate seed. Under an 80 GHz/µs sweep the seed carries no rate, the reference loop runs (7, 15) and the applied loop (8, 17). With exact measurements the reference lags by 0.062 Rs at the 14th beat after the seed and 0.123 Rs at the 28th, and the applied frequency is more than 0.008 Rs off from the 3rd beat on. The plan asks that the burst targets need no ``GAIN`` write, and the chirp target then still needs a ``CTRL`` write.
     - ``RATE_SEED`` stays reset clear, and the interface chapter says why: with the bit set in every burst the acquisition measurement gave BER 6.7e-3 (16-QAM) and 2.4e-3 (QPSK) against 2e-3, because the seed's rate noise must be taken out by the applied loop's acquisition gears over a payload of 85 beats. No burst target writes ``GAIN`` or sets the bit, so ``burst_chirp`` loses the carrier on every swept burst and is listed as missed. Neither value of the bit meets both burst targets (performance chapter, Rate seed).
     - ``acquisition``, ``burst_chirp``
   * - forward taps past the end of a burst
     - minor
     - Passes 2 and 3 take up to 8 taps after ``k`` in the same beat, and only symbols ahead of the start enter nothing. After the last payload symbol the gate stays open for at least ``GATE_HOLD`` + 1 symbols of guard. A guard noise symbol is not zero magnitude, its class and decided ring are both inner, so it is a consistent tap of weight 1 with a phase uniform over the quadrant. For a 16-QAM payload ending on lane 39, lanes 32 to 39 take up to 8 such taps against a past weight of about 40, which adds about 4.4 LSB (1.5°) rms to their estimates.
     - The tracker's payload window gives the end lane of each beat, which travels with the beat in the sideband (``burst.end_lane``). The detector handles the lanes at or after it as zero magnitude, exactly as the lanes ahead of the opening, so neither the guard after the last payload symbol nor the closing beat of a truncated burst enters a tap. The model takes the same end lane.
     - ``msdd_end_lane``, model self-test (detector exclusions), ``burst_short_payload`` (payloads followed by loud data inside the gate-close hold)
   * - ``W_EST`` timing in the burst build
     - minor
     - The interface chapter gives one rule for both builds, ``w`` of the last beat accepted at or before edge *E* - 31. In the burst build the tracker sits behind the 10-clock delay line, so ``w`` of a beat exists 10 clocks later than in the continuous build and the rule can hold in one build only.
     - The interface chapter keeps *E* - 31 for the continuous build and refers to the burst chapter, which gives the burst build *E* - 41 and the value before its first burst. The model reads ``W_EST`` with the offset of its build.
     - ``burst_seed`` (a ``W_EST`` read once the beat it shows lies in the payload), ``burst_long_lead``, ``reg_reset``
   * - frequency seed extrapolation bound
     - minor
     - The pairs of beat ``m + 1`` centre on lane 23. A fit window ending on lane 47 of beat ``m`` is 24 lanes from that centre, so the seed's frequency is off by up to 0.50 beats of rate (0.0023 Rs at 80 GHz/µs), not 0.48 (0.0022 Rs) as the burst chapter and the capture analysis state.
     - Correct the bound in both places.
     - none needed
   * - budget lines
     - open
     - The performance chapter of the detector gives ``review`` 1.964e-3, 1.8 % below the limit on one 3.1 M bit count, while its own five seeds scatter by 2.4 %, so the count does not resolve the margin and "met" is not shown. That figure comes with the old tracker at a share of 1.15. The tracker's chapter gives a share of 1.066 (within 1.08) with the three-pass detector. Their product, 1.715e-3 × 1.066 = 1.83e-3 (8.6 % below the limit, about 3.6 times the scatter), is a prediction only, and neither chapter measures ``review`` or ``acquisition`` with both changes.
     - Measure ``review``, ``acquisition`` and the tracker's share on the merged model over several seeds, and state each margin against the seed scatter. On the merged model one count of ``review`` gave 1.785e-3 with a share of 1.040, 10.8 % below the limit and about 4.5 times the scatter of 2.4 % between seeds, and ``acquisition`` gave at most 1.768e-3 (16-QAM). Neither was repeated over several seeds.
     - ``review``, ``acquisition``, ``genie``, ``penalty``
   * - sweep of 80 GHz/µs from the first beat after a clear (W0 = R0 = 0)
     - works
     - With exact measurements and the continuous reset gains the reference lags by at most 0.0637 Rs (beat 15), and the applied frequency is off by at most 0.0039 Rs (beat 3) and never above 0.008 Rs, as the capture analysis states. The measurement noise passed by (1, 4) (0.59 of about 0.005 Rs, checked) was not worked through the detector.
     - none
     - ``chirp``, ``cfo_chirp``
   * - loop stability rule for ``GAIN`` and ``APPLY_GAIN``
     - works
     - The gear rule keeps ``kr > kw`` in every gear whenever both acquisition and tracking pairs meet it, including acquisition pairs narrower than the tracking pairs. The reference loop with the ``recip`` leak (gain 0.94 to 1.06 on the measurement, the rest on ``W(n-13) + 12 R(n-13)``) has all roots inside the unit circle for every legal pair with ``kw`` 0 to 15. The noise factors of ``F`` (0.59, 0.30, 0.077, 0.054, 0.038) were reproduced.
     - none
     - ``cfo_random_gains``, ``cfo_gear_steps``
   * - quadratic fit and ramp arithmetic
     - works
     - ``Nw / 679108640`` and ``Nr / 67910864`` equal the least-squares quadratic's slope at ``j`` = 96 and its rate to within 1e-15, and 1619 / 2^27 and 759 / 2^13 scale them within 1e-4. ``G[j]`` and the ``B`` recursion give the phase of a linearly rising frequency about the centre of the pairs and continue it across beats (``G[48]`` = 64).
     - none
     - ``pream_seed``, ``cfo_residual_slope``, ``burst_seed``
   * - bubbles, and a clear or burst end inside the estimator's history
     - works
     - ``REF`` after a clear or seed takes the stated history, so the first 13 beats see ``W0 + (n - n0)*R0`` and no earlier measurement. Every recursion (``V``, ``R``, ``B``, ``AR``, the envelope with its fixed K) advances per valid beat, and the detector's back windows read history that a clear sets to zero magnitude. No output was found to depend on where bubbles fall. The end of a burst is the forward-tap case above.
     - none
     - ``bubbles``, ``burst_bubbles``, ``cfo_clear_beat37``, ``msdd_clear_beat23``, ``msdd_bubbles``
   * - minimum guard of 192 symbols after a burst at the opposite offset, and a gate opening on lane 47
     - works
     - The burst-start beat clears every tracker, ramp, detector and envelope state, and beats before the seed reach no state after it. On lane 47 the burst-start beat has no measurable pair, the detector treats lanes 0 to 46 as zero magnitude, and the envelope is loaded again on the next beat. No state of the previous burst was found to reach the next one apart from the rate-seed cases above.
     - none
     - ``burst_back_to_back``, ``burst_lane47``, ``acquisition``
   * - saturated symbols in each role
     - works
     - A saturated symbol enters no tracker pair, envelope sample, tap, base or anchor, and serves only as the quadrant predecessor through its pass-3 decision. A clipped outer symbol decided middle there places ``a`` 76 LSB from the diagonal, which leaves 52 LSB (18°) before the branch of ``ref`` changes, about four standard deviations of an outer symbol's phase at SNR_ref.
     - none
     - ``saturation_exact``, ``overdriven_pol``, ``burst_clipped_pol``, ``msdd_saturated``

Third review of the landed design
---------------------------------

A third read of the burst build, with directed runs of the model and the RTL, found the cases below. Each fix in the design came with a test that failed on the design before it. The minimum-guard row of the previous table had been worked with a ``GATE_HOLD`` of 47 only.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - T-1
     - With ``GATE_HOLD`` 100, a burst that follows the previous one after the minimum guard of 192 symbols was neither delivered, reported nor counted. After its close the gate waited for another ``GATE_HOLD`` + 1 quiet symbols before it was armed, and the next burst's energy kept restarting that wait.
     - serious
     - A close arms the gate from the beat after the closing beat, and the wait for quiet is kept only after reset and enable. ``GATE_HOLD`` is bounded to LANES - 1 .. 160, so that the close after a burst falls inside the minimum guard (burst chapter, Burst gate).
     - ``burst_hold_back_to_back``, model self-test (gate events, back-to-back bursts at 48 and 4 lanes), ``isolation_gate``
   * - T-2
     - The preamble unit learned of the end of a burst only from its own timeout. A gate close before ``e`` left the seed in place, so the no-sync report carried the out-of-range flag and ``W_EST`` showed the seed of a burst that had ended. After a disable the unit's detection, sync search and seed ran on into the next run, where the tracker took the seed and once opened a payload window on the rest of the cut burst.
     - serious
     - The search ends without sync at the timeout, at a gate close when no earlier beat found the sync, and at the cut of a run. From there the unit detects, syncs and seeds nothing for that burst, and a seed whose ``e`` lies after the end is cancelled (burst chapter, End of the search).
     - ``burst_close_seed_edge``, ``burst_close_tracker``, ``burst_disable_search``, ``pream_gate_close``, ``pream_cut``, ``pream_end_random``, model self-test, ``isolation_pream``, ``isolation_seed``, ``isolation_seed_event``
   * - T-3
     - The layout pass check judged setup slack at the slow corner and hold slack at the fast corner only, so a layout with negative hold slack at the slow corner or negative setup slack at the fast corner passed.
     - minor
     - Both checks are judged at every corner (``syn/README.rst``, Layout).
     - ``make pnr``, and a run of the check on edited copies of a report folder that is not kept
   * - T-4
     - The two burst targets were reported as met with opposite settings of ``CTRL.RATE_SEED``. At its reset value every burst swept at 80 GHz/µs loses the carrier, and with the bit set static bursts miss the acquisition limit. The chirp figures rested on 8 and 16 sweeps.
     - serious
     - Not fixed. The burst targets are measured at the reset value and the chirp targets on 128 sweeps and 768 bursts per modulation, and both chirp misses are listed in the README. A rule that takes the rate seed only above a threshold was measured and rejected (performance chapter, Rate seed).
     - ``chirp``, ``burst_chirp``, ``acquisition``
