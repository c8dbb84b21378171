Registers
=========

``pcr_regs`` is the APB4 slave of the block. It holds the data-path settings (``CTRL``, ``ALIGN``, ``GAIN``, ``APPLY_GAIN`` and ``INIT_OFFSET``), the three beat counters and the read-only identification and status registers of the interface chapter, and gives the current settings to the ingress, which copies them into the active copy when a run starts. In the burst build it also holds the gate controls, the burst settings, the burst counters, the report FIFO and the interrupt of the burst chapter. The register map, fields and reset values are those of the interface and burst chapters, and ``sw/pcr_regs.h`` gives them to software.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - type
     - function
   * - ``clk_i``, ``rst_ni``
     - in
     - ``logic``
     - clock and asynchronous reset, active low
   * - ``psel_i``, ``penable_i``, ``pwrite_i``
     - in
     - ``logic``
     - APB4 control
   * - ``paddr_i``
     - in
     - ``logic [11:0]``
     - byte address
   * - ``pwdata_i``, ``pstrb_i``
     - in
     - ``logic [31:0]``, ``logic [3:0]``
     - write data and byte strobes
   * - ``pprot_i``
     - in
     - ``logic [2:0]``
     - ignored
   * - ``pready_o``, ``prdata_o``, ``pslverr_o``
     - out
     - ``logic``, ``logic [31:0]``, ``logic``
     - APB4 response, all registered
   * - ``enable_o``
     - out
     - ``logic``
     - ``CTRL.ENABLE``
   * - ``settings_o``
     - out
     - ``settings_t``
     - current values of ``CTRL``, ``ALIGN``, ``GAIN``, ``APPLY_GAIN``, ``INIT_OFFSET``, ``PAYLOAD_LEN``, ``PREAMBLE_TH``, ``SYNC_TH`` and ``SYNC_TIMEOUT``
   * - ``active_i``, ``draining_i``
     - in
     - ``logic``
     - run state of the ingress
   * - ``w_est_i``
     - in
     - ``logic signed [23:0]``
     - applied frequency for ``W_EST``
   * - ``count_valid_i``
     - in
     - ``logic``
     - one pulse per accepted beat
   * - ``sat_count_i``, ``zero_count_i``
     - in
     - ``logic [7:0]``
     - saturated and zero-magnitude symbols of that beat
   * - ``gate_o``
     - out
     - ``gate_t``
     - ``GATE_OPEN``, ``GATE_CLOSE`` and ``GATE_HOLD``, live
   * - ``gate_i``
     - in
     - ``logic``
     - gate open, for ``STATUS.GATE``
   * - ``burst_start_i``
     - in
     - ``logic``
     - one pulse per gate opening, for ``BURST_COUNT``
   * - ``report_valid_i``, ``report_i``
     - in
     - ``logic``, ``report_t``
     - report of a burst, valid for one clock
   * - ``irq_o``
     - out
     - ``logic``
     - report interrupt, held low in the continuous build

Access timing
-------------

Every access has exactly one wait state. A register ``pready_q`` is set at the edge that ends the first clock of the access phase and cleared at the next edge, which completes the access. In the same edge that sets ``pready_q``, the read data and the error flag are loaded into their own registers, and both are cleared with ``pready_q``. The response ports are zero whenever ``pready_o`` is low and are low during reset. A setup phase in the first clock after reset is accepted normally.

The response ports come straight from flops, with one exception. A read of ``REPORT_OFFSET``, ``REPORT_LOCK``, ``REPORT_SAT`` or ``REPORT_FLAGS`` takes its value from the read register of the report memory, which is loaded at the same edge as the read data register, so ``prdata_o`` passes one 2:1 multiplexer in the burst build.

A write takes effect at the edge that completes the access (edge *E*), so ``enable_o`` and ``settings_o`` show it from the clock after *E* on. A read returns the value that the register had in the first clock of the access phase, which ends at edge *E* - 1.

The address is decoded in the setup phase and registered (``access_select_q``). The read data, the error flag and every write of the access phase use the registered decode, together with ``pwrite_i``, ``pwdata_i`` and ``pstrb_i`` of their own clock. This keeps the address port off the read data and the register inputs. The counter clears missed the clock by 68 ps in ``make synth`` (burst build) with the decode in the access phase, and the read data by 171 ps with the decode registered only for writes. APB4 holds the address from the setup phase until the access completes, so the registered decode belongs to the access and the timing at the ports is unchanged. An access phase without a setup phase after reset, which APB4 does not allow, is answered with ``pslverr_o``.

Decoding
--------

The full 12 bit address is compared with the 28 registers of the map. Every other address gives ``pslverr_o``, which covers addresses that are not word aligned and addresses outside the map. In the continuous build the seventeen burst-build registers give ``pslverr_o`` as well, and their flops keep their reset values, so synthesis removes them. Such a write changes nothing and such a read returns zero. A write to ``ID``, ``BUILD``, ``STATUS``, ``W_EST``, ``IRQ_STATUS`` or a ``REPORT_*`` register other than ``REPORT_POP`` is completed without error and ignored, and a read of ``REPORT_POP`` returns zero.

