Burst build
===========

The burst build adds the burst gate, preamble acquisition, per-burst clear, burst markers and the report FIFO to the continuous data path. It is not built yet. The rules below bind it, and the register map in the interface chapter already reserves its registers.

Burst settings
--------------

Every setting that a burst depends on is copied into the active copy on the burst-start beat and travels with the beats of that burst: modulation, L, bypass, lane alignment, gains and gear length, ``INIT_OFFSET``, ``PAYLOAD_LEN``, ``PREAMBLE_TH``, ``SYNC_TH``, ``SYNC_TIMEOUT`` and ``CTRL.RATE_SEED``. A write to any of them while a burst is in flight therefore applies from the next burst on, and the burst in flight keeps the length it started with. The gate thresholds and hold time (``GATE_OPEN``, ``GATE_CLOSE``, ``GATE_HOLD``) act on the gate itself and take effect at the next beat boundary.

Seeds
-----

A seed from the preamble unit names the beat ``s`` on which it acts. From that beat the tracker behaves as after a clear whose initial state is the seed: the fold reference of beat ``s`` and of the seven beats after it is the seeded frequency extrapolated by the seeded rate (``REF(n) = w_seed + (n - s) r_seed``), every measurement of a beat before ``s`` that is still in flight is discarded, and the recursion resumes from the first measurement formed on or after beat ``s``. The fold stage therefore never compares a beat on or after the seed with a reference formed before it, and the stale folds that would pull the tracker to an alias Rs/4 away cannot occur. The acquisition gains restart at the seed.

Test plan
---------

The burst testbench will contain these cases:

- A burst at +0.2 Rs with the tracker starting at 0, seeded on part A: the tracker holds 0.2 Rs from the seed beat on and the payload decodes without a quadrant error.
- ``PAYLOAD_LEN`` written for the next burst while the current burst has delivered part of its payload: the current burst keeps its length, and the next burst uses the new one.
