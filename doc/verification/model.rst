Reference model
===============

The reference model is a C99 program of the continuous build that reproduces every output bit and every register read of the block from the beats and APB accesses seen at its ports. It is written from the algorithm and interface chapters alone. The testbenches call it over DPI, and it also builds without a simulator for its own self-test.

Structure
---------

The model has a transaction level for the whole block and a unit level for the frequency tracker and the MSDD detector. The whole-block model calls the unit-level functions for every accepted beat, so a unit testbench and the top-level testbench check against the same code.

.. list-table::
   :header-rows: 1

   * - file
     - contents
   * - ``dv/model/pcr_model.h``
     - interface for the testbenches
   * - ``dv/model/pcr_model.c``
     - run state, registers, counters, clear at beat 0, slicer and egress packing
   * - ``dv/model/pcr_model_ingress.c``
     - lane alignment, flags, envelope, converter, tentative class, phase step, slicer arithmetic
   * - ``dv/model/pcr_model_cfo.c``
     - tracker, ramp and derotation
   * - ``dv/model/pcr_model_msdd.c``
     - both MSDD passes of one polarization
   * - ``dv/model/pcr_model_int.h``
     - declarations shared by the model files and the self-test
   * - ``dv/model/pcr_model_selftest.c``
     - self-test program

``svdpi.h`` is included when the compiler finds it. With ``PCR_MODEL_NO_SVDPI`` defined, or without the header, ``svBitVecVal`` is declared as ``uint32_t``.

Whole-block interface
---------------------

The testbench counts rising edges from time 0 and passes that count with every event. The events of one edge are passed in a fixed order: first ``pcr_model_beat_in`` when ``s_tvalid_i`` is high outside reset, then the APB access that completes at that edge. Events must arrive with edge numbers that never decrease. ``pcr_model_reset`` is called while ``rst_ni`` is low. It returns every register to its reset value, makes the block idle and discards every expected beat not yet popped.

The model decides on its own whether a beat is accepted, from the state of the run at that edge. An accepted beat at edge *t* queues one expected output beat for edge *t* + 29, which ``pcr_model_beat_out`` returns in order with that edge number. When the queue is empty the function returns 0 and still writes zeros to its outputs, because the simulator copies output arguments back after every call.

Bit vectors are passed as 32 bit words, least significant word first. DPI imports must use sized arrays for the unit-level ``int`` arrays (``input int phase[2*LANES]``), since an open array is not passed as a plain pointer. ``edge`` is a keyword in SystemVerilog, so the argument needs another name in the import.

Register reads
--------------

A read that completes at edge *E* returns the register contents that the block holds after edge *E* - 2, which is the counter rule of the interface chapter. The model applies the same rule to ``STATUS`` and ``W_EST``, where the interface chapter gives no edge.

.. list-table::
   :header-rows: 1

   * - register
     - read completing at edge *E* returns
   * - ``BEAT_COUNT``, ``SAT_COUNT``, ``ZERO_COUNT``
     - beats accepted up to edge *E* - 5 and after the last clear
   * - ``STATUS``
     - the run state that decides acceptance of a beat at edge *E* - 1
   * - ``W_EST``
     - ``w`` of the last beat accepted up to edge *E* - 16
   * - every other register
     - the value after the last write

The ``W_EST`` delay corresponds to ``w`` being loaded into a register 14 clocks after the beat is accepted (the second tracker stage) and read by the register block without a further stage. The first choice of the model was one clock later, and the top-level testbench showed that the block as built answers at *E* - 16, so the model was set to that value. The interface chapter should state it. The delays are constants at the top of ``pcr_model.c``.

Interpretations
---------------

The model makes the following choices where the specification leaves room.

.. list-table::
   :header-rows: 1

   * - subject
     - choice in the model
   * - active copy on activation after a drain
     - register values after every write completing before the first edge of the run
   * - ``SAT_COUNT`` and ``ZERO_COUNT``
     - count the symbols of the input beat before lane alignment, so padding zeros are not counted
   * - counter clear
     - a write clears the counter whatever the byte strobes
   * - ``CTRL.RATE_SEED``
     - readable and writable in the continuous build, without effect
   * - ``ALIGN`` with fewer than 48 lanes
     - the delay acts on the symbol stream as written, and may reach back more than one beat
   * - envelope with fewer than 48 lanes
     - ``(57*S*(48/LANES)) >> 6``, so ``LANES`` must divide 48
   * - burst build
     - not modelled, ``pcr_model_new`` returns a null handle

Phases are exchanged as their 10 bit patterns (0 to 1023). Phase and phase-step inputs are reduced modulo 1024, so signed values are accepted too. ``w`` is returned sign extended.

Self-test
---------

The self-test checks the model against facts that it does not compute itself. It prints one line per failure and a closing line with the counts, and it exits with a non-zero status when a check fails. It is built with ``gcc -std=c99 -DPCR_MODEL_NO_SVDPI -Idv/model`` from all model files and ``-lm``, and ``make test`` runs it.

.. list-table::
   :header-rows: 1

   * - check
     - limit
   * - converter phase against ``atan2`` on a grid that contains -512 and every small value
     - 1 + 489/|v| LSB
   * - converter magnitude against 0.669 ``hypot``
     - 1.5 LSB + 0.2 %
   * - magnitude estimate against ``hypot``
     - 1.4 % + 1 LSB
   * - zero input
     - phase 0, magnitude 0
   * - ``recip`` table against its formula for 1 to 127
     - exact
   * - envelope of a constant-magnitude input after 300 beats
     - 2 % + 0.5 LSB of 0.669 times the radius
   * - reset values, error responses, read-only writes, masks and byte strobes
     - exact
   * - activation, drain, re-activation after the drain, start marker and latency
     - exact edges
   * - counter visibility and clear
     - exact edges
   * - noise-free 16-QAM and QPSK links, every L, offsets 0, +0.05 Rs and -0.1 Rs from ``INIT_OFFSET`` values of 0, 0.3 Rs and -0.45 Rs
     - no bit error and no zero reliability
   * - ``W_EST`` after those links
     - 2^14 LSB (one phase LSB per symbol)
   * - lane alignment of 5 and 60 symbols, bypass at zero offset, random bubbles
     - no bit error
   * - four lanes with alignment of 2 and 9 symbols, 600 beats, first 128 skipped
     - no bit error, ``W_EST`` within 2^14 LSB

The links compare the decoded nibbles with a transmitter written in the self-test from the transmitter convention of the algorithm chapter. Bits are compared from symbol 1 on. With an offset away from ``INIT_OFFSET`` the first 64 beats (the acquisition gear of the reset ``GAIN``) are skipped, and with the reset gains the last error falls in beat 42. For 16-QAM, comparison also starts only after the first diagonal symbol plus L symbols. Before that symbol pass 1 has no reference, so a middle-ring symbol can take the wrong sub-point offset and spoil the symbols that use it in pass 2. With lane alignment in 16-QAM the first 64 beats are also skipped, because the zero symbols ahead of the data hold the envelope low for about 20 beats.

The converter limit follows from the arithmetic. Each of the 12 steps floors ``Y`` by up to one LSB of the four times scaled input, which is about 1/(4|v|) rad, and rounding adds less than one LSB. At |v| = 1 the error reaches 28 LSB, and above |v| = 256 it stays below 1.12 LSB.
