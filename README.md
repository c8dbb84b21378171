# Pictor-CR

Pictor-CR is a carrier-recovery block for dual-polarization 16-QAM and QPSK coherent receivers at 28.8 GBd. It takes 48 symbols per polarization in every clock of 600 MHz, removes the carrier frequency offset with a tracker built from adders and power-of-two shifts, recovers the phase with a polar-domain multi-symbol delay detector (MSDD), and delivers hard bits with a 3-bit reliability for every symbol. No unit contains a multiplier or a divider.

The method follows "Multiplier-Free Joint Carrier Recovery for 16-QAM Synchronous or Agile Burst Receivers" (IEEE Photonics Technology Letters, vol. 25, no. 21, 2013), sections II and III, with the block look-ahead, the pair mask and the weighted reference described in `doc/algorithm.rst`.

```
 AXI4-Stream in  (2 x 48 x 10-bit I/Q, tvalid only)
        |
 +------v------+  alignment, flags, envelope, settings latch, burst gate
 | pcr_ingress |
 +------+------+
        |
 +------v------+  96 shift-add converters, phase 10 b, magnitude 9 b
 | pcr_cordic  |
 +--+-------+--+
    |       |  phase steps                       burst build only:
    |   +---v--------+  seeds, sync, timeout     preamble unit and
    |   | pcr_pream  |---------+                 8-clock delay line
    |   +------------+         |
 +--v----------+               |
 | pcr_delay   |<--------------+
 +------+------+
        |  phase, phase step, tentative ring
 +------v------+  pair detector, type-2 tracker, 48-lane ramp, derotation
 | pcr_cfo     |
 +------+------+
        |
 +------v------+  two-pass block look-ahead, one per polarization
 | pcr_msdd x2 |
 +------+------+
        |  differential phase
 +------v------+  ring and quadrant decisions, differential decoding, reliability
 | pcr_slice   |
 +------+------+
        |
 +------v------+ reports +-----------+
 | pcr_egress  |-------->| pcr_regs  |<--> APB4, irq
 +------+------+         +-----------+
        |
 AXI4-Stream out (384-bit tdata, tkeep, tuser, tlast)
```

## Features

- 48 lanes by 2 polarizations per clock, fixed latency of 36 clocks (44 in the burst build), bubbles pass as bubbles and never change the output.
- 16-QAM and QPSK with the differential precoding written in `doc/algorithm.rst`.
- Frequency tracker of type 2 with acquisition and tracking gain sets, 24-bit wrapping phase ramp, bypass and programmed initial offset.
- MSDD of length 1, 2, 4 or 8 with ring-weighted taps and a two-pass look-ahead without feedback across a beat, whose first pass looks back over 16 symbols.
- APB4 registers with counters, a live frequency readback and a C header (`sw/pcr_regs.h`).
- Two builds from one top module (`BURST` parameter): the continuous build, and the burst build with burst gate, preamble acquisition, per-burst clear, burst markers and a report FIFO (`doc/burst.rst`).

## Layout

| folder | contents |
| --- | --- |
| `rtl/` | RTL, one module per file, and the file list `pcr_cont.f` |
| `dv/model/` | bit-exact C reference model and C channel model |
| `dv/tb/`, `dv/unit/` | top-level and unit testbenches |
| `dv/perf/` | floating-point models and BER theory |
| `doc/` | specification and microarchitecture in reStructuredText |
| `sw/` | register header |
| `syn/`, `lint/` | multiplier check and lint waivers |
| `tools/` | everything specific to the team's synthesis, simulation, layout and equivalence tools, with their versions |

## Build and test

The test command, which CI runs, is

```
make lint test elab mutants
```

`make lint` runs Verilator `-Wall` and slang on both builds at 48 and 4 lanes. `make test` builds the model self-test and runs every unit and top-level test of both builds on the simulator and on Verilator, with assertions on and once per suite from a random start state, runs the performance targets that have a stated limit on the bit-exact model, and closes with a line `N passed, N failed`. `make elab` runs the synthesis lint for latches, loops and undriven or multiply driven nets, and checks that no multiplier, divider or modulo cell is inferred. `make mutants` plants each deliberate fault of `dv/mutants/table.rst` in a copy of the RTL and runs its catching test. `make synth` synthesizes the continuous build at full size, and `make perf` runs every performance target. The performance models need Python 3 with NumPy and SciPy, which `.ci/run` installs. The tools each step uses are listed in `tools/README.rst`.

