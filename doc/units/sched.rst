km_tt_sched, km_rc_shaper
=========================

Egress scheduling: per channel the dispatch walk, held TT and PCF frames, guard, preemption,
arbitration, projection and launch (``km_tt_sched``); once for all channels the per-VL RC
queues and the BAG sweep (``km_rc_shaper``).

km_tt_sched
-----------

::

  DISP banks ─► walk ─ next entry ─► staging at t − lead (sync_ok) ─► ttpop ◄─► buf
  (shadow: table bus)                                                    │ hit / miss (tt_empty)
  sync PCF slot ─────────────────────────────────────────► insert ◄──────┘
                                                              │
                                           held list (4, sorted, TT first on ties)
                                                              │ head, guard summaries
  qheads RC0..3, BE ─► dur[5] ─┐  proj: guards res, pre, all ◄┤  + pending pop, walk entry
  held head ─────────► dur[1] ─┤        commit boundary (cmt) ┤
  fill, path_lat ─► line_now ─► proj_start ─► end, fit, cut ──▼─► decide ─► cmd ─► buf reader
                                                   HOL timers ┘   │  └─► PCF serializer
                                       preempt: trigger, abort ◄──┼─► launch FIFO ─► Gray[rate]
  buf beats + meta ───────────────────────── stream to the MAC ───┴─► txm beats, meta, abort

============== ==================================================================================
module         does
============== ==================================================================================
km_sch_walk    dispatch RAM (offset | mode, VL, selectors | res_by | pre_by), counts, table bus,
               the walk one entry ahead
km_sch_held    held list: sorted insert in one cycle, pop of the head, earliest guard per kind
km_sch_next_in next IN in the SM role, counted in front of the guards until its slot is held
km_sch_dur     line time of one frame at a rate: (8 + max(len, 60) + 4 + 12) x byte time
km_sch_proj    guards, line_now and line_free, projected ends, fits, held head due / no-fit,
               PCF launch and wait
km_sch_preempt tracked lower frame, abort trigger with the stream lead, restart marks, hold of
               lower starts until an aborted frame is back at its queue's head
km_sch_cmt     start of the armed commit's target cycle, stepped up one cycle per clock
km_sch_launch  launch queue: one step per held frame at dispatch − launch_comp[rate]; the
               last one's release from the PHY hold
km_sch_late    TT frames in flight with dispatch + bound, compared with the MAC's start of frame
km_sch_tx      frame start and stream: read command, buffer or PCF beats to the MAC with meta
km_sch_hol     head-of-line timers per lower queue [T8]
km_sch_pcf_tx  60-byte PCF from slot fields and registers, tc + wait, eight beats
km_sch_pkg     held entry type, wrap-safe compare, ordering helpers
============== ==================================================================================

Walk. Entries of communication cycle N come from the active bank, or from the shadow bank while
a commit is armed and N is at or after its target; an entry fetched from the wrong bank (the
commit armed after the fetch) is fetched again. The walk starts with the communication cycle
after run (``cc_valid``, ``en``, ``ch_en``) rises and stays at most one cycle ahead of time.
Dispatch time = cycle start + offset, on 40 bits; the free-by times likewise, from the next
cycle's start for selector 2. RAM outputs are registered before the adds. Between a take and
the next fetch the walk keeps presenting the last entry's free-by times (a lower bound); an
empty table clears them.

Free-by times. A lower frame that crosses a SHUFFLE or PREEMPT dispatch pushes that TT frame,
which may push the next, up to a RESERVE. So each entry carries, per guarded mode, the time by
which the line must be free of lower frames for the next entry of that mode (itself included)
to leave on time. The host computes them backwards over the table:

