Formal proofs
=============

The formal proofs run in SymbiYosys on small configurations of the RTL, at ``LANES`` = 4 wherever the lane count matters. Each proof reads the RTL through Yosys's SystemVerilog front end, instantiates the unit in a harness under ``dv/formal`` and checks the properties of a checker module. ``make formal`` runs every ``.sby`` file in ``dv/formal`` and fails unless every task of every file ends in a pass, so a failed, undecided or unfinished proof and an unreached cover point all fail the target. Outputs go to ``$(BUILD)/formal``.

Checkers and harnesses
----------------------

Every property is written twice in its checker. The formal form is a clocked ``assert property`` of one expression, which is all that the proof front end accepts, with the registers that the expression needs kept in the checker. The concurrent form beside it uses implication and delays and is compiled only outside the proofs. The checkers are bound into the design by ``dv/formal/pcr_bind_*.sv``, which the testbench file lists include through ``dv/formal/pcr_checks.f``, so both forms also run in the simulator in every top-level test and in the tracker's unit testbench. The isolation checkers are bound through ``dv/formal/pcr_checks_burst.f``, which only the burst testbench lists, because several of their units exist only in the burst build and the others are checked where bursts start. The preamble unit testbench also binds the seed checkers, through ``dv/formal/pcr_checks_pream.f``. A checker reads the ports of its unit and, where a property is about internal state, the named registers of that state.

The harnesses (``pcr_*_formal.sv``) exist only for the proofs. They drive every input freely and add the assumptions below, and some add induction lemmas, which are assertions on internal state that make the property inductive. A lemma is proved like any other assertion and has no concurrent form, except in the checkers of the gate, the tracker and the envelope, which hold their lemmas themselves and run them in the simulator in their formal form. The isolation miters are harnesses as well. Their property compares two copies of a unit, so it has no form that a testbench could bind to the one copy it holds, and it does not run in the simulator.

