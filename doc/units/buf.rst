km_buf_mgr
==========

Frame buffer manager: the shared packet SRAM, cells and descriptors, the host TX writers, the
per-channel queues and readers, the RX writers, RX queues and host RX readers, and the pools.

::

  host tx tt ─► txw tt ─┬─ reserve ─┐                     ┌─► txq[c]: TT rings ─ ttpop ◄─ sch[c]
  host tx rc ─► txw rc ─┤ (diag) ◄──┤ cells: link RAM,    │          RC0..3, BE   cmd ◄─ sch[c]
  host tx be ─► txw be ─┘           │ free lists, spares, │          done, flush ◄─ txm[c], settle
     │  lookup, SN                  │ descriptor RAM,     │             │ job
     ▼                              │ pools, releases ◄───┼── releases ─┤
  vltab: FLAGS, SIZE x 2 banks      │                     │             ▼
     table bus, settle ─► txq[c]    │                     │          rd[c] ─► beats + meta ─► sch[c]
                                    │                     │
  txw tt, be ─► dist ───────────────┼─────────────────────┘
  txw rc ─► shaper ─► dist (release, or drop: free)       rxq: TT, RC, BE queues
  ing[c] ─► rxw[c] ── reserve, beats, fin ─┘        red ─► rxq ─► 3 readers ─► host rx tt/rc/be

  writers (txw, rxw) ─► packet SRAM: bank 0 = word 0, bank 1 = word 1 of every cell ◄─ readers

Sub-modules
-----------

=============  ===============================================================================
module         does
=============  ===============================================================================
km_buf_sram    two km_ram_1p banks, a two-tier round-robin arbiter per bank
km_buf_cells   link RAM, free lists A and B, spare-cell FIFO, descriptor RAM, pools, release pipeline
km_buf_vltab   VL FLAGS and SIZE words (two banks), table bus, lookups, SN RAM, disable flush
km_buf_settle  commit settle of the TT rings: copies, RC moves, flushes (below)
km_buf_wreng   beat-to-word gathering in the word FIFO slot, cell chaining, one spare cell
               (used by txw and rxw)
km_buf_txw     host TX writer, one per class: reservation, checks, pad and SN, bind, hand-off
km_buf_rxw     RX writer per channel: reservation with head cell, beats, fin
km_buf_dist    pushes admitted TT/BE frames and shaper releases to every channel of the mask
km_buf_txq     per channel: TT ring RAM, RC0..RC3 and BE linked queues, commands, done, limits
km_buf_txdone  txq's done FIFO; hides a queue whose aborted frame waits for its requeue
km_buf_lq      linked queues over one queue-link RAM (used by txq and rxq)
km_buf_rdeng   frame reader: link walk, word buffer, beats (used by rd and rxq)
km_buf_rd      per-channel TX reader: descriptor read, metadata beside sop
km_buf_rxq     RX queues per class and the three host RX readers
km_buf_rr,     round-robin arbiter; two-tier (line first) version
km_buf_arb2
=============  ===============================================================================

RAMs
----

All behind ``km_ram_1p`` / ``km_ram_1r1w``. ``CELL_W`` = 8 (bench) / 12 (flight), ``VL_W`` = 6 / 10.

=====================  =====  ==============================  ================  ==============
RAM                    kind   depth x width                   bench             flight
=====================  =====  ==============================  ================  ==============
packet, 2 banks        1p     NUM_CELLS x 256 each            2 x 256 x 256     2 x 4096 x 256
link (next cell)       1r1w   NUM_CELLS x CELL_W              256 x 8           4096 x 12
descriptor             1r1w   NUM_CELLS x (CELL_W+21+VL_W)    256 x 35          4096 x 43
TX queue link, per ch  1r1w   NUM_CELLS x (CELL_W+11)         256 x 19          4096 x 23
TT rings, per ch       1r1w   NUM_VL x 3+2(CELL_W+15+NUM_CH)  64 x 53           1024 x 63
RX queue link          1r1w   NUM_CELLS x (CELL_W+93)         256 x 101         4096 x 105
VL words, 2 banks      1r1w   NUM_VL x 4 x 32 (masked lanes)  64 x 128          1024 x 128
sequence numbers       1r1w   NUM_VL x 8                      64 x 8            1024 x 8
=====================  =====  ==============================  ================  ==============

