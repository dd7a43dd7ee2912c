km_tx_mac, km_rx_mac
====================

Transmit and receive MAC of one channel, 64-bit, on clk_core. Both carry ``km_xgmii_t`` words at
every rate; the PHY interface gearboxes them for GMII and MII.

Transmit
--------

::

  sch beats + meta ─► skid (2) ─► framer ─► chunk reg ─► lane packer ─► word reg ─► phy
   abort ────────────────────────┘  │          │ CRC,      (16 lanes)      │
                                    │          │ FCS fill                  ├─► done, events
                                    └─ frame record (2) ───────────────────┘   at the /T/ word
  rxm pause ─► pause timer ─► txm_sch_paused_o

=================  ==========================================================================
sub-module         role
=================  ==========================================================================
km_tx_mac          skid buffer, framer, CRC stage, diagnostic-frame recognition
km_tx_mac_done     frame records (framing end to /T/), start time, done and events
km_tx_mac_pack     writes chunks of up to 8 bytes at any lane of a 16-lane window, emits full
                   words into the output register
km_tx_mac_pause    PAUSE timer
km_tx_mac_ahead    line bytes held or still to frame, the scheduler's decision gate
=================  ==========================================================================

``km_crc32_64`` (both MACs and the commit image check) takes 1 to 8 bytes a cycle through one
eight-byte XOR tree: the state is XORed onto the first four bytes, the ``n`` bytes are moved up to
end at lane 7 (leading zero bytes leave a zero state unchanged), and for ``n < 4`` the state
bits not yet shifted out pass on as ``crc >> 8n``, as in the table-driven form. Same function as
one tree per byte count, in about a quarter of the gates.

The framer turns each frame into chunks, one per cycle:

=========  ==================================================  =======================
chunk      bytes                                               from
=========  ==================================================  =======================
PRE        /S/, 0x55 x 6, 0xD5, after ``skip`` idles           sop at the skid head
DATA       frame bytes, zero pad to 60 bytes                   each beat, pad states
FCS        FCS (filled in from the CRC register), /T/, 3 idle  after the last data
ABORT      /E/, /T/, 6 idle                                    abort
IDLE       the rest of the IFG: 8 idle (5 after ABORT), less   after FCS or ABORT
           the DIC deletion
GAP        idles to the end of the last IFG word, at the last  framer idle, port rate
           frame's rate                                        changed (below)
=========  ==================================================  =======================

The IFG counts /T/ as its first byte: /T/ plus 11 idles is 12 byte times from the last FCS byte
to /S/ (on GMII and MII /T/ becomes a tx_en-low byte).

/S/ placement:

=========================  ================================================================
case                       /S/ lane
=========================  ================================================================
rate differs from last     lane 0 (a word never mixes two rates)
10 Gbit/s                  next lane 0 or 4, held frames too; DIC: the IDLE chunk deletes up
                           to 3 idles while the deficit stays within 0..3, otherwise PRE
                           inserts them and the deficit drops by as many; a rate change
                           clears it
held frame, 1G and 100M    lane 0
1 Gbit/s, 100 Mbit/s       where the IFG ends, any lane
=========================  ================================================================

The word with a held frame's /S/ carries ``hold``. A held /S/ on lane 4 leaves 4 byte times
(3.2 ns) after its word's edge, so the MAC reports the lane of every held /S/ to the scheduler
(``txm_sch_held_sop_o`` with ``txm_sch_sop_lane4_o``, registered, one cycle after the PRE
chunk), which steps that frame's launch 3 ns earlier (``units/sched.rst``, launch). Back-to-back
held frames then keep the IFG between 9 and 15 bytes and average 12, like any other frames:
69-byte held frames leave with gaps of 11, 11, 11 and 15 bytes, where lane 0 alone would need
11, 11, 11 and 19. A held frame framed at the next bank's rate just before a swap, the port
still at the old rate, ends with a GAP at its own (the new) rate unless the next frame's sop is
already at the skid head; a held frame behind it then loses its lane-4 start: a gap of 16 to 19
bytes where lane 4 gives 12 to 15, up to 3.2 ns later at 10G, inside the scheduler's lane pad
(``units/sched.rst``).

