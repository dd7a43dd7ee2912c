Known issues
============

Failing tests, targets not yet measured, features not built, and weaknesses found by review,
probes or reasoning: a line and a reason each. Work may land with these; a release may not.

Failing tests
-------------

Listed in ``dv/known_failures.txt``: they run in ``make test`` and are reported as known
failures, not counted.

* unit_sync_engine, unit_sync_engine_flight: the bench's reference model still holds the rules
  before integration on the best IN (queue and slot by priority alone, any IN integrates at
  once, also after an async clique). With those three rules put back in a scratch copy of the
  RTL the bench ran to 6 errors, all on the whole-cycle window after an async clique; with the
  specified rules it reports 479 (queue order, slot choice, integration point). The model is
  to follow ``units/sync.rst``.

Not built or not run
--------------------

* CI targets that the requirements add once every unit runs at the top level: ``coverage``
  (90 % lines and branches) and ``mutants`` (30 one-line faults) do not exist yet. ``make
  formal`` exists and is not part of the CI command.
* ``make pnr`` (place and route of the smallest configuration, netlist simulation from X): not
  built. ``make synth`` ran once on the bench configuration; its timing is before placement,
  without wires, data pins only (see README).
* ``make test`` takes about 55 CPU-minutes (52 tests; ``.ci/run`` 12 min 36 s on 8 cores): on a
  2-core machine about half an hour, more than the ten minutes aimed at there. The 21
  synchronization tests of ``dv/tb/sync_net.mk`` add about 33 CPU-minutes (85-120 s each, run
  two at a time on a loaded machine): about 45 minutes for ``make test`` on 2 cores.
* Later work named by the requirements (COM/MON pair, ECC, AXI4 DMA, 1000BASE-X PCS, voting,
  external time reference): not started.

Not covered by a project test
-----------------------------

* SM startup and clique detection at the top level: one cold start (the block's CS answered by
  peer SMs, no foreign CS, no CS or CA lost or late) and one clique (the whole cluster stepping
  500 ns); the other startup and clique cases (foreign CS, CA timeouts, STABLE) are in the unit
  bench only.
* A COMMIT_CYCLE write while armed [S4] and a cycle jump across the 32-bit wrap: no project
  test (the re-check on a cycle jump is tested).
* Frames sent on an XGMII transmit clock that stops: run once by hand, no project test (MII is
  tested).
* Copies of a TT frame added at a commit into a full ring or onto a disabled channel, a commit
  armed before the previous settle pass ends, random traffic across a commit: not in the buffer
  unit bench.
* Diagnostic frame and interrupts: no top-level test.
* A TT frame staged from the armed bank at a rate-changing commit goes at the new bank's rate:
  checked at the top level (tb_phy_dead_tx) and by the scheduler's checker (``a_tt_rate``); the
  unit bench unit_tt_sched gives the active rate as the next rate, so it does not check it.
* unit_tt_sched on seeds 3/9 (not the make test seeds 5/15) fails one check: a PREEMPT frame
  pushed 250 ns ahead of its projected start; the bench's upper projection rounds differently
  from the whole-ns rule, and the bench before this round's PCF changes fails the same way.
  Not diagnosed further.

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
* ``km_sync_engine``: CS and CA are ignored in SYNC and STABLE; corrections are whole
  nanoseconds. Fault hypothesis limits of integration and selection: a master that claims more
  configured membership bits than the good source wins (one vote cannot expose a plausible
  lie); a timing-faulty master with as many bits as the good one on a two-channel system
  cannot be told apart (voting across three channels is not built); with INT_WINDOW below the
  bound, a master leading the good ones by more than INT_WINDOW captures the node once, until
  the async clique restart's whole-cycle window. SM at the window bound with
  ``max_tx_delay < precision + 64``: the first IN after integration can be due less than LEAD
  ahead. SYNC_CFG refuses only the enabling writes (CTRL.EN, SYNC_CTRL.ROLE): a later write of a
  timing register or a commit that changes a port rate is not refused, only reported in
  SYNC_CFG, and an enabling write fewer than 4 core cycles after the last timing write is
  judged on the configuration before it. SYNC_CFG.FRAME assumes tc = 0: a PCF whose tc leaves
  less margin is released as soon as it is queued. SYNC_CFG.ASYNC_MINORITY is set at the
  register reset values (32 counted bits, threshold 2).
  The 8.5-18 ns by which synchronized time sat behind global time in the top-level tests was
  the testbench's: network frames reached the receive pins 5-14 ns after the model's arrival
  time (PHY clock edge, lane, the frame before) with nothing in their transparent clock. The
  testbench now adds that lag to the tc.
* formal_sva_sync_perm: its random stimulus keeps every membership count equal (priority
  decides); with counts drawn at random the run trips its own environment assumption
  ``m_ahead`` (an offer accepted too close to its point), not a property of the queue. The
  count key is covered by the proof formal_sync_perm (prove and cover pass).
* Network model: CS and CA reach the SMs through the switch (flooded), not as a compression
  master's echo; a compression master joins on the first IN it takes and has no clique
  detection of its own; peer SMs correct their offset only (no rate loop), so between
  corrections they drift apart by up to 4 ns per 20 µs cycle at ±100 ppm; at a switch egress
  port a PCF waits for earlier PCFs only, as if it preempted a lower frame on the line (no
  wire overlap is modelled); with ``opt switch_fifo 1`` (tb_sync_net_queue, tb_sync_net_cm) it
  waits behind every earlier frame, a longer queueing delay than a TT switch gives, all of it
  in the tc. Global time is the mean of the clocks of the SMs not marked faulty.
* Testbench model of a client's cycles (``opt sc_cycles``, ``km_tb_sync.c``) still integrates
  on the first IN released (no integration window, no key); its cases have one SM, where the
  two rules give the same origin.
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
