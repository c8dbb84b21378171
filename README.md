# Pictor-CR

Pictor-CR is a carrier-recovery block for dual-polarization 16-QAM and QPSK coherent receivers at 28.8 GBd. It takes 48 symbols per polarization in every clock of 600 MHz, removes the carrier frequency offset with a tracker built from adders and power-of-two shifts, recovers the phase with a polar-domain multi-symbol delay detector (MSDD), and delivers hard bits with a 3-bit reliability for every symbol. No unit contains a multiplier or a divider.

The method follows "Multiplier-Free Joint Carrier Recovery for 16-QAM Synchronous or Agile Burst Receivers" (IEEE Photonics Technology Letters, vol. 25, no. 21, 2013), sections II and III, with the four-pass block look-ahead, the twice-folded pair measurement, the reference and applied tracker loops and the decided-ring envelope described in `doc/algorithm.rst`.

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
    |   | pcr_pream  |---------+                 10-clock delay line
    |   +------------+         |                            |
 +--v----------+               |                            |
 | pcr_delay   |<--------------+                            |
 +------+------+                                            |
        |  phase, phase step, tentative ring                |
 +------v------+  weighted pairs folded twice, reference    |
 | pcr_cfo     |  and applied type-2 loops, symbol delay,   |
 |             |  second-order 48-lane ramp, derotation     |
 +------+------+                                            |
        |                                                   |
 +------v------+  four-pass block look-ahead, one per polarization 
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

- 48 lanes by 2 polarizations per clock, fixed latency of 61 clocks (71 in the burst build), bubbles pass as bubbles and never change the output.
- 16-QAM and QPSK with the differential precoding written in `doc/algorithm.rst`.
- Frequency tracker that measures each beat on weighted pairs of diagonal symbols (or of middle-ring symbols of one sub-point in a beat without a diagonal pair), folded about a reference and again about the beat's own mean. A slow type-2 loop forms the fold reference, and a second type-2 loop on the same measurement derotates every beat with a frequency that includes that beat's own measurement, while the symbols wait for it in a delay of fixed length. The gains of both loops narrow in steps from an acquisition pair to a tracking pair. 24-bit wrapping phase ramp with the rate term inside the beat, bypass and programmed initial offset. In the burst build the preamble seeds the frequency from the mean phase step of part A and, on request, frequency and rate from a quadratic fit to the part-A phase over 96 symbols.
- MSDD of length 1, 2, 4 or 8 with a four-pass look-ahead: tentative decisions on a 16-symbol window that follow the phase through runs of middle-ring symbols, two refinements over 16 symbols centred on the symbol within its beat, and a final reference over the L symbols before it. Each decided tap is folded about the symbol's own estimate and weighted 1, 5 or 9, and taps that disagree with their class, saturated symbols and symbols ahead of a burst's start are left out.
- Ring thresholds from an envelope that starts from a sample refined inside its beat by ring-weighted steps, so that any two rings set the amplitude, and then follows the slicer's decided rings. Saturated and zero-magnitude symbols and symbols ahead of a burst's start are kept out of the samples, and saturated symbols get reliability 0.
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
| `syn/`, `lint/` | constraints, the burst-build wrapper for the synthesis lint, multiplier check, layout settings and hooks (`syn/pnr/`) and lint waivers |
| `tools/` | everything specific to the team's synthesis, simulation, layout and equivalence tools, with their versions |

## Build and test

The test command, which CI runs, is

```
make -k -j$(nproc) test lint formal elab mutants coverage
```

The steps run side by side and share the job slots of `-j`. Make hands out free slots to the goals in the order given, so `test` comes first and its Verilator builds, which lie on the longest path, start at once. `coverage` starts when `test` has finished. Without `-j` the steps run one after another.

`make lint` runs Verilator `-Wall` and slang on both builds at 48 and 4 lanes. `make test` builds the model self-test and runs every unit and top-level test of both builds on the simulator and on Verilator, with assertions and the formal checkers bound, once per suite from a random start state, runs the performance targets that have a stated limit on the bit-exact model, and closes with a line `N passed, N failed`. `make elab` runs the synthesis lint of both builds for latches, loops and undriven or multiply driven nets, and checks that no multiplier, divider or modulo cell is inferred. `make formal` runs the proofs of `doc/verification/formal.rst`. `make mutants` plants each deliberate fault of `dv/mutants/table.rst` in a copy of the RTL and runs its catching test or proof. `make coverage` merges the line, branch and cover-point counts that the Verilator runs of `make test` write and fails below the targets of `doc/verification/plan.rst`. `make synth` (both builds at full size) and `make perf` (every performance target) run outside CI. The performance models need Python 3 with NumPy and SciPy, which `.ci/run` installs. The tools each step uses are listed in `tools/README.rst`.
## Measured results