The last IFG word, if partly idle, stays in the packer until the next frame's PRE fills it. It
holds only idles, so the PHY sends idle meanwhile. Every other word, including the /T/ word and
full idle words, is pushed as soon as it is complete. Once the port rate differs from the rate
of the last frame framed, the idle framer fills that word with a GAP chunk at that frame's rate
in its next free slot, unless the sop at the skid head is of that rate (its PRE fills the word):
the word goes to its own adapter without waiting for a frame, that line gets its IFG and the
GAP's idles, and the next PRE, at the new rate, starts on lane 0 with no skip. Without a rate
change the framer sends no GAP.

Outputs:

======================  =====================================================================
output                  meaning
======================  =====================================================================
txm_phy_*               one word per transfer, valid held until ready; rate tag per word
txm_sch_beat_rdy_o      skid not full (registered)
txm_all_done_*          one per frame, in send order, the cycle after its /T/ word is
                        accepted; start_ns = time when its /S/ word was accepted +
                        path_lat[rate]; aborted = 1 if an ABORT chunk ended it
txm_sta_evt_o           tx with tx_octets (destination through FCS, pad included) per sent
                        frame; abort per aborted frame; same cycle as done
txm_sch_paused_o        PAUSE timer running, from the cycle after the load
txm_sch_held_sop_o      one cycle per held frame, in send order, when its PRE chunk is formed;
                        ``txm_sch_sop_lane4_o`` beside it: that /S/ is on lane 4
txm_sch_ahead_ok_o      every accepted frame started and at most 64 line bytes held or still to
                        frame (decision gate, below); registered
txm_sta_diag_sent_o     with done, for a frame sent (not aborted) whose source is the station
                        address, Ethertype 0x88B5 and first payload byte 1: the diagnostic frame
======================  =====================================================================

Abort: a pulse targets the newest frame that is not held and whose framing has not ended (its
sop may be accepted in the pulse cycle); held frames queued behind it are untouched. It fires
when the framer reaches that frame's data or pad: ABORT goes right after the bytes already
framed, and the frame's remaining beats are discarded up to eop. A pulse with no such frame
(nothing in progress, or its FCS chunk already out) is ignored: the frame ends with a good FCS
and aborted = 0. A held frame is never cut (asserted).

PAUSE: quanta x 512 bit times of ``host_txm_rate_i``, counted in 0.2 bit time units (steps of
100, 10, 1 per core cycle at 10G, 1G, 100M); quanta 0 clears. The MAC blocks nothing itself.

Throughput and latency: one chunk and one word per cycle while the PHY is ready. A frame costs
its beats + pad + 3 chunk cycles (a 64-byte frame: 11 cycles for 10.5 words). sop accepted at
cycle c gives the /S/ word on ``txm_phy_vld_o`` at c+3 with nothing ahead of it.

PAUSE and priority reaction. 802.3 lets a paused MAC finish only the frame in progress. Here
the frame in progress is the one the scheduler decided before it saw the reason to hold it; it
may still reach the pins behind the tail of the frame before it. From the documented pipelines:

=================================================  ================  =========================
term                                               10G / 1G / 100M   from
=================================================  ================  =========================
PAUSE end at the pins to the /T/ word at the MAC   11+6.4+6.4 /      SFD latency (receive,
                                                   13+8 / 85+40 ns   below) + one PHY cycle
                                                                     (+ one word, lane-4 /S/)
PAUSE pulse, timer load, paused register           6 cycles, 12 ns   4 after /T/, 1, 1
decision to /S/ at the pins, behind a frame        136 / 81 / 81     MAC at most 64 (gate,
(stream idle, its tail still buffered)             bytes + 7 pad     below), PHY FIFO (8
                                                   = 114 / 704 /     words / 8 bytes +
                                                   7,040 ns          gearbox word), adapter
decision to /S/, idle line                         77 / 131 /        read 48 ns, 3 cycles,
                                                   715 ns            2.5 PHY cycles + 1 ns, pad
**last BE start after the PAUSE end**              151 / 737 /       sum of the first three
                                                   7,177 ns          (the larger decision term)
RC eligibility to the last decision passing it     78 ns +           writer and enqueue 20
over                                               (2 NUM_VL + 2v    cycles, one sweep, the
                                                   + W + E) cycles   VL's slot 2v, sweep
                                                   for VL index v    stages 4, output FIFO 8,
                                                                     settle 6, decision 1;
                                                                     credit waits W, E (below)