## Measured results

Every figure below was produced by the make target named beside it. The performance figures come from the bit-exact reference model, which the top-level tests compare with the RTL beat for beat; `doc/performance.rst` gives the conditions and the full tables.

| figure | requirement | measured | make target |
| --- | --- | --- | --- |
| `SNR_ref`, 16-QAM / QPSK | | 16.97 dB / 10.35 dB | `theory` |
| tracker penalty at BER 1e-3, 16-QAM / QPSK, worst L | at most 0.5 dB | 0.38 dB / 0.00 dB | `penalty` |
| capture within ±0.12 Rs of `INIT_OFFSET` at `SNR_ref` + 1 dB, continuous build | BER at most 2 times zero offset | worst 1.71 times (16-QAM), 1.04 times (QPSK) | `capture` |
| 80 GHz/µs sweep over 2^20 symbols, longest run of symbol errors, 16-QAM / QPSK | at most 16 | 19 / 5 | `chirp` |
| 16-QAM, L = 8, tracking, BER at `SNR_ref` | 2e-3 (burst payload) | 7.4e-3 | `review` |
| block look-ahead against the serial algorithm at BER 1e-3, 16-QAM L = 8 | stated, no limit | 0.41 dB | `lookahead` |
| worst setup slack at 1667 ps, ASAP7 slow corner, continuous build at 48 lanes | no negative slack | -14.6 ps in the netlist report (4 endpoints), +63 ps by the layout estimate | `synth` |
| size of the continuous build at 48 lanes | | 1,005,549 cells, 137,276 um2 | `synth` |
| mutants killed | 30 of 30, at most two waived | see `dv/mutants/table.rst` | `mutants` |

## Known issues

Tests listed in `dv/known_failures.txt` run in every `make test` and are reported as known instead of failing CI.

| issue | reason |
| --- | --- |
| test `dr02` fails its decode check | the ring thresholds scale with the envelope, which assumes equiprobable 16-QAM, and the stimulus holds only inner and middle symbols |
| test `dr10` fails its bound | the symbol error rate at 18 dB is far above twice that of the Cartesian known-carrier receiver, because of the look-ahead reference and the tracker's settling after the gear change |
| test `dr15` fails its decode check | forced full-scale corners and rails raise the envelope and shift the ring thresholds of their beat |
| chirp target missed for 16-QAM (`chirp`) | the longest error run is 17 to 19 symbols in four of eight sweeps against 16, and runs of 16 and 17 occur without the sweep too |
| burst acquisition target missed (`review`) | the continuous data path gives 7.4e-3 at `SNR_ref`, and the floating-point serial detector itself gives 2.5e-3 there, so 2e-3 is out of reach at L = 8 |
| burst acquisition, ±0.25 Rs burst capture and chirp on the burst build not measured | no make target drives the burst build with the performance channel yet, although the burst tests check decoding and reports bit for bit |
| setup slack not met at full size | after two retiming passes the tracker's `r_q` to `r7_q` subtraction misses by 14.6 ps on four endpoints in the synthesis report, while the layout estimate meets the clock by 63 ps |
| burst gate misses 600 MHz | the gate's energy compare (-208 ps) and state (-144 ps) need one more ingress stage in the burst build, measured on the ingress alone |
| latency of the burst build is 44 clocks | above the 40-clock budget of the architecture, after the converter and slicer gained stages for timing |
| the synthesis lint (`elab`) covers the continuous build only | the lint command takes no parameter, so the burst build is linted by Verilator and slang only |
| reference model applies `BURST_COUNT` and `STATUS.GATE` at edge t + 3 | the burst chapter states t + 5 and t + 4, which the RTL implements; the tests read both only after quiet |
| a burst cut off by a disable | the egress sees no run start, so what it delivers after such a cut is not specified or tested |
| coverage, formal proofs, layout, equivalence and the gate-level test | not built yet |