Writes honour ``pstrb_i``. ``CTRL`` and the two delays of ``ALIGN`` each lie within one byte, ``GAIN`` is written byte by byte and ``INIT_OFFSET`` takes its three low bytes. The burst registers are written byte by byte within their widths (16 bits for the gate registers and ``SYNC_TIMEOUT``, 20 for ``PAYLOAD_LEN``, 8 for the two thresholds and 1 for ``IRQ_EN``). Unlisted bits read as zero. ``CTRL.RATE_SEED`` is stored and read back in both builds, although only the burst build acts on it.

A write to ``GAIN`` is checked on the value merged from ``pwdata_i`` under the strobes with the stored value. When a rate shift is not above its frequency shift (``ACQ_KR`` <= ``ACQ_KW`` or ``TRK_KR`` <= ``TRK_KW``), the first access clock registers the refusal with the error flag, and the completing edge writes nothing. The refusal is held in a register of its own, so ``pwdata_i`` does not reach the write enables of the other registers. A concurrent assertion checks that the stored ``GAIN`` is always legal, which holds for the reset values of both builds.

Settings
--------

``settings_o`` carries the register fields to the ingress unchanged, except that a delay above 47 in ``ALIGN`` is given as 47. A read of ``ALIGN`` still returns the written value. The burst fields of ``settings_o`` are the current ``PAYLOAD_LEN``, ``PREAMBLE_TH``, ``SYNC_TH`` and ``SYNC_TIMEOUT``, which the ingress latches on each burst-start beat, and ``gate_o`` gives the gate controls, which act from the next beat. All of them show a write from the clock after the edge that completes it, and all are zero in the continuous build.

Status
------

``STATUS.GATE`` is ``gate_i``, sampled like the rest of the status and zero in the continuous build. ``STATUS.ACTIVE`` is ``CTRL.ENABLE`` outside the drain, which is exactly the condition under which the ingress accepts a beat. It is not taken from ``active_i``, because the ingress is still idle in the clock in which the first beat after a drain is accepted. ``STATUS.DRAINING`` is ``draining_i``. Both are sampled with the rest of the read data at the end of the first access clock, so a read completing at edge *E* shows the state that decides acceptance at edge *E* - 1. ``W_EST`` is ``w_est_i`` sampled at the same time, so its delay is the clock count at which the tracker loads ``w_est_i`` after accepting the beat, plus two.

Counters
--------

``BEAT_COUNT``, ``SAT_COUNT`` and ``ZERO_COUNT`` are 32 bit and saturate at 2^32 - 1. At every edge at which ``count_valid_i`` is high they add 1, ``sat_count_i`` and ``zero_count_i``. Every counter of the block adds its increment to its low eight bits and takes the upper 24 bits either as they are or incremented beside that sum, chosen by its carry, and all ones when the upper bits are all ones as well. A single 32 bit sum was built as one carry chain, which was the longest path of the burst build in ``make synth``. A write to a counter completing at edge *E* clears it at *E*, whatever the data and strobes, and the increment of that edge is lost.

The ingress raises ``count_valid_i`` in the clock before edge *t* + 3 for a beat accepted at edge *t*, so the beat is in the counters from edge *t* + 3 on. A read completing at edge *E* takes the counter value of the clock that ends at *E* - 1, which includes every increment up to edge *E* - 2. That is every beat accepted up to edge *E* - 5, as the interface chapter requires.

``BURST_COUNT`` works the same way on ``burst_start_i``: it adds one at every edge that samples the pulse, a write clears it at the edge that completes the write and discards the increment of that edge, and a read completing at *E* includes every pulse sampled up to edge *E* - 2. It follows the reference model, which counts a burst start accepted at edge *t* at edge *t* + 3, only when the ingress raises ``burst_start_i`` in the same clock as ``count_valid_i`` for that beat.

Report FIFO
-----------

``pcr_regs_fifo`` holds 16 reports in ``pcr_mem``, a flop array with one write port and a registered read port. Each entry holds a ``report_t`` and the lost flag (60 bits). A read pointer, a write pointer and a count of 0 to 16 are reset. A report that meets a full FIFO is dropped and sets a lost flag, which the next stored report takes with it and which clears when that report is stored. ``REPORT_FLAGS`` bit 0 is set whenever the FIFO holds a report, and every ``REPORT_*`` register reads zero while it is empty. A pop of an empty FIFO does nothing.

``LOST_COUNT`` counts dropped reports and ``NOSYNC_COUNT`` counts reports with the no-sync flag, stored or dropped. Both are 32 bit, saturate and clear on any write. ``IRQ_STATUS`` is the FIFO not empty, and ``irq_o`` is ``IRQ_STATUS`` and ``IRQ_EN`` both set.

