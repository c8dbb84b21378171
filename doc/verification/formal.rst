Formal proofs
=============

The formal proofs run in SymbiYosys on small configurations of the RTL, at ``LANES`` = 4 wherever the lane count matters. Each proof reads the RTL through Yosys's SystemVerilog front end, instantiates the unit in a harness under ``dv/formal`` and checks the properties of a checker module. ``make formal`` runs every ``.sby`` file in ``dv/formal`` and fails unless every task of every file ends in a pass, so a failed, undecided or unfinished proof and an unreached cover point all fail the target. Outputs go to ``$(BUILD)/formal``.

Checkers and harnesses
----------------------

Every property is written twice in its checker. The formal form is a clocked ``assert property`` of one expression, which is all that the proof front end accepts, with the registers that the expression needs kept in the checker. The concurrent form beside it uses implication and delays and is compiled only outside the proofs. The checkers are bound into the design by ``dv/formal/pcr_bind_*.sv``, which the testbench file lists include through ``dv/formal/pcr_checks.f``, so both forms also run in the simulator in every top-level test and in the tracker's unit testbench. A checker reads the ports of its unit and, where a property is about internal state, the named registers of that state.

The harnesses (``pcr_*_formal.sv``) exist only for the proofs. They drive every input freely and add the assumptions below, and some add induction lemmas, which are assertions on internal state that make the property inductive. A lemma is proved like any other assertion and has no concurrent form. The isolation miters are harnesses as well. Their property compares two copies of a unit, so it has no form that a testbench could bind to the one copy it holds, and it does not run in the simulator.

.. list-table:: Assumptions
   :header-rows: 1

   * - assumption
     - where
   * - reset is asserted in the first clock, every register without reset starts at any value
     - every harness but the miter
   * - the APB requester keeps the protocol while out of reset: ``penable_i`` only with ``psel_i``, an access phase after each setup phase, the request held until ``pready_o``, ``penable_i`` low after the completing edge
     - ``regs``, ``latency_*``
   * - ``valid_i`` is low in reset
     - ``cfo_*``
   * - no reset, and the second copy takes the inputs of the first from a burst-start beat on
     - ``isolation_egress``
   * - no reset, both copies start from any state and share every input, and the first clock carries a burst-start beat
     - ``isolation_slice``

Proofs
------

.. list-table::
   :header-rows: 1

   * - file
     - design
     - cut down
     - engine and kind
     - properties
   * - ``regs_fifo.sby``
     - ``pcr_regs_fifo``, 16 entries
     - none
     - k-induction, depth 4, unbounded
     - report order, no duplicate, loss only when full, lost flag
   * - ``regs.sby``
     - ``pcr_regs``, both builds
     - none
     - k-induction, depth 4, unbounded
     - one response per access and no response in reset in both builds, and in the burst build the outcome of report, ``IRQ_STATUS``, ``LOST_COUNT`` and ``NOSYNC_COUNT`` reads against pushes and pops
   * - ``cfo_wrap.sby``
     - ``pcr_cfo``, burst build
     - ``pcr_cfo_detector`` cut, its outputs free
     - k-induction, depth 2, unbounded, one task per sum
     - ramp accumulator and tracker state wrap
   * - ``cfo_derotation.sby``
     - ``pcr_cfo``, burst build
     - ``pcr_cfo_detector`` cut, its outputs free
     - k-induction, depth 4, unbounded, one task per lane
     - derotation of every lane, magnitude and flags untouched, ``LAT_CFO`` latency
   * - ``latency_cont.sby``
     - ``pcr_top``, continuous build
     - cone of the valid and first bits only
     - PDR, unbounded
     - fixed latency, first beat after reset at the detector
   * - ``latency_burst.sby``
     - ``pcr_top``, burst build
     - cone of the valid bits only
     - PDR, unbounded
     - fixed latency to the egress
   * - ``egress.sby``
     - ``pcr_egress``, burst build
     - none
     - k-induction, depth 4, unbounded
     - output and report only for a beat of the previous clock
   * - ``isolation_egress.sby``
     - two copies of ``pcr_egress``, burst build
     - none
     - PDR, unbounded
     - burst isolation of the output formatting and the reports
   * - ``isolation_slice.sby``
     - two copies of ``pcr_slice``
     - none
     - k-induction, depth 2, unbounded
     - burst isolation of the slicer and decoder

