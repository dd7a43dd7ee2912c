Design review
=============

The plan was reviewed before design work by reviewers who had no part in it, working concrete
cases through it. Each finding below holds against the plan's own numbers; the fix is in the
plan and in ``spec.rst``. Severity: C critical, M major, m minor. "Covered by" names the test or
run that exercises the case; "none yet" means no such test exists today (listed in
``known_issues.rst``).

.. list-table::
   :header-rows: 1
   :widths: 5 4 40 35 16

   * - id
     - sev
     - failing case
     - fix
     - covered by
   * - T1
     - C
     - A held TT frame sits in the PHY FIFO when sync is lost: no launch step, the port idles for
       ever; after a rate change the new adapter sees stale steps and releases frames early.
     - Exactly one launch event per held frame at dispatch − LAUNCH_COMP, sync or not; launch
       counts per adapter, counting only frames routed to it.
     - unit_tt_sched (one launch step per held frame on its adapter, also after sync_ok drops),
       tb_sync_loss_launch (held frames leave once at dispatch across a sync loss; no early
       release after rate changes)
   * - T2
     - C
     - Line-end projection from now + idle latency runs 32 ns or more early with a full FIFO or
       after a held frame, so a guard-admitted BE frame makes the next TT late.
     - Projected start = max(line_free, now + FIFO fill × word time + latency); held frames set
       line_free from their dispatch time; IFG exactly 12 at 1G/100M.
     - tb_tx_tt_10g, tb_tx_tt_1g (reservation under full RC and BE load), tb_tx_modes, unit_tt_sched
   * - T3
     - C
     - Release "BAG after the last release" with a 4.1 µs sweep stretches BAG 1 ms to 1,003.5 µs:
       unbounded backlog, jitter bound broken.
     - Eligibility = max(previous eligibility + BAG, arrival at head).
     - tb_rc_jitter (no backlog growth at BAG)
   * - T4
     - C
     - PCF due at 1,000 ns and TT at 1,100 ns both behind a BE frame; TT pushed first leaves early
       and the PCF late with a wrong transparent clock.
     - Held frames pushed in dispatch-time order; TT first only on equal times.
     - unit_tt_sched (dispatch order, TT before PCF only on equal times), tb_pcf_tt_order (PCF
       and RESERVE slots 100-800 ns apart under RC and BE load, both orders and equal times)
   * - T5
     - C
     - Channel mask read at admission and again at release under a new bank: cells freed while
       another channel still reads them, or leaked; TT rings of a removed VL never drain.
     - Frame bound at admission (class, mask, priority, refcount); sweep flushes TT ring entries
       a channel no longer dispatches after a switch.
     - unit_buf_mgr (binding at admission, TT ring sweep after a swap), tb_commit
   * - T6
     - C
     - Commit armed 5 µs before its target: a 100 Mbit/s frame runs 103 µs past the boundary;
       entry 0 of the target cycle was prefetched from the old bank.
     - COMMIT_LEAD minimum; refetch on arming.
     - tb_commit (late commits refused), tb_commit_early
   * - T7
     - M
     - A straddling old-rate frame keeps the MAC on the old FIFO; the offset-0 TT frame of the
       new rate cannot be pre-staged.
     - Rate mux switches at a frame boundary; the old adapter drains its own FIFO.
     - tb_tx_rate (failed on two BE copies lost uncounted; fixed, passes), tb_commit (rate changes)
   * - T8
     - M
     - A 1,518-byte frame at 1 Gbit/s never fits 9.3 µs gaps (blocked for ever) or is aborted
       every cycle.
     - HOL_TIMEOUT drop, counted; an aborted frame restarts only under the reservation rule.
     - tb_tx_modes, tb_tx_hol (failed on one TT frame 27 ns late; fixed, passes), unit_tt_sched
   * - T9
     - M
     - PAUSE on one channel fills the shared BE pool and blocks BE on the other; one VL fills the
       RC pool; one stalled ring drops the VL everywhere.
     - Per-channel reference limits per class, per-VL RC depth; drop for that channel or VL only.
     - unit_buf_mgr (per-channel reference limits, full TT ring), tb_tx_pause
   * - T10
     - m
     - Sweep order does not give same-time ties to the lower index.
     - Pass judges against its start time: ties leave in ascending VL index.
     - tb_rc_prio
   * - S1
     - C
     - A frame sent late in cycle N−1 arrives in N; the new bank has no window there: dropped.
     - Old-bank windows past the boundary stay open; either bank accepts during TRANSITION.
     - tb_commit (frames sent before a boundary accepted in the old window after it)
   * - S2
     - C
     - No minimum lead between arming and target (as T6).
     - COMMIT_LEAD.
     - tb_commit, tb_commit_early
   * - S3
     - M
     - Corrections added to an undrained pending offset are counted twice: slow settling.
     - Sync pending term overwritten by each measurement; host term separate.
     - tb_sync_sc, unit_sync_engine
   * - S4
     - M
     - Commit armed for cycle 3, then integration loads cycle 1,000,000: shadow locked for ever.
     - Wrap-safe cycle compares; a cycle load while armed re-checks COMMIT_LEAD (late error).
     - tb_commit_cycle_load (integration on a far cycle number while armed: code 11)
   * - S5
     - M
     - Three SMs at startup: 6 CA echoes in a 4-entry permanence queue; the inverted one is lost.
     - One PCF per channel and type, 3 × NUM_CH entries.
     - unit_sync_engine (one PCF per channel and type, six entries under bursts), tb_pcf_order
   * - S6
     - M
     - Integration steps time_ns; queued PCFs keep pre-step stamps and restart the node.
     - time_ns never stepped; integration sets the cycle origin.
     - unit_sync_engine (origin set, time never stepped), tb_sync_sc
   * - S7
     - M
     - Integrating on cycle 13 with CC_LOG2 = 3 needs a multiply for cc_start.
     - cc_start valid at the first communication-cycle boundary after integration.
     - tb_sync_cc_start (integration on cycle 13, CC_LOG2 3)
   * - S8
     - M
     - Static PHY delays differ by rate: transparent clock off after a rate change.
     - Send and receive delays per port and rate.
     - unit_sync_engine (delays of the rate each PCF came at), tb_pcf_order
   * - S9
     - M
     - Two SMs with equal timeouts form two cliques 12.3 µs apart.
     - Earliest CS restarts CSO; per-SM timeouts; ≥ threshold.
     - unit_sync_engine (a foreign earlier CS restarts CSO)
   * - S10
     - M
     - PCFs routed on Ethertype alone: foreign domain restarts nodes; host 0x891D frames eaten;
       tc > MAX_TX_DELAY.
     - Full PCF acceptance checks; writer refuses 0x891D and the PCF destination.
     - unit_sync_engine (acceptance checks), tb_pcf_order (bad PCFs, host 0x891D and PCF destination
       refused), unit_buf_mgr
   * - R1
     - C
     - As S1; a frame for a VL the armed bank adds is dropped at the writer.
     - While armed the writer admits a frame valid under either bank.
     - unit_buf_mgr (admission under either bank while armed), tb_commit
   * - R2
     - C
     - Receive state without a fresh state rejects a re-used index, a new VL, a reset receiver or
       a restarted sender for up to ~100 frames.
     - State tagged by VL ID; fresh after reset or mismatch; SKEW_MAX and SN 0 rules.
     - tb_rx_sn (SN 0 restart, re-used VL index), tb_rx_vl, tb_commit
   * - R3
     - C
     - The retired bank becomes writable while a frame stamped before the boundary is judged
       from it.
     - Retired bank locked until TRANSITION passed and no old-bank operation pending.
     - tb_commit (retired bank locked until TRANSITION)
   * - R4
     - M
     - As T6.
     - COMMIT_LEAD.
     - tb_commit, tb_commit_early
   * - R5
     - M
     - One counter RAM gets 18–21 events per 16.8 slots at line rate; host reads starve.
     - Port counters in flops, VL counters in RAM, guaranteed host slot.
     - tb_stats_load (bench, two channels), tb_stats_load_flight (three channels)
   * - R6
     - M
     - "Time since last ≥ BAG − tol" passes a babbler at 1.96× its rate; one window accepts
       three frames.
     - GCRA per VL and channel; a window closes on its frame.
     - tb_rx_babble (GCRA, one frame per window)
   * - R7
     - M
     - Three copies see 24 free cells at sop, allocate interleaved, all run dry.
     - Reserve a maximum frame at sop, one reservation per cycle; return at eop.
     - unit_buf_mgr (reservation at sop, refusal when a pool lacks a maximum frame), tb_rx_err
       (no_buffer)
   * - R8
     - M
     - Back-to-back minimum TT frames at 10G with ±135 ns windows need 5 open windows.
     - 8 window registers; the commit check rejects images that need more.
     - tb_rx_win8 (12 back-to-back minimum TT frames into ±135 ns windows, 8 open at once; an image
       needing a 9th window refused with code 8)
   * - R9
     - M
     - 65-byte frames on all flight ports need 1.01 SRAM accesses per cycle.
     - Two SRAM banks by word parity.
     - unit_buf_mgr (minimum frames back to back on every client; reader rate measured)
   * - R10
     - M
     - An RC-VL diagnostic frame through the BE writer has no SN or shaping.
     - RC-VL diagnostic frame through the RC writer.
     - unit_buf_mgr (diagnostic frame through the RC writer)
   * - R11
     - m
     - MFS checked before SN and FCS: frames reach MFS + 5 on the wire.
     - MFS covers destination through FCS; writer checks length + SN + FCS.
     - unit_buf_mgr (length + SN + FCS against MFS), tb_rx_err (mfs_drop)

