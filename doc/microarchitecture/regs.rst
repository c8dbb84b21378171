Registers
=========

``pcr_regs`` is the APB4 slave of the block. It holds the data-path settings (``CTRL``, ``ALIGN``, ``GAIN`` and ``INIT_OFFSET``), the three beat counters and the read-only identification and status registers of the interface chapter, and gives the current settings to the ingress, which copies them into the active copy when a run starts. The register map, fields and reset values are those of the interface chapter, and ``sw/pcr_regs.h`` gives them to software.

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
     - current values of ``CTRL``, ``ALIGN``, ``GAIN`` and ``INIT_OFFSET``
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
   * - ``irq_o``
     - out
     - ``logic``
     - held low in the continuous build

Access timing
-------------

Every access has exactly one wait state. A register ``pready_q`` is set at the edge that ends the first clock of the access phase and cleared at the next edge, which completes the access. In the same edge that sets ``pready_q``, the read data and the error flag are loaded into their own registers, and both are cleared with ``pready_q``. The response ports therefore come straight from flops, are zero whenever ``pready_o`` is low and are low during reset. A setup phase in the first clock after reset is accepted normally.

A write takes effect at the edge that completes the access (edge *E*), so ``enable_o`` and ``settings_o`` show it from the clock after *E* on. A read returns the value that the register had in the first clock of the access phase, which ends at edge *E* - 1.

Decoding
--------

The full 12 bit address is compared with the eleven registers of the continuous build. Every other address gives ``pslverr_o``, which covers addresses that are not word aligned, addresses outside the map and the burst-build registers. Such a write changes nothing and such a read returns zero. A write to ``ID``, ``BUILD``, ``STATUS`` or ``W_EST`` is completed without error and ignored.

Writes honour ``pstrb_i``. ``CTRL`` and the two delays of ``ALIGN`` each lie within one byte, ``GAIN`` is written byte by byte and ``INIT_OFFSET`` takes its three low bytes. Unlisted bits read as zero. ``CTRL.RATE_SEED`` is stored and read back in both builds, although only the burst build acts on it.

Settings
--------

``settings_o`` carries the register fields to the ingress unchanged, except that a delay above 47 in ``ALIGN`` is given as 47. A read of ``ALIGN`` still returns the written value.

Status
------

``STATUS.ACTIVE`` is ``CTRL.ENABLE`` outside the drain, which is exactly the condition under which the ingress accepts a beat. It is not taken from ``active_i``, because the ingress is still idle in the clock in which the first beat after a drain is accepted. ``STATUS.DRAINING`` is ``draining_i``. Both are sampled with the rest of the read data at the end of the first access clock, so a read completing at edge *E* shows the state that decides acceptance at edge *E* - 1. ``W_EST`` is ``w_est_i`` sampled at the same time, and the tracker loads ``w_est_i`` at edge *t* + 14 for a beat accepted at edge *t*, so the read returns ``w`` of the last beat accepted at or before edge *E* - 16.

Counters
--------

``BEAT_COUNT``, ``SAT_COUNT`` and ``ZERO_COUNT`` are 32 bit and saturate at 2^32 - 1. At every edge at which ``count_valid_i`` is high they add 1, ``sat_count_i`` and ``zero_count_i``. A write to a counter completing at edge *E* clears it at *E*, whatever the data and strobes, and the increment of that edge is lost.

The ingress raises ``count_valid_i`` in the clock before edge *t* + 3 for a beat accepted at edge *t*, so the beat is in the counters from edge *t* + 3 on. A read completing at edge *E* takes the counter value of the clock that ends at *E* - 1, which includes every increment up to edge *E* - 2. That is every beat accepted up to edge *E* - 5, as the interface chapter requires.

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
     - ``irq_o`` stays low
   * - ``ActiveNeedsEnable``
     - the ingress is active only after a clock with ``CTRL.ENABLE`` set
   * - ``ClearWins``
     - a write to ``BEAT_COUNT`` leaves it zero, even with an increment in that clock
   * - ``CountersSaturate``
     - a full ``BEAT_COUNT`` stays full
   * - ``ReadyKnown``, ``ResponseKnown``, ``SettingsKnown``
     - the response and the settings are never unknown after reset