**lower frame start after a higher eligibility**   \+ decision to    448 / 1,038 / 7,374 ns
                                                   /S/               + (4v + 2W + 2E) ns bench
                                                                     (sweep 256 ns), at most
                                                                     700 / 1,290 / 7,626 ns
                                                                     + 2 (W + E) ns
=================================================  ================  =========================

Credit waits. The shaper's sweep steps past a VL only with an output credit, and a credit
returns when the distributor takes a release (``units/sched.rst``, km_rc_shaper). W is what
delays that from the RC frame's eop at the host port to the decision: 2 cycles, plus per event
in that time (a frame written in it, or still in its writer then, one per writer):

======================================================  ======  ===============================
per                                                     cycles  what it holds
======================================================  ======  ===============================
TT or BE frame (host or diagnostic)                     2       distributor: grant, push
TT push that a settle lock holds (around a commit)      +20     SETTLE_MAX, rounded to the slot
RC frame into the shaper: host, diagnostic, or a TT     2       the enqueue's credit, 2 cycles
frame a commit moves to RC (the frame's own included)
RC frame the shaper drops (VL queue at ``rc_depth``)    +24     distributor: free and count,
                                                                the free's turn at the release
                                                                pipeline (bench +20)
frame a channel starts from its RC or BE queues,        2       push wait: the channel's list
requeues, or flushes (channel off)                              slot
TT dispatch entry, settle or flush ring operation of a  2       TT push wait: the channel's
channel                                                         ring slot
======================================================  ======  ===============================

A push that a channel refuses (class full, channel off) while its last refusal waits for its
release, and a TT push behind the ring's releases (a refused TT push, entries a settle removes,
a flush), wait for those releases: up to 88 cycles each (bench 72; four release sources per
channel, each taking its turn among 11 requesters at the release pipeline, bench 9, 2 cycles a
turn). There these and a drop's free also wait for settle adds (2 cycles each) and TX
descriptor reads, which go first, and for RX link writes while the splice queue is full.

E. A frame enters the shaper only with two credits free. While W's causes keep three of the four
in use and the sweep releases back to back, it waits: at most 2 cycles per RC frame the shaper
holds when it arrives (Q), E <= 2Q + W, and 0 with two credits free. The row counts E whole,
though the frame loses a pass only when the wait runs past the next pass start. No test fills
the output FIFO (``c_no_credit`` is missed) or measures W or E.

Decision gate. The scheduler decides a lower-class frame only while ``txm_sch_ahead_ok_o`` is
set and no held frame is still in the PHY hold (``units/sched.rst``, decision). The flag
(``km_tx_mac_ahead``) means: every frame accepted has its PRE chunk formed, nothing in the MAC
is at a rate other than the port rate (old-rate words, the idle end of the last IFG included,
would hold up its one output at the old rate after a rate change), and the MAC holds or has
still to frame at most 64 line bytes, the 64 the table counts (skid 16, chunk 8, packer 16, word
8, FCS 4, IFG 12):

=====================  ==============================================================
term                   line bytes
=====================  ==============================================================
word register          8 when valid
packer                 its fill
chunk register         skip + n when valid
rest of the frame      DATA, PAD: max(len, 60) − framed + 16; TAIL1: 16; TAIL2: the
                       IDLE chunk
=====================  ==============================================================

The sum is registered, then compared, so the flag is two cycles old; without a new frame the
count only falls. A sop accepted clears the flag from the next cycle, the first in which the
scheduler's stream can be idle, and a PRE formed keeps it clear one more, until that frame's
rest is in the sum. A port-rate change reaches the flag two cycles late, inside the scheduler's
settle. A short frame, whose pad the MAC makes after the stream has ended, thus holds the next
decision until its pad is framed.