Second review
-------------

A second reading of the plan against the requirements gave six more cases (nothing was run for
them then). Each held for the plan; the fix is in the design and the specification now.

.. list-table::
   :header-rows: 1
   :widths: 5 4 40 35 16

   * - id
     - sev
     - failing case
     - fix
     - covered by
   * - N1
     - C
     - 40-bit wrap-safe compares are right only up to 549.8 s apart. An RC VL silent for 600 s:
       its stored policing time reads as 500 s in the future, so every frame is dropped as a BAG
       violation for about 500 s; the redundancy deadlines alias the same way (a late copy
       dropped as redundant, an SN 0 restart dropped). The shaper already cleared an idle VL's
       pacing state once passed.
     - A background sweep marks a stored per-VL time expired once it is 2^38 ns (275 s) past;
       an expired time compares as past (ingress policing base, both redundancy deadlines).
     - unit_ing_check (600 s in 200 s steps, 2,048 frames at random sweep phases),
       unit_redundancy (both 600 s cases, sweep race)
   * - N2
     - C
     - A commit changes a VL's BAG from 128 ms to 1 ms: the stored TAT already holds the old
       BAG, so the frames of the next 126 ms are dropped as BAG violations.
     - Policing stores a base B without the BAG: pass if t + JITTER_TOL >= B + BAG of the rule
       set being checked (either bank during TRANSITION); B = max(t, B + BAG of the set that
       passed).
     - unit_ing_check (128 ms to 1 ms and back), tb_rx_bag_commit (scaled BAGs, no drop)
   * - N3
     - M
     - A PHY clock stops mid-frame: the adapter FIFO fills, the MAC stalls before its eop, the
       rate mux never sees a frame boundary, the port hangs until a full reset (here COMMIT_DONE
       follows TRANSITION, so other commits went on; the port did not).
     - A clock monitor per PHY clock (dead after 256 ns without an edge); a dead transmit
       adapter takes and drops the MAC's words, the mux can switch, and the adapter is flushed
       when its clock returns; a dead receive adapter ends its open frame with an error.
     - tb_phy_dead_tx (also a TT frame staged for the new bank leaves at its new rate),
       tb_phy_dead_rx
   * - N4
     - C
     - A TT VL moves from channel 0 to channel 1 at a commit; its frame written after the last
       old dispatch is bound to channel 0 and flushed at the boundary, and channel 1's slot goes
       out empty. A change of class from TT to RC loses the frame likewise.
     - A settle per VL (km_buf_settle), triggered by the new bank's first pops and a pass after
       the swap: a frame not started on any channel is copied to the new bank's channels or
       moved to RC; only leftover copies of started frames are flushed.
     - tb_tt_move, unit_buf_mgr, unit_buf_mgr_flight (commit phase, settle round robin)
   * - N5
     - M
     - Both ends of a 10 Gbit/s link change to 1 Gbit/s at a boundary; the last old-rate frame
       is still on 100 m of cable when the receive mux has switched to GMII: lost, uncounted.
     - For TRANSITION after a rate-changing swap the old receive adapter stays open; the mux
       takes whole frames from either adapter, each with its own rate constants.
     - tb_rx_rate_cable (500 ns of cable), tb_rx_rate_cable0
   * - N6
     - M
     - An SM at 1 Gbit/s with 20 µs integration cycles: a PCF guard lets only one 1,518-byte RC
       frame out per cycle; ten RC VLs eligible together see 180.7 µs of jitter against a
       163 µs bound.
     - PCFs are not guarded: a PCF launches at the later of its slot and the projected line-free
       time and adds the wait to its transparent clock; RESERVE and PREEMPT guards count the
       line time of every PCF before them.
     - tb_pcf_rc_jitter, tb_pcf_tt_order (also the next IN counted before its slot is handed
       over), tb_sm_dispatch, unit_tt_sched, formal_sva_sch_held and ``make formal`` (sch_held)