The tracker proofs are split into one task per checked sum and per lane, because the solver proves each adder against its plain sum in seconds to a minute but takes several minutes for all of them at once. Cutting the detector out of the tracker proofs makes them stronger, because its measurements and gains then take any value in every clock. The latency proofs keep the whole top, and logic that drives no assertion is removed before the proof, so the data path does not enter it. In the continuous build the first-beat check adds the path of the ``first`` flag from the ingress to the detectors.

Report FIFO
  The checker counts the queue from the push and pop inputs alone. The solver picks any stored report, which the checker follows to the head while counting the pops in front of it, and the head read that follows must return that report and its lost flag. Because the choice is free and the reports are free data, this proves that reports leave in the order of their pushes, none is duplicated and none is lost from the queue. ``dropped_o`` must equal a push into a full queue without a pop, so a report is lost only when the FIFO is full and a pop in the same clock makes room. The lost flag of a stored report must be set exactly when a push was dropped since the previous stored report. In simulation the checker follows the next report stored after the previous one left.

APB
  ``pready_o`` must be high exactly in the second clock of each access phase, which gives one response per access and one wait state. ``pready_o`` must be low whenever ``rst_ni`` is low, so no transfer completes in reset, and ``prdata_o`` and ``pslverr_o`` must be zero outside ``pready_o``. The register-block checker counts the report queue from ``report_valid_i`` and from the writes to ``REPORT_POP`` seen at the ports. A pop and the clear of a report counter act in the first clock of the access phase of their write. A read is sampled in the first clock of its access phase and answered in the second, so a read completing at edge *E* sees every report pushed at edge *E* - 2 or earlier (the edge that samples ``report_valid_i``) and every pop and clear whose write completed before it. The ``REPORT_*`` words must then hold the fields of the head report in the layout of the burst chapter, or zero when the queue is empty. ``IRQ_STATUS`` must show a non-empty queue, ``LOST_COUNT`` the dropped pushes and ``NOSYNC_COUNT`` every report with the no-sync flag, both saturating and cleared by a write, which discards an increment of the same clock.

Accumulator wrap
  The ramp checker computes ``B(n+1) = uwrap24(B(n) + LANES*w(n) + (u(n) << 6))`` and ``theta(n, j)`` as plain sums of the algorithm chapter, with ``B(n)`` zero on the first beat of a run or burst, and compares them with the ramp register and with every derotated phase ``LAT_CFO`` clocks later. The tracker checker compares every update of ``V``, ``R``, the step copy, ``REF`` on the loop and on the ramp path, and the seed reference with the plain sum of its operands modulo 2^28. ``w(n)`` and ``u(n)`` are free at the ramp, so the proofs cover every offset and rate, and the cover points show the ramp and ``REF`` wrapping from the top of the range to the bottom.

Fixed latency
  The latency checker derives acceptance from the ports alone. ``CTRL.ENABLE`` follows the APB writes, and a disable of an active block drains it for ``LATENCY_CONT`` + 2 clocks (``LATENCY_BURST`` + 2 in the burst build), in which nothing is accepted. A beat is accepted when ``s_tvalid_i`` is high, the enable is set and the block is not draining. The checker reads the latencies from ``pcr_pkg``. Every accepted beat must reach the egress exactly ``LATENCY`` - 1 clocks later, and no other beat may, whatever the bubbles and APB traffic. In the continuous build ``m_tvalid_o`` must equal the acceptance ``LATENCY`` clocks earlier. In the burst build the egress proof shows that ``m_tvalid_o`` and the report push follow a beat at the egress input by one clock, so every delivered beat and every report leaves exactly ``LATENCY_BURST`` clocks after its input beat, and a beat that is not delivered reaches the egress, where delivery is decided, at the same distance as a delivered one.

First beat after reset
  In the continuous build the first valid beat that enters the detectors after a reset must carry ``first``. The checker is bound to ``pcr_top`` and reads the beats between the tracker and the detectors. The ingress opens every run with a first beat, so the detector never reads its anchor or its history for a beat that has no predecessor since reset. The rule is an assertion of ``latency_cont.sby``, which proves it. The rule does not hold in the burst build, where beats reach the detectors before the first gate opening and none of them carries ``first``. The burst test ``burst_basic`` (seed 41) broke the rule on the simulator, so the checker asserts nothing in that build. Mutant row 16 (``dv/mutants/table.rst``) depends on the rule.

