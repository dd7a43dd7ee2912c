Known issues
============

Failing tests, targets not yet measured, features not built, and weaknesses found by review,
probes or reasoning: a line and a reason each. Work may land with these; a release may not.

Failing tests
-------------

Listed in ``dv/known_failures.txt``: they run in ``make test`` and are reported as known
failures, not counted.

* tb_commit_load_flight: 22 of 22 commits on their named cycle, load 92.1 / 91.0 / 93.3 %, but
  a RESERVE TT frame on ch0 at 1 Gbit/s starts 258.7 ns after its dispatch (2.825 ms, offset
  141 ns of a cycle two after a swap, behind a PREEMPT entry at 17.8 µs of the cycle before),
  and ch1 ``tt_empty`` reads 80 against the model's 79. Neither is diagnosed (block or model).
  Same result on the latest settle change; the ``tt_flush`` counts of the earlier runs are
  gone.
* tb_commit_b (passed before this round's scheduler changes): a 1,264-byte BE frame on ch0
  is aborted (/E/ or TX_ER) at 1,583,271 ns where no bank of the commit (active, armed or
  retired) has a PREEMPT entry on ch0 ("aborted frame without preemption"). Not diagnosed:
  a spurious abort of the scheduler (the abort for a RESERVE free-by time once a PREEMPT frame
  goes away is the newest rule) or a testbench bank window that closes too early. The aborted
  frame is requeued, so nothing is lost, but the abort has no cause the specification gives.
* tb_tx_resv_mix_10g (seed 62; passed on the scheduler's branch before the PREEMPT cut rule and
  the bank-of-entry rate): a ch1 SHUFFLE frame of VL 23 starts 0.6 ns before its dispatch
  (909,174 ns) on a free line, and the testbench's line model gives it an inverted window
  (-16.0 to -303.8 ns). The start is inside the launch bound; the window looks like the
  model's (a SHUFFLE window after a cut frame's rest), not diagnosed.