Link, TT ring, VL and SN RAMs are written in full after reset (one entry per cycle: NUM_CELLS
or NUM_VL cycles); the others are only read where written.

Access budget
-------------

Per frame of ``n`` cells with ``r`` replicas; every port takes at most one access per cycle
(asserted).

==================  ===========================================  ==============================
RAM port            accesses                                     users, priority
==================  ===========================================  ==============================
packet bank b       1 write per cell; 1 read per cell per        line (TX readers, RX writers)
                    replica                                      round robin, then host
link read           1 per cell allocated; 1 per cell per         TX readers, free-list pop,
                    replica read, except the last cell           host readers
link write          1 per cell after the head; 1 per frame       init, RX writers, splice,
                    freed (splice)                               host writers
descriptor write    1 per frame (writer); 1 per release that     release write-back, RX then
                    leaves the refcount above zero               TX writers
descriptor read     1 per replica read; 1 per release            TX readers, then release
TX queue link       1 write per push (non-empty queue) or        command pop, requeue, push,
                    requeue; 1 read per pop                      flush
TT rings            read and write per push, pop, flush; read    pop, push, flush, settle
                    and write per settle
RX queue link       1 write per delivery; 1 read per pop         delivery, then pops
VL words            1 read per TT/RC host frame; host access;    table bus, settle, lookups
                    1 read per settle
SN                  1 read + 1 write per admitted TT/RC frame    round robin, 1 per 2 cycles
==================  ===========================================  ==============================

Load at 10 Gbit/s on every flight channel (a cell per 25.6 cycles per direction): packet banks
0.12 line accesses per bank per cycle. A line client waits at most 2 x NUM_CH - 1 = 5 cycles; an
RX writer holds up to four words and needs a free slot only for a full word, so a beat every
cycle is taken. Link read: TX readers at most 3/8 (one per 8 beats), pops one per cycle in the
rest, RX writers need at most 3/8. Link write: RX writers at most 3/8 and one splice per frame.
Releases and adds issue one per 2 cycles, a free included (below). A settle's refcount add takes
a release slot, ahead of releases.

Pools and reservations
----------------------

Six pools: 0 TX tt, 1 TX rc, 2 TX be, 3 RX tt, 4 RX rc, 5 RX be. A pool count holds its
reserved cells plus the cells of its frames. At sop a writer reserves MAX_FRAME_CELLS (24); one
reservation per cycle over all writers, RX writers first. It succeeds when the pool stays within
``pool_limit`` and the sum of pools within NUM_CELLS - 2 - 8 - NUM_WR, which keeps the two
free-list sentinels, the spare FIFO and one spare per writer out of the count, so a reserved cell
always exists. A host writer holds ready low until its reservation succeeds; an RX writer answers
``ok = 0``. At the end of the frame the descriptor write returns 24 - n; the free returns n.

Free lists. Two lists, A and B, each with head (a register), tail, count and a sentinel cell;
init links the even cells into A and the odd ones into B. A list pops at t (reads
``link[head]``), loads its head from the link RAM at t+1 and may pop again at t+2, so no RAM
output reaches a RAM address in one cycle. A pop takes an idle list with two cells or more (A on
a tie): one pop per cycle while both have cells, 0.5 per cycle when one is down to its sentinel.
Demand at minimum frames, three 10G receivers and three host writers: 0.835 pops a cycle, and TX
readers, ahead of pops on the link read port, 0.117. A splice joins the list with fewer cells
(compare registered), so the lists differ by at most one chain (24 cells). A splice writes
``link[tail]`` and the tail only, a pop loads the head only, and a list pops only with two
cells, so a splice never writes the word a pending pop reads (asserted).

Cells come from an eight-entry FIFO filled by the pops, line clients first: host writers may not
take its last NUM_CH cells. Host readers, last on the link read port, get the cycles pops leave
(about 0.05 a cycle at full host write load). Every writer keeps one spare cell: a new cell is
the spare and the spare is refilled in the background. An RX writer never meets a cell boundary
without its spare (asserted: its spare comes back within a cell time at 10G, and no beat is
lost); a host writer can, and holds ready low until it has one. Beats gather in place in the
writer's four-word FIFO (a beat is taken only while a slot is free); lanes of a last word past
the frame keep that slot's old bytes, which no reader passes on.

