Known issues
============

Failing tests, targets not yet measured, features not built, and weaknesses found by review,
probes or reasoning: a line and a reason each. Work may land with these; a release may not.

Failing tests
-------------

Listed in ``dv/known_failures.txt`` with the text (an assertion name) that the first error of
the run must show: they run in ``make test`` and such a failure is reported as known, not
counted. Any other failure of a listed test counts, as does a missing result.

None: ``dv/known_failures.txt`` lists no test.

Not built or not run
--------------------

* ``make COVERAGE=1 test`` runs take 1.6-1.9 times the CPU time of plain runs (tb_be_loop 4.6 /
  7.4 s, tb_commit_move_lead 14.9 / 29.0 s, unit_tt_sched 13.1 / 23.1 s, plain / coverage); the
  CI command builds the tests with coverage, which adds to the 2-core time (below).
* ``make pnr`` runs one bench unit at a time (README, Place and route). Laid out under the
  port minimum delays and the sign-off gates, every gate passed: km_buf_dist, km_sync_log,
  km_sch_cmt and km_time_base on the RTL of 4b6a33e; km_phy_if, km_rc_shaper (the first with
  macros), km_rx_mac and km_tx_mac laid out again on the RTL of 457b9d1, km_tx_mac with its GAP
  chunk (the four units' files are the same on main at 9e6fd2c).
  Not run, for lack of machine time (layouts of 6-140 min each at a load of 15-40,
  one at a time): km_redundancy, km_stats, km_ingress, the other parts of km_sync_engine,
  km_tt_sched and km_buf_mgr, and km_host_if, which was stopped twice for memory (once in
  detailed routing at 9.8 GB beside a CI run, once in the detailed router's pin access after
  2 h 20 min of global routing). km_buf_txw is synthesized only with its default traffic class;
  the parents' own glue is in no layout.
* Gate level (``make gate_x``, ``make gate_test``, outside CI): ``gate_x`` passes on the bench
  netlist of ``make synth CFG=bench`` (RTL of commit 02de47d, 411,286 cells; Icarus compile 88 s
  and 5.0 GB, run 372 s): every control output of km_top is known from core cycle 1 to 800 after
  reset release and no macro sees a write with an unknown address or mask. The macro checks
  test each port whole (Icarus 13 returns 1 for ``$isunknown`` of a fully known concatenation),
  a model bench checks the checks (16 unknown-control cases raise their 16 errors, known traffic
  none), and a run with reset never asserted fails as it must (shown on an earlier netlist).
  Data outputs carry an unknown bit in every cycle; they are not checked and the output was not
  found. ``gate_test`` passes on the same netlist (tb_be_loop's case: 216 BE frames delivered, 1
  dropped as the model allows, 0 errors, 4 pcap files decoded clean, the counts of the RTL run).
  Yosys flattens it first with the cells' functions from the PDK's Liberty (TT, RVT), because
  Verilator with the cells as modules ran out of memory (108 min in V3Inline at 4.7 GB, then
  past 7.3 GB). The 46 combinational cell types are proved equal to their Verilog models by SAT
  (``dv/gate/cell_eq.sh``); the two flop types (UDP tables) are compared by hand only. Build
  1,024 s, run 185 s. The RTL's bound checkers and the testbench's preemption monitor, which
  reads scheduler internals, are not built on the netlist.
* Mutants: no row is waived. The 14 rows once on top-level tests are on seven unit benches
  (``dv/unit/mutants``), each shown to kill its row; those benches run only in ``make mutants``
  (once, on the unmutated copy), not in ``make test``, so their coverage is not in the figures.
  The whole table ran in the CI run of commit 3db2ce4: 29 killed, 2 equivalent, none surviving.
* ``dv/tests/gen/gen_commit_cases.py`` no longer writes five of its committed cases as they are
  (commit_ref_limit, commit_swap_pop, host_vl_range, wb_early, wb_reset carry LAUNCH_COMP 16,
  20, 100; the generator now writes 17, 21, 101). The committed cases were kept.
* ``make mutants`` runs its copies side by side (``MUTANT_JOBS``, default the cores it may use).
  Measured once with 4 jobs on cores 2-7 of the loaded machine (two synthesis runs and the
  2-core CI beside it), from an empty cache: 27 min 49 s; 28 killed, 2 equivalent, 1 waived,
  0 survived.
* CI time on 2 cores: not met after two attempts. On commit 9bf4a6a ``.ci/run`` took 4,765 s
  on six cores (``taskset -c 2-7``) and 21,356 CPU s, so at least 178 min on two; the same
  commit under ``taskset -c 0,1`` beside it, from an empty HOME: lint, make test (218 passed) and coverage took 145 min; formal, elab and
  the mutants were still to run when the work stopped (formal took 520 s alone on two cores
  before, the mutants 909 s on six). The tests added
  since the measurement below (PAUSE rate pairs, the preemption window, the line across rate
  changes) add to it. Second measurement: ``.ci/run`` under
  ``taskset -c 0,1`` on a clean clone of commit 8fa3e75 with an empty HOME, the other six cores
  running layouts, a gate-level build and test runs (load 11-20): lint 73 s, the bench and
  flight coverage builds 634 and 847 s side by side, and after 98 min 114 of the 196
  tests had run, their runs 8,492 CPU s against 12,576 s for the same tests in the previous
  CI run (on 8 cores at a load near 8, so those CPU times run high). Projected from the CPU left (the other tests, the unit builds, coverage,
  formal at 520 s and elab at 60 s measured alone on the same cores, and the mutants): about
  145 min, over the 90 minutes allowed and over CI's 120. Cause: the top-level tests' runs
  (about 9,000 CPU s in coverage builds), which keep every check, their coverage and the
  simulated lengths the figures need. Done this round: link-time optimization for the top-level
  coverage builds, unused PHY clocks parked, the unit and formal_sva benches' runtime shared
  through ccache and built at -O0/-O1 (2,171 to 1,043 CPU s), the mutant rows moved onto unit
  benches so ``make mutants`` builds no top-level bench. Left: the act-region cost of the
  testbench clocks (below); shorter runs where no figure needs the length.
* Top-level simulation speed: the aim of halving the CPU time of the km_tb_top tests is not met.
  Done: coverage builds with link-time optimization and Verilator's runtime at -O2 (each
  assertion's query of the runtime's assertion control was an out-of-line call, 16 % of a
  coverage run by perf); PHY clocks of rates a case never uses are parked once traffic runs
  (fewer time steps; ``doc/verification.rst``, Environment). Run CPU s of coverage builds on the
  loaded machine (load about 30), main / new build with ``+no_clk_park`` / new build: tb_be_loop
  16.95 / 13.32 / 12.14, tb_pcap 62.32 / 49.87 / 41.97, tb_sync_sc 231.7 (main, 90 min earlier)
  / 142.5 / 133.9, with the same measured sync error as main. The bench coverage build with
  link-time optimization on cores 0-1 alone: 356 s wall, 691 CPU s (tb_be_loop's run 14.2 s);
  main's, unpinned on a quieter machine, 533 s wall.
* Most clk_core logic sits in Verilator's 'act' region in km_tb_top builds (about 89,000 lines
  of act C++; none when km_top is verilated alone, with or without ``--timing``), so its
  non-blocking assignments run through shadow copies, about 12 % of a run by perf plus part of
  the 'nba' functions' 17 %. Ruled out by experiment: the DPI exports and context imports, the
  probes into u_dut, a flop driving another domain's reset, assertions with ``disable iff``.
  Found since by counting act lines on verilated copies (no C++ built): km_tb_clk's variable
  delays. Any clock process with a delay that is not a constant (the ppm-scaled half period, the
  seeded start phase) puts it there (83,875 act lines in bench); with every km_tb_clk a plain
  ``forever #(PERIOD_NS / 2.0)`` 272 are left. Emptying each PHY, Avalon-ST and table-bus model
  in turn, the reset counter, the negedge core block or the tick block changes nothing. That copy
  (nominal clocks, no ppm, no phase, no parking) ran tb_sync_sc's plain build in 58.7 CPU s
  against 97.3 s for main's, side by side on the loaded machine; part of it is the fewer time
  steps of clocks whose edges coincide, not separated. The offsets and phases are needed, so the
  change is not made: a clock built from constant delays only (a fixed half period plus
  constant fs steps chosen per edge) would keep them; not built.
