# Pictor-CR

Pictor-CR is a carrier-recovery block for dual-polarization 16-QAM and QPSK coherent receivers at 28.8 GBd. It takes 48 symbols per polarization in every clock of 600 MHz, removes the carrier frequency offset with a tracker built from adders and power-of-two shifts, recovers the phase with a polar-domain multi-symbol delay detector (MSDD), and delivers hard bits with a 3-bit reliability for every symbol. No unit contains a multiplier or a divider.

The method follows "Multiplier-Free Joint Carrier Recovery for 16-QAM Synchronous or Agile Burst Receivers" (IEEE Photonics Technology Letters, vol. 25, no. 21, 2013), sections II and III, with the three-pass block look-ahead, the pair mask, the stepped tracker gears and the decided-ring envelope described in `doc/algorithm.rst`.

```
 AXI4-Stream in  (2 x 48 x 10-bit I/Q, tvalid only)
        |
 +------v------+  alignment, flags, envelope, settings latch, burst gate
 | pcr_ingress |<-------------------------------------------+
 +------+------+                                            |
        |                                                   |
 +------v------+  96 shift-add converters, phase 10 b, magnitude 9 b
 | pcr_cordic  |                                            |
 +--+-------+--+                                            |
    |       |  phase steps                       burst build only:
    |   +---v--------+  seeds, sync, timeout     preamble unit and
    |   | pcr_pream  |---------+                 8-clock delay line
    |   +------------+         |                            |
 +--v----------+               |                            |
 | pcr_delay   |<--------------+                            |
 +------+------+                                            |
        |  phase, phase step, tentative ring                |
 +------v------+  pair detector, stepped type-2 tracker,    |
 | pcr_cfo     |  second-order 48-lane ramp, derotation     |
 +------+------+                                            |
        |                                                   |
 +------v------+  three-pass block look-ahead, one per polarization
 | pcr_msdd x2 |                                            |
 +------+------+                                            |
        |  differential phase, decided ring                 |
 +------v------+  ring and quadrant decisions,       +------+------+
 | pcr_slice   |---------------------------------->  | pcr_amp     |
 +------+------+  differential decoding, reliability | decided-ring|
        |                                            | envelope    |
 +------v------+ reports +-----------+               +-------------+
 | pcr_egress  |-------->| pcr_regs  |<--> APB4, irq
 +------+------+         +-----------+
        |
 AXI4-Stream out (384-bit tdata, tkeep, tuser, tlast)
```

## Features

- 48 lanes by 2 polarizations per clock, fixed latency of 45 clocks (53 in the burst build), bubbles pass as bubbles and never change the output.
- 16-QAM and QPSK with the differential precoding written in `doc/algorithm.rst`.
- Frequency tracker of type 2 that measures on pairs of diagonal symbols, or on pairs of middle-ring symbols of one sub-point in a beat without a diagonal pair, and whose gains narrow in steps from an acquisition pair to a tracking pair, 24-bit wrapping phase ramp with the rate term inside the beat, bypass and programmed initial offset.
- MSDD of length 1, 2, 4 or 8 with a three-pass look-ahead: tentative decisions on a 16-symbol window, then two refinements that fold each decided tap about the symbol's own estimate, weights 1, 5 and 9, and taps that disagree with their class or lie far from the estimate left out.
- Ring thresholds from an envelope that starts from a sample refined inside its beat by two ring-weighted steps, so that any two rings set the amplitude, and then follows the slicer's decided rings. Saturated and zero-magnitude symbols are kept out of the samples, and saturated symbols get reliability 0.
- APB4 registers with counters, a live frequency readback and a C header (`sw/pcr_regs.h`).
- Two builds from one top module (`BURST` parameter): the continuous build, and the burst build with burst gate, preamble acquisition, per-burst clear, burst markers, a defined end for a burst cut by a disable, and a report FIFO (`doc/burst.rst`).

## Layout

| folder | contents |
| --- | --- |
| `rtl/` | RTL, one module per file, and the file lists `pcr_cont.f` and `pcr_burst.f` |
| `dv/model/` | bit-exact C reference model and C channel models |
| `dv/tb/`, `dv/unit/` | top-level and unit testbenches, cover points |
| `dv/formal/` | proofs at 4 lanes and their checkers, which the testbenches also bind |
| `dv/mutants/` | the table of deliberate RTL faults and the equivalence proof of a waiver |
| `dv/perf/` | floating-point models, BER theory and the performance targets |
| `doc/` | specification, microarchitecture, design review and verification plan in reStructuredText |
| `sw/` | register header |
| `syn/`, `lint/` | constraints, the burst-build wrapper for the synthesis lint, multiplier check and lint waivers |
| `tools/` | everything specific to the team's synthesis, simulation, layout and equivalence tools, with their versions |

## Build and test

The test command, which CI runs, is

```
make lint test elab formal mutants coverage
```