* tb_tx_bag_commit (seed from tx_line.mk; passed on the scheduler's branch earlier this round):
  on the final design two RC frames of 305 bytes, one per channel, leave later than their jitter
  bound at 2.103 ms. Not diagnosed (the last scheduler and commit changes landed after its last
  pass).
* tb_tx_ifg_dic: back-to-back held 69-byte frames at 10 Gbit/s leave in runs of four, 1,800
  back-to-back gaps in 600 runs where the check needs 2,254, every gap 11 bytes (mean 11.000,
  worst run deficit 3); the only error is the gap count. The transmit MAC now keeps the deficit
  idle count across held starts; within a run of four the deficit stays within 3 and is repaid
  after the run, so the mean of the back-to-back gaps cannot reach 12 bytes. Why the runs
  break after four frames (the model counts 1,170 ``tt_late`` a channel) is not diagnosed.

* tb_commit_count (new, seed 79): images whose dispatch or acceptance count word is one past
  the table (33 on the bench) are refused with code 4 at entry 1 and code 7 at entry 0, where
  the register map gives codes 2 and 5 with the channel. The dispatch and acceptance count
  words clamp a written value to NUM_SCHED / NUM_ACC (km_sch_walk, km_ing_acc), so the
  controller's count check never sees the host's count and walks stale entries instead; with
  stale entries that happen to pass, such an image would be armed. Codes 2 and 5 are
  unreachable from the host.
* tb_tx_free_by_edge (new, seed 82): at 10 Gbit/s a SHUFFLE entry's RESERVE free-by word 1 ns
  later than ``H[k+1] - dmin`` with dmin the specification's 74 ns (92 bytes) is accepted and
  armed; km_host_imgchk uses 73 ns. At 1 Gbit/s (736 ns in both) tb_tx_free_by_edge_1g passes:
  the same word refused with code 15 at its entry, the exact one accepted.

* formal_sch_held.prove_order (``make formal``, not in ``make test``): with the free-by fields
  in the list entries and their window in ``l_window`` it ran over 9 minutes undecided (base
  case pass) and was stopped with the work; an undecided proof is a failure. ``prove_rest``
  (guards, rising free-by lemma, count, head, no loss or duplication, with the list shape
  assumed) passes in 242 s of solver time and the cover task in 7 s; formal_sva_sch_held, the
  same properties on a random run, passes.

Not built or not run
--------------------

* CI targets that the requirements add once every unit runs at the top level: ``coverage``
  (90 % lines and branches) does not exist yet. ``make formal`` exists and is not part of the CI
  command. ``make mutants`` exists (results in the README).
* Mutants waived (``dv/mutants/mutants.tsv``): m05, the transmit gearbox's byte count one low
  (no test times a lower frame's decision to the PHY cycle where the fill is one word low), and
  m07, the commit controller's error code of a walk error (reachable only by a table-bus
  time-out or a count word the registers clamp, see tb_commit_count).
* ``dv/tests/gen/gen_commit_cases.py`` no longer writes five of its committed cases as they are
  (commit_ref_limit, commit_swap_pop, host_vl_range, wb_early, wb_reset carry LAUNCH_COMP 16,
  20, 100; the generator now writes 17, 21, 101). The committed cases were kept.
* ``make mutants`` took 28 min 30 s on 2 cores (``taskset -c 0,1``, shared machine at a load of
  11-14, cold compiler cache), over the 25 minutes asked: about 10 minutes go to the unmutated
  builds of the 9 benches, and the 5 faults that change the simulation model's header rebuild
  every file that includes it (about 100 s each). Not yet reduced.
* ``make pnr`` (place and route of the smallest configuration, netlist simulation from X): not
  built. ``make synth`` ran once on the bench configuration; its timing is before placement,
  without wires, data pins only (see README).
* CI time on 2 cores: ``.ci/run`` under ``taskset -c 0,1`` on a clean clone of a commit just before
  the final one had finished 66 of its 116 tests after 49 minutes when the work stopped; at
  that rate the whole run takes about 100 minutes, over the 90 minutes allowed on a 2-core
  machine (6 cores: 30 min 43 s). The cause is this round's tests: the 21 synchronization tests
  (about 33 CPU-minutes), the transmit line and launch tests (about 40) and the commit-load
  tests (15-25). Not yet reduced (shorter runs of the tests that need no 100-cycle figure, or
  shared cases, would be the way).
* Later work named by the requirements (COM/MON pair, ECC, AXI4 DMA, 1000BASE-X PCS, voting,
  external time reference): not started.
* The last ``make test`` of the receive and statistics changes was not run to its end: every
  top-level test passed there but tb_pcf_rc_jitter (above) and tb_rx_vl, then on an SN rule
  since changed back; tb_rx_vl, the other receive tests, unit_ing_check and unit_redundancy
  were run again after the last ingress change and pass. The unit benches of units
  these changes did not touch (async FIFO, buffer manager, CRC, sync engine, TT scheduler) were
  not rerun.

Not covered by a project test
-----------------------------

* SM startup and clique detection at the top level: one cold start (the block's CS answered by
  peer SMs, no foreign CS, no CS or CA lost or late) and one clique (the whole cluster stepping
  500 ns); the other startup and clique cases (foreign CS, CA timeouts, STABLE) are in the unit
  bench only.
* SYNC_CFG (the frame and expected_pit bounds, the refused enabling write, the window clamp),
  MEMB_IGNORE, an integration window open while an SM's CS, CA or timeout is due, and the
  catch-up of a wholly passed cycle at the window bound: no project test checks them directly
  (tb_sync_clique and tb_sync_join run the whole-cycle window; the window assertions run in
  every test).
* A cycle jump across the 32-bit wrap: no project test (COMMIT_CYCLE writes while armed are in
  tb_commit_load, tb_commit_move_lead and tb_commit_recheck_lead).
* Since the point of no return comes before the new bank's first staging, a legal move or
  cycle-length write never follows an early settle: tb_commit_move_lead, tb_commit_recheck_lead
  and tb_commit_cc_len no longer exercise the settle's undo (the model's ``kmm_es_commit_undo``
  is idle there); only a ``cc_num`` jump after the point can still reach it.
* A TT or RC frame stalled on the host stream across a shadow write and a commit (judged on the
  tables at its decision): no top-level test; the host sources cannot stall a frame at a chosen
  beat.
* Settle pops served round robin and the NUM_CH + 1 settle bound: the checker in
  ``km_buf_settle_chk`` only. unit_buf_mgr checks a pop latency bound, but its stimulus never
  holds a pop for a settle (worst 2 cycles), so the round robin is not shown by a test.
* A commit armed while sync is lost (code 14 now at the point of no return, re-check when sync
  returns), a sync loss after it (swap without ``sync_ok``), a move still waiting for the
  buffer's pass at the point (code 11): no top-level test.
* The point of no return's margin (128 ns over LEAD) is set from the tracker's and the
  scheduler's few cycles of register lag, not measured by a test that stages at the edge.
* The release of the retired bank after the settle pass: covered only through DONE being read
  after TRANSITION plus the pass (every commit test), not by a probe of the bank's use.
* Frames sent on an XGMII transmit clock that stops: run once by hand, no project test (MII is
  tested).