Every figure below was produced by the make target named beside it. The performance figures come from the bit-exact reference model, which the top-level tests compare with the RTL beat for beat. `doc/performance.rst` gives the conditions, the loss budget and the full tables.

| figure | requirement | measured | make target |
| --- | --- | --- | --- |
| `SNR_ref`, 16-QAM / QPSK | | 16.97 dB / 10.35 dB | `theory` |
| genie-aided serial detector at L = 8, Es/N0 at BER 1e-3, 16-QAM / QPSK | | 17.18 dB / 10.10 dB | `genie` |
| block look-ahead against the serial detector at BER 1e-3, L = 8, 16-QAM / QPSK | stated, no limit | 0.10 dB / -0.06 dB | `lookahead` |
| estimator penalty at BER 1e-3 against the bypassed block, worst L, 16-QAM / QPSK | at most 0.5 dB | 0.02 dB / 0.01 dB | `penalty` |
| capture within ±0.12 Rs of `INIT_OFFSET` at `SNR_ref` + 1 dB, continuous build, 16-QAM / QPSK | BER at most 2 times zero offset | worst 1.11 / 1.08 times | `capture` |
| capture across ±0.25 Rs at `SNR_ref` + 1 dB, burst build, 16-QAM / QPSK | BER at most 2 times zero offset | worst 1.13 / 1.11 times | `burst_capture` |
| 80 GHz/µs sweep over 2^20 symbols from the clear, continuous build, 128 sweeps per modulation, sweeps with a run of symbol errors above 16 and longest run, 16-QAM / QPSK | no run above 16 | 26 of 128, longest 28 / none, longest 4 | `chirp` |
| bursts swept at 80 GHz/µs from the first preamble symbol, `CTRL.RATE_SEED` at its reset value (clear), 768 bursts of 4096 payload symbols per modulation, bursts with a run above 16 and longest run, 16-QAM / QPSK | no run above 16 | every burst, carrier lost, longest 958 / every burst, longest 1,580 | `burst_chirp` |
| burst payload after the preamble at `SNR_ref`, steps of ±0.2 Rs, `CTRL.RATE_SEED` clear (reset value), 16-QAM / QPSK | BER at most 2e-3 | 1.75e-3 and 1.77e-3 / 1.53e-3 and 1.49e-3 | `acquisition` |
| the same two targets with `CTRL.RATE_SEED` set: bursts swept at 80 GHz/µs with a run above 16, and acquisition BER, 16-QAM / QPSK | as above | 3 of 768, longest 27, BER 6.73e-3 and 6.88e-3 / none, longest 4, BER 2.36e-3 and 2.35e-3 | `burst_chirp` and `acquisition` with `PERF_OPTIONS=--rate-seed` |
| 16-QAM, L = 8, tracking, zero offset, continuous build at `SNR_ref` | 2e-3 | 1.79e-3, 1.040 times the bypassed block | `review` |
| worst setup slack at 1667 ps, ASAP7 slow corner, 48 lanes, continuous / burst build | no negative slack | +55.7 ps on commit `ff4452d` / +50.5 ps on commit `da9f9ba`, in the netlist report, met with 137 ps / 137 ps to spare by the layout estimate, no failing endpoint. The continuous build's RTL has not changed since `ff4452d`. Earlier runs and the fixes behind them in `syn/README.rst` | `synth` |
| size at 48 lanes, continuous / burst build | | 2,081,559 cells, 335,238 flip-flops, 285,925 um2 / 2,375,343 cells, 394,674 flip-flops, 328,321 um2 | `synth` |
| formal proofs at 4 lanes | every proof decided and passed | every proof of the 20 proof files passed in one run of `.ci/run` on commit `0e23fd0` | `formal` |
| layout at 4 lanes after extraction, worst setup and hold slack at WC and at BC, continuous / burst build | no negative slack at either corner | setup +242.8 ps (WC) and +859.9 ps (BC), hold +60.3 ps (WC) and +26.0 ps (BC), commit `86c006e` / setup +139.6 ps and +786.1 ps, hold +48.5 ps and +20.2 ps, commit `da9f9ba`. The continuous build's RTL is the same on both commits, and the rows below are from the same runs | `pnr` |
| layout at 4 lanes, cells without fill and taps, cell area, utilization, continuous / burst build | | 234,429, 32,507 um2, 46.9 % / 307,240, 42,721 um2, 47.0 % | `pnr` |
| layout at 4 lanes, router DRC violations and unrouted nets, both builds | none | 0 and 0 / 0 and 0 | `pnr` |
| routed netlist at 4 lanes against its RTL, continuous / burst build | proved, exit 0 | proved (exit 0) in 217 s / 212 s | `pnr` |
| synthesized netlist at 4 lanes from X, one top-level test, continuous (`smoke`) / burst (`burst_basic`) | test passes, control outputs known out of reset | passed, known on 344 / 1,411 edges | `pnr` |
| mutants | 30 rows, at most two waived | 27 killed, 1 proved equivalent, 2 waived | `mutants` |
| line and branch coverage of the RTL, and the test plan's cover points | 90 % each, every point hit | 98.8 % lines, 97.4 % branches, every cover point hit, in one run of `.ci/run` on commit `0e23fd0` | `coverage` |