Release pipeline. Issue reads the descriptor; s1 gets the word, s2 holds it in a register and
decides: refcount write-back, or a free. A free hands head, tail, count and pool to a two-entry
splice queue and the pipe goes on; the splice waits only for RX writers on the link write port.
Issue waits while s1 is busy (one release or add per 2 cycles) and stops only when the splice
queue is full, a free in s2 counted in. A release issued 2 cycles after another of the same
descriptor reads on the edge of the first one's write-back and gets the old word, so s1 compares
its head with the previous cycle's write-back and takes that word into s2; with issue every 2
cycles no other write-back comes between (covered in ``km_buf_cells_chk``). Per 33.6-cycle
minimum frame time at 10G: six frees at 2 cycles, 3 TX descriptor reads ahead of them and, in a
post-swap pass, up to 9.6 cycles of adds: 24.6 of 33.6.

Pool room is compared from registers: "one more reservation fits" and "two more fit", the
second used in the cycle after a reservation into the same pool, so the compare stays off the
arbitration path and the limit is exact. Returned cells are subtracted a cycle late.

Descriptor
----------

=======  ======  =============================================================
field    bits    meaning
=======  ======  =============================================================
tail     CELL_W  last cell of the chain (splice)
ncells   5       cells of the chain (pool return)
pool     3       pool the cells are counted in
len      11      bytes stored, destination through SN (TX reader metadata); 0 for RX
vl       VL_W    VL index (TX reader metadata); 0 for RX
refcnt   2       replicas not yet released (TX)
=======  ======  =============================================================

Class, bound mask and priority travel in ``km_txdesc_t`` to the shaper and distributor; TX
queue entries hold head and length; RX queue entries hold head, length, channel, VL ID and SFD
time.

Host TX writers
---------------

The channel field is sampled at sop. tt and rc look up both banks of the VL words and check:
valid, tx_en, class of the writer, max(len, 59) + 5 <= MFS, destination = {ct_marker, vl_id},
VL mask & ch_en non-zero; all classes refuse Ethertype 0x891D and {ct_marker, pcf_vl_id}; be
needs sideband mask & ch_en non-zero. The active bank binds when it passes; while armed the
shadow binds when only it passes [R1]. The decision is made after eop, from a lookup issued at
eop (a frame stalled across a table write or a swap is judged on the tables of its decision),
so the whole frame is written first; a tt or rc frame whose channel field is NUM_VL or more is
dropped with ``tx_vl_drop`` on channel 0's port counters and no VL event; the eop beat of a TT/RC frame is held back and the tail beats carry padding to
59 bytes and the SN (0 after reset, then 1..255, wrapping to 1). The bound mask is mask & ch_en
at the decision: a channel disabled then gets no replica and no count. Refcount =
popcount(bound mask). A BE frame over 1,514 bytes (destination through payload), or a TT/RC
frame over 1,518 bytes on the wire, is refused (``q_drop`` / ``tx_drop``), whatever MFS. The
diagnostic frame is taken by the BE writer, or the RC writer when ``diag_rc``, only
at a frame boundary, alternating with host frames.

Queues and commands
-------------------

``ttpop`` answers two cycles later, or after a settle (below). ``cmd`` RC/BE pops the queue head, TT takes the given cell;
drop releases the replica. A done with ``aborted`` puts an RC/BE replica back at the head of its
queue (TT, or a disabled channel: released). A push over ``ref_limit[ch][class]`` or into a full
ring, or to a disabled channel, is released for that channel only. The per-class full flags are
registered from the next count against the limit of the cycle before (asserted equal to the
compare of the count), so a ``REF_LIMIT`` write applies from the second cycle after it. A disabled channel's RC/BE
queues are popped and released; its TT rings are flushed (``tt_flush``) by the disable flush:
128 cycles after the disable, so frames admitted before it are in their rings, one VL per
cycle or so; a disable during a pass starts it again. On the ring port it comes last (pop,
push, settle, flush) and skips the VL a settle holds: a settle waits at most for a flush
already issued, as for a pop or push, not for the sweep. The disable's ``q_drop`` and
``tt_flush`` counts are complete 0.1 to 12.6 µs after the CH_EN write (bench) and within
14.9 µs (flight), about 7.4 µs with a 1G frame on the line (measured); an RC frame still in the
shaper counts ``q_drop`` when it is released. A bank swap is handled by the settle.

