Known issues
============

Failing tests, targets not yet measured, features not built, and weaknesses found by review,
probes or reasoning: a line and a reason each. Work may land with these; a release may not.

Failing tests
-------------

Listed in ``dv/known_failures.txt``: they run in ``make test`` and are reported as known
failures, not counted.

None.

Not built or not run
--------------------

* CI targets that the requirements add once every unit runs at the top level: ``coverage``
  (90 % lines and branches) and ``mutants`` (30 one-line faults) do not exist yet. ``make
  formal`` exists and is not part of the CI command.
* ``make pnr`` (place and route of the smallest configuration, netlist simulation from X): not
  built. ``make synth`` ran once on the bench configuration; its timing is before placement,
  without wires, data pins only (see README).
* Later work named by the requirements (COM/MON pair, ECC, AXI4 DMA, 1000BASE-X PCS, voting,
  external time reference): not started.

Not covered by a project test
-----------------------------

* SM startup through CS/CA and clique detection: unit bench only, no top-level test.
* Held-frame launch after loss of synchronization [T1] and held TT frames beside PCF slots [T4]:
  unit bench only.
* A COMMIT_CYCLE write while armed [S4] (the re-check on a cycle jump is tested) and the
  commit image check for more than 8 open windows [R8]: no project test.
* Diagnostic frame and interrupts: no top-level test.

Weaknesses
----------

* ``km_tt_sched``: guards see only the held list, the pending pop and the walk's next entry, so a
  RESERVE entry behind an unstaged SHUFFLE or PREEMPT entry is unguarded unless ``lead`` exceeds
  the longest frame at the port rate; at 100 Mbit/s the longest frame (123 µs) exceeds the
  16-bit ``lead`` register.
* ``km_tt_sched``: after an abort the projection is up to about 1 µs pessimistic at 1 Gbit/s and
  100 Mbit/s, and ``tt_late`` is counted on the projected start, so a frame that left on time can
  be counted late.
* ``km_tt_sched``: the projection across a port-rate change is not specified; the lane-alignment
  pad makes every guard up to 8 byte times conservative; the abort lead assumes the buffer
  reader's one beat per cycle.
* ``km_tt_sched``: an abort targets only the last lower frame started.
* ``km_tx_mac``: an abort that arrives after a frame's FCS is formed is ignored and the frame
  reports done.
* ``km_rx_mac``: a receive gap under 5 bytes can cut the earlier frame, which then ends flagged
  ``phy_err``.
* ``km_phy_if``: GMII/MII frames dropped for a missing SFD, and frames discarded on a
  non-selected adapter, are not counted (no counter field in ``km_port_evt_t``).
* ``km_ingress``: a window closes on the first TT frame whose SFD time hits it, whatever the
  later verdict, so a corrupted first copy uses the window up; a window that comes due while all
  8 window registers are occupied waits, with no counter.
* ``km_redundancy``: during TRANSITION it applies either bank's rule to every descriptor
  (deliver-all if either bank sets it, the smaller SKEW_MAX), because the descriptor carries no
  bank; a redundant copy can be delivered for a VL that leaves deliver-all.
* Commit: the image walk takes about 7 core cycles per word (about 72 µs in flight with empty
  tables); the retired bank is released when TRANSITION ends without asking the units whether an
  old-bank operation is pending; a change of ``ic_dur`` or ``cc_log2`` while armed is not
  detected; a loss of sync while armed leaves the commit armed.
* ``km_sync_engine``: CS and CA are ignored in SYNC and STABLE; integration uses the first IN
  released, not the best one; corrections are whole nanoseconds; the acceptance window must
  close inside the integration cycle (``expected_pit + precision + 64 < ic_dur``); after an SM
  integrates on a foreign IN it can still send its own IN of that cycle after its dispatch time.
* ``km_stats``: the 64-bit octet counters wrap rather than saturate.
* ``km_host_if``: Wishbone stall is low while the Wishbone reset is held, so requests issued
  during reset are lost.
* ``km_buf_mgr``: a table-bus request during the VL-table clear after reset (NUM_VL cycles) is
  answered after the clear and can exceed the bus time-out.
* Area: the bench configuration synthesizes to about 750,000 cells, most of them the flops and
  muxes of RAMs of 4,096 bits or fewer, which the RAM wrapper keeps in flops by its mapping rule;
  a layout needs a lower threshold or more macro shapes.