Integration on the best IN
--------------------------

The change from integrating on the first released IN to the best one (``units/sync.rst``,
Integration) was reviewed before it was built, with ic_dur 20 µs, expected_pit 5 µs, precision
100 ns. Each row is built as fixed unless it says otherwise.

.. list-table::
   :header-rows: 1
   :widths: 5 4 40 35 16

   * - id
     - sev
     - failing case
     - fix
     - covered by
   * - I1
     - C
     - A window sized for the expected lead (1 µs) and a faulty master 3 µs early: the window
       closes before the good IN, the node integrates on the faulty one, clique detection
       restarts it and the next first IN is the faulty one again, for ever (any lead in
       [W, ic_dur − expected_pit)).
     - W may span the whole cycle, ``ic_dur − precision − 64``; the origin is then caught up by
       at most one cycle (``now − start >= ic_dur``: start += ic_dur, ic += 1). After an async
       clique restart the next window is always the bound (a sync clique restart, sources lost,
       keeps INT_WINDOW so the node rejoins on the first cycle back).
     - tb_sync_clique (async clique restart, then integration in the whole-cycle window),
       tb_sync_faulty_* (a faulty SM 100 ns early or late, INT_WINDOW 200 ns, either channel, ±100
       ppm)
   * - I2
     - C
     - A faulty compression master claiming 0xFFFFFFFF, 2 µs late, wins the window over the good
       one with 3 bits and captures the node; membership before priority in the slot also lets
       a lying low-priority master displace a good high-priority one.
     - MEMB_IGNORE masks bits of no configured SM before every count. A plausible lie (more
       configured bits than the good source) is outside the fault hypothesis, stated in the
       specification and listed as a known limit.
     - tb_sync_prio_degraded (membership before priority); the lying master: none (a limit, known
       issues)
   * - I3
     - M
     - W = 0 integrated on a stale candidate (the window end raced the popcount pipeline); an IN
       released in the last 6 ns of a window was still in the pipeline when it closed.
     - The count is made at acceptance and rides with the PCF; the window is judged at the
       comparison stage, a fixed delay after release, so an IN released inside the window is
       compared before it closes. W = 0 integrates on the first candidate.
     - tb_sync_sc, tb_sm_dispatch (INT_WINDOW 0), tb_sync_faulty_* (200 ns)
   * - I4
     - M
     - Window state survived a disable, a role change or any exit, so re-entry integrated at
       once on a stale point 50 cycles back; a 0-bit IN opened a window with no candidate.
     - Window cleared on reset, disable, role change, integration, CA start and any exit from
       the integrating states; only an IN with a counted bit opens it. Assertion
       ``a_window_state``.
     - ``a_window_state`` in every run; tb_sync_loss_launch (restart and rejoin)
   * - I5
     - M
     - SM: the listen timeout or a CA echo during an open window sent a CS into a running
       cluster, or integrated twice with a step between cliques.
     - An open window takes precedence: CS and CA are dropped and timeouts ignored until it
       closes in integration. Assertion ``a_window_no_uns``.
     - ``a_window_no_uns`` in every run; tb_sync_cold_sm
   * - I6
     - M
     - W above the bound: the origin is more than a cycle old and the time base misses a cycle
       end; the bound spans three registers written separately.
     - W = min(INT_WINDOW, bound), registered from the registers (SYNC_CFG.WINDOW_CLAMPED
       reports it), plus the catch-up of I1.
     - tb_sync_clique (catch-up); the clamp itself: none yet
   * - I7
     - M
     - A faulty master 150 ns early with 1 bit is async; with async_threshold 1 the node
       restarts on three cycles in four.
     - Documented: async_threshold above half the configured SMs; SYNC_CFG.ASYNC_MINORITY
       flags a lower one (information: the register reset values fail it).
     - none (documentation and a SYNC_CFG bit)
   * - I8
     - m
     - Restricting candidates to one integration cycle rejects the good IN of cycle n + 1 after
       a faulty late IN of cycle n.
     - No restriction: candidates are compared by key only; the origin takes the candidate's
       own cycle number.
     - tb_sync_faulty_late_*
   * - I9
     - m
     - Integration kept the earlier IN on equal counts while the slot used priority: the first
       correction jumped 50 ns; simultaneous releases were undefined.
     - One key, {membership count, sync priority}, for the queue, the window and the slot; on
       equal keys the earlier release stays. The queue releases one PCF per cycle, so release
       order is total.
     - tb_sync_sel_member, tb_sync_prio_degraded, formal_sync_perm (queue key)
   * - I10
     - m
     - SM at the bound: integration leaves 164 ns before its next dispatch, inside the PCF
       guard.
     - Not changed. The catch-up makes the IN of the cycle integrated into a passed dispatch
       (not sent) whenever max_tx_delay >= precision + 64; below that it can be due less than
       LEAD ahead. Listed in known issues.
     - none (known issues)