.. list-table:: Assumptions
   :header-rows: 1

   * - assumption
     - where
   * - reset is asserted in the first clock, every register without reset starts at any value
     - every harness but the miters
   * - the APB requester keeps the protocol while out of reset: ``penable_i`` only with ``psel_i``, an access phase after each setup phase, the request held until ``pready_o``, ``penable_i`` low after the completing edge
     - ``regs``, ``latency_*``, ``isolation_cut``
   * - ``valid_i`` is low in reset
     - ``cfo_*``, ``isolation_cfo``
   * - every envelope update returns its decided-ring sample exactly ``RETURN`` clocks later, and no other sample returns
     - ``isolation_envelope``
   * - a valid beat with a detection marks exactly one earliest lane, and the opening lane lies inside the beat
     - ``isolation_seed``
   * - a detection comes at most once in a burst, after its burst-start beat and never after a cut, as the detector gives it
     - ``isolation_seed``
   * - the cut of a run comes in a slot without a beat, in ``isolation_seed_event`` once it has passed the ``LAT_CORDIC`` clocks of the converters
     - ``isolation_pream``, ``isolation_seed``, ``isolation_seed_event``
   * - no reset, the second copy takes the inputs of the first from a burst-start beat on, and the cuts still on their way at that beat are the same in both copies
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
   * - ``isolation_egress_clear.sby``
     - ``pcr_egress``, burst build
     - none
     - PDR, unbounded
     - egress state on a burst's first beat
   * - ``isolation_cut.sby``
     - ``pcr_top``, burst build
     - cone of the valid bits and the run control only
     - PDR, unbounded
     - no cut in the slot of a beat at the egress
   * - ``isolation_ingress.sby``
     - ``pcr_ingress``, burst build
     - none
     - PDR, unbounded
     - burst settings and saturation count on a burst's first beat
   * - ``isolation_gate.sby``
     - ``pcr_ingress_gate``
     - none
     - k-induction, depth 6, unbounded
     - the gate's count at an opening, the armed gate and empty count after a close
   * - ``isolation_pream.sby``
     - ``pcr_pream_detect`` and ``pcr_pream_sync``
     - ``pcr_pream_seed`` left out, the inputs of both units free
     - PDR, unbounded
     - detection and sync search state on a burst's first beat, no detection after a gate close or a cut and no sync event after a gate close, detection lane of a closing beat
   * - ``isolation_slice.sby``
     - two copies of ``pcr_slice``
     - none
     - k-induction, depth 2, unbounded
     - burst isolation of the slicer and decoder
   * - ``isolation_cfo.sby``
     - ``pcr_cfo``, burst build
     - ``pcr_cfo_detector`` cut in the loop and ramp tasks, its outputs free
     - k-induction at depth 12 for the tracker and at depth 4 for the loops, PDR for the detector and the ramp, unbounded, one task per unit
     - tracker, detector, loop and ramp state on a burst's first beat, history read only from the same burst
   * - ``isolation_msdd.sby``
     - ``pcr_msdd``, polarization 0
     - none
     - PDR, unbounded
     - anchor, decided windows and output window on a burst's first beat
   * - ``isolation_delay.sby``
     - ``pcr_delay`` at depth ``LAT_DELAY``, in registers at 264 bits (the width of the burst build's data line at four lanes) and in memory at 456 bits
     - none
     - k-induction, depth 11, unbounded, one task per build
     - every beat leaves the line as it entered
   * - ``isolation_envelope.sby``
     - ``pcr_ingress_envelope``, burst build
     - none
     - PDR, unbounded, one task per property
     - envelope state on a clear, and the queue head of the decided-ring samples
   * - ``isolation_seed.sby``
     - ``pcr_pream_seed`` and ``pcr_pream_fit``, connected as in ``pcr_pream``
     - ``pcr_pream_detect`` left out, the inputs of the seed free
     - PDR, unbounded
     - seed and fit state on a burst's first beat, the window sum and the fit sums read only from the same burst, detection and pending seed cleared by a cut
   * - ``isolation_seed_event.sby``
     - ``pcr_pream``
     - the stage-7 statistic words of ``pcr_pream_sync`` free
     - PDR, unbounded
     - the end flag that drops a seed, no event after the end of the search or after a cut, sync lane of a closing beat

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
  No state of one burst may reach the outputs of the next. Each unit that holds state across beats has a single-copy property for it: on the first beat of a burst, as the unit sees it, every state register that can reach an output holds its clear value. Where the RTL clears a register by a multiplexer on the first beat rather than in the register, the property is on the multiplexer's output, which is the value that the beat reads. A register that the first beat neither reads nor clears, and that a later beat of the same burst loads before any read, is followed by a bit in the checker that the first beat clears and the load sets, and every read must find that bit set. Because the properties look at one copy, each also runs as concurrent SVA in every burst test. The table below lists the registers of each unit that carry state across beats. Pipeline registers that every beat loads with its own data are left out.

  .. list-table::
     :header-rows: 1

     * - unit
       - register
       - on the first beat
       - property
     * - ``pcr_ingress``
       - ``burst_sat_q``, ``burst_settings_q``
       - loaded from the opening beat alone, so the sideband of the first beat carries that beat's saturation count and settings (the lane alignment comes from the run)
       - ``start_clear`` of ``pcr_isolation_ingress_check``
     * - ``pcr_ingress_gate``
       - ``gap_q``
       - restarts from zero at the opening lane, so it counts the quiet lanes after that lane and none before it
       - ``count_restarts`` of ``pcr_isolation_gate_check``
     * - ``pcr_ingress_gate``
       - ``history_q``
       - kept, see below
       -
     * - ``pcr_pream_detect``
       - ``last_dphi_q``, ``last_zero_q``, ``last_usable_q``
       - masked, so lane 0 has no step before it and no agreement, as after reset
       - ``detect_stage1_clear``
     * - ``pcr_pream_detect``
       - ``tail_q``
       - masked, so the window ahead of the beat holds no agreement in the threshold base and the counts
       - ``detect_stage2_clear``, ``detect_stage3_clear``
     * - ``pcr_pream_detect``
       - ``search_q``
       - the search runs
       - ``detect_stage3_clear``
     * - ``pcr_pream_sync``
       - ``one_history_q``, ``three_history_q``
       - masked, so the correlator sees no quadrant step ahead of the beat
       - ``sync_history_clear``
     * - ``pcr_pream_sync``
       - ``done_q``
       - masked, so the search is open
       - ``sync_search_open``
     * - ``pcr_pream_seed``
       - ``beat_q``, ``anchor_beat_q``, ``anchor_lane_q``
       - masked, so the beat count restarts at 0 and the fit anchor is taken from the opening lane
       - ``seed_start_clear``, ``seed_anchor_current``, ``seed_turn_current``
     * - ``pcr_pream_seed``
       - ``detected_q``, ``seed_pending_q``, ``mean_done_q``, ``fit_done_q``
       - masked, so each holds only what the beat itself sets
       - ``seed_start_clear``, ``seed_detection_current``, ``seed_event_current``
     * - ``pcr_pream_seed``
       - ``next_pos_q``, ``base_q``
       - not read before the detection beat of the same burst replaces them
       - ``seed_detection_current``
     * - ``pcr_pream_seed``
       - ``fit_base_q``
       - not read before the anchor beat of the same burst loads it
       - ``seed_turn_current``
     * - ``pcr_pream_seed``
       - ``mean_sum_q``, ``mean_carry_q``
       - kept, see below
       - ``seed_mean_restart``, ``seed_event_current``
     * - ``pcr_pream_fit``
       - ``last_step_q``
       - not read, and every beat loads it
       - ``fit_history_current``
     * - ``pcr_pream_fit``
       - ``nw_sum_q``, ``nw_carry_q``, ``nr_sum_q``, ``nr_carry_q``
       - cleared, and restarted again by the first part of the fit
       - ``fit_sums_clear``, ``fit_sums_restart``, ``fit_parts_in_order``, ``fit_seed_complete``
     * - ``pcr_pream``
       - ``stopped_q``
       - masked, so only an end of the search of the same burst drops a seed
       - ``seed_cancel_current``
     * - ``pcr_egress``
       - ``mode_q``, ``base_q``
       - masked to the sync search and burst symbol 0
       - ``start_clear`` of ``pcr_isolation_egress_check``
     * - ``pcr_egress``
       - ``remaining_q``, ``lock_q``, ``marker_q``
       - not read before the sync of the same burst loads them
       - ``payload_fresh``
     * - ``pcr_egress``
       - ``cut_q``
       - holds only cuts issued after the beat was accepted
       - ``cut_behind_beats`` of ``pcr_isolation_cut_check``
     * - ``pcr_egress``
       - ``last_w_q``, ``last_sat_q``, ``last_out_of_range_q``, ``report_o``
       - loaded by every beat and every report, the first beat included, and read only after such a load
       -
     * - ``pcr_ingress_envelope``
       - ``state_q``
       - loaded from the beat's own sample, or zero when the beat has no usable symbol or lies in the guard
       - ``envelope_start_clear``
     * - ``pcr_ingress_envelope``
       - ``index_q``, ``burst_q``, ``qpsk_q``, ``next_load_q``, ``next_fast_q``, ``next_decided_q``, ``next_lag_q``
       - masked, so the beat loads and the index restarts at 1
       - ``envelope_start_clear``
     * - ``pcr_ingress_envelope``
       - ``write_q``, ``read_q``, ``count_q``, ``discard_q``, the queue memory
       - the pointers restart, and every head that a later beat pops holds a sample that returned at least ``RETURN`` clocks after the clear
       - ``envelope_head_current``
     * - ``pcr_cfo_tracker``
       - ``ref_q``, ``ref_next_q``, ``seed_pending_q`` and the seed references
       - masked, so the beat folds against ``INIT_OFFSET`` and the detector takes the restart reference (zero when bypassed) with a restart rate of zero
       - ``tracker_restart_clear``
     * - ``pcr_cfo_tracker``
       - ``tracking_q``
       - masked, so the applied loop leaves its tracking pair
       - ``tracker_restart_clear``
     * - ``pcr_cfo_tracker``
       - ``since_q``, ``base_q``, ``base_next_q``, ``base_rate_q``
       - replaced, so the count restarts at 1 and the restart ramp at the restart reference with rate zero
       - ``tracker_restart_clear``
     * - ``pcr_cfo_tracker``
       - ``history_q``
       - not read until a beat of the same burst has written the entry
       - ``tracker_history_fresh``
     * - ``pcr_cfo_detector``
       - ``last_diagonal_q``, ``last_middle_q``, ``last_outer_q``
       - masked, so lane 0 forms no pair
       - ``detector_lane0_clear``
     * - ``pcr_cfo_detector``
       - ``beat_q``
       - masked, so the beat index restarts at zero and both loops start in their first gear, or in their last when ``GEAR_LEN`` is zero
       - ``detector_beat_clear``, ``detector_gear_clear``
     * - ``pcr_cfo_loop``
       - ``v_q``, ``r_q``
       - cancelled, see below
       - ``loop_restart_state``
     * - ``pcr_cfo_loop``
       - ``v_step_q``, ``eps_r_q``, ``v_shift_w_q``, ``v_shift_r_q``
       - the step of a restart beat is its restart rate plus ``-dref`` plus ``eps >>> kw``, with neither ``R`` nor the pending update
       - ``loop_restart_operands``
     * - ``pcr_cfo_loop``
       - ``r_before_q``
       - loaded with the restart rate
       - ``loop_rate_before``
     * - ``pcr_cfo``
       - ``ramp_q``, ``ramp_lanes_q``
       - masked, so the lanes and the next ramp value start from B = 0
       - ``cfo_start_clear``
     * - ``pcr_cfo``
       - ``range_ref_q``
       - masked, so the out-of-range flag compares with the seed or ``INIT_OFFSET``
       - ``cfo_start_clear``
     * - ``pcr_cfo``
       - ``started_q``, ``w_est_q``
       - kept, see below
       - ``cfo_estimate_follows``
     * - ``pcr_msdd_anchor``
       - ``anchor_history_q``
       - masked in the stage-1 window
       - ``anchor_window_clear``
     * - ``pcr_msdd_anchor``
       - ``anchor_q``
       - masked in stage 2
       - ``anchor_start_clear``
     * - ``pcr_msdd_refine`` (passes 2 to 4)
       - ``decided_history_q``
       - usable flags masked, so no decided symbol before the beat is a tap
       - ``refine_window_clear``
     * - ``pcr_msdd``
       - ``output_history_q``
       - non-zero flags masked by ``clear_out_q``, which must hold the first flag of the beat in the output stage
       - ``msdd_output_clear``
     * - ``pcr_delay``
       - ``valid_q`` and the data registers or memory
       - hold beats in flight, and every beat leaves ``DEPTH`` clocks after it entered with its own data
       - ``delay_beat_kept``

  The gate's energy history is kept on purpose. The energy of a lane sums the 32 symbols that end at it, so at an opening it reaches up to 31 symbols back. Those symbols lie in the guard, which is at least 192 symbols long, and not in the previous burst. A two-copy miter of the gate that joins the copies at the start of a minimum guard would prove this. It was not written, because it needs the guard as an assumption on the inputs of both copies over at least 48 beats at four lanes. The lane alignment history of the ingress is kept too, since it belongs to the run and not to the burst.

  The gate property needs its own walk of the beat. The proof front end leaves the gate's own checking code undriven (``mask_opening``, ``loud_6_q`` and the other signals set inside ```ifndef SYNTHESIS``), so the checker keeps its own copies of the loud and quiet flags of stage 6 and walks the lanes of the beat from the gate state and the registered loud and quiet flags, finds the opening lane and counts the quiet lanes after it.

  The gate holds the count as a gap, ``GATE_HOLD`` less the count, against the hold of the beat in stage 8 (``reach_base_8_q``), so the checker reads the count as ``reach_base_8_q - gap_q`` before the beat and ``reach_after_q - gap_d`` after it. The property alone is not inductive, because a free start state can hold a gap that stands for a negative count or for one past the 17 bits of the checker's walk. Two lemmas close it. ``mode_lemma`` keeps the state out of the unused encoding. ``count_lemma`` keeps the count, taken on the 19 bits of the gap, between 0 and 2^17 - 1. ``reach_base_8_q`` has no reset, so until the first beat after a reset has loaded it the lemma asks instead for the gap to hold its reset value of zero. The checker follows that load with a flag of its own. Both lemmas also have concurrent forms (``ModeLegal``, ``CountInRange``) and run in every burst test. With them the property is inductive at depth 6. At depth 5 the induction step fails on ``count_lemma``, because the stage registers of the beat are then not all fixed by the clocks inside the window. Without the lemmas the induction step failed at depths 4, 8 and 16, and PDR had not finished after 14 minutes.

  A cut is issued at the ingress in the slot after the last beat of its run and takes as many clocks to the egress as a beat does (``CUT_DELAY`` of ``pcr_egress`` against the latency that ``latency_burst.sby`` proves), so the order of cuts and beats is kept. That part is argued from the RTL and not proved. ``isolation_cut.sby`` proves on the whole burst build that no cut reaches the egress in the slot of a beat. A cut that is still on its way when a burst's first beat reaches the egress was therefore issued after that beat was accepted, by a disable that ends the burst which has just started. The egress miter states this as an assumption and no longer assumes that no cut is on its way at a burst start. The cut input of both copies is free before the join and shared after it.

  The egress miter holds two copies of ``pcr_egress`` in the burst build. Both start from any state without a reset and take different inputs until the solver chooses a burst-start beat. From that beat on the second copy is driven from the inputs of the first, so the logic after the join is shared. Every output of both copies must then be equal from the clock in which the burst-start beat leaves, the delivered beats, markers and pushed reports included, so no egress state from before the burst-start beat reaches the next burst.

  The slicer miter holds two copies of ``pcr_slice`` that share every input. Neither copy is reset and each starts from its own free state, which stands for any two histories before the burst. The first clock carries a burst-start beat, which is a valid beat with ``first`` set, as the slicer sees it. Every output of both copies must be equal from the clock in which that beat leaves, ``LAT_SLICE`` clocks later, whether the output is valid or not. The burst-start beat loads each stage of the pipeline as it passes, so the induction lemmas state that from then on each stage holds the same contents in both copies. The only state carried from beat to beat is the zero flag of the last lane (``last_zero_q``), which the burst-start beat does not read and overwrites, and a lemma states that it is equal in both copies from the next clock. Two more lemmas tie the valid bits of each stage to the position of the burst-start beat. With these lemmas the property is inductive at depth 2, so the proof holds for a burst of any length. A copy of the slicer in which lane 0 reads ``last_zero_q`` on the burst-start beat too fails the proof, on the lemma of the first stage.

  Copies of the RTL with one clear taken out fail these proofs, each on the property named: the egress without the burst-start multiplexer of its mode or of its symbol index (``start_clear``), the sync search reading its step history on a first beat (``sync_history_clear``), the detector reading its agreement tails on a first beat (``detect_stage3_clear``), the ingress adding the opening beat's saturation count to that of the burst before (``start_clear``, a counterexample of 18 clocks found by bounded checking) and the gate adding the carried count at an opening from the wait state (``count_restarts``, by bounded checking, before the gate was retimed). On the retimed gate, a copy that counts the quiet lanes after the reached lane instead of after the opening lane fails ``count_restarts``, with a counterexample of 8 clocks from reset found by bounded checking. Before the gate's checker kept its own copies of the loud and quiet flags, it read the gate's copies, which the proof front end leaves undriven, and bounded checking found a false counterexample.

  The MSDD also marks the lanes ahead of the opening lane of a first beat absent (``msdd_ahead_absent``), so they are no taps of any window. The sample unit of the ingress envelope (``pcr_ingress_sample``) and the decided-ring envelope of ``pcr_amp`` hold no state from beat to beat, since each of their registers is a pipeline register that every beat loads. Neither has a property.

  The loops of the tracker do not clear ``V`` and ``R``. The step of a beat is formed a clock ahead with ``R(n-1)`` among its operands, and a restart beat cancels the state from before through the copies that the next update subtracts and through its rate operand. ``loop_restart_state`` requires ``V`` to hold the step of the restart beat (its restart rate plus ``-dref`` plus ``eps >>> kw``) and ``R`` its restart rate plus ``eps >>> kr`` once the beat has updated the loop, whatever the state was, so the property does not depend on how the RTL cancels the state. Measurements of the previous burst still in the detector at the restart update the old state before it is cancelled.

  The tracker reads its history ``TRACK_LAG`` beats back once ``since_q`` has counted that many beats since the restart. The checker marks each slot as taken by the current burst when a beat takes it at the input, and as pending until the history write of that beat, ``LAT_TRACK`` - 1 clocks later. ``tracker_history_fresh`` requires every slot read for ``ref_q`` or ``ref_next_q`` to be of the current burst and written. Plain induction does not close this, and PDR had not finished after 8 minutes. Two lemmas in the checker make it inductive at depth 12. ``tracker_line_lemma`` ties the tracker's valid bit and slot at the history write to the checker's own line of the input. ``tracker_history_lemma`` bounds ``since_q`` by ``TRACK_LAG``, requires each beat on that line to have taken its slot fewer beats ago than the beats behind it and at most as many beats ago as it has been clocks, requires the pending slots to be exactly those of the line, and requires the slots behind the input, back to the count since the restart, to be of the current burst. Both lemmas also run in every burst test.

  ``started_q`` and ``W_EST`` are kept. The burst chapter holds ``W_EST`` at its reset value until the first burst-start beat after reset, so ``started_q`` belongs to the run. It only enables the load of ``W_EST``, which a first beat enables anyway, and ``cfo_estimate_follows`` requires ``W_EST`` to take ``w`` of every first beat. The tracker's slot pointer (``slot_q``) is an address of the run and is kept too.

  The delay line holds only beats in flight, so its property is that every beat leaves ``DEPTH`` clocks after it entered with its own data, whatever the line held before. The proof harness instantiates the checker itself and lets the solver choose the beat it follows, so the proof covers every beat, the burst's first beat included. In the burst testbench the bound checker follows the next beat whenever it is free, and the concurrent form checks every beat. The memory build needs one lemma in the harness, which keeps the slot counter below the number of entries.

  The envelope queue holds decided-ring samples until the beat ``ENV_LAG`` valid beats after their own. A sample returns ``RETURN`` clocks after the update of its beat, which the harness assumes and every burst test checks (``EnvelopeReturn``), so a sample that returns at least ``RETURN`` clocks after the latest clear belongs to the current burst. The checker marks each queue entry with that when it is pushed, and ``envelope_head_current`` requires every head that an update pops to carry the mark.

  Copies of the RTL with one planted bug fail the proofs of the other units, each on the property named. These are deliberate test bugs, applied to a throw-away copy of the RTL and never committed.

  .. list-table::
     :header-rows: 1

     * - unit
       - planted bug
       - result
     * - tracker
       - the reference is read from the history from ``since_new`` = ``TRACK_LAG`` - 2 on
       - ``tracker_ramp_reference``, counterexample of 14 clocks from reset by bounded checking
     * - tracker loops
       - a restart loads the shifted copy of ``V`` into ``v_shift_w_q`` instead of the whole state
       - ``loop_restart_state`` in both loops, counterexample by PDR, and the k-induction of the proof fails on it
     * - tracker detector
       - lane 0 pairs with the last diagonal symbol before a first beat
       - ``detector_lane0_clear``, counterexample by PDR
     * - ramp
       - the lanes read the ramp register on a first beat
       - ``cfo_start_clear``, counterexample by PDR
     * - MSDD
       - the output clear is taken from the stage before the beat's own
       - ``msdd_output_clear``, counterexample of 52 clocks by PDR
     * - delay line
       - the memory build's slot counter wraps one entry early
       - ``delay_beat_kept``, counterexample of 13 clocks by bounded checking
     * - envelope
       - a clear does not force the load
       - ``envelope_start_clear``, counterexample of 4 clocks by PDR and by bounded checking
     * - envelope queue
       - the discard after a clear ends one clock early, so the sample of the beat before the clear is pushed
       - ``envelope_head_current``, counterexample of 76 clocks by bounded checking

  A first version of the tracker checker required only that the history entries read be of the current burst and written, under the tracker's own count ``since_new``. The first bug of the table passed it, because that checker took the tracker's condition for a read rather than the burst chapter's. ``tracker_ramp_reference`` and ``tracker_ramp_next_reference`` now require ``ref_q`` and ``ref_next_q`` to come from the restart ramp for the first ``TRACK_LAG`` beats and ``TRACK_LAG`` - 1 beats of a restart. For the tracker, the delay line and the envelope queue, the induction of the proof fails first on the bug, and the bounded check named gives the counterexample from reset. For the envelope, PDR found the counterexample but the tool failed to convert its trace, so the bounded check was run as well.

  The window sum of the seed (``mean_sum_q``, ``mean_carry_q``) is kept on purpose at a first beat. It is restarted by the detection beat, which is the first beat that can read it into ``w_sync`` of a seed, and a burst without a detection has no seed. ``seed_mean_restart`` requires the sum after a detection beat to equal the window words of that beat alone. ``seed_detection_current`` and ``seed_event_current`` require a detection, a pending seed and a seed only after a detection beat of the same burst, and a seed only once the fit of that burst has ended. The checker counts the beats since the burst start and takes the fit anchor from the opening lane by its own arithmetic (symbol g + 32), and ``seed_turn_current`` compares the anchor beat, the turn beats and their parts with that count. The turn beats are the only beats that read ``fit_base_q``, and the anchor beat of the same burst loads it before them.

  The fit sums are cleared by the first beat and restarted again by the first part of the fit, which drops the old sums from its adder. The clear alone is therefore not needed for the outputs. ``fit_sums_clear`` checks the clear and ``fit_sums_restart`` the restart, and ``fit_parts_in_order`` and ``fit_seed_complete`` require the parts to come in order after a first beat and a seed to follow all of them. The reference for the restart is a second instance of the carry-save adder with zeros in place of the old sums, because the property is about which operands enter. A first form compared the two carry-save words with the plain sum of the tree words (18 words of 51 bits for ``Nw``), and the same form for the window sum. PDR timed out on both while it proved every other property, so both restart checks now use the adder as reference. The rotator history (``last_step_q``) is read only on turn beats, and ``fit_history_current`` requires every turn beat to follow a first beat, so the beat before it in the history is of the same burst.

  The end flag of ``pcr_pream`` (``stopped_q``) reaches the seed event through the drop of a seed after an end of the search. ``seed_cancel_current`` requires the flag to hold exactly the ends of the search in the earlier beats of the burst, which the checker follows with its own flag. ``isolation_seed_event.sby`` proves it on the whole preamble unit at four lanes.

  A copy of ``pcr_pream_fit`` whose first beat clears ``nw_carry_q``, ``nr_sum_q`` and ``nr_carry_q`` but not ``nw_sum_q`` fails ``fit_sums_clear`` (PDR, counterexample of 16 clocks). The same copy in the preamble unit testbench (``pream.sim``, 24 tests) fires ``FitSumsClear`` and its formal form, while every test still matches the model, because the first part of the fit restarts the sums. This is a deliberate test bug, applied to a throw-away copy of the RTL and never committed.

  A unit that gets its own isolation property follows the same pattern: a checker ``pcr_isolation_<unit>_check`` with both forms of each property, a bind in ``dv/formal/pcr_bind_isolation_<unit>.sv`` listed in ``pcr_checks_burst.f``, and a proof that drives the unit's inputs freely.

End of a burst
  An open gate that closes is armed again from the next beat. ``close_arms`` requires every close to leave the gate armed with an empty count, and ``reopening_reached`` covers an opening in the beat after a close. ``close_arms`` is proved in ``isolation_gate.sby`` with the lemmas of the count, at the same depth. The gate before commit ff02fc4, which went back to waiting at a close, fails ``close_arms`` and leaves the cover unreached.

  The preamble search of a burst ends at its no-sync, at a gate close when no earlier beat of the burst carried the sync, and at the cut of a run. The properties below require that nothing of an ended search reaches the events. Each has a concurrent form of the same name in mixed case (``detect_end_quiet`` as ``DetectEndQuiet``), which runs in every burst test, and those of the seed and seed-event checkers also run in the preamble unit testbench.

  .. list-table::
     :header-rows: 1

     * - property
       - checker
       - requirement
     * - ``detect_end_quiet``
       - ``pcr_isolation_pream_check``
       - no detection after a gate close or a cut, up to the next burst-start beat
     * - ``detect_close_order``
       - ``pcr_isolation_pream_check``
       - a detection in a closing beat lies on a lane up to the close lane
     * - ``sync_close_quiet``
       - ``pcr_isolation_sync_check``
       - no sync and no no-sync after a gate close, up to the next burst-start beat
     * - ``seed_cut_clear``
       - ``pcr_isolation_seed_check``
       - the first beat after a cut finds the detection and the pending seed (``detected_q``, ``seed_pending_q``) cleared
     * - ``seed_cancel_current``
       - ``pcr_isolation_seed_event_check``
       - the end flag of ``pcr_pream`` holds exactly the ends of the search in the earlier beats of the burst
     * - ``end_quiet``
       - ``pcr_isolation_seed_event_check``
       - no seed, sync or no-sync in the event of a beat that follows the end of its burst's search
     * - ``cut_quiet``
       - ``pcr_isolation_seed_event_check``
       - no seed, sync or no-sync in the event of a beat that enters after a cut and before the next burst-start beat
     * - ``close_sync_order``
       - ``pcr_isolation_seed_event_check``
       - a sync in a closing beat, with no sync earlier in the burst, lies on a lane up to the close lane

  The detector and the sync search see a close with its beat, so their checkers set an end flag on the closing beat and clear it on the next burst-start beat. The sync search has no cut input, and the cut reaches it only through the detection that the cut clears. ``detect_stage2_clear`` allows for a closing beat, whose lanes after the close take a threshold of 511 in stage 2. The seed-event checker carries the close, its lane and a mark for beats after a cut along its own line of ``PREAM_LAT`` clocks to the event of each beat. Its cover points reach a first beat after an end of the burst before, a beat after an end and a beat after a cut.

  ``isolation_seed_event.sby`` cuts the registered statistic words of stage 7 (``stat_partial7_q`` of ``pcr_pream_sync``) with a ``cutpoint``, so the solver chooses them freely in every clock and the sync decisions follow any statistic. This can only add behaviour, so the properties hold for the unit as it is. The proof does not cover the arithmetic of the statistic, which only the comparison of the sync events with the model in the unit and burst tests checks. The cover task runs with the same cut, so a cover trace may use a statistic that no symbol stream gives. Without the cut, PDR had proved two of the four properties after 50 minutes, because the sync bits of the event bring the correlation trees and the mean sums into the cone.

  ``SeedLaneCurrent`` requires a seed to carry the lane of ``e = max(kd + 64, g + 128)``, the later lane when both windows end in the seed beat. The checker finds it from its own count of beats since the detection, the lane of ``kd`` and the anchor lane of the fit. The property has no formal form and runs only in simulation, in the preamble unit testbench and the burst tests, because the seed proof had not finished after 11 minutes with it. The prover has to relate the checker's count to the 18-bit position of the design. A copy of the seed stage that always gives the anchor lane fires it in ``pream_detect``.

  A copy of ``pcr_pream`` that keeps a seed after an end of the search in an earlier beat fails seven tests of the preamble unit testbench on the simulator, where ``end_quiet`` and ``EndQuiet`` fired 11 times over both benches. PDR had not found that counterexample, which needs a seed 32 beats after the gate opening at four lanes, after 15 minutes. Like the copies above, these are deliberate test bugs, applied to a throw-away copy of the RTL and never committed.

Results
-------

The six proofs that the gate close and the end of the preamble search touch were run one at a time with ``make formal-NAME`` (``make formal-isolation_gate`` and so on), on a shared machine loaded by other jobs. Each proof passed with every cover point reached. No run of the whole ``make formal`` is recorded for this design.

.. list-table::
   :header-rows: 1

   * - file
     - result
     - seconds
   * - ``isolation_gate.sby``
     - pass, covers reached
     - 13 to 28
   * - ``isolation_pream.sby``
     - pass, covers reached
     - 11
   * - ``isolation_seed.sby``
     - pass, covers reached
     - 106
   * - ``isolation_seed_event.sby``
     - pass, covers reached
     - 42
   * - ``latency_burst.sby``
     - pass, covers reached
     - 185
   * - ``isolation_cut.sby``
     - pass, cover reached
     - 87

The last full run of ``make -j2 formal`` took the tree of commit 6d4c793, which predates ``close_arms`` and the properties of the end of the search, on a machine shared with other jobs, at a load average of about 30 on its 8 cores, so the times are several times those of a free machine (``isolation_ingress.sby`` took 69 s in an earlier run at a lower load). Every proof passed, every cover point was reached and no proof read an undriven wire. The run took 3,592 s of wall time and 1,322 s of CPU time. The times below are from that run. Before it, ``isolation_egress.sby`` with the cuts excluded at a burst start took 26 s. The row of ``isolation_gate.sby`` is from a later run of that proof alone (``make formal-isolation_gate``) on the retimed gate, with its induction lemmas, which took 60 s of wall time and 27 s of CPU time while other jobs loaded the machine.

.. list-table::
   :header-rows: 1

   * - file
     - result
     - seconds
   * - ``regs_fifo.sby``
     - pass, covers reached
     - 29
   * - ``regs.sby``
     - pass, covers reached
     - 31
   * - ``cfo_wrap.sby``
     - pass, covers reached
     - 360
   * - ``cfo_derotation.sby``
     - pass, covers reached
     - 452
   * - ``latency_cont.sby``
     - pass, covers reached
     - 1063
   * - ``latency_burst.sby``
     - pass, covers reached
     - 1308
   * - ``egress.sby``
     - pass, covers reached
     - 14
   * - ``isolation_egress.sby``
     - pass, cover reached
     - 196
   * - ``isolation_egress_clear.sby``
     - pass, covers reached
     - 16
   * - ``isolation_cut.sby``
     - pass, cover reached
     - 1198
   * - ``isolation_ingress.sby``
     - pass, cover reached
     - 1059
   * - ``isolation_gate.sby``
     - pass, cover reached
     - 60
   * - ``isolation_pream.sby``
     - pass, covers reached
     - 353
   * - ``isolation_slice.sby``
     - pass, cover reached
     - 351

The four isolation proofs added after that run were run on their own, with ``make -j2 formal-isolation_delay formal-isolation_msdd formal-isolation_envelope formal-isolation_cfo`` at a load average of about 50 on the 8 cores. ``isolation_cfo.sby`` and ``isolation_envelope.sby`` were run again with ``make -j2 formal-isolation_cfo formal-isolation_envelope`` after a change of their checkers, and their rows are from that run. Every proof passed, every cover point was reached and no proof read an undriven wire.

.. list-table::
   :header-rows: 1

   * - file
     - result
     - seconds
   * - ``isolation_cfo.sby``
     - pass, covers reached
     - 166
   * - ``isolation_msdd.sby``
     - pass, covers reached
     - 345
   * - ``isolation_delay.sby``
     - pass, cover reached
     - 133
   * - ``isolation_envelope.sby``
     - pass, covers reached
     - 170

The two proofs of the preamble seed were run after that, also before the properties of the end of the search, with ``make formal-isolation_seed_event`` and then ``make formal-isolation_seed``, at a load average of about 12 to 20. Both passed, every cover point was reached and neither read an undriven wire. The cover points of ``isolation_seed.sby`` reach a first beat after a detection of the burst before, a first beat that finds the fit sums non-zero, and a seed (34 clocks from reset). The cover point of ``isolation_seed_event.sby`` reaches a first beat after a no-sync of the burst before (28 clocks).

.. list-table::
   :header-rows: 1

   * - file
     - result
     - seconds
   * - ``isolation_seed.sby``
     - pass, covers reached
     - 188
   * - ``isolation_seed_event.sby``
     - pass, cover reached
     - 162

An earlier run, on commit 4e17106, failed in ``latency_cont.sby`` and ``latency_burst.sby``. A beat was accepted by the latency checker after a write to ``CTRL.ENABLE`` whose access phase came in the first clock after reset without a setup phase. The register block now answers such an access with an error and does not write, as APB4 allows no access phase without its setup phase, while the checker counted the write. The requester assumption (``pcr_apb_assume.sv``) now keeps the requester idle in the first clock after reset, so every access phase follows its own setup phase.

Limits
------

The detector's own sums are not checked, because the tracker proofs leave it out. Burst isolation is proved for every unit that holds state across beats, and the gate's energy history has no miter. The seed proof cuts the detector away, so it covers any detection and opening lane that the detection assumption allows, and the seed checkers bind to the names of internal registers and nets of ``pcr_pream_seed``, ``pcr_pream_fit`` and ``pcr_pream``. The preamble proofs assume that the cut comes in a slot without a beat, which the RTL assertions ``cut_between_beats_a`` of ``pcr_pream_detect`` and ``pcr_pream_seed`` check in simulation. The lane of ``e`` in a seed is checked in simulation only (``SeedLaneCurrent``), and no proof covers the arithmetic of the sync statistic, which the proof of the seed event takes as free. The proof of the envelope queue assumes the fixed return time of the decided-ring samples, which ``EnvelopeReturn`` checks in every burst test and no proof shows. The proof front end leaves the code of the gate's own checks undriven (``mask_opening``, ``loud_6_q`` and the other copies inside ```ifndef SYNTHESIS``), so a formal property may not read it. ``make formal`` fails a proof whose log reports a wire that is used but has no driver. A miter of ``pcr_cfo`` without lemmas was not decided (bounded checking stalled after six clocks and PDR had not finished after nine minutes), and the tracker has single-copy properties instead. Without stage lemmas, k-induction on the slicer miter did not finish its last step at depth 6 in several minutes, so lemmas are needed for any of these units. The whole burst build was not proved as one miter. The lemmas of the slicer miter name the slicer's stage registers, and the tracker checkers, the MSDD checkers and the envelope checker bind to the names of internal registers and nets, so a change of that structure needs the checkers to follow. The tracker's isolation checker also takes the history write to lie ``LAT_TRACK`` - 1 clocks behind the tracker input. The report FIFO checker follows one report at a time. In the proofs the solver may choose any report, while in simulation the checker takes the first report stored after the previous one has left, so it skips the reports stored in the meantime.