`make lint` runs Verilator `-Wall` and slang on both builds at 48 and 4 lanes. `make test` builds the model self-test and runs every unit and top-level test of both builds on the simulator and on Verilator, with assertions and the formal checkers bound, once per suite from a random start state, runs the performance targets that have a stated limit on the bit-exact model, and closes with a line `N passed, N failed`. `make elab` runs the synthesis lint of both builds for latches, loops and undriven or multiply driven nets, and checks that no multiplier, divider or modulo cell is inferred. `make formal` runs the proofs of `doc/verification/formal.rst`. `make mutants` plants each deliberate fault of `dv/mutants/table.rst` in a copy of the RTL and runs its catching test or proof. `make coverage` merges the line, branch and cover-point counts that the Verilator runs of `make test` write and fails below the targets of `doc/verification/plan.rst`. `make synth` (both builds at full size) and `make perf` (every performance target) run outside CI. The performance models need Python 3 with NumPy and SciPy, which `.ci/run` installs. The tools each step uses are listed in `tools/README.rst`.
## Measured results

Every figure below was produced by the make target named beside it. The performance figures come from the bit-exact reference model, which the top-level tests compare with the RTL beat for beat. `doc/performance.rst` gives the conditions, the loss budget and the full tables.

| figure | requirement | measured | make target |
| --- | --- | --- | --- |
| `SNR_ref`, 16-QAM / QPSK | | 16.97 dB / 10.35 dB | `theory` |
| genie-aided serial detector at L = 8, Es/N0 at BER 1e-3, 16-QAM / QPSK | | 17.18 dB / 10.10 dB | `genie` |
| block look-ahead against the serial detector at BER 1e-3, L = 8, 16-QAM / QPSK | stated, no limit | 0.26 dB / -0.01 dB | `lookahead` |
| estimator penalty at BER 1e-3 against the bypassed block, worst L, 16-QAM / QPSK | at most 0.5 dB | 0.08 dB / 0.01 dB | `penalty` |
| capture within ±0.12 Rs of `INIT_OFFSET` at `SNR_ref` + 1 dB, continuous build, 16-QAM / QPSK | BER at most 2 times zero offset | worst 1.11 / 1.07 times | `capture` |
| capture across ±0.25 Rs at `SNR_ref` + 1 dB, burst build, 16-QAM / QPSK | BER at most 2 times zero offset | worst 1.10 / 1.16 times | `burst_capture` |
| 80 GHz/µs sweep over 2^20 symbols, continuous build, longest error run, 16-QAM / QPSK | at most 16 | 21 (3 of 16 sweeps above 16) / 5 | `chirp` |
| 80 GHz/µs sweep over a 2^20-symbol burst payload, 16-QAM / QPSK | at most 16 | carrier lost in 3 / 7 of 8 bursts | `burst_chirp` |
| burst payload after the preamble at `SNR_ref`, steps of ±0.2 Rs, 16-QAM / QPSK | BER at most 2e-3 | 2.28e-3 and 2.32e-3 / 1.58e-3 | `acquisition` |
| 16-QAM, L = 8, tracking, zero offset, continuous build at `SNR_ref` | 2e-3 | 2.49e-3 | `review` |
| worst setup slack at 1667 ps, ASAP7 slow corner, 48 lanes, continuous / burst build | no negative slack | -49.3 ps / +20.6 ps in the netlist report (17 / 0 failing endpoints), met with 1 ps / 67 ps to spare by the layout estimate; one run of each build, see `syn/README.rst` | `synth` |
| size at 48 lanes, continuous / burst build | | 1,471,010 cells, 200,812 um2 / 1,686,276 cells, 232,423 um2 | `synth` |
| formal proofs at 4 lanes | every proof decided and passed | every proof of the 9 proof files passed | `formal` |
| mutants | 30 rows, at most two waived | 27 killed, 1 proved equivalent, 2 waived | `mutants` |
| line and branch coverage of the RTL, and the test plan's cover points | 90 % each, every point hit | 99.1 % lines, 97.2 % branches; three points short on that run, hit since by a new test and a fix of the cover code (`doc/verification/plan.rst`) | `coverage` |

## Known issues

Tests listed in `dv/known_failures.txt` run in every `make test` and are reported as known instead of failing CI.