Media reservation with free-by times
------------------------------------

The change of the dispatch entry to four words with host-computed free-by times for the next
RESERVE and PREEMPT dispatches (``units/sched.rst``) was reviewed before it was built, at all
three rates. Each row is built as fixed unless it says otherwise.

.. list-table::
   :header-rows: 1
   :widths: 5 4 40 35 16

   * - id
     - sev
     - failing case
     - fix
     - covered by
   * - G1
     - C
     - Guard from the next RESERVE offset only (10G, lead 1.3 µs, 64-byte SHUFFLE frames at
       0.50 to 0.78 µs, RESERVE at 0.85 µs): a 1,514-byte BE frame ending at 0.844 µs crosses
       all five SHUFFLE dispatches; they go back to back and the RESERVE frame leaves 330 ns
       late. Same for PREEMPT (1G: 11.1 µs) and a RESERVE first in the next cycle (100M: 6.1 µs).
     - Words 2 and 3 are host-computed free-by times
       ``H[k] = max(off[k], H[k+1] − d[k])`` (``units/sched.rst``); the guards take the
       earliest over the held list, the pending pop and the walk's entry. The commit check
       (code 15) proves the chain with minimum frames only, as the VL table follows the
       dispatch tables in the image (``known_issues.rst``).
     - tb_tx_resv_hole, tb_tx_resv_mix_10g, tb_tx_resv_mix_1g, tb_tx_resv_mix_100m (no lower
       frame across a reservation), tb_tx_free_by_check (code 15)
   * - G2
     - C
     - The walk holds target-cycle entries from the old bank when the commit arms. Fetched, not
       staged: already fetched again from the armed bank on arm. Staged: possible when
       COMMIT_LEAD is not above LEAD (and with LEAD above the cycle length at 100M).
     - Code 16 also when ``COMMIT_LEAD <= LEAD + 64 ns``: at arming no target-cycle entry is
       staged, whatever the cycle length.
     - tb_tx_lead_commit (COMMIT_LEAD 60 ns above LEAD refused); an arm with an entry of the
       target cycle already staged is not produced by any test
   * - G3
     - m
     - The lead rule used the 1,518-byte frame without pad or decision time: LEAD = 123,200 ns
       passed at 100M though the guard needs 123,692.
     - Code 16 when ``LEAD <=`` (MAX_FRAME + 8 + 12 + 8 pad) byte times + 12 ns: 1,249 /
       12,380 / 123,692 ns. MAX_FRAME is the transmit MAC's limit (tag included).
       Replaced: with free-by guards the walk's entry carries the free-by time of every later
       entry, so no lower-frame guard depends on LEAD, and the rule forced LEAD above 100 µs
       cycles at 100M. Code 16 now takes LEAD below the pipeline minimum (126 / 240 / 1,392 ns; now 228 / 342 / 1,494)
       or at or above the cycle length (``units/sched.rst``).
     - tb_tx_lead_short, tb_tx_lead_edge, tb_tx_lead_edge_1g, tb_tx_lead_cycle,
       tb_tx_lead_commit, tb_tx_lead_100m (130 µs accepted in a 400 µs cycle)

Settle review
-------------

A review of the commit settle, made after the settle was first built and judged on its plan
text, gave eight cases. Each was then checked against the built RTL: some hold there already
(shown by a worked case against the code), the others are fixed. T is the target's start, v a
TT VL that moves from ch0 to ch1, F a frame of v not started.

.. list-table::
   :header-rows: 1
   :widths: 5 4 40 35 16

   * - id
     - sev
     - failing case
     - fix, or why none
     - covered by
   * - B1
     - C
     - A failure or target move inside LEAD of T: the scheduler has already staged the new
       bank's first dispatches and a pre-swap settle has marked or appended F; the undo cannot
       give back what was staged, so old-bank entries miss cycle N, or a narrowed VL's copy
       is gone from one channel.
     - Point of no return at T − LEAD − 128 ns (host section): COMMIT_STATUS.FROZEN, then
       COMMIT_CYCLE, IC_DUR and CC_LOG2 writes answer ERR and the swap lands on T whatever
       sync does; go or no-go (code 11, 13, 14) is taken at the point. Only a ``cc_num`` jump
       can still end the commit.
     - tb_commit_move_lead, tb_commit_recheck_lead, tb_commit_cc_len: the write at T − 1 µs
       answers ERR and the swap lands on T; they fail, as their expectations predate the rule
       (``known_issues.rst``). Assertions ``a_frozen_*`` in km_host_commit_chk
   * - B2
     - C
     - Stale moved marks left in the RAM alias the 2-bit epoch four failures later: F is
       skipped on ch0 and has no ch1 copy.
     - Already in the RTL: any settle, the undo pass's included, writes a kept entry's stale
       mark back cleared (SA_KEEP_CLR), and the undo pass visits every VL, so no mark outlives
       its pass. Now asserted: no stale mark written back, at most two epoch steps per pass.
     - tb_commit_load (moves and failures outside LEAD), ``a_no_stale_kept``,
       ``a_steps_per_pass`` in km_buf_settle_chk
   * - B3
     - C
     - Copy marks left after a swap turn stale at the next arming; its first settle releases
       F's only copy.
     - Already in the RTL: the post-swap pass visits every VL (no done bits) and its settles
       clear every kept mark, and the next arming waits for COMMIT_DONE, which waits for the
       pass. A triggered settle keeps its marks but the pass's settle of the VL follows. Now
       asserted.
     - tb_commit, tb_commit_b, tb_commit_swap_pop, ``a_pass_clears``
   * - B4
     - C
     - A swap and an epoch step in one cycle: the post-swap pass runs at e + 1 and removes
       the new copies.
     - B1 removes the overlap: no failure after the point of no return, no swap before it.
       Asserted.
     - ``a_swap_no_step``, ``a_frozen_*``
   * - B5
     - M
     - Arming or a move waits for ``settle_busy`` with no deadline, and completes inside
       LEAD or after T.
     - Already in the RTL for arming: the lead is checked when the wait ends, against the
       tracker then (late error). A move still waiting at the point of no return now fails
       there (code 11). The pass bound (128 + 13 NUM_VL cycles) is in the buffer section.
     - tb_commit_load (moves while a pass runs), ``a_epoch_between_passes``
   * - B6
     - C if reachable
     - An append refused on a full ring during a transition loses F.
     - Not reachable: rings are per VL, and a channel receiving appends holds only this
       epoch's copies of the VL's own unstarted frames, at most TT_RING (buffer section). The
       ``ref_limit`` refusal stays a counted drop, the specification's limit.
     - tb_commit_ref_limit (``ref_limit`` refusal counted)
   * - B7
     - m
     - A failure inside a running undo pass: continue or restart unstated.
     - Already in the RTL: every swap and epoch step restarts the pass from VL 0.
     - tb_commit_load
   * - B8
     - m
     - ``settle_busy`` lags the epoch step, letting more steps into one pass.
     - Already in the RTL: ``settle_busy`` includes the step's own cycle, and km_host_commit and
       the buffer share the core clock. Asserted.
     - ``a_steps_per_pass``, ``a_epoch_between_passes``