* Copies of a TT frame added at a commit into a full ring, onto a disabled channel or over
  ``ref_limit``, random traffic across a commit: not in the buffer unit bench.
* The STATS_OVF interrupt: no test overflows a statistics event FIFO.
* tb_diag_irq checks that DIAG_SENT comes after the diagnostic frame has started on the pins of
  every channel of its mask, not after it has ended there: the MAC reports a frame done when its
  last word enters the PHY interface, before the PHY FIFO has drained.
* Commit code 15: only a RESERVE entry's own free-by word is tested (tb_tx_free_by_check), not
  the selector rules or the chain bound of other entries. Code 16 is tested one below each
  rate's minimum (tb_tx_lead_short at 10G, tb_tx_lead_edge_1g at 1G, tb_tx_lead_edge at 100M),
  at LEAD equal to the cycle length (tb_tx_lead_cycle) and at COMMIT_LEAD = LEAD + 64 ns
  (tb_tx_lead_commit); a LEAD exactly at a minimum, or 1 ns below the cycle length, is not
  committed in any test, nor a channel without entries against the cycle or COMMIT_LEAD rule.
* A TT frame staged from the armed bank at a rate-changing commit goes at the new bank's rate:
  checked at the top level (tb_phy_dead_tx) and by the scheduler's checker (``a_tt_rate``); the
  unit bench unit_tt_sched gives the active rate as the next rate, so it does not check it. A
  frame staged from the armed bank and sent after the swap while the next commit is armed goes
  at the active rate: shown by hand with tb_tx_rate's case at its former LEAD of 125 us, not in
  the suite.

* Lateness behind a lower frame whose abort comes after its FCS is formed: tb_tx_late_cut sweeps
  32 phases of a 1,514-byte BE frame against PREEMPT dispatches at 1 Gbit/s and no PREEMPT frame
  was late, so the case was not produced at the top level.

Weaknesses
----------

* tb_pcf_rc_jitter passes on the final design, but on an intermediate design of this round 15
  of 78 of the block's INs were refused at the peer SM (tc 17.3-24.4 us against MAX_TX_DELAY
  16 us): an IN that waited in the block for a maximum RC frame can wait again at the switch
  egress behind the same frame, and the case's MAX_TX_DELAY and 20 us cycle cover one such wait,
  not two. The case's margin, not the block, is the weakness.
* A ``cc_num`` jump after the commit's point of no return still re-checks the lead and may fail
  the commit after the new bank's first dispatches were staged; the undo pass removes their
  copies, and frames near the jump are off their times anyway.
* COMMIT_LEAD below LEAD + 128 ns freezes the commit at arming, but the arming itself can then
  fall inside the new bank's staging window; COMMIT_LEAD is not checked against LEAD (reset
  values 200 µs and 2 µs).
* A copy added at a commit over ``ref_limit[ch][tt]`` is refused and counted (``q_drop``): that
  channel loses the frame. The limit is the specification's; no room is reserved at arming.

* Commit across a 100 Mbit/s frame: a frame started at 100 Mbit/s before a commit is armed runs
  up to 123 µs past the boundary, so a commit that leaves 100 Mbit/s for a target closer than
  that has its first TT dispatches on that port late by up to the rest of the frame (a first
  tb_commit_load run: 83 µs). The scheduler's guard sees the new bank only once armed.
  tb_commit_load arms such commits 8 cycles (160 µs) ahead.
* Commit target test limits (tb_commit_load): TT host writes keep 1.5 µs before and 0.5 µs after
  every staging of their VL and out of the first 2.5 µs of a cycle, so the specification's race
  of a frame admitted within 128 cycles of its VL's settle is not exercised; no RC frame is
  queued when its VL becomes TT (outside the rule); line load counts aborted frames (also
  MEASURED without them); no receive traffic (tb_commit covers receive windows across commits).
* Model simplifications: the RC pacing restart on a BAG change is taken at admission, not when
  the frame reaches its queue's head; a TT frame counts against ``ref_limit`` until its start at
  the pins (the block releases it after its end).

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
* ``km_tt_sched``: a lower frame started to be cut for a PREEMPT frame that then goes away
  (empty pop, sync loss) is cut for the RESERVE behind it and restarts; no test produces the
  case.
* Commit code 16: the LEAD minimum (126 / 240 / 1,392 ns) leaves out ``PATH_LAT`` and a filled
  PHY FIFO, which the commit check does not see; a LEAD that passes can still make held frames
  late on a long MAC-to-pin path.