The FIFO, ``LOST_COUNT`` and ``NOSYNC_COUNT`` run one clock ahead of the view from the bus, so that a pop, a push and a read meet exactly as in the reference model while every read is still sampled at the end of the first access clock. For an end-of-burst beat whose output edge is *t* (the edge at which the testbench samples that beat, delivered or not) ``report_valid_i`` is high in the clock before *t*.

.. list-table::
   :header-rows: 1

   * - event
     - implementation
     - seen from the bus
   * - report of the end-of-burst beat with output edge *t*
     - stored or dropped at edge *t*, counted in ``LOST_COUNT`` and ``NOSYNC_COUNT`` at *t*
     - enters the FIFO at edge *t* + 1
   * - read completing at edge *E*
     - sampled at edge *E* - 1, so it returns the FIFO after edge *E* - 2
     - returns the FIFO after edge *E* - 1
   * - ``REPORT_POP`` write completing at edge *E*
     - pops at edge *E* - 1, the end of its first access clock
     - removes the oldest report at edge *E*
   * - ``LOST_COUNT`` or ``NOSYNC_COUNT`` write completing at edge *E*
     - clears at edge *E* - 1 and discards the increment of that edge
     - clears at edge *E* and discards a report entering at *E*
   * - ``irq_o``
     - a register loaded with the FIFO not empty, ANDed with ``IRQ_EN``
     - high from edge *t* + 1 for a report with output edge *t*, low from edge *E* after a pop at *E* that empties the FIFO
   * - ``IRQ_EN`` write completing at edge *E*
     - written at edge *E*
     - acts on ``irq_o`` from edge *E*

A report is therefore visible to every read that completes at edge *t* + 2 or later. A pop completing at edge *E* removes the oldest report for every later access, the earliest of which completes at *E* + 3. A pop completing at edge *E* and a report with output edge *E* - 1 are carried out in the same clock, the pop first, so that report is stored even into a full FIFO. The pop is taken at the end of the first access clock because an access phase always completes in the next clock. The pop, the two counter clears and the report read are decoded in the setup phase and registered, which keeps the address decoder off the enables of the report memory. APB4 holds address and direction stable from the setup phase until the access completes, so the registered decode still belongs to the access.

A reset empties the FIFO, clears the lost flag and both counters and drops a report in flight.

Assertions
----------

.. list-table::
   :header-rows: 1

   * - name
     - check
   * - ``ReadyInAccess``
     - ``pready_o`` is high only in an access phase
   * - ``OneWaitState``
     - an access phase without ``pready_o`` is followed by ``pready_o``
   * - ``ReadyOneClock``
     - ``pready_o`` is never high in two clocks in a row
   * - ``ResponseOnlyWithReady``
     - ``prdata_o`` and ``pslverr_o`` are zero while ``pready_o`` is low
   * - ``ErrorReadsZero``, ``WriteReadsZero``
     - no read data with an error or on a write
   * - ``NoIrq``
     - ``irq_o`` stays low in the continuous build
   * - ``IrqFollowsFifo``
     - ``irq_o`` is high only with ``IRQ_EN`` set and a report held one clock earlier
   * - ``NoBurstErrors``
     - a burst-build register never answers with ``pslverr_o`` in the burst build
   * - ``PopCompletes``
     - a pop is followed by the completion of the same ``REPORT_POP`` write
   * - ``ReportReadCompletes``
     - a report read from the memory register is returned with ``pready_o`` on a read
   * - ``ClearDiscardsDrop``
     - a clear of ``LOST_COUNT`` leaves it zero, even with a drop in that clock
   * - ``SetupDecodeHolds``
     - a FIFO request decoded in the setup phase meets a mapped address in the access phase
   * - ``AccessDecodeHolds``
     - the address decoded in the setup phase equals the address of the access phase
   * - ``NoOverflow``, ``NoUnderflow``
     - the FIFO count stays within 0 .. 16, and an empty FIFO without a push stays empty
   * - ``StoreHasRoom``, ``PopHasEntry``
     - a report is stored only with room or a pop in the same clock, and a pop has an entry to take
   * - ``CountMatchesAddresses``, ``FullAtSameAddress``
     - the count equals the distance between the pointers, and a full FIFO has equal pointers
   * - ``LostOnlyAfterDrop``
     - the lost flag rises only after a drop
   * - ``WriteInRange``, ``ReadInRange``
     - the memory addresses stay below the depth
   * - ``ActiveNeedsEnable``
     - the ingress is active only after a clock with ``CTRL.ENABLE`` set
   * - ``ClearWins``
     - a write to ``BEAT_COUNT`` leaves it zero, even with an increment in that clock
   * - ``CountersSaturate``
     - a full ``BEAT_COUNT`` stays full
   * - ``ReadyKnown``, ``ResponseKnown``, ``SettingsKnown``, ``IrqKnown``
     - the response, the settings, the gate controls and ``irq_o`` are never unknown after reset