After a port-rate change lower frames wait until the old adapter has taken the GAP word. With
the last FCS on lanes p to p+3, /T/ is on lane p+4 mod 8 and 11 idles follow (at 10G less the
DIC deletion d). For p = 1 to 3 (/T/ on lane 5 to 7; at 10G with d < p) they fill the next word
and spill into a third, the GAP's; otherwise the word right after the /T/ word is the GAP's or a
full idle word. The wait is thus at most two word times of the old rate after that adapter took
the /T/ word, 12.8 / 128 / 1,280 ns from 10G / 1G / 100M, plus 3 cycles until the flag is set
(on an idle old line, within the scheduler's settle); the first frame at the new rate then
starts as on an idle line. With the old clock stopped the word waits until that adapter's gate
goes DEAD, about 256 ns (``CLK_DEAD_NS``, ``units/phy.rst``), and drops it (no ``phy_dead``: it
carries no frame); while the gate flushes after the clock's return it waits for LIVE.

Line time. The flag reopens with at least 57 bytes still in the MAC: 456 / 4,560 ns of line at
1G / 100M, far above the next frame's decision to sop at the MAC. At 10G it is 46 ns, plus the
PHY FIFO's 64 bytes whenever the MAC is backpressured. Without backpressure, back-to-back minimum
frames (84 line bytes, 67.2 ns, at any length up to 64 bytes) keep the line full while decision
to sop stays under about 49 ns; the bench measured 22 to 36 ns (one channel loaded).

The testbench holds BE starts and priority to these figures, priority with v, W and E taken as 0
(``dv/tb/km_tb_txchk.c``): tb_tx_pause and tb_tx_pause_station check BE starts against the
PAUSE figures, tb_rc_prio priority. tb_pause_sweep_10g, _1g and _100m (seeds 103, 101, 102)
measure the last BE start after a swept PAUSE: 108.4 / 564.1 / 5,028.3 ns against 151 / 737 /
7,177; tb_pause_short_10g and _1g 120.1 / 666.0 ns with padded short frames; tb_pause_rate_1g
and _100m 81.5 / 1.7 ns after commits from 1G and from 100M to 10G; tb_pause_rate_10g_1g,
_1g_100m and _100m_1g 499.8 / 246.1 / 519.3 ns after commits 10G to 1G, 1G to 100M and 100M to
1G. No make target measures the decision-to-/S/ terms themselves.

Receive
-------

::

  phy word ─► in reg ─► aligner (lane 4 → 0) ─► classify reg ─► checker ─► held beat ─► out reg
  phy sfd  ─► stamp queue (4) ──────────── pop per /S/ ──────────┘  CRC     verdict ─► events,
                                                                              PAUSE

=================  ==========================================================================
sub-module         role
=================  ==========================================================================
km_rx_mac          frame checker, FCS strip, PAUSE decode, stamp adjust, outputs
km_rx_mac_align    input register; realigns a frame with /S/ on lane 4 to lane 0 (10G only);
                   classifies each aligned word (/S/, preamble, end lane: the first control
                   other than /E/, /E/ before it, PAUSE destination, Ethertype and opcode)
km_rx_mac_stamp    shift-register queue of SFD times
=================  ==========================================================================

Aligner: with /S/ on lane 4 the aligned word is this word's low half above the previous word's
high half, one word out per word in. The shift ends at /T/ (the rest of that word is IPG) or at
a lane-0 /S/. A /T/ in the held half is flushed in the first cycle without an input word. IPG of
5 bytes or more (the receive minimum) loses nothing; a shorter one may cut the earlier frame,
which then ends with phy_err.

Checker, per aligned word: a beat is held back one word because the FCS can straddle it and the
next word; the held beat leaves when the next word arrives, and the last beat leaves the cycle
after the /T/ word with its flags. The two-word view also decides PAUSE before the first beat
leaves: bytes 0-5 of word 0 and bytes 12-15 of word 1.

======================  =====================================================================
output                  meaning
======================  =====================================================================
rxm_ing_*               beats, destination first, FCS stripped; sfd_ns and rate with sop;
                        fcs_err, runt, oversize, phy_err with eop; never backpressured
rxm_txm_pause_*         one pulse per good PAUSE frame, with its quanta
rxm_sta_evt_o           per frame, with its eop beat (an oversize frame's once it ends on the
                        line): rx and rx_octets (destination through FCS as received,
                        saturating at 2,047) for every frame; one of phy_err, runt, oversize,
                        fcs_err (below); pause_rx for a good PAUSE
======================  =====================================================================

Error handling:

============================  ===================================================  ==========
case                          frame                                                counted
============================  ===================================================  ==========
preamble or SFD wrong         not delivered, skipped to /T/                        phy_err
/E/ or other control in data  delivered, flagged at eop                            phy_err
/S/ inside a frame            frame ends there, flagged; the new frame starts      phy_err
                              (a bad preamble right after it is only flagged)
idle etc. instead of /T/      frame ends at it (a frame cut short), flagged        phy_err
FCS wrong                     delivered, flagged                                   fcs_err
< 64 bytes                    delivered, flagged (4 bytes or less: not delivered)  runt
> MAX_FRAME (1518)            cut at MAX_STORED (1514) bytes, eop with the flag,   oversize
                              rest dropped up to /T/ (or /S/) but counted in the
                              octets; FCS not checked
PAUSE                         consumed, never delivered; loads the timer if FCS    pause_rx
                              good and no other flag (64 to 1,518 bytes)
============================  ===================================================  ==========

Every frame counts ``rx`` and its octets, and at most one error, the first of ``phy_err``,
``runt``, ``oversize``, ``fcs_err``; a runt's FCS is not checked. PAUSE: destination
01-80-C2-00-00-01 or the station address, Ethertype 0x8808, opcode 1; any length from 64 to
1,518 bytes (bytes after the quanta are padding and ignored).

SFD stamp: one stamp per /S/ (the PHY interface toggles once per /S/), popped at the frame's
first word after /S/ (at /S/ for a bad preamble), so the pulse has several cycles of margin.
A pop that finds the queue empty owes a stamp and discards the next late one, so order
recovers (asserted never to happen).

``sfd_ns = time_ns at the pulse + lane offset - latency``, the latency being the PHY interface's
mean from the PHY edge that samples the SFD to the pulse:

=========  =============================  =============  ===========
rate       lane offset                    latency        sum
=========  =============================  =============  ===========
10G, S0    SFD lane 7: 5.6 → 6 ns         11 ns          -5 ns
10G, S4    SFD lane 3: 2.4 → 2 ns         11 ns          -9 ns
1G         0                              13 ns          -13 ns
100M       0                              45 + 40 ns     -85 ns
=========  =============================  =============  ===========

At 100M the extra 40 ns refers the stamp to the SFD's first nibble. The rest of the path
(PHY chip, pins) is in the per-port, per-rate rx_delay register. The 64-bit add is split: the
low half at the pop, the high half when the sop beat leaves.

Latency: a beat leaves 3 cycles after the word that follows it enters; the eop beat, its flags,
events and the PAUSE pulse 4 cycles after the /T/ word enters (/S/ on lane 0; on lane 4 add one
word or one quiet cycle); an oversize frame's eop 4 cycles after the word that passes
MAX_FRAME, its event 4 cycles after its /T/ word. Back-to-back minimum frames with minimum IPG
at one word per cycle, /S/ on either lane, are handled without loss.

Checks
------

Bound checkers ``km_tx_mac_chk``, ``km_tx_mac_ahead_chk`` and ``km_rx_mac_chk`` (concurrent SVA):

- transmit: output and input valid/ready stability, empty only at eop, held word has /S/ on
  lane 0 (10G: lane 0 or 4), a lane-4 report only with a held start, 10G /S/ on lanes 0 and 4
  only, at most one /S/ and one /T/ per word and never both,
  /S/ only between frames, rate constant inside a frame, a done only for an accepted sop, at
  most 4 frames outstanding, a pending abort aims at a frame in flight, a held frame is never
  cut, skid and record queues never over- or underflow, packer fill bounds, PAUSE load and
  clear; the decision gate set only while the unpipelined count is at most 64 and no accepted
  frame waits for its PRE and, once the port rate has been stable for two cycles, only while no
  word, chunk, packer lane or frame in the MAC is at another rate; no frame framed past its
  length; an idle framer whose partly idle last word is at a rate other than the port rate loads
  a GAP chunk of that rate in its next free slot, unless the skid head is a sop of that word's
  rate, and a GAP taken fills that word to exactly 8 lanes with idles at the packer's rate.
- receive: sop and eop alternate, empty and flags only at eop, frame length bound, stamp queue
  never over- or underflows, one beat per cycle from the checker, every verdict reported, PAUSE
  pulse beside its event, octets only with rx, an oversize frame's event once and before the next
  frame's, octets past MAX_FRAME only with oversize or phy_err, lane shift only at 10G.

Known limits
------------

- Lane-4 frames at 10G deliver their end one XGMII word (or one quiet core cycle) later.
- After /S/ inside a frame, a bad preamble of the new frame is flagged on that frame instead of
  dropping it.
- The DIC deficit is kept across idle periods; it only ever shortens a gap after the line was
  already idle longer, which is safe.