* ``km_tt_sched``: a PCF that waits for the line launches at the projected line end, so the wait
  in its transparent clock includes the projection's margins (FIFO fill, path latency, 48 ns,
  lane pad, abort tail): up to 0.12 µs after the real line end at 10 Gbit/s, 0.66 µs at
  1 Gbit/s and 5.9 µs at 100 Mbit/s after an abort, which also delays the frames behind it.
* ``km_tx_mac``: an abort that arrives after a frame's FCS is formed is ignored and the frame
  reports done.
* ``km_rx_mac``: a receive gap under 5 bytes can cut the earlier frame, which then ends flagged
  ``phy_err``.
* ``km_phy_if``: ``phy_dead`` counts a frame cut or dropped at the transmit gate; the tail of a
  frame already in the adapter FIFO, behind a closed frame, when the clock stops is lost
  uncounted. ``sfd_drop`` counts only while the adapter is open (the toggle crosses two core
  cycles after the drop).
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
  tables). Only the buffer reports pending old-bank work before the retired bank is released;
  the scheduler's frames staged before the swap, the ingress windows of the old bank and the
  second receive adapter are taken to end within TRANSITION, unchecked. A commit that stays
  armed without sync holds its swap until sync returns or its target passes (code 14).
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
* Unit bench dv/unit/sync_engine, where ``units/sync.rst`` leaves the rule open: the window
  end is "the first candidate's [time] + W" at a pipeline stage, so a candidate released within
  20 ns of it, and a catch-up compare within the release-to-origin latency of equality, accept
  either outcome; whether a disable or role change drops the bound window owed after an async
  clique is not said (not exercised); a count-0 IN in SYNC takes its slot and is selected when
  no slot counts more (read literally; the design agrees in the one directed cycle); the status
  membership is taken unmasked. Not checked by the unit bench: the SYNC_CFG refusal of the
  enabling writes (km_host_regs, outside the unit), a window open over CSO in CS_WAIT or
  over a running CAO (LISTEN's timeout, CS and CA and CA_WAIT's listen_timeout and CA are), and an SM
  restart through CS/CA under random traffic (its own membership has every bit set so its echo
  keeps the queue entry and random rounds cause no SM clique).
* Held-list guards (formal_sch_held, formal_sva_sch_held): ``units/sched.rst`` has free-by
  times rise along a table and takes the earliest TT entry not yet sent as the tightest; the
  proof assumes that they rise in staging order between held entries that both carry the kind
  (``m_rise``), and the design keeps the first such entry's. Left open by the specification:
  at a commit the list may hold entries of both banks, whose free-by times need not rise across
  the boundary (the old bank's last entries chain to its own next cycle), and the proof does
  not cover that; the order of two TT entries with the same dispatch time (taken as staging
  order); the free-by fields of a PCF slot (ignored); the guards' latency (one cycle, the
  block's interface; the specification gives only the settle count).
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
* ``km_buf_mgr`` settle at a commit: a frame with a copy dropped at push (``q_drop``) counts as
  started; an RC VL that becomes TT is outside the rule (its queued RC frames leave as RC); a
  started TT frame whose VL becomes RC is flushed. When a target moves or a commit fails while
  armed, the undo restores the rings, but a frame the scheduler had already staged for the old
  target is the scheduler's to send or drop. A new arming, a target move and the release of
  the retired bank wait for the buffer's settle pass (flight: up to about 27 µs after a swap).
* ``km_stats``: the 64-bit octet counters wrap rather than saturate; a per-VL counter read takes
  exactly its 8-cycle bound under full load (tb_stats_load), with no margin. The diagnostic
  frame's port counters are copies up to one sweep pass (156 ns flight) old. DIAG_SENT waits for a
  copy on every channel of the mask, so a copy dropped in the buffer (``q_drop``, ``hol_drop``)
  loses that frame's pulse; the MACs recognize the frame by its header, so a host frame with the
  station source, Ethertype 0x88B5 and format byte 1 counts as a copy too.
* Model: a TT frame that hits a window and then fails MFS or SN integrity leaves the window open
  in the model, while the block has already closed it (``km_ingress`` above); no test sends a
  second frame into such a window.
* ``km_redundancy``: the registered descriptor adds a cycle: same-VL copies are taken one per 6
  cycles (was 5), a SKEW read answers a cycle later.
* ``km_host_if``: the table bus opens NUM_VL cycles after reset (flight about 2 µs); host
  window accesses wait for it, within the Wishbone request FIFO.
* Area: the bench configuration synthesizes to about 793,000 cells, most of them the flops and
  muxes of RAMs of 4,096 bits or fewer, which the RAM wrapper keeps in flops by its mapping rule;
  a layout needs a lower threshold or more macro shapes.