* Testbench fault, not fixed: ``dut_now()`` (km_tb_top's negedge clk_core block) takes twice the
  negedge-to-negedge time as the core period and so advances the block's time at half rate
  between edges: every PHY-side stamp that uses it (start of frame at the transmit pins, SFD at
  the receive pins) carries an error uniform in [-1, 0] ns. The TT start-of-frame figures
  (README) carry it; the fix moves measured figures by up to 1 ns and needs a whole-suite run.
* Later work named by the requirements (COM/MON pair, ECC, AXI4 DMA, 1000BASE-X PCS, voting,
  external time reference): not started.
* The last ``make test`` of the receive and statistics changes was not run to its end: every
  top-level test passed there but tb_pcf_rc_jitter (above) and tb_rx_vl, then on an SN rule
  since changed back; tb_rx_vl, the other receive tests, unit_ing_check and unit_redundancy
  were run again after the last ingress change and pass. The unit benches of units
  these changes did not touch (async FIFO, buffer manager, CRC, sync engine, TT scheduler) were
  not rerun.

Coverage misses
---------------

From ``make COVERAGE=1 test coverage`` in the final CI run (189 tests): line 97.7 %, branch 97.0 %, both over the
90 % target. Cover points missed (each name as ``make coverage`` prints it):

* ``km_rc_shaper_chk.c_drop`` (an RC frame released as a drop) and
  ``km_rc_shaper_chk.c_no_credit`` (every output slot of the shaper in use): no test provokes
  them.
* ``model.tx.bad_class``, ``model.tx.disabled``, ``model.tx.mfs``, ``model.tx.too_long``,
  ``model.tx.no_chan``: writer verdicts of the plan that no test's host frames produce (the
  model's refusals of a host frame for a VL of another class, with the block or VL disabled,
  over the VL's MFS, over the maximum frame, or with an empty channel mask).
* ``model.seen.ch2.pcf``: no flight test sends a PCF on channel 2.
* ``km_host_tbus_fv.c_late_ack_past_limit`` (a late answer taken after four timeouts, the tag's
  stated limit): reached by the formal cover task (``formal_host_tbus.cover``, built with
  ``STALE_ANSWERS``), never by the random run, whose late owners keep within the limit.

Largest uncovered areas (missed points; ``build/coverage/summary.txt`` lists 25 files):
km_buf_txq.sv 11 (lines 102-108, 363, 594-609), km_phy_rx_mux.sv 9 (228-245, 319, 330),
km_host_regs.sv 4 (364-375, 516), km_phy_xgmii_tx.sv 6 (136-141, 174), km_host_commit.sv 5
(262-265, 339-341, 623), km_time_host_add.sv 5 (88-91), km_phy_byte_tx.sv 4 (155-201).

Of the missed points 16 are if or case arms that end in ``return`` inside a function
(km_buf_txq.sv 102-108, km_ing_win.sv 45-47, km_rc_shaper.sv 244-248, km_sync_cfg.sv 24-26,
km_sync_rate.sv 28-29): Verilator 5.052 never counts such an arm, although the function runs
millions of times (a ten-line module with the same function written both ways shows it). They
stay counted as missed, not waived; one assignment per arm and a single ``return`` would make
them measurable. Package functions (``km_pkg``, ``km_sch_pkg``, ...) carry no points at all.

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
* A move still waiting for the buffer's pass at the point of no return (code 11): no top-level
  test. A commit armed while sync is lost (code 14) and re-checked when sync returns are
  tb_commit_sync_lost and _return (the re-check seen only through its outcome); a sync loss
  after the point is tb_commit_sync_frozen and _frozen_mid (both pass).
* Settle round robin: with two channels (unit_buf_mgr) the bench cannot tell round robin from
  a fixed priority (the channel just served asks again a cycle after its answer); only
  unit_buf_mgr_flight (three channels) shows the order.
* The point of no return's margin (128 ns over LEAD) is set from the tracker's and the
  scheduler's few cycles of register lag, not measured by a test that stages at the edge.
* The release of the retired bank after the settle pass: covered only through DONE being read
  after TRANSITION plus the pass (every commit test), not by a probe of the bank's use.
* Frames sent on an XGMII transmit clock that stops: run once by hand, no project test (MII is
  tested).
* An old line's IFG cut short at a return to its rate (the idle end of its last IFG word lost
  behind a frame of the new rate): no test forms it. While the return commit is armed a lower
  frame of the new rate fits only after the old frame's projected line, its 12-byte IFG
  included, so in tb_pause_rate_back the next 100M frame starts at least 15.5 bytes after the
  old one whenever a 10G frame went in between, whatever the MAC did with the idle lanes.