::

  d[k]   = (max(MFS of k's VL, 64) + 28) byte times at the port rate, rounded up to ns
           (frame, preamble 8, IFG 12, lane pad 8)
  H[k]   = off[k]                          k is RESERVE
           max(off[k], H[k+1] - d[k])      otherwise; after the last entry H[0] + cycle length
  res_by = H[k] as an offset, res_sel 1 (this cycle) or 2 (next cycle); 0 if no RESERVE
  pre_by, pre_sel: the same with PREEMPT for RESERVE

H never falls below the entry's offset and rises along the table, so the earliest TT entry not
yet sent holds the tightest one. Example, 10G, 64-byte SHUFFLE frames (d = 73.6 ns) at 0.50,
0.57, 0.64, 0.71, 0.78 us and a RESERVE at 0.85 us: H = 0.50 .. 0.78 (each its own offset, as the
frames already overlap), so no lower frame may end after 0.50 us.

Commit check (``km_host_imgchk``), per channel, on the image words: selectors 0 to 2; selector
0 on every entry exactly when the table has no entry of that mode; an entry of the mode has
selector 1 and its own offset; any other has ``off[k] <= H[k] <= max(off[k], H[k+1] - dmin)``
(the last against ``H[0] +`` cycle length), ``dmin`` the 92-byte time (74, 736, 7360 ns).
Failing that is code 15. Code 16, per channel with entries, at the shadow rate:

======================================= ============================ ==============================
LEAD covers                             term                         10G / 1G / 100M, ns
======================================= ============================ ==============================
pop, insert, decision; a pop held for   26 + (NUM_CH + 1) ×          bench 166 / 166 / 166,
NUM_CH + 1 settles                      SETTLE_MAX cycles            flight 212 / 212 / 212
buffer read, projection age             48 ns                        48 / 48 / 48
lane pad, first word into the PHY       2 word times                 14 / 128 / 1,280
minimum (``LEAD`` below it: code 16)                                 bench 228 / 342 / 1,494,
                                                                     flight 274 / 388 / 1,540
======================================= ============================ ==============================

SETTLE_MAX = 17 + NUM_CH cycles (bench 19, flight 20) is the longest settle (``units/buf.rst``);
a pop triggered in a commit waits for the settle in flight and one per channel.

Also code 16: ``LEAD >=`` the cycle length (the walk, at most one cycle ahead, could not reach
the entry), or ``COMMIT_LEAD <= LEAD + 64 ns``; so at arming no entry of the target cycle has
been staged, and one fetched but not staged is fetched again from the armed bank. ``PATH_LAT``
and a filled PHY FIFO come on top and are not checked.

LEAD need not cover the longest frame. The guards come from free-by times, and the walk's
current entry carries the free-by time of every later entry of its mode, the next cycle's
included (``H[0] +`` cycle length), so a lower frame is guarded against a RESERVE or PREEMPT
entry that is not yet staged, however far ahead. LEAD only has to bring a staged frame to the
line by its dispatch.

Staging. When ``now + lead >= dispatch`` the entry is staged if ``sync_ok`` (else skipped): one
TT pop in flight, a hit becomes a held frame, a miss is counted ``tt_empty``. PCF slots enter
when no pop is in flight and at least two held entries are free, so a TT entry can always stage.

Decision, in any idle cycle once guards have settled for 6 cycles after the last change that can
move a guard earlier (an insert into the held list, a frame start or abort, a rate, next-IN or
commit change, free-by times cleared or refetched from the other bank). The walk's steps and a
missed pop only move guards later, so a run of empty dispatch slots does not hold decisions off;
a newly fetched entry only holds a held head back for two cycles, until ``held_blocked`` sees it:

==== ==================================================================================
1    held head, if no earlier or equal TT entry is still pending and it is due:
     ``proj_start + margin >= dispatch`` (margin: one word time + 40 ns; 47, 104, 680 ns);
     a RESERVE head also once no minimum frame (84 bytes) fits before it, and only when no
     lower frame fits; SHUFFLE, PREEMPT and PCF heads go ahead of lower frames when due
2    a lower head over HOL_TIMEOUT: read command with drop, counted ``hol_drop`` [T8]
3    RC0 > RC1 > RC2 > RC3 > BE (not while paused), each only if it fits, and only while
     the gate below is open
==== ==================================================================================

Gate on lower frames (row 3; HOL drops and held frames are not gated): the MAC reports
``txm_sch_ahead_ok_i`` (every frame it accepted started, none at a rate other than the port's,
at most 64 line bytes held or still to frame, ``units/mac.rst``), and the last held frame has
left the PHY hold: ``now >=`` its launch (TT: dispatch; PCF: ``launch``) ``+ T/2 + 1 ns`` (5, 5,
21 ns), the launch error bound, kept by ``km_sch_launch``. So a lower frame reaches the pins
within the decision-to-/S/ bound of ``units/mac.rst`` (114 / 704 / 7,040 ns behind a frame),
which the PAUSE and RC priority figures rest on. The gate is outside the fit, so a RESERVE head
still waits while a lower frame fits and the gate holds it; the fit is judged again every cycle.
It moves no guard and is no settle source.

So a held frame never holds an idle line long before its dispatch: until it is due the line
stays open for lower frames that arrive (a PCF slot or a TT frame staged ``lead`` early waits
in the held list, not in the PHY).

A lower head is judged only once it (valid and length) has been unchanged for 6 cycles and
in the decision cycle itself, longer than the length's path through dur, projection and fit;
so a decision at t is made on the head shown from t − 6 to t, and each change the buffer makes
beside a command (a head hidden, a new head) holds decisions on that queue for 6 cycles
(asserted). The read command pops that head (``units/buf.rst``, Queues and commands).

A lower frame fits when all of these hold:

- ``proj_start + dur + pad <= guard``: the earliest RESERVE free-by time (held, pending or the
  walk's entry), or it can still be cut in time (below) for a PREEMPT free-by time at or before
  that guard; for a frame aborted before, the earliest TT dispatch of any mode [T8];
- before the earliest PREEMPT free-by time it either ends (with the pad), or can still be cut in time:
  ``proj_start + len x 0.297 + abort tail + 64 ns <= dispatch`` (see preemption);
- while a commit is armed, ``proj_start + dur <=`` the start of the target communication
  cycle (see commit).

``proj_start = max(line_free, now + fill x word time + path_lat[rate] + 48 ns + pad)``; the
48 ns cover the buffer read and the age of the pipelined projection. ``pad`` (7, 64, 640 ns) is
8 byte times: the MAC packs frames into 8-byte words, so a held frame, which starts on lane 0
(10G: lane 0 or 4), may wait up to 7 bytes after the frame before it, and a frame after an idle line first follows
the partly idle IFG word left in the packer; one byte covers the PHY clock phase. A held frame starts at
``max(proj_start, dispatch)`` and sets ``line_free`` to its end [T2]. Only frame starts (their
end) and aborts (``line_now + tail``) set ``line_free``; it counts until ``now`` passes it, and
``line_now`` never overwrites it: the fill leaves out the tail and IFG the MAC has not yet
taken, and saw-tooths by up to a word with the whole-word count. Word time in 1/16 ns
(103, 1024, 10240), byte time in 1/256 ns (205, 2048, 20480), both rounded up.

Every guard (RESERVE, PREEMPT, any) comes forward by ``n x span``: ``n`` PCFs before it
(TT first on equal times), ``span`` = a PCF's line time plus the lane pad (75, 736, 7360 ns).
A lower frame may push those PCFs late, and they must still end before the TT frame. ``n``
counts the held PCFs and the next IN, whose slot the sync engine hands over only after the
cycle pulse, later than a lower frame may start (``km_sch_next_in``):

::

  on    = en, ch_en, role SM, ic_valid, sync_ok       as the engine requests IN
  this  = ic_start + sm_dispatch                      as km_sync_tx computes the slot
  next  = this, or this + ic_dur once this has passed or its PCF has left for the line
  count = on and no held PCF at next                  its slot held: counted as held, once

Four cycles behind the time base; the held PCFs pass through one register beside it, so a
slot is counted once while it enters or leaves the held list, and a change restarts the settle
count. An IN counted but not sent (sync lost, role or registers changed) only holds lower
frames back.

CS and CA need no such step: the engine sends them only out of sync, when no TT frame is
staged, at least ``lead`` ahead, after every frame staged before the loss, so no TT frame
follows them.

PCF. A PCF has no guard: a lower frame may start although it is still on the line at the
PCF's dispatch. Once due, the PCF goes ahead of every lower frame not yet started and never
aborts one. It leaves at an exact time, held in the PHY like TT:

::

  launch = max(dispatch, line_free + pad,    pad only after a frame on the line (lane 0 start):
               line_now)                     line_free counted until now passes it
  wait   = launch − dispatch                 24 bits of ns, saturating (asserted never)
  tc     = slot tc + wait x 2^16             in the serializer: wait-wide add, then the carry

The launch event and ``line_free`` use the same launch. An idle line gives ``wait`` 0; behind a
lower frame, a held TT frame or another PCF the rule is the same. Pipeline: ``line_free + pad``,
its max with ``line_now``, then the max with dispatch and the difference, then the end; the
serializer loads tc and wait at start, adds in the next two cycles and holds the beats with tc
(beat 3 on) until then, which at one beat per cycle never stalls.

Preemption. The last lower frame started is tracked until its done. An aborted frame's
remaining beats still go to the MAC, which discards them at one per cycle up to the eop (every
frame on the MAC stream is complete), so the PREEMPT frame can only be read once that stream
has ended. The abort (``sch_txm_abort_o``, one cycle) therefore leads by the stream time:

::

  stream = (rec_end − line_now) / (4 x byte time)      remaining bytes / 8 beats x 2 ns
         ≈ x 0.344 (10G), x 0.035 (1G), x 0.0035 (100M)  shift-add, ~10 % over for buffer gaps
  abort when  rec_end + pad > guard  and  line_now + tail[rate] + stream + 32 ns >= guard
  guard = the PREEMPT free-by time, or the RESERVE one: a frame started to be cut for a PREEMPT
          frame that then goes away (empty pop, sync loss) is cut for the reservation; only a
          frame that has crossed a PREEMPT guard since its start, any other fitted its RESERVE
          guard at the start and is not cut for it
  tail = one word (MAC output slot) + /E/ /T/ + IFG (28 bytes) + 16 ns + pad = 52, 368, 3536 ns

Then the stream ends, /E/ /T/ and the IFG are out and the PREEMPT frame is staged before it
is due. No abort is sent before the frame's sop has reached the MAC (it would be ignored). A
lower frame that would need an abort already at its start does not start (the cut rule
above). A frame that fitted its RESERVE guard is never cut for it: ``rec_end`` comes from the
projection of the start cycle, one cycle newer than the fit's, and may lie past the guard by
what the projection moved in that cycle. ``line_free`` moves to ``line_now + tail``. The done
with ``aborted`` marks its queue as restarting under the reservation rule. From the abort no
lower frame starts until the aborted frame is back at the head of its queue and judged
stable (the buffer hides that head from the cycle after the done until the requeue), or the
done comes without ``aborted``, or the channel stops: the frame behind it cannot pass it and
no lower class goes ahead of it (asserted: the next frame of that queue is the aborted one).
HOL drops are not held.

Commit. While ``armed``, no lower frame starts whose projected end is after the start of
communication cycle ``target_cc``, since the port rate may change there (the rate table is
not visible here). The boundary is kept incrementally: from ``(cc_num, cc_start)`` it steps
one cycle length per clock up to ``target_cc``; any move of ``cc_start`` (every boundary, or
a new origin) restarts the steps, and meanwhile the boundary is early, which only holds lower
frames back for a few cycles. Held frames are not limited by it.

Launch [T1]. Each held frame pushed gets one entry in the launch queue with its rate; at
``dispatch − launch_comp[rate]`` (a PCF: its ``launch``) the Gray count of that adapter steps.
The head's compare against ``now`` is registered, so the pop and the queue start from a flop;
the Gray count changes two cycles after the compare, so the entry holds its time less 4 ns.
A head is compared from its first cycle at the head, so one already due then (pushed after its
launch time, or less than a cycle behind the step before it) steps in its second cycle there. A
frame pushed late is not held by that: its /S/ is at least the idle-line decision-to-/S/ time
(77 / 131 / 715 ns, ``units/mac.rst``) behind the push. The queue runs whatever sync does. The
MAC reports each held frame's /S/ in push order (``txm_sch_held_sop_i``); one on lane 4 (10G,
``txm_sch_sop_lane4_i``) leaves 3.2 ns after its word's edge, so its entry, if not yet stepped,
moves 3 ns earlier (the nearest mean at the compare's 2 ns steps): the queue is a km_fifo_sync
and a flop per slot marks the entry, whose step then compares ``now + 3 ns`` with its time. The
report comes a few cycles after the push; if it comes after the earlier time, the step follows
at once. With the inputs left open, as in a bench without the MAC, the queue keeps the lane-0
times.

Launch compensation and error. The Gray count changes at a core edge in
``[dispatch − launch_comp, dispatch − launch_comp + 2 ns)`` (the compare sees the time base
once per 2 ns cycle). A held frame's /S/ then leaves after the third PHY edge following the
change (``units/phy.rst``): two synchronizer flops and the output register, a spread of one PHY
cycle ``T`` since the clocks are unrelated. So ``launch_comp`` = mean latency + 1 ns, and the
error in silicon is ``±(T / 2 + 1 ns)``, synchronizer uncertainty included (a late-resolving
first flop moves the step to the next edge, inside the spread):

=======  ======  =======================  ===========  ===============  ==================
rate     T       Gray change to /S/       launch_comp  bound, silicon   simulated (top)
=======  ======  =======================  ===========  ===============  ==================
10G      6.4 ns  12.8 to 19.2 ns          17 ns        ±4.2 ns          4.1 ns
1G       8 ns    16 to 24 ns              21 ns        ±5.0 ns          4.5 ns
100M     40 ns   80 to 120 ns             101 ns       ±21 ns           not measured
=======  ======  =======================  ===========  ===============  ==================

The simulated figures are the top-level worst cases (README), tb_tx_tt_10g and tb_tx_tt_1g
with the cases' settings above: within the derived bounds (10G with lane-4 starts below). This assumes
static pin delays calibrated out (PATH_LAT, TX_DELAY) and a time base at whole ns. A 10G held
frame with /S/ on lane 4 steps 3 ns earlier for its 3.2 ns: its bound is −4.0 to +4.4 ns.

Lateness (``km_sch_late``). A TT frame is late when its projected start at the decision, or the
MAC's start of frame at its done (``/S/`` accepted + PATH_LAT), is past ``dispatch + bound``,
whatever is in front of it: the projection covers frames pushed by the line, the MAC's start a
lower frame whose abort came after its FCS (the projection took the abort). Right after an abort
only the MAC's start is used, as the abort tail is pessimistic. The projection is conservative
by up to the pad, two words and its 48 ns, so a frame that just made it can count.

A SHUFFLE frame due while an aborted lower frame's rest still streams to the MAC (cut for a
later PREEMPT's free-by time) waits for that stream: late behind a lower frame, as SHUFFLE
allows, though the line may already be idle at its dispatch. RESERVE and
PREEMPT count ``tt_late``, SHUFFLE ``shuffle_late``. ``bound`` = 16, 24, 64 ns (10G, 1G, 100M):
the launch targets, and at 100M the silicon bound plus one MII cycle of spread in the measured
start.

Streams. Buffer beats pass to the MAC with ``meta.rate`` = the rate sampled at the decision and
``meta.hold`` set for TT. A TT frame takes the rate of its entry's bank (kept in the held
entry) for its tag, launch adapter, line time and margin: while that bank is armed its rate
(``host_sch_rate_next_i``), so it waits on the new adapter while the old one drains [T7]; once
that bank is active, the active rate, also when the next commit has armed in between. While a
TT entry of the retired bank is still walked, popped or held (no commit armed), the registered
``sch_host_old_busy_o`` holds that bank's release (``units/host.rst``), so the next commit cannot
arm on it and change the rate it goes at. PCF
meta: ``src`` PCF, ``len`` 60, ``hold`` 1.

Table bus (KM_TBL_DISP, ch = CH, shadow bank): word 4e offset, 4e+1
``{pre_sel[21:20], res_sel[19:18], mode[17:16], vl}``, 4e+2 res_by, 4e+3 pre_by,
TBL_COUNT_ADDR the count (read back as written, so the commit sees a count past the table; the
walk stops at NUM_SCHED). Other words read 0 and ignore writes; all are acked. An entry is one
word of one 1R1W RAM, and a table-bus write sets one lane of it (write mask). The walk has the
RAM first: a table-bus read or write waits out a walk read, as on a single port, at most two
cycles.

Settings: ``lead`` at least the code-16 minimum plus ``PATH_LAT``; ``hol_timeout`` 0 turns the
HOL drop off.

Limits:

- The next IN is counted from the cycle ``sync_ok`` rises: a lower frame started before can push
  the first IN after integration, and a TT entry staged just after it, late. A slot requested
  just before a loss of sync is still handed over; the settle after the count drops covers
  the cycles until it is held, unless the held list is full.
- A late PCF's wait is measured from the projected line end, so it includes the projection's
  margins (FIFO fill, path latency, 48 ns, the pad, an abort tail): in the unit bench it
  started up to 0.12 us after the real line end at 10G, 0.66 us at 1G and 5.9 us at 100M (both
  after an abort).
- One TT pop is in flight at a time (a few cycles against at least 67 ns per TT frame at
  10 Gbit/s).
- The projection rounds word and byte times up and adds 48 ns and the lane pad: guards are a
  little conservative, never optimistic. The pad is the worst case (8 byte times); the packer's
  lane is not tracked.
- The commit check bounds the free-by chain with minimum frames only: the VL table (MFS) comes
  after the dispatch tables in the image. A host that computes ``d[k]`` too short passes the
  check and can make a RESERVE or PREEMPT frame late (counted ``tt_late``).
- A PCF between a free-by time and its RESERVE entry is not in the chain; it is counted in
  front of the guard only if it is before the free-by time.
- The abort lead assumes the buffer reader delivers the aborted frame's rest at about one
  beat per cycle (0.96 measured for the reader); a slower reader makes a PREEMPT frame late.
- The cut rule idles the line for up to about 0.3 ns per byte of the waiting frame plus the
  tail before a PREEMPT dispatch (about 650 ns for a 1,514-byte frame at 10 Gbit/s).
- At 10G a lower frame after a held frame of under about 102 line bytes (length up to about
  78), decided only once the held frame has left the PHY hold (then 77 ns to its /S/ on an
  idle line), follows it with 10 to 21 ns of idle line. None at 1G and 100M.
- While armed, a cycle-length change (``ic_dur``, ``cc_log2``) is not followed until the next
  cycle start; targets more than 2^38 ns ahead are not limited.

km_rc_shaper
------------

::

  sweep   2k R: VL state, pace, BAG[active]   2k+1 D1: register, step if a credit
          2k+2 D2: merge, decide, R link+desc   2k+3 W: state, pace, release
  enqueue 2k+1 R: VL state, depth[active]     2k+2 D1: register
          2k+3 D2: merge, full?                 2k+4 W: state, link, desc, drop
                          ▲ forwarding of the three writes a read could not see

  buf desc ─► enqueue ─┬─ full: drop ─┐
                       └─ queue ──────┼─► output FIFO (4, credits) ─► buf release / drop
  sweep: VL 0, 1, .. NUM_VL−1 ────────┘

``km_rcs_tbl`` holds the BAG and depth RAMs and the table bus, ``km_rcs_out`` the output FIFO and its credits.

=========== ==================== ===================================================
RAM         indexed by           contents
=========== ==================== ===================================================
VL state    VL (1R1W, one word)  vlq lane: head, tail, count, time the head reached the
                                 head; pace lane: live bit, eligibility of the last release
BAG         bank, VL (1P)        KM_VLW_BAG, owned: acked and read back, shadow bank
depth       bank, VL (1P)        rc_depth snooped from KM_VLW_SIZE writes
link        cell (1R1W)          next cell of the VL queue
desc        cell (1R1W)          len, class, mask, priority
=========== ==================== ===================================================

A head is eligible at ``max(last eligibility + BAG, arrival at the head)`` [T3], BAG from the
active bank, judged against the time at the pass start [T10]; a pass visits one VL every two
cycles, so the sweep period is 2 x NUM_VL cycles (256 ns bench, 4.1 us flight) and a BAG below
it paces at one frame per pass. Pacing state is not banked, so a BAG changed by a commit
applies from the last release: BAG 1 ms, a frame at 0, a commit at 0.1 ms to 2 ms, the next
frame is eligible at 2 ms. An idle VL's state expires once passed, so the 40-bit compare never
aliases. VL state and pace are one word under a write mask: init writes both lanes, an enqueue
the vlq lane (even cycles), a sweep step both lanes or pace alone at its VL (odd cycles), so
the writes of a cycle have one address (asserted). RAM outputs are registered before any
compare; the compares against a sum are one three-operand subtraction each. The sweep steps past a VL only while a credit is left (an
enqueue takes one only when two are), so the decision needs no stall; without a credit it reads
the VL again. A frame at a full queue (count >= rc_depth; 0 refuses all) is returned at
once with ``drop``. After reset the VL state is cleared (NUM_VL cycles) before work starts.

Checks
------

Bound checkers: valid/ready stability on every request and stream, held list sorted and never
overfilled, one launch step per held frame, no held start reported by the MAC before its push,
no lower frame inside its guard (on the projection the fit
was computed from, one cycle before the start), no lower frame
past an armed commit boundary, no held frame pushed while a minimum frame still fits before it
(on the projection its due and no-fit flags came from, two cycles before the push),
the commit boundary never after the true one (by multiply, checker only), an abort only for a
tracked frame at the MAC, once, one start per decision, a lower start on a head unchanged for
6 cycles, an aborted frame the next of its queue on the line, a lower frame decided only with
the MAC's gate set, no held frame waiting for its launch step and the last held frame's launch +
T/2 + 1 ns passed, output FIFO and credits of the shaper;
a PCF's launch at or after its dispatch with ``wait = launch − dispatch``, its launch event
still ahead when it is pushed and stepped in the cycle after the first one its time is reached
(the launch queue's registered compare is the head's, made a cycle before), and the tc
bytes on the MAC stream equal to the slot's tc plus ``wait x 2^16``; the next IN counted
neither beside its held slot nor after its PCF left, and never behind ``now``.
Private smoke benches, not part of the suite, ran on both configurations with the checkers
on: table load and read-back, RESERVE, PREEMPT with abort, SHUFFLE late, TT behind TT
(``tt_late``), TT before PCF on equal times, a commit to the shadow bank at a named cycle, HOL
drops while paused, PCF bytes, launch times at dispatch − launch_comp, and 800 us of random
modes, queue heads, PAUSE, fill, backpressure and PCF slots (their MAC model discards an
aborted frame's rest at one beat per cycle, as km_tx_mac does). With km_tx_mac and a
word-rate PHY model: PREEMPT at 10G and 1G under back-to-back 1,514-byte or random-length BE
frames with buffer gaps, over a sweep of dispatch phases (TT start error 0 ns; the version
before these rules was up to 124 ns late at 10G and 10 us at 1G); held frames pushed at most
136 ns (10G) before dispatch, and a short BE frame arriving 400 ns before a RESERVE slot sent
ahead of it; six armed commits under BE load at 10G and 1G with the pin never inside a lower
frame at the boundary. 100 Mbit/s was not run there.

At the top level (bench configuration, RESERVE under full RC and BE load) the TT start error
is 4.1 ns over 10,240 frames at 10 Gbit/s, with held frames on lane 0 or 4 (3.3 ns on an earlier
run with lane 0 only), and 4.5 ns over 10,240 at 1 Gbit/s. Without the lane
pad, frames after a lower frame started up to 7 bytes late (1G: 43 to 89 ns, counting a chain
of lower frames whose projection began from an idle line), and a PREEMPT slot after a lower
frame that just fitted was 27 ns late.

The unit bench (``make run_unit_tt_sched``, seed 5, second pass seed 15) checks the PCF rule:
a late PCF starts inside the window of the documented projection, its tc increment equals its
start minus its slot within 1 ns (``doc/verification.rst``).