Burst isolation
  The egress miter holds two copies of ``pcr_egress`` in the burst build. Both start from any state without a reset and take different inputs until the solver chooses a burst-start beat. From that beat on the second copy is driven from the inputs of the first, so the logic after the join is shared. Every output of both copies must then be equal from the clock in which the burst-start beat leaves, the delivered beats, markers and pushed reports included, so no egress state from before the burst-start beat reaches the next burst. The end of a burst cut by a disable is excluded in one respect: the solver may not choose a burst-start beat while a cut is still on its way to the egress. A disable drains the block for ``LATENCY_BURST`` + 2 clocks before the next beat can be accepted, which is longer than the cut's delay to the egress, so this assumption holds at the top level, where it is argued and not proved. The cut input of both copies is held at zero, so the miter does not cover a cut that arrives after the join.

  The slicer miter holds two copies of ``pcr_slice`` that share every input. Neither copy is reset and each starts from its own free state, which stands for any two histories before the burst. The first clock carries a burst-start beat, which is a valid beat with ``first`` set, as the slicer sees it. Every output of both copies must be equal from the clock in which that beat leaves, ``LAT_SLICE`` clocks later, whether the output is valid or not. The burst-start beat loads each stage of the pipeline as it passes, so the induction lemmas state that from then on each stage holds the same contents in both copies. The only state carried from beat to beat is the zero flag of the last lane (``last_zero_q``), which the burst-start beat does not read and overwrites, and a lemma states that it is equal in both copies from the next clock. Two more lemmas tie the valid bits of each stage to the position of the burst-start beat. With these lemmas the property is inductive at depth 2, so the proof holds for a burst of any length. A copy of the slicer in which lane 0 reads ``last_zero_q`` on the burst-start beat too fails the proof, on the lemma of the first stage.

Results
-------

The last run of ``make formal`` with ``JOBS=4`` took the tree of commit 4376860 with the requester assumption of commit 16c909e, on a machine shared with other jobs. Every proof passed and every cover point was reached. The times below are from that run.

.. list-table::
   :header-rows: 1

   * - file
     - result
     - seconds
   * - ``regs_fifo.sby``
     - pass, covers reached
     - 11
   * - ``regs.sby``
     - pass, covers reached
     - 11
   * - ``cfo_wrap.sby``
     - pass, covers reached
     - 90
   * - ``cfo_derotation.sby``
     - pass, covers reached
     - 104
   * - ``latency_cont.sby``
     - pass, covers reached
     - 206
   * - ``latency_burst.sby``
     - pass, covers reached
     - 201
   * - ``egress.sby``
     - pass, covers reached
     - 4
   * - ``isolation_egress.sby``
     - pass, cover reached
     - 26
   * - ``isolation_slice.sby``
     - pass, cover reached
     - 51

The run before it, on commit 4e17106, failed in ``latency_cont.sby`` and ``latency_burst.sby``. A beat was accepted by the latency checker after a write to ``CTRL.ENABLE`` whose access phase came in the first clock after reset without a setup phase. The register block now answers such an access with an error and does not write, as APB4 allows no access phase without its setup phase, while the checker counted the write. The requester assumption (``pcr_apb_assume.sv``) now keeps the requester idle in the first clock after reset, so every access phase follows its own setup phase.

Limits
------

The detector's own sums are not checked, because the tracker proofs leave it out. Burst isolation is proved for the egress and the slicer only. The tracker and ramp (``pcr_cfo``), the MSDD anchor and windows, the ingress envelope and substitute state and the preamble unit remain unproved. A miter of ``pcr_cfo`` without lemmas was not decided (bounded checking stalled after six clocks and PDR had not finished after nine minutes). The method of the slicer needs a lemma for every register of the unit, and in the tracker the measurements in flight at a clear are masked by their live bits rather than overwritten, so each of those registers needs a lemma conditioned on its live bit. That work was not done. Without stage lemmas, k-induction on the slicer miter did not finish its last step at depth 6 in several minutes, so lemmas are needed for any of these units. The whole burst build was not proved as one miter. The lemmas of the slicer miter name the slicer's stage registers, and the tracker checker binds to the names of the tracker's internal registers and the cfo harness to its reference stage, so a change of that structure needs the lemmas and the checker to follow. The report FIFO checker follows one report at a time. In the proofs the solver may choose any report, while in simulation the checker takes the first report stored after the previous one has left, so it skips the reports stored in the meantime.
