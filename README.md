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

- 48 lanes by 2 polarizations per clock, fixed latency of 43 clocks (51 in the burst build), bubbles pass as bubbles and never change the output.
- 16-QAM and QPSK with the differential precoding written in `doc/algorithm.rst`.
- Frequency tracker of type 2 whose gains narrow in steps from an acquisition pair to a tracking pair, 24-bit wrapping phase ramp with the rate term inside the beat, bypass and programmed initial offset.
- MSDD of length 1, 2, 4 or 8 with a three-pass look-ahead: tentative decisions on a 16-symbol window, then two refinements that fold each decided tap about the symbol's own estimate, weights 1, 5 and 9, and taps that disagree with their class or lie far from the estimate left out.
- Ring thresholds from an envelope that follows the slicer's decided rings after a blind start, with saturated and zero-magnitude symbols kept out. Saturated symbols get reliability 0.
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

`make lint` runs Verilator `-Wall` and slang on both builds at 48 and 4 lanes. `make test` builds the model self-test and runs every unit and top-level test of both builds on the simulator and on Verilator, with assertions and the formal checkers bound, once per suite from a random start state, runs the performance targets that have a stated limit on the bit-exact model, and closes with a line `N passed, N failed`. `make elab` runs the synthesis lint of both builds for latches, loops and undriven or multiply driven nets, and checks that no multiplier, divider or modulo cell is inferred. `make formal` runs the proofs of `doc/verification/formal.rst`. `make mutants` plants each deliberate fault of `dv/mutants/table.rst` in a copy of the RTL and runs its catching test or proof. `make coverage` (not yet in CI, see below), `make synth` (both builds at full size) and `make perf` (every performance target) run outside CI. The performance models need Python 3 with NumPy and SciPy, which `.ci/run` installs. The tools each step uses are listed in `tools/README.rst`.
## Measured results

Every figure below was produced by the make target named beside it. The performance figures come from the bit-exact reference model, which the top-level tests compare with the RTL beat for beat. `doc/performance.rst` gives the conditions, the loss budget and the full tables.

| figure | requirement | measured | make target |
| --- | --- | --- | --- |
| `SNR_ref`, 16-QAM / QPSK | | 16.97 dB / 10.35 dB | `theory` |
| genie-aided serial detector at L = 8, Es/N0 at BER 1e-3, 16-QAM / QPSK | | 17.18 dB / 10.10 dB | `genie` |
| block look-ahead against the serial detector at BER 1e-3, L = 8, 16-QAM / QPSK | stated, no limit | 0.26 dB / -0.01 dB | `lookahead` |
| estimator penalty at BER 1e-3 against the bypassed block, worst L, 16-QAM / QPSK | at most 0.5 dB | 0.08 dB / 0.01 dB | `penalty` |
| capture within ±0.12 Rs of `INIT_OFFSET` at `SNR_ref` + 1 dB, continuous build, 16-QAM / QPSK | BER at most 2 times zero offset | worst 1.13 / 1.07 times | `capture` |
| capture across ±0.25 Rs at `SNR_ref` + 1 dB, burst build, 16-QAM / QPSK | BER at most 2 times zero offset | worst 1.03 / 1.16 times | `burst_capture` |
| 80 GHz/µs sweep over 2^20 symbols, continuous build, longest error run, 16-QAM / QPSK | at most 16 | 20 (3 of 16 sweeps above 16) / 5 | `chirp` |
| 80 GHz/µs sweep over a 2^20-symbol burst payload, 16-QAM / QPSK | at most 16 | carrier lost in 3 / 7 of 8 bursts | `burst_chirp` |
| burst payload after the preamble at `SNR_ref`, steps of ±0.2 Rs, 16-QAM / QPSK | BER at most 2e-3 | 2.28e-3 and 2.36e-3 / 1.58e-3 | `acquisition` |
| 16-QAM, L = 8, tracking, zero offset, continuous build at `SNR_ref` | 2e-3 | 2.51e-3 | `review` |
| worst setup slack at 1667 ps, ASAP7 slow corner, 48 lanes, continuous / burst build | no negative slack | -114.4 ps / -152.7 ps in the netlist report (95 / 126 endpoints), -21 ps / -46 ps by the layout estimate | `synth` |
| size at 48 lanes, continuous / burst build | | 1,383,339 cells, 188,181 um2 / 1,596,383 cells, 219,305 um2 | `synth` |
| formal proofs at 4 lanes | every proof decided and passed | every proof of the 8 proof files passed | `formal` |
| mutants | 30 rows, at most two waived | 27 killed, 1 proved equivalent, 2 waived | `mutants` |
| line and branch coverage of the RTL | 90 % each | 98.4 % lines, 94.6 % branches on the passing runs of an earlier commit, cover points incomplete | `coverage` |