* The lower-frame wait after a commit to 10G (tb_rate_wait_lane): the bound counts the old line
  from /T/ to the last IFG word's first lane and none of the old adapter's buffering, so an
  extra wait shorter than the measured margins (87.7 ns from 1G at FCS lane 3, 735.9 ns from
  100M at FCS lane 4) passes. One port per old rate, bench only; 10G as the old rate, an old
  frame that is not held and a lower frame waiting behind a stopped old PHY clock are in no
  test.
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

* The GAP chunk after a port-rate change (``units/mac.rst``): the wait is measured at the pins
  from 1G and 100M only (tb_rate_wait_lane); from 10G (12.8 ns) no test measures it. No test
  shows the old clock stopping while the GAP word waits (the wait until the gate goes DEAD, and
  the drop; tb_rate_disabled stops both clocks on an idle line), a reset that meets the GAP word
  still in the MAC (tb_rate_reset resets 300 ns after the swap, ch0's old frame in its last
  bytes on the pins, ch1's still streaming, and does not check where that word is), or a 10G
  held frame framed just before a swap with another held frame behind it (the 16- to 19-byte
  gap).

* The lane-4 launch of held frames at 10G (``units/sched.rst``, launch): unit_tt_sched draws the
  lane at random rather than from a deficit idle count, so the MAC's own choice is run only at
  the top level (tb_tx_ifg_dic, tb_tx_tt_10g); a report after the earlier launch time with the
  step still ahead occurs once in the unit seeds (seed 1).

* Lateness behind a lower frame whose abort comes after its FCS is formed: tb_tx_late_cut sweeps
  32 phases of a 1,514-byte BE frame against PREEMPT dispatches at 1 Gbit/s and no PREEMPT frame
  was late, so the case was not produced at the top level.
* Tape-out RAM path (the ``*_asap7`` tests): the wrappers' hold of the last read word is not
  exercised. With the hold removed from ``km_ram_1p_asap7`` or ``km_ram_1r1w_asap7`` (a copy
  outside ``rtl/``, read data straight from the macro), tb_be_loop_asap7, tb_tx_pause_asap7 and
  tb_rx_vl_asap7 still pass, so in these runs no user takes read data after the cycle that
  follows its read. A write-first fakeregfile (a read on the write's edge gets the new word)
  passes them too, though the descriptor macros see 18 such reads in tb_be_loop_asap7 (counted
  by hand): the tests neither show that the design needs the old-word assumption nor check it.
  Rows 1 and 2 of the VL counter macros (fakeram7_256x32, three deep) are written by the reset
  sweep but read in none of the three.
* The macro models' X mode (no ``+km_macro_random``) runs in no test: the project's simulations
  are two-state. The flight configuration is not simulated on the macro mapping, and not in
  ``lint_asap7``: Verilator -Wall on it (by hand) stops on SYNCASYNCNET for
  ``u_rst_core.u_sync.sync_out_q``, the buffer manager's asynchronous reset (km_buf_mgr line
  283) also used in a checker's ``disable iff`` (km_buf_cells_chk line 84); without the macro
  mapping flight lints clean, and slang passes both.
* tb_tx_tt_10g's case on the macro build passes (3.3 ns over 10,240 TT frames) but takes 70 s
  of CPU, so it is not in ``make test``; tb_tx_pause_asap7 (23 s) carries TT there instead.

Timing
------

* ``make synth`` and ``make synth CFG=bench`` under the port minimum delays and the sign-off
  gates, on the RTL of commit 02de47d: both pass, no negative slack at either corner. Flight WC
  setup +93.4 ps (a channel's transmit done entry into its queue-link RAM's write data), bench
  +118.5 ps (a frame-duration stage into the TT projection's end time); BC hold 0.0 ps after
  2,514 and 2,703 delay cells, -475.8 ps before them at the GMII transmit outputs. No wires, ideal clocks; the hold repair is done before placement, where the
  layout flow would do it after the clock tree, so the synthesis hold figures say little about
  the routed top.
* Unit layouts take 30 % of the cycle on each side of a unit-to-unit port, which does not add
  up across two units in the worst case, and a minimum of 30 ps in and 0 out from the clock at
  one of the unit's own flops, which assumes the top's tree balances the units' clocks; the
  unit-to-unit paths are timed in full only by the top's synthesis, without wires.
* The 20 % port budget is looser than the interface's own setup window at MII and GMII, in both
  directions (README, Place and route); the layouts are not timed against the standards'
  windows.

Weaknesses
----------

* Abort and requeue: tb_preempt_window_1g puts a decision on the cut frame's queue between its
  stream end and its done in 185 of 194 cuts (RC0-RC3 and BE, two 1G channels, a PREEMPT entry
  with no frame) and fails with the scheduler's hold tied off. At 10G that window is empty (the
  done 16-28 ns after the abort, the stream end 44 ns or more): tb_preempt_window_10g passes with
  the hold tied off. Not covered: a lower class decided ahead of the hidden or not yet stable
  queue (no frame waits in another queue during a trial), 100 Mbit/s, the flight configuration.
  The hold rests on the buffer hiding the queue from the cycle after the done, across two units;
  a tracked aborted frame whose done never came would hold that channel's lower frames.
* RC priority reaction: while the distributor's other work keeps three of the shaper's four
  output credits in use, a new frame waits to enter the shaper behind the releases of every
  level the shaper holds, a level-0 frame too (E in the MAC unit's priority rows).
* Receive unit, Checks and counters: the table lists the MAC error flag after ``unknown_vl``,
  ``addr_drop`` and the beat FIFO's ``no_buffer``, while the paragraph below it has a MAC error
  count only its MAC counter, as km_ing_check does; the table's order was not changed.
* The C model paces an RC VL by its BAG alone; the shaper sends at most one frame of a VL per
  pass (2 NUM_VL cycles, 4.1 us in flight). A case that offers one VL faster than that sees
  shaper drops the model does not expect (tb_chen_settle_flight's case is kept below that rate).
* File length: km_top.sv (638, with the shared VL table), km_buf_txq.sv (615, its done FIFO
  already in km_buf_txdone.sv; the registered class-full flags took it past 600) and
  km_buf_mgr.sv (610) have more lines that are neither blank nor comment (ports and instances
  included) than the house limit of about 600 lines of logic. Not split yet: the per-class
  counts and flags of km_buf_txq would go to a module of their own. km_host_commit.sv is split
  (518 and 242 in km_host_commit_seq.sv).
* unit_tt_sched seeds 18, 42, 58 (a PCF launched up to 26 ns before its earliest projected
  launch at 1 Gbit/s) and 32 (the scheduler idle 200 ns with a fitting head at 100 Mbit/s)
  failed on the projection overwriting ``line_free`` with ``line_now``; fixed in km_sch_proj
  (``units/sched.rst``). Seeds 25 and 47 then failed on the unit bench's guards, which left out
  the PCF span the specification brings every guard forward by, and 45 on its due check, which
  took the unrounded projection where the specification keeps it in whole ns rounded up; the
  bench now follows both rules. Seeds 1-60 pass on the fixed design with that bench (run once);
  18, 25, 32, 42, 45, 47 and 58 are in the suite. The bench's guard and lower-start checks
  still compare against the TT dispatch without the span, so a lower frame that pushes a PCF and
  makes a TT frame late is not flagged there; the bench never runs the SM role, so the next-IN
  count is not modelled.
* The tag repeats after four timeouts: a late answer is ignored only while fewer than four
  timeouts lie between its request and the answer (the host_tbus cover task reaches one taken
  after four). No owner is known to answer after TBUS_TIMEOUT; the buffer's VL words wait for
  the clear after reset, which the request stage keeps the bus shut for.
* tb_reset_tt_rc first failed on an RC frame cut before a RESERVE dispatch with no PREEMPT entry
  (the end recorded one projection after the fit lay 1 ns past the RESERVE free-by time); it
  passes since the scheduler cuts for a RESERVE guard only a frame that crossed a PREEMPT
  guard (the same fix as tb_commit_b).
* Table-bus request tag, reviewed after it was built (``design_review.rst``, Q1-Q6): the tag
  repeats after four timeouts, answers of two owners to one request carry one tag, a late answer
  in the cycle of the current one makes it time out, snooped copies of a table word and the
  reset of one side of the host's clock crossing with a request outstanding are not settled.
  None is fixed or tested.
* tb_commit_b failed on a 1,264-byte BE frame aborted with no PREEMPT entry due: the scheduler
  cut a lower frame for a RESERVE free-by time that had moved earlier after the frame started.
  Fixed in the scheduler (a cut for a RESERVE guard only once the frame has crossed a PREEMPT
  guard since its start); it passed on that fix with the earlier stimulus too. The fix leaves a
  weakness: a RESERVE frame may start late when its guard moves earlier after a lower frame
  started (listed below).
* tb_commit_load_flight failed on a ch1 ``tt_empty`` count one above the model's: the
  testbench stopped advancing the model at the counter readback while the block went on
  staging empty slots; the readback now allows the active tables' slots staged until each
  answer, and the test passes. The RESERVE frame 258.7 ns late of an earlier run was not
  reproduced on the design before this round's scheduler fix either, with the earlier
  stimulus; it is not explained.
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
  the frame reaches its queue's head (the block does not restart: it paces from the last release
  at the new BAG; tb_tx_bag_commit, a BAG change at a commit, passes); a TT frame counts against ``ref_limit`` until its start at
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
* ``km_sch_walk`` (found by reading, no test produces it): an entry of the cycle before a
  commit's target that is still waiting to be staged at the swap (held list full or a pop in
  flight since its staging time) is fetched again, as after a failed commit, from the new
  bank at the same index of the old cycle; the refetch rule cannot tell a swap from a commit
  that left while armed.
* ``km_tt_sched``: a lower frame that fitted its RESERVE guard at its start is not cut if the
  guard later moves earlier (a PCF counted in front of it, an entry of the other bank); the
  RESERVE frame can then start late by that move (counted ``tt_late``).
* Commit code 16: the LEAD minimum (bench 228 / 342 / 1,494 ns) leaves out ``PATH_LAT`` and a filled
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
  its FIFO fill stays under 4 entries (about 10, 15 and 160 cycles at XGMII, GMII, MII) behind
  the other adapter's frame, then that frame is dropped; on simultaneous starts the lower
  adapter wins; the XGMII receive FIFO read enable depends on its output word through the mux,
  a path not timed.
* ``km_phy_if``: after reset each transmit adapter needs about 100 ns (MII) for its flush
  handshake before it passes words.
* ``km_ingress``: a window closes on the first TT frame whose SFD time hits it, whatever the
  later verdict, so a corrupted first copy uses the window up; a window that comes due while all
  8 window registers are occupied waits, with no counter.
* ``km_redundancy``: during TRANSITION it applies either bank's rule to every descriptor
  (deliver-all if either bank sets it, the smaller SKEW_MAX), because the descriptor carries no
  bank; a redundant copy can be delivered for a VL that leaves deliver-all.
* Commit: the image walk takes about 7 core cycles per word (about 72 µs in flight with empty
  tables). The release of the retired bank waits for the buffer's settle pass and for the
  schedulers' old-bank TT entries (``units/host.rst``); no test holds an old-bank entry past
  TRANSITION, so the wait is shown only by the checker ``a_old_bank_kept``. Ingress windows and
  rule sets of the old bank are register copies, and the second receive adapter closes with
  TRANSITION; a TRANSITION shorter than the network delay plus a maximum frame at the slowest
  rate is not refused. A commit that stays armed without sync holds its swap until sync returns
  or its target passes (code 14).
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
* Area: ``make synth CFG=bench`` gave 423,308 standard cells and 50 macros after the RAM mapping
  (about 730,000 to 790,000 before it), against the goal of 300,000. What is left is logic; a
  hierarchical generic mapping per module is in ``units/ram.rst`` (bench cell estimate). Second
  attempt: km_crc32_64 and km_buf_wreng reduced, 5.0 % of the generic count; the flow then gives
  412,040 standard cells and 50 macros (59,770 µm² standard cells), WC setup slack on clk_core
  +173.2 ps, no negative slack at either corner. The goal is not met after two attempts. Cause:
  the logic itself. The largest left is km_sch_proj (17,569 generic cells per channel, about 80
  adds and compares of 40 bits, each needed in the cycle it runs; sharing one datapath across
  the queue heads would change the decision timing), then km_buf_rdeng, km_sch_held and
  km_ing_win; 35,718 of the flow's cells are BUFx2 from its speed-oriented mapping script (a
  flow setting, not tried). About 112,000 more cells would have to go.