## Known issues

Tests listed in `dv/known_failures.txt` run in every `make test` and are reported as known instead of failing CI.

| issue | reason |
| --- | --- |
| 16-QAM chirp target missed in the continuous build (`chirp`) | 26 of 128 sweeps made a run above 16 symbols, the longest 28. In 23 of them the run ends within the first 43 beats after the clear, while the applied loop learns the sweep's rate from measurements with a noise of about 0.005 Rs per beat. In a model study of 1,600 sweeps of 160 beats, 16 % made a run above 16 with the reset gains and 12 % with a least-squares line fit in place of the applied loop, so no choice of gains meets the limit from the first symbol (`doc/performance.rst`, Chirp). The other three end under the tracking pair, in beats 957, 10463 and 12369 |
| chirp target missed in the burst build (`burst_chirp`) | at the reset value of `CTRL.RATE_SEED` (clear) the seed carries no rate and the applied loop's tracking pair follows no sweep above about 1.5 GHz/µs, so every burst swept at 80 GHz/µs loses the carrier (768 of 768 per modulation). With the bit set 3 of 768 16-QAM bursts still make a run above 16 (longest 27), and the acquisition target is missed (16-QAM BER 6.7e-3 and 6.9e-3), because the applied loop's acquisition gears that take out the rate seed's noise cost a static burst more than the 2e-3 limit allows. A rule that takes the rate seed only when it is large was measured and rejected: it leaves sweeps below its threshold without a rate (`doc/performance.rst`, Rate seed). Meeting both targets with one setting needs a rate estimate with less noise than the 96-symbol fit or an applied-loop schedule that does not tax static bursts |
| rate seed when the gate opens far from the preamble start | with `CTRL.RATE_SEED` set both seeds come from the fit over the symbols 33 to 128 after the gate-opening symbol, which lie in part A only when the gate opens between 32 symbols before and 63 symbols after the first preamble symbol. Loud noise right ahead of a burst or a weak burst start can break that, and no test drives it. No performance target runs with the bit set at its reset value |
| test `dr10` | symbol error rate at 18 dB above twice the Cartesian known-carrier receiver, from the reference noise of the L = 8 detector and the tracker |
| refined envelope sample at low SNR | on equiprobable 16-QAM 2 dB below `SNR_ref` it reads a few percent high, and the start-up error rate of the first beats at L = 8 there rose slightly in a model run that no make target repeats. The targets that start a run (`penalty`, `capture`, `review`) did not move |
| mutant rows 16 and 35 are waived by argument | the proofs of row 16 did not finish (eqy left 36 of 1379 partitions undecided after 20 minutes, a two-copy miter did not finish its base case in 10 minutes), and the first-beat rule that its argument needs holds only in the continuous build. Row 35 reaches no port of the continuous build but is not proved |
| burst isolation limits | every unit that holds state across beats has a single-copy property proved at 4 lanes (`formal`). The gate's energy history is kept on purpose and has no two-copy miter. The slicer's two-copy property has no single-copy form, so it does not run in simulation. The proof of the envelope's decided-ring queue assumes that every sample returns a fixed number of clocks after its update, which the burst tests check but no proof shows |
| proof of the seed cancel (`formal`) | the seed-event proof takes the sync statistic of stage 7 as free values, which keeps it sound but leaves the statistic's arithmetic to simulation, and the check of the lane of `e` runs in simulation only. On a copy of the preamble unit without the seed cancel the proof had found no counterexample after 15 minutes (it needs a seed about 32 beats after the gate opening at 4 lanes), while seven unit tests failed on the simulator |
| CI run time on 8 cores | the specification's 30 minutes is missed. A clean `.ci/run` on commit `0e23fd0` with an empty HOME passed in 2,238 s of CI steps, with the machine to itself for most of the run. The compile of the 48-lane top-level and burst testbenches took 25 and 22 minutes from the start of their verilation, and the run ended with make reporting 3 of its 8 job tokens returned, so a runner keeps tokens it has taken. Neither cause was fixed (`doc/verification/plan.rst`) |
| layout at 4 lanes only (`pnr`) | the full block of about 2.1 million (continuous) and 2.3 million (burst) cells is not placed and routed, so the wiring of 48 lanes is known only from the estimate of `synth` |
| equivalence proofs let an x of the RTL take any value (`pnr`) | the reciprocal table of `pcr_pkg.sv` is a `unique case`, and the burst build's report FIFO holds an unreachable x, so the job follows the checker's notes and a netlist that differs only where the reference has x still passes |