## Known issues

Tests listed in `dv/known_failures.txt` run in every `make test` and are reported as known instead of failing CI.

| issue | reason |
| --- | --- |
| 16-QAM burst acquisition target missed (`acquisition`, `review`) | 2.28e-3 against 2e-3. The known-carrier chain reaches 2e-3 at 16.36 dB, so the target leaves 0.61 dB, and the serial L = 8 detector alone loses about that. Two redesigns (weights and ring rule of the taps, then the three-pass look-ahead with tap limits) took `review` from 7.4e-3 to 2.5e-3 |
| 16-QAM chirp target missed (`chirp`) | longest run 20 in 3 of 16 sweeps, all while the tracker acquires. Before the rate is learned, the 8-beat lag alone leaves up to 0.04 Rs of residual, against a detector tolerance of about 0.008 Rs. A frequency-aided detector or a shorter lag is needed |
| burst chirp target missed (`burst_chirp`) | the rate seed from two half-window means of part A is too noisy for the tracking gains, so the tracker loses the carrier. A fit of the rate to the unwrapped part-A phase is the likely cure and is not built |
| burst build needs a `GAIN` write for its targets | the burst targets write `GAIN` = 0x0000_F762 (tracking gains from the seed). With the reset value the wide gears' noise falls on the whole short payload |
| tests `dr02`, `middle_only`, `overdriven_pol` 66, `burst_clipped_pol` | the decided-ring envelope does not recover from a blind start 24 % low (inner and middle only), a run with no diagonal symbol starves the tracker and pass 1, and leaving clipped symbols out biases the blind start when mostly outer points clip. Every output still matches the model |
| test `dr10` | symbol error rate at 18 dB above twice the Cartesian known-carrier receiver, from the reference noise of the L = 8 detector and the tracker |
| setup slack not met at full size (`synth`) | both builds miss 600 MHz after this round of retiming. The worst paths are the decided-ring sample of `pcr_amp` (-114 / -153 ps), the tracker's loop stage (-93 / -48 ps) and the detector's refinement windows (-44 / -20 ps), and in the burst build also the register inputs from the ports (-68 ps) and the preamble detection (-60 ps). The burst gate's state loop missed by up to 154 ps with the ingress synthesized alone. Slack varies by up to about 50 ps between runs |
| envelope lag `K` follows the unit latencies | `K` is 53 beats from the present latencies and changes output bits whenever a unit gains a stage |
| clipped QPSK symbols and clipped middle-ring taps of passes 2 and 3 | they still enter the tracker's pairs and the detector's refinement taps |
| a burst starting on lane 47 | lanes 0 to 46 of its first beat carry guard noise into the first taps, tracker beat and envelope sample |
| noise-free decoding away from `INIT_OFFSET` | the specification gives no start symbol for exact decoding when the offset is not the programmed one |
| `GAIN` with `kr` not above `kw` | the recursion is unstable there, and the block's behaviour for such a write is not specified or tested |
| mutant rows 16 and 35 are waived by argument | the equivalence proof of row 16 did not finish at 2 or 4 lanes, and row 35 reaches no port of the continuous build but is not proved |
| `make coverage` not in CI | it runs, but several cover-point bins have no hit (bypass, alignment extremes, 32 of 48 gate-opening lanes, gate closing in the sync search, out-of-range and lost reports, interrupt edges), and with fresh builds it took over an hour on the shared machine |
| burst isolation proved for the egress only | the miters of the slicer and tracker were not decided, the other units have none, and the egress proof assumes no cut in flight at a burst start |
| layout, equivalence and the gate-level test | not built yet |