* Shared VL table (``design_review.rst`` V3, V5): ``vlt_old_busy`` is combinational over the
  cycle's s0 lookups, a path from the ingress through the table into the commit's release and
  the host's table-bus grant that is not timed on its own; the answers carry no sequence
  number, so a push into a full request or result FIFO would shift the answer pairing on that
  channel until reset. No legal input reaches it by the review's model (sops at least 8 cycles
  apart sustained, bursts of 2 to 3 two cycles apart from the PHY start wait); the margin rests
  on PHY constants nothing ties to this unit. No test produces the start-wait burst: the
  testbench feeds one frame at a time per channel (tb_vlt_runts gets lookups 19 cycles apart at
  the closest).
* Settle bound: SETTLE_MAX (and the code-16 LEAD term built on it) assumes at most one TT pop in
  flight per channel. unit_buf_mgr_overrate, with pops at 30-100 % a cycle and two in flight,
  runs with ``a_settle_cycles`` off and MEASURES the longest settle: 33 cycles against
  SETTLE_MAX 19 (seed 5), with every phase run and every other check passing. The commit check does
  not bound the spacing of dispatch entries; tb_tt_dense_commit (entries 3 ns apart, most of them
  misses, across commits) passes with settles of at most 15 cycles and every TT frame inside
  16 ns, as the scheduler keeps one pop in flight.
* Free-list pop demand (0.835 a cycle by the plan) is not measured: tb_pool_pop_rate reaches it
  only in bursts, as the line drain limits the host writers.
