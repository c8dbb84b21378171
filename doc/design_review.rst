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
     - preamble unit tests of the seed with and without rate; the effect on the acquisition target is not measured yet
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
