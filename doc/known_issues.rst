Known issues
============

Failing tests, targets not yet measured, features not built, and weaknesses found by review,
probes or reasoning: a line and a reason each. Work may land with these; a release may not.

Failing tests
-------------

Listed in ``dv/known_failures.txt``: they run in ``make test`` and are reported as known
failures, not counted.

* tb_tx_modes: "ch1: preemption never cut a lower frame" since the guards take the free-by
  times (every frame on time, no lower frame across a reservation); the earlier PREEMPT
  free-by time stops lower frames before they need a cut, so the test's coverage check of a cut
  on ch1 is not met. Not diagnosed further.

Not built or not run
--------------------

* CI targets that the requirements add once every unit runs at the top level: ``coverage``
  (90 % lines and branches) and ``mutants`` (30 one-line faults) do not exist yet. ``make
  formal`` exists and is not part of the CI command.
* ``make pnr`` (place and route of the smallest configuration, netlist simulation from X): not
  built. ``make synth`` ran once on the bench configuration; its timing is before placement,
  without wires, data pins only (see README).
* ``make test`` takes about 55 CPU-minutes (52 tests; ``.ci/run`` 12 min 36 s on 8 cores): on a
  2-core machine about half an hour, more than the ten minutes aimed at there.
* Later work named by the requirements (COM/MON pair, ECC, AXI4 DMA, 1000BASE-X PCS, voting,
  external time reference): not started.

Not covered by a project test
-----------------------------

* SM startup through CS/CA and clique detection: unit bench only, no top-level test.
* A COMMIT_CYCLE write while armed [S4] and a cycle jump across the 32-bit wrap: no project
  test (the re-check on a cycle jump is tested).
* Frames sent on an XGMII transmit clock that stops: run once by hand, no project test (MII is
  tested).
* Copies of a TT frame added at a commit into a full ring or onto a disabled channel, a commit
  armed before the previous settle pass ends, random traffic across a commit: not in the buffer
  unit bench.
* Diagnostic frame and interrupts: no top-level test.
* Commit code 13: only a RESERVE entry's own free-by word is tested (tb_tx_free_by_check), not
  the selector rules or the chain bound of other entries. Code 14 is tested on LEAD
  (tb_tx_lead_short, tb_tx_lead_edge) and on COMMIT_LEAD (tb_tx_lead_commit).
* A TT frame staged from the armed bank at a rate-changing commit goes at the new bank's rate:
  checked at the top level (tb_phy_dead_tx) and by the scheduler's checker (``a_tt_rate``); the
  unit bench unit_tt_sched gives the active rate as the next rate, so it does not check it.

* Lateness behind a lower frame whose abort comes after its FCS is formed: tb_tx_late_cut sweeps
  32 phases of a 1,514-byte BE frame against PREEMPT dispatches at 1 Gbit/s and no PREEMPT frame
  was late, so the case was not produced at the top level.

Weaknesses
----------

* Testbench: the TT start window behind another TT frame allows its line end plus the lane
  pad only when no lower frame delayed the frame in front; lateness counters are range-checked
  between the frames surely late at the pins and those the scheduler's projection chain (lane
  pad, two words, 48 ns, a cut frame's rest at one beat a cycle) may put late. PATH_LAT stays at
  its reset value 0 in every top-level test.
* ``km_sch_late`` takes a frame's start from ``/S/`` accepted by the PHY + PATH_LAT; a held
  frame's /S/ waits in the PHY FIFO behind the frame on the line, so that start can precede the
  pins (seen before the projection term was added: shuffle_late 3 where 13 frames were late at
  the pins, tb_tx_resv_mix_10g).

* ``km_tt_sched``: the free-by times of the dispatch entries are the host's; the commit check
  proves their chain with minimum frames only (the VL table, with MFS, follows the dispatch
  tables in the commit image), so a host that computes a TT frame's line time too short can
  make a RESERVE or PREEMPT frame late. A PCF between a free-by time and its RESERVE entry is
  not in the chain.
* ``km_tt_sched``: after an abort the projection is up to about 1 µs pessimistic at 1 Gbit/s and
  100 Mbit/s; lateness after an abort is judged on the MAC's start of frame only, which reads
  /S/ into the PHY plus PATH_LAT and so misses a PHY FIFO backlog: a frame just late there can
  go uncounted.
* ``km_tt_sched``: a SHUFFLE frame due while an aborted lower frame's rest still streams to the
  MAC waits for that stream (about 0.4 µs at 1 Gbit/s for a 1,514-byte frame) although the line
  may be idle.
* ``km_tt_sched``: the 100 Mbit/s launch error is derived (±21 ns), not measured at the top
  level.
* ``km_tt_sched``: the projection across a port-rate change is not specified; the lane-alignment
  pad makes every guard up to 8 byte times conservative; the abort lead assumes the buffer
  reader's one beat per cycle.
* ``km_tt_sched``: an abort targets only the last lower frame started.
* ``km_tt_sched``: a PCF that waits for the line launches at the projected line end, so the wait
  in its transparent clock includes the projection's margins (FIFO fill, path latency, 48 ns,
  lane pad, abort tail): up to 0.12 µs after the real line end at 10 Gbit/s, 0.66 µs at
  1 Gbit/s and 5.9 µs at 100 Mbit/s after an abort, which also delays the frames behind it.
* ``km_tx_mac``: an abort that arrives after a frame's FCS is formed is ignored and the frame
  reports done.
* ``km_rx_mac``: a receive gap under 5 bytes can cut the earlier frame, which then ends flagged
  ``phy_err``.
* ``km_phy_if``: GMII/MII frames dropped for a missing SFD, frames discarded on a
  non-selected adapter, and transmit frames discarded on a dead PHY clock are not counted (no
  counter field in ``km_port_evt_t``).
* ``km_phy_if``: during TRANSITION a start word of the second receive adapter waits only while
  its FIFO fill stays under 4 words (10-20 cycles) behind the other adapter's frame, then that
  frame is dropped; on simultaneous starts the lower adapter wins; the XGMII receive FIFO
  read enable depends on its output word through the mux, a path not timed.
* ``km_phy_if``: after reset each transmit adapter needs about 100 ns (MII) for its flush
  handshake before it passes words.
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
  close inside the integration cycle (``expected_pit + precision + 64 < ic_dur``).
  Synchronized time sits 8.5 ns (one peer SM) to 18 ns (compression masters) behind global time
  in the top-level tests: inside the 40 ns target, cause not diagnosed.
* ``km_buf_mgr`` settle at a commit: its decision stages are not timed at 500 MHz; a frame with a
  copy dropped at push (``q_drop``) counts as started; copies added at a commit are not checked
  against ``ref_limit``; in flight, a commit armed less than about 25 µs after the previous swap
  may count a moved copy as ``tt_flush``; an RC VL that becomes TT is outside the rule (its
  queued RC frames leave as RC); a started TT frame whose VL becomes RC is flushed.
* ``km_stats``: the 64-bit octet counters wrap rather than saturate; a per-VL counter read takes
  exactly its 8-cycle bound under full load (tb_stats_load), with no margin.
* ``km_host_if``: Wishbone stall is low while the Wishbone reset is held, so requests issued
  during reset are lost.
* ``km_buf_mgr``: a table-bus request during the VL-table clear after reset (NUM_VL cycles) is
  answered after the clear and can exceed the bus time-out.
* Area: the bench configuration synthesizes to about 793,000 cells, most of them the flops and
  muxes of RAMs of 4,096 bits or fewer, which the RAM wrapper keeps in flops by its mapping rule;
  a layout needs a lower threshold or more macro shapes.