| issue | reason |
| --- | --- |
| 16-QAM burst acquisition target missed (`acquisition`, `review`) | 2.28e-3 and 2.32e-3 against 2e-3. The known-carrier chain reaches 2e-3 at 16.36 dB, so the target leaves 0.61 dB, and the serial L = 8 detector alone loses about that. Two redesigns (weights and ring rule of the taps, then the three-pass look-ahead with tap limits) took `review` from 7.4e-3 to 2.49e-3 |
| 16-QAM chirp target missed (`chirp`) | longest run 21 in 3 of 16 sweeps, all while the tracker acquires. Before the rate is learned, the 8-beat lag alone leaves up to 0.04 Rs of residual, against a detector tolerance of about 0.008 Rs. A frequency-aided detector or a shorter lag is needed |
| burst chirp target missed (`burst_chirp`) | the rate seed from two half-window means of part A is too noisy for the tracking gains, so the tracker loses the carrier in 3 of 8 16-QAM and 7 of 8 QPSK bursts. A fit of the rate to the unwrapped part-A phase is the likely cure and is not built |
| burst build needs a `GAIN` write for its targets | the burst targets write `GAIN` = 0x0000_F762 (tracking gains from the seed). With the reset value the wide gears' noise falls on the whole short payload |
| tests `middle_only`, `ring_mix_lead` | in a run of middle-ring symbols alone the tracker now holds the rate on pairs of one sub-point, but pass 1 keeps the anchor of the last diagonal symbol while the carrier phase drifts, until the sub-point decisions flip. The middle pairs hold only a rate that is already acquired (their window is left beyond about 0.047 Rs), and at `SNR_ref` the float model loses middle-only tracking. Outputs match the model |
| test `ring_mix_start` (run 5) | middle and outer symbols alone from the start of a continuous run leave the refined envelope sample 12 to 16 % high, so outer symbols are taken for middle ones. Inner alone and outer alone cannot be told apart from a run start at all. Outputs match the model |
| tests `burst_bubbles`, `burst_ring_subsets`, `burst_ring_mix` | the reliabilities of the first payload beats of 16-QAM bursts differ from the model, because the RTL envelope still runs the fast gain on burst beats 2 to 6, where the specification and the model now run it on beats 2 and 3 only. Only the first differences of each run were printed |
| test `burst_short_payload` | the burst envelope took the guard after a short payload into the fast-gain sample of its last beat, about 20 % low, so middle-ring symbols there took the outer class and turned the pass-1 estimate of the symbols after them. The specification and the model now run the fast gain on burst beats 2 and 3 only, which lie inside the preamble. The RTL envelope still runs it on beats 2 to 6, so the RTL decodes the short payload ends wrongly and differs from the model |
| test `burst_long_lead` | a `W_EST` read during 100 guard beats ahead of the first burst after reset returns 0xffa06742 where the model gives 0. The specification now keeps `W_EST` at 0 until the first burst-start beat after reset has passed the tracker, as the model does. The RTL tracker runs on the guard from reset and loads its `w` into `W_EST`, and the flag that would hold it is not built |
| test `dr10` | symbol error rate at 18 dB above twice the Cartesian known-carrier receiver, from the reference noise of the L = 8 detector and the tracker |
| setup slack of both builds on two runs (`synth`) | the specification asks for no negative slack in two runs of each build, because slack moves by about 50 ps between runs. After the gate loop change one run of the burst build met the clock by 20.6 ps in the netlist report, with the register block's `BURST_COUNT` increment as its worst path, which the counters now split at their eighth bit. No whole-design run has been made since that split, and no second run of either build was made. One run of the continuous build missed the clock by 49.3 ps in the tracker's loop and by 25.4 ps in the envelope refinement, where the run before met it by 48.5 ps. The other paths listed before (the rate seed into the ramp, the preamble seed into the sync search, the envelope refinement) did not fail in that run |
| refined envelope sample at low SNR | on equiprobable 16-QAM 2 dB below `SNR_ref` it reads a few percent high, and the start-up error rate of the first beats at L = 8 there rose slightly in a model run that no make target repeats. The targets that start a run (`penalty`, `capture`, `review`) did not move |
| saturated symbols in the tracker and the detector | the specification keeps every saturated symbol out of every pair, tap and sample, but the model and the RTL of the tracker and the detector still take clipped QPSK symbols into pairs and taps and clipped middle-ring symbols into the taps of passes 2 and 3. Without noise a clipped tap changes no decision, so `saturated_roles` and `burst_saturated_roles` pass and will check the rule only through the model comparison once the model carries it |
| lanes ahead of the gate opening | the specification keeps the lanes of the burst-start beat ahead of the gate-opening symbol out of every estimate, as if they had zero magnitude, but neither the model nor the RTL of the tracker, the preamble unit, the detector and the envelope leave them out yet. Without noise the seed and the second envelope load hide them at the ports, so `burst_start_lanes` passes |
| test `burst_saturated_roles` | a noise-free 16-QAM burst at +0.14 Rs with one polarization overdriven 1.5 times finds no sync, because its seed lands a quarter of Rs away (-0.099 Rs). The model agrees with the RTL, so both seed wrongly under clipping. The cause is not found |
| mutant rows 16 and 35 are waived by argument | the proofs of row 16 did not finish (eqy left 36 of 1379 partitions undecided after 20 minutes, a two-copy miter did not finish its base case in 10 minutes), and the first-beat rule that its argument needs holds only in the continuous build. Row 35 reaches no port of the continuous build but is not proved |
| burst isolation proved for the egress and the slicer only | the tracker, detector, ingress envelope and preamble unit have no isolation proof. The slicer's two-copy property has no single-copy form, so it does not run in simulation, and the egress proof assumes no cut in flight at a burst start |
| layout, equivalence and the gate-level test | not built yet |