A head the scheduler sees changes only by its command, so a command always pops the head it
was decided on. ``qhead.vld`` is low while the channel has been disabled for a cycle or more,
and from the cycle after an aborted RC/BE done until its requeue (or release); the disable
flush and the requeue go only while their queue is hidden and no command is in flight
(``cmd_vld`` low, command stage idle). A frame decided before a disable is sent; the flush
takes the rest once that command has popped. After an enable the heads show a cycle later.

TT frames across a commit
-------------------------

Rule. Old bank O, new bank N; a frame *starts* when a dispatch of O stages it (pops it from a
ring) on some channel.

=====================================================  ============================================
TT frame, admitted before the boundary                 under N
=====================================================  ============================================
not started by the boundary, VL TT in N                sent at the VL's first dispatch(es) on each
                                                       channel of N's mask
not started, VL RC in N                                released once as an RC frame with N's level
                                                       and mask
started under O                                        not sent on a channel only N adds; copies
                                                       left on channels N drops: ``tt_flush``
VL invalid, BE, or no enabled channel in N             every copy flushed, ``tt_flush``
class and mask the same in O and N                     nothing changes
=====================================================  ============================================

Design: settle per VL, decided from the rings themselves.

- A ring entry also holds the frame's bound mask and a *moved* bit. A frame is unstarted when
  its head is in the ring of every channel of its bound mask: NUM_CH rows of two entries,
  compared pairwise in one registered step (flight: 15 compares of CELL_W bits), no search.
- ``settle(v)`` in km_buf_settle, one at a time: read v's words of N (shadow while armed, active
  after the swap); lock v (pops and distributor pushes of v wait); read row v on every channel;
  decide per entry (table below); issue one refcount add per frame, then the RC descriptors,
  then one ring write per channel that changes. About 12 cycles.