RAM mapping
-----------

The RAM mapping plan for ASAP7 (``units/ram.rst``) was reviewed before any of it was built.
Its fixes are in the plan, not yet in the RTL, so every test below is planned. Flight
figures unless marked.

.. list-table::
   :header-rows: 1
   :widths: 5 4 40 35 16

   * - id
     - sev
     - failing case
     - fix, or why none
     - covered by
   * - M1
     - C
     - A lookup queued at the shared VL table with transition = 1 is read after TRANSITION
       ends and the retired bank unlocks; a table write lands first, and a TT frame is judged
       on a rule set neither bank held (the same after a direct BANK write).
     - ``vlt_old_busy`` (a queued or in-slot request with transition = 1 or a stale active
       bank) holds done in km_host_commit, and after a BANK write holds shadow VL writes; at
       most VLT_LAT cycles.
     - planned: tb_vlt_unlock (lookup queued at the end of TRANSITION, shadow write the cycle
       after; the same after a BANK write), an assertion in km_host_commit_chk
   * - M2
     - M
     - Free-list pops at one per 2 cycles, fewer after TX link reads, against 0.835 a cycle:
       two cells per minimum frame on three receivers and three host writers; the spare FIFO
       empties in about 24 cycles and host writers wait.
     - Two free lists, each head registered, popped alternately: one pop a cycle with 2-cycle
       loops; splices join the shorter list; host writers' wait stated, RX writers never wait
       (asserted).
     - planned: tb_buf_min_frames (65-byte host frames at one beat a cycle on three writers,
       10G minimum frames on three receivers)
   * - M3
     - –
     - A splice while a pop is pending leaves a cell both handed out and on the list.
     - Not a fault: the splice is a tail append, writing only ``link[tail]`` and the tail; a
       list pops only with two cells, so the popped cell is not the tail, and the head loads
       only from the pop. Asserted.
     - planned: an assertion in km_buf_cells_chk (no link write to a pending pop's cell)
   * - M4
     - M
     - Release budget without frees: six frees at minimum frames hold the pipe 4 cycles each,
       27 of 33.6 cycles, 35.4 to 36.6 in a post-swap pass with adds.
     - The splice goes to a two-entry queue and the pipe goes on: a free costs 2 cycles; 24.6
       of 33.6.
     - planned: tb_buf_release_load (minimum frames, every release a free, during a post-swap
       pass)
   * - M5
     - M
     - A settle grows to 14 to 20 cycles; a triggered pop waits NUM_CH + 1 settles (160 ns)
       against the 126 ns code-16 LEAD minimum; an nb pop in a commit makes the TT frame 50 ns
       or more late.
     - SETTLE_MAX = 17 + NUM_CH, asserted per settle; the code-16 minimum counts
       (NUM_CH + 1) × SETTLE_MAX: flight 274 / 388 / 1,540 ns, bench 228 / 342 / 1,494 ns.
     - planned: tb_commit_lead_min (LEAD at the new minimum, nb pop triggered while armed,
       start within 16 ns), the bound in km_buf_settle_chk
   * - M6
     - C
     - km_fifo_sync: a push bypasses into the output stage while a storage read is in flight
       and lands beside or over the older word; the checker sees no fault.
     - Bypass only with no unread word in the storage, and into the stage entry behind the
       word in flight (no bypass at all during a read would leave ``head`` empty for a cycle
       after a push and pop in that cycle); the checker compares every popped word with a
       reference queue.
     - the order check at every instance in every run; planned: unit_fifo_sync (random push
       and pop on fixed seeds, pushes during a refill)
   * - M7
     - M
     - Under a fold a read and a write of one row meet often (a pop of cell 4r+1, a link write
       to 4r+2); the platform states no behaviour, and its fakeregfile Verilog model does not
       match the LEF pins.
     - A one-row write buffer in each folded instance: the macro never sees a read and write
       of one row in a cycle; reads take the buffered bits. Asserted and covered.
     - planned: unit_ram_1r1w_fold (same-row other-slot and same-slot accesses against the
       flop model), tb_be_loop_asap7 (the model gives X on a collision)
   * - M8
     - m
     - Two-entry result FIFO: with 2-word frames at s0 = t, t + 3, t + 6, the third result
       lands on the edge the first is popped.
     - Three entries.
     - planned: tb_vlt_burst (2-word frames after a start wait on every channel), the no-push-
       when-full assertion
   * - M9
     - m
     - Sops 2 cycles apart after a start wait fill the slots from 13 to 23: the JIT read-back
       waits 11 cycles, not 3 × NUM_CH = 9, ack at 13.
     - Bound 4 × NUM_CH − 1 (bench 7), ack below TBUS_TIMEOUT (16) asserted; premise text
       corrected.
     - planned: tb_vlt_burst with JIT reads during the burst
   * - M10
     - m
     - The commit walk's 72 µs rises by up to 11 cycles on each of 1,024 JIT words.
     - Walk figure up to 95 µs flight, about 6 µs bench, for ``units/host.rst``.
     - planned: tb_commit, walk time measured against the figure (bench)
   * - M11
     - m
     - The single-port mappings are not the rule's least area: TX queue links, VL counters,
       BAG and depth are smaller on folded regfiles (about 7,630 µm² in flight, 727 in bench).
     - km_ram_1p may tile onto fakeregfile under the same rule; tables and totals corrected
       (391 macros, 291,488 µm²; bench 47, 24,664 µm²).
     - planned: ``make synth`` macro count and area against the plan's table
   * - M12
     - m
     - Release forwarding distance unstated: a forward moved to s2 misses a release of the
       same descriptor issued 2 cycles earlier, and the frame never frees.
     - Stated: s1 compares with the previous cycle's write-back and registers the word into
       s2; no other write-back comes between.
     - planned: a cover of one descriptor released twice 2 cycles apart, in
       tb_buf_release_load
   * - M13
     - m
     - Stale figures: 13 cycles per settle, about 100 ns, pass times; the retire lag's mirror
       in km_host_imgchk; the time-base diagram said to show one add (it shows two of three).
     - Figures recomputed with SETTLE_MAX (passes 2.7 / 41 µs); the lag stays 128 ns (SFD to
       compare 40 to 50 ns, 12 ns more); the diagram gets its third part.
     - planned: the km_buf_settle_chk bound in every run; documents with the RTL

Table-bus request tag
---------------------

The one-hot request tag on the table bus (``req.vld`` and ``ack`` carry the tag; the master
rotates it after a timeout) was built before this review; the review worked cases through the
specification's text only. Each case was then worked through the RTL (status column below); none
needed an RTL change. The formal task ``formal_host_tbus.prove_late`` covers the case the tag was
built for (a late answer with fewer than four timeouts since its request).

.. list-table::
   :header-rows: 1
   :widths: 6 6 44 26 18

   * - id
     - sev
     - failing case
     - fix or reason
     - covered by
   * - Q1
     - C
     - The tag repeats after four timeouts: an owner still busy after four timed-out requests
       (about 72 cycles of queued host requests) answers with the tag of a later request, which
       takes that answer as its own.
     - Not a fault of the block: the tag comes round only for an owner that answers more than
       four timeouts (4 × 17 cycles) late. Every word the request stage sends has one owner,
       answering in a fixed few cycles (``units/host.rst``, table bus), so no request times out.
       The master's own limit stays; the bound (TBUS_TIMEOUT − 1) is asserted at the block.
     - ``km_host_if_chk`` a_answer_bound in every top-level test; formal_host_tbus.cover
       (c_late_ack_past_limit) shows the master's limit
   * - Q2
     - C
     - The tag rotates only on a timeout, so two answers to one request from two owners (an
       address decoded by both) carry one tag: the OR of acks matches and the OR of data is
       taken; a second answer arriving later ends the next request.
     - Not a fault of the block: no word has two owners (owner table in ``units/host.rst``;
       snooping units never answer). A second answer in a later cycle is asserted against;
       two in one cycle cannot be told apart on the OR-ed bus and rest on the decode.
     - ``km_host_if_chk`` a_one_answer in every top-level test
   * - Q3
     - M
     - A late answer in the cycle the current owner answers ORs two tags into an ack that
       matches none: the current request times out although its write landed.
     - Not a fault of the block: a late answer comes only after a timeout, and none occurs (Q1).
       With a contract-breaking owner the master behaves as stated (``units/host.rst``).
     - ``km_host_if_chk`` a_answer_bound; formal_host_tbus.cover (c_late_ack_collision)
   * - Q4
     - C
     - A table word that another unit copies by snooping the write could diverge from its
       owner's word when the owner refuses or times out; the commit CRC reads the owner's.
     - Not a fault: the snooping units (ingress, redundancy, shaper, diagnosis) take the write
       in its request cycle, into the shadow bank as the owner does; the range checks and the
       lock refuse a word before the bus for owner and snoopers alike; owners refuse no word
       that reaches them and do not time out (Q1); no bank change falls between a write's
       request and its answer.
     - reasoning on the RTL (``units/host.rst``, table bus); a_answer_bound
   * - Q5
     - C
     - A reset of one side of the host's clock crossing while a request is outstanding: the
       response FIFO's pointers restart on one side only, and answers shift by one.
     - Not a fault of the block: km_top asserts both resets together (one reset, a
       ``km_rst_sync`` per clock, asynchronous assert), clearing both FIFO sides, the master and
       every owner at once; the release order does not matter (``units/host.rst``). Stated as
       km_host_if's rule.
     - reasoning on the RTL; formal_host_tbus (core reset at any time)
   * - Q6
     - m
     - Unstated: the host's answer to a timeout (ERR), an ack on the timeout cycle, a commit
       image read that times out, reads with side effects (READ_CLEAR) on a timeout.
     - Stated in ``units/host.rst`` (table bus): ERR with zero data, code 9 for an image read,
       an ack in the last wait cycle is the answer, a READ_CLEAR read does not time out.
     - formal_host_tbus.prove (a_result: ERR data and timeout) and .cover (c_ack_last)

Shared receive VL table, as built
---------------------------------

Reviewed after it was built, against the plan (``units/ram.rst``) and the requirements, by
working cases through the RTL cycle by cycle and with small cycle models of the request FIFO,
slots, result FIFO and JIT wait (Python, not committed); no simulation was run for the review.
No fault reachable from legal input was found.

.. list-table::
   :header-rows: 1
   :widths: 6 6 44 26 18

   * - id
     - sev
     - case
     - finding
     - status
   * - V1
     - m
     - The old bank's RAM is read only for a request with ``transition`` set (the plan reads
       both in every slot).
     - Sound: outside TRANSITION the old side's valid is forced low and none of its fields are
       used; reading the unlocked shadow while the host writes it is avoided.
     - kept
   * - V2
     - m
     - Delay-line stages of 142 flops (plan: about 80): they carry the SFD time and rate; the VL
       ID is taken again from the sop beat.
     - Sound; the plan had no path for the SFD time. The SFD time matters only with sop: a
       4-entry side FIFO would save about 250 flops a channel in flight.
     - open (area)
   * - V3
     - M
     - ``vlt_old_busy`` is combinational over the cycle's s0 requests: a path from the ingress s0
       compares through the table to the commit's done and, since the VL write gate, to the
       host's table-bus grant, across three units; not timed. A plain register with one more
       cycle of wait is not correct for either user (a lookup at the done cycle, or in the
       BANK write's cycle, would be missed).
     - Correct as built. Cheaper form: the incoming term from flops only (any sop with
       ``transition`` or a stale ``active``), conservative; or a release state with TRANSITION
       off and the shadow still locked.
     - open (timing; listed)
   * - V4
     - m
     - A request is read at most 2 × NUM_CH − 1 cycles after its push, so answers land a cycle
       before the frame stage.
     - Arithmetic holds: pop at t + VLT_LAT.
     - kept
   * - V5
     - M
     - Answers carry no sequence number. A push into a full request or result FIFO would shift
       the pairing of answers and sops on that channel until reset (frames refused as unknown
       VL, or judged on the previous frame's bank state).
     - No legal input reaches it: sops are at least 8 cycles apart sustained at 10G, bursts of
       2 to 3 sops 2 cycles apart only from the PHY adapter's start wait; the model fails only
       with 4 sops 2 cycles apart or 5 within 9 cycles. The margin rests on PHY constants
       (``RX_WAIT_FILL_MAX``, the XGMII FIFO depth) that nothing ties to this unit. A 2-bit tag
       from a per-channel s0 counter would detect a slip.
     - open (listed)
   * - V6
     - m
     - Documents: old-bank users table (ingress "no", "each report a register"), the table-bus
       owner table (ingress of channel 0), "both wait at most VLT_LAT" (the release waits as
       long as TRANSITION lookups arrive: up to 24 cycles by the model with runts on three
       channels), JIT ack 4 × NUM_CH + 1 (the RTL gives + 2).
     - Corrected in ``units/host.rst``, ``rx.rst``, ``ram.rst`` and ``spec.rst``.
     - fixed

Channel disable at a lower decision
-----------------------------------

Plan: a head the scheduler sees changes only by its command; the disable flush and the requeue
of an aborted frame go while their queue is hidden and no command is in flight (``units/buf.rst``,
Queues and commands). Reviewed before it was built by two reviewers with the requirements and
the plan only.

.. list-table::
   :header-rows: 1
   :widths: 5 4 40 35 16

   * - id
     - sev
     - failing case
     - fix
     - covered by
   * - D1
     - C
     - PREEMPT entry missing after an abort (guard falls back to a RESERVE): a lower decision
       between the aborted stream's end and its done takes the next head X of the queue, the
       aborted frame Y follows it; the receiver drops Y on its sequence number.
     - km_sch_preempt holds every lower start from the abort until Y's queue head shows again
       and is stable (hidden from the cycle after the done), the done comes without abort, or
       the channel stops.
     - a_requeued_first in every run with aborts (unit_tt_sched, tb_tx_modes,
       tb_tx_resv_mix_10g, tb_tx_resv_mix_1g, tb_preempt_order); tb_preempt_window_1g puts a
       lower decision into the window in 185 of 194 cuts and fails with the hold tied off; at
       10G the done comes before the stream end, so the window does not open
   * - D2
     - M
     - While Y's queue is hidden a lower class (BE) is decided ahead of it.
     - The D1 hold covers every lower class until Y's head is stable.
     - as D1
   * - D3
     - M
     - The plan did not show that the scheduler decides on the head shown in the decision cycle
       and not on a pipelined copy (a stale length after a hide or requeue).
     - Holds as built: a head is judged only after 6 cycles unchanged and in the decision cycle
       (km_sch_proj ``stable_o``); stated in ``units/sched.rst``.
     - a_lower_head_stable, a_cmd_head; tb_chen_lower
   * - D4
     - m
     - Hide start after an aborted done: one cycle late if registered again.
     - Not registered again: the hide is the OR over the done FIFO's live entries, from d+1.
     - a_abort_hides

Lower-class decision gate
-------------------------

The gate on lower-class decisions (``units/mac.rst``, decision gate; ``units/sched.rst``,
decision) was reviewed before it was built, by two reviewers working cases through the plan.

.. list-table::
   :header-rows: 1
   :widths: 6 6 44 26 18

   * - id
     - sev
     - failing case
     - fix
     - covered by
   * - P1
     - M
     - Without a gate, a lower frame is decided as soon as the stream to the MAC is idle. A short
       frame, whose pad the MAC makes after the stream has ended, or a frame behind a held frame
       still waiting for its launch, puts more than the documented 81 bytes (136 at 10G) ahead:
       830 ns decision to /S/ at 1G with 18- to 40-byte BE frames back to back, against 704.
     - Lower frames are decided only while the MAC holds at most 64 line bytes, every frame it
       accepted is started, and the last held frame is past its launch + T/2 + 1 ns.
     - tb_pause_sweep_10g, tb_pause_sweep_1g, tb_pause_sweep_100m (padded frames in the burst);
       km_tx_mac_ahead_chk, km_tt_sched_chk in every top-level test
   * - P2
     - M
     - A one-beat frame: its sop is accepted in cycle c and the stream is idle at c+1. A flag
       two cycles old would still show the MAC before that frame, and the next frame would be
       decided behind a whole frame (1,376 ns at 1G).
     - None needed: the accept goes straight into the flag register, which is low at c+1. The
       plan's latency statement was corrected.
     - tb_pause_short_10g, tb_pause_short_1g (one- and two-beat BE frames); km_tx_mac_ahead_chk
       (a_ahead_closes, a_ahead_started on live state)
   * - P3
     - M
     - Port-rate change with an old-bank held frame crossing the boundary at 1G: a 10G lower
       frame decided behind its last 64 bytes waits for them at 8 ns a byte in the MAC's one
       output, 400 to 540 ns against 114.
     - The flag is also low while the MAC holds anything at a rate other than the port rate,
       the idle end of the last IFG included; the framer sends that end at once as a GAP chunk
       at its own rate (next table), so lower frames wait only for the old adapter to take it.
     - tb_pause_rate_1g, tb_pause_rate_100m (81.5 and 1.7 ns against 151); km_tx_mac_ahead_chk
       (a_ahead_one_rate) in every top-level test
   * - P4
     - m
     - Throughput claim: "at 10G the MAC holds more than 64 only under backpressure" is false.
       Every PRE puts a whole frame into the count.
     - Restated: back-to-back minimum frames need decision to sop under about 49 ns. Private
       runs at 10G with 18- and 64-byte frames gave 22 ns and the same frame times as without
       the gate.
     - tb_tx_tt_10g, tb_commit_load (line load figures)

GAP chunk after a port-rate change
----------------------------------

The GAP chunk and the decision gate that counts the old rate's idle lanes (``units/mac.rst``,
transmit and decision gate) were reviewed before they were built, by two reviewers working
cases through the plan; a fault both found is one row. Lane p is the first FCS lane, d the DIC
deletion.

.. list-table::
   :header-rows: 1
   :widths: 6 6 44 26 18

   * - id
     - sev
     - failing case
     - fix
     - covered by
   * - G1
     - M
     - The wait after a rate change was given as one old word time after the /T/ word. With /T/
       on lane 5 to 7 (p = 1 to 3; at 10G d < p) a full idle word comes between the /T/ word and
       the GAP word: a 205-byte 1G frame from lane 0 (p = 1) behind a full GMII adapter waits
       128 + 6 ns, against 64 + 6; a 69-byte 100M frame 1,280 + 6 ns, against 640 + 6. With the
       old clock stopped the word waits about 256 ns, until the DEAD gate drops it.
     - Stated from the lane arithmetic: at most two old word times after the /T/ word, 12.8 /
       128 / 1,280 ns, plus 3 cycles; the stopped clock's 256 ns and the drop. No requirement
       figure moves: the gate only holds lower decisions.
     - tb_pause_rate_1g (p = 1, ``c_gap_wait_two``), tb_pause_rate_100m (p = 5, ``c_gap_wait``);
       the figure itself: none yet
   * - G2
     - M
     - An optional term, no GAP while the last frame's rate is the armed commit's next rate:
       with a commit back to 100M armed while a 1,518-byte 100M frame drains after a swap to
       10G, the 100M idle lanes stay in the packer and keep the gate closed for about 100 µs;
       RC queues fill and HOL_TIMEOUT drops critical frames.
     - Not built: the GAP depends only on the port rate and the last frame's rate.
     - none yet (no test arms a commit back while an old-rate frame drains)
   * - G3
     - m
     - A held frame framed at the next bank's rate just before a swap, the port still at the old
       rate, gets a GAP at its own, the new, rate; the held frame behind it, its sop not yet at
       the skid head, starts on lane 0 instead of lane 4: gap 16 to 19 bytes where lane 4 gives
       12 to 15, 3.2 ns later at 10G. The plan said the GAP runs at the old rate.
     - Stated in ``units/mac.rst`` (held frames, GAP rate); inside the scheduler's 8-byte lane
       pad and the 16 ns TT bound (4.2 + 3.2 ns).
     - tb_commit_load, tb_commit_load_flight (TT dispatches 0-200 ns after rate-changing
       boundaries, every TT window checked); the gap itself: none yet
   * - G4
     - m
     - The checker text stated both new invariants without their conditions: the gate was
       still set in the two cycles after a rate change with 100M idle lanes in the packer, and
       an old-rate sop at the skid head forms a PRE, not a GAP.
     - ``units/mac.rst`` (Checks) and the checkers carry the conditions: a_ahead_one_rate once
       the rate has been stable two cycles, a_gap_flush unless the skid head is a sop of that
       word's rate; a_gap_idle; cover points c_gap_flush, c_gap_wait, c_gap_wait_two.
     - every top-level test (km_tx_mac_chk, km_tx_mac_ahead_chk)
   * - G5
     - m
     - The plan changed only ``units/mac.rst``: the known issues, row P3 and the verification
       results still gave tb_pause_rate_100m as failing, and the figures of the 10G-to-1G,
       1G-to-100M and 100M-to-1G cases were dropped without a run, 690.3 ns of them against a
       737 ns bound.
     - The documents changed together; the three cases run again and their figures kept.
     - tb_pause_rate_10g_1g, tb_pause_rate_1g_100m, tb_pause_rate_100m_1g (499.8 / 246.1 /
       519.3 ns against 737 / 7,177 / 737)

Code review of the GAP chunk and the retimed launch, queue and projection paths
-------------------------------------------------------------------------------

The RTL of the GAP chunk (km_tx_mac, km_tx_mac_ahead), the registered launch compares and
per-rate release sums (km_sch_launch), the registered class-full flags (km_buf_txq), the
per-rate sums of km_sch_proj and the one-branch oversize close of km_rx_mac was read against
the unit documents and the logic it replaced, with side-by-side benches of the old and new
launch unit (200,000 cycles). No fault lost, duplicated or cut a frame or moved a launch.

.. list-table::
   :header-rows: 1
   :widths: 6 6 44 26 18

   * - id
     - sev
     - failing case
     - fix
     - covered by
   * - R1
     - m
     - a_due_compared (``due |-> head_kept_q``) restated the RTL's own assign and could not
       fail: with ``head_kept_q <= not_empty`` a new head steps on the old head's compare and
       it still held.
     - Asserted from the FIFO's side: a head new this cycle (FIFO empty or popped the cycle
       before) never steps.
     - unit_tt_sched fails on a copy with that fault (first at the FIFO's a_no_pop_empty)
   * - R2
     - m
     - km_buf_txq.sv has 615 lines of logic, past the house limit of about 600.
     - Not split yet: listed in the known issues (the per-class counts and flags would go to a
       module of their own).
     - none