- Triggers: a pop marked ``nb`` (staged for N's target cycle or later) while armed; any pop of
  a VL the post-swap pass has not reached yet, from the swap cycle on (the pass itself starts a
  cycle later); the post-swap pass itself (128-cycle hold, then every VL; it replaces the flush
  sweep); the undo pass (below). A triggered pop is answered after its settle; held pops are
  served round robin over the channels. A channel disable runs the disable flush above.
- An O pop (``nb`` = 0) that meets a moved entry answers a miss (``tt_empty``) and leaves the
  ring: the frame already belongs to N, so an O dispatch staged late cannot send a frame a
  settle has moved.
- Settle never reads O: entries carry their bound masks, so the retired bank is not read after
  the swap [R3].

A moved frame cannot start under O (see above), so *moved* is tested first; the unstarted
test applies to frames not moved.

====================  ====================================  ====================================
frame                 before the swap                       after the swap
====================  ====================================  ====================================
moved                 ―                                     release without count the copies on
                                                            channels not in N's mask
unstarted, N TT       append a copy on every channel of     as before, then release without count
                      N's mask not in the bound mask; if    the copies on channels not in N's
                      N's mask differs from the bound       mask
                      mask, set moved on all (the frame is
                      N's from its first N staging)
unstarted, N RC       ―                                     remove every copy; one RC descriptor
                                                            (N's level, mask & ch_en) to the
                                                            shaper
started               ―                                     copies on channels not in N's mask:
                                                            release, ``tt_flush``
N sends nothing       ―                                     every copy: release, ``tt_flush``
====================  ====================================  ====================================

Failed or moved commits: undo, not append-after-swap. N's first dispatches are staged up to
LEAD before the boundary, so a VL that moves channel must have its copy in the new channel's
ring before the swap; appending only after it would miss every dispatch within LEAD of the
boundary. So a settle before the swap stays, and its effects are undone when the epoch they
belong to ends without its swap: armed falling without a swap (a late or lost-sync end) or the
target cycle changing while armed. The commit's point of no return (host section) lies before
N's first staging, so no undo meets a frame staged for N: a failure or move comes before any
pre-swap settle, and after the point only a ``cc_num`` jump ends an armed commit.

- An entry carries *copy* (appended by a settle) besides *moved*, both tagged with a 2-bit
  epoch; the epoch steps at each arming, each target change and each armed fall without a swap.
  Marks of another epoch are *stale*: a stale copy is removed (release without count) and a
  stale moved mark is cleared (ignored until then) by any settle that meets it, the undo pass's
  included. The undo pass visits every VL, so none outlives it.
- An undo steps the epoch and starts the undo pass (every VL, no hold, like the post-swap pass);
  until the pass has settled a VL, its pops are triggered (held for its settle), so a stale copy
  never leaves. A swap during the undo pass restarts it as the post-swap pass.
- Every settle of the post-swap pass clears the marks it keeps, so after a pass no mark is left
  and the next epoch starts clean. The pass visits every VL, also those a triggered settle took
  first (a triggered settle keeps its marks: the pass's settle of that VL comes later). A swap or
  an epoch step restarts the running pass from VL 0.
- Ring room: rows are per VL, so appends meet only the VL's own frames. A channel that receives
  appends is outside the frames' bound mask, so it holds only this epoch's copies of the VL's
  unstarted frames (stale copies are removed first), at most TT_RING of them: an append never
  meets a full ring. The ``ref_limit`` refusal below is the one that can drop a copy.
- Commit rule: ``settle_busy`` (either pass running) holds arming, a target move and the release
  of the retired bank, so at most one epoch step (a failure) lands inside a pass and two bits
  never alias.

Settle engine, one settle in flight; a triggered settle goes before the pass's next VL:

::

  IDLE ─► VLRD     ─► VLWAIT   ─► VLDAT  ─► PROBE    ─► DECIDE    ─► APP
          N words     register    decode    row v,      frames of    copies
          (lock v)                          every ch    the rows     (slots)

    ─► ACT     ─► ADD     ─► RCD      ─► WRITE              ─► IDLE
       actions    one per    one per     one ring write per
                  frame      RC frame    channel, unlock v

DECIDE, APP and ACT are one registered step each (frames; copies and their ring slots; actions
and refcount deltas), so no decision path spans more than one of them. Timed alone in the
flight configuration (Yosys and OpenROAD, ASAP7 slow corner, before placement, ports budgeted
20 % of the 2 ns period): km_buf_settle +823 ps worst (a ``pop_hold`` output), every decision
register above +1 ns; km_buf_txq's ring write with the ``ref_limit`` room +746 ps. The whole
flight design was not synthesized.

Ports: txq ``stl`` request (probe, or write with an action per ring slot: keep, keep and set
moved, remove with a release, remove with a counted release, remove without release; up to two
appends) and its row answer; ``pop_old`` (armed and not ``nb``), ``pop_hold`` and the epoch into
txq; ``add`` to km_buf_cells; ``rcd`` (``km_txdesc_t``) to the shaper merge in km_buf_mgr;
``lock_vl`` to the distributor and the disable flush; VL word reads through km_buf_vltab.

References. ``release without count`` is an ordinary replica release with no ``tt_flush``.
Appends add their number to the refcount (one add per frame, accepted by the release pipeline
before the ring writes, so no new copy is sent and released first). An RC move removes every
copy without a release and adds ``RC channels − copies found`` (signed, REF_W + 1 bits): the
frame is unstarted and not moved, so all its references are in the rings. An append into a full
ring is dropped for that channel (``q_drop``) and left out of the add. An append is also held to
``ref_limit[ch][tt]``: txq takes the room below the limit when it accepts the write and refuses
the appends beyond it (and on a disabled channel), releasing each one's reference (``q_drop``),
since the add has already counted it.

Interfaces. ``km_tt_pop_t`` carries ``nb``, set by km_tt_sched from the bank of the dispatch
entry it stages: on a channel in both masks a pop just before the swap is either O's last
dispatch or N's prefetched first one, and only the scheduler knows which. The distributor push
carries the bound mask; km_buf_mgr merges settle RC descriptors with the RC writer's in front of
the shaper (no second ``KM_VC_TX``).

Cost. A ring entry adds its bound mask, *moved*, *copy* and their 2-bit epoch: rows of 64 x 53
bench, 1,024 x 63 flight. Per settle: one VL word read, one ring read and at most one write per
channel, one release-pipeline slot per frame. A settle takes at most SETTLE_MAX = 17 + NUM_CH cycles
(bench 19, flight 20; 13 steps, 1 for the VL word register, 2 for two adds at one per 2 cycles,
1 + NUM_CH for an add behind an issued release and the TX descriptor reads), asserted per settle
in ``km_buf_settle_chk``. The post-swap pass takes 128 + SETTLE_MAX × NUM_VL cycles (bench
2.7 µs, flight 41 µs), the undo pass SETTLE_MAX × NUM_VL; a triggered pop waits at most NUM_CH + 1
settles, (NUM_CH + 1) × SETTLE_MAX cycles (bench 114 ns, flight 160 ns, asserted outside a swap
or epoch step), which the code-16 LEAD minimum counts (``units/sched.rst``). Also asserted there: no swap and epoch step in one cycle;
at most two epoch steps while ``settle_busy`` stays high (a pass's own, then one failure); a
settle never writes back a mark of another epoch; a post-swap pass settle keeps no mark.

Limits. A frame whose copy was dropped on one channel at push (``q_drop``) counts as started.
A frame admitted within about 128 cycles of a settle of its VL goes at the next dispatch, as a
frame admitted after staging does. The ``ref_limit`` room is taken when txq accepts the write,
so releases of other frames in the same cycles are not counted (the limit holds, conservatively).
A frame the scheduler already popped for a target that then moves is the scheduler's: the undo
restores the rings, not staged frames. RC frames whose VL becomes TT are outside the rule.

Drops and counters
------------------

===============================================  ============================================
drop                                             counter
===============================================  ============================================
TT/RC host frame fails a check                   ``buf_sta_vlevt_o`` KM_VC_TX_DROP for the VL
TT/RC host frame admitted                        ``buf_sta_vlevt_o`` KM_VC_TX
TT/RC host frame, VL field >= NUM_VL             ``tx_vl_drop`` on channel 0
BE host frame fails a check                      ``q_drop`` on each channel of its sideband mask
shaper drop (``shp_buf_rel_drop_i``)             KM_VC_TX_DROP for the VL, frame freed
replica over the reference limit, ring full,     ``q_drop`` on that channel
channel disabled since the decision; settle
append refused
RC/BE replica flushed from a disabled channel,   ``q_drop`` on that channel
or aborted and released there (no requeue)
TT ring entry flushed (settle, disable)          ``tt_flush`` on that channel
RX reservation refused                           none here: km_ingress counts ``no_buffer``
===============================================  ============================================

Port events are summed per channel and leave one per cycle (a 6-bit pending count, saturating).
VL events from the two VL writers and the distributor leave one per cycle, round robin.

RX frames are delivered by km_redundancy after ``fin``; a delivery from a channel whose writer
has not yet written the descriptor waits (``buf_red_rdy_o`` low) so a free never reads a stale
descriptor.

After reset the link RAM is built (NUM_CELLS cycles); meanwhile RX reservations are refused
(``ok = 0``) and host writers hold ready low.

Latency and throughput
----------------------

RX reservation to ``buf_ing_rsv_ack_o``: 2 cycles plus the wait for other RX writers (at most
NUM_CH - 1), asserted within 8. Read command to first beat: about 8 cycles (descriptor read,
link and two SRAM accesses). A reader accepts its next frame once the last word of the current
one is requested. The unit bench measures minimum frames read back to back: 0.96 beats per
cycle in both configurations, against 0.3125 for 10 Gbit/s.

Known limits
------------

- The table bus stays closed until the VL-table clear after reset (NUM_VL cycles) is done
  (``buf_host_init_done_o`` into km_host_ctl), so no request meets the clear.
- ``host_all_regs_i.en`` is not used; channel enables are.
- ``rate`` in the transmit metadata is 0; the scheduler sets it.
