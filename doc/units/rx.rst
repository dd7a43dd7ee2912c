km_ingress, km_redundancy
=========================

Receive filter per channel and the redundancy manager behind it.

::

  rxm[c] ─► s0 ─► s1 .. s(V-2) ─► s(V-1) ─► s(V) frame stage ─┬─ beat FIFO (32) ─► writer ─ rsv, beats, fin ─► buf rxw[c]
            │      │ s2: PCF fields ─► sync engine       class, admit  └─ eop ─► check c0..c4 ─► verdict FIFO ─┘   │
            │      │             window compare ◄── win (8) ◄── acc walker     ▲                                    ▼
            │      │                                                           │ result FIFO (3)         descriptor FIFO (4)
            └─ VL lookup ─► req FIFO[c] (2) ─► km_ing_vltab (shared, slot c) ──┘                                    │
                                                                                                                    │
  ing[0..NUM_CH-1] ─► red: merge r0 ─► rs ─► r1 RAM ─► r2 ─► r3 decide ─► output FIFO (8) ─► buf ◄───────────────────┘

V = ``VLT_LAT`` = 2 × NUM_CH + 2 (bench 6, flight 8).

Sub-modules
-----------

============== ==============================================================================
module         does
============== ==============================================================================
km_ing_vltab   one instance in km_top for every channel: VL receive fields, one RAM per bank, read
               in fixed slots; snoops FLAGS, SIZE, BAG; owns JIT
km_ing_acc     KM_TBL_ACC of the channel (two banks, count word), walker over the active bank
km_ing_win     NUM_WIN window registers, parallel compare with the SFD time, retire, load
km_ing_pcf     PCF field extraction and the Ethertype/length/MAC-flag check
km_ing_check   verdict pipeline: MFS, window, GCRA, SN for each rule set; receive state RAM,
               expiry sweep
km_ing_wr      beat FIFO, reservation, writes, fin, descriptor FIFO, VL events
km_red_vltab   SKEW words (owned, both banks in one RAM word), deliver-all (snooped, 2 banks)
============== ==============================================================================

Storage
-------

Per ingress channel (bench / flight), and the shared VL table once. RAM contents are never
trusted before a write: a flop vector marks VL entries whose FLAGS word was written and
receive-state entries written since reset (fresh otherwise [R2]). The VL RAMs are one per bank,
not a bank address bit, so that both banks can be read in the same cycle during TRANSITION.

======================== ====== ========================= ============ ==============
what                     kind   depth x width             bench        flight
======================== ====== ========================= ============ ==============
VL words (shared, once)  1r1w   2 x NUM_VL x 104: flags   2 x 64 x 104 2 x 1024 x 104
                                21, size 19, BAG 32, JIT
                                32 under a write mask
VL written bits (shared) flops  2 NUM_VL                  128          2048
VL request FIFOs         flops  NUM_CH x 2 x (VL_W + 3)   2 x 2 x 9    3 x 2 x 13
ACC open | close | VL    1r1w   2 NUM_ACC x (64 + VL_W)   64 x 70      512 x 74
receive state            1r1w   NUM_VL x 64 (tag, PSN,    64 x 64      1024 x 64
                                base B on 40 bits)
fresh bits               flops  NUM_VL                    64           1024
expired bits             flops  NUM_VL                    64           1024
VL result FIFO           flops  3 x 208 (both banks)      3 x 208      3 x 208
beat delay line s1..s(V) flops  V x 142                   6 x 142      8 x 142
beat FIFO                fifo   32 x 71 (km_fifo_sync)    –            –
======================== ====== ========================= ============ ==============

Redundancy: SKEW NUM_VL x 2 x 32 (1r1w, banks 0 and 1 as lanes of one word), deliver-all
2 NUM_VL flops, state NUM_VL x 105 (tag, last SN, last delivery + SKEW_MAX, SN-0 delivery +
SKEW_MAX and its valid bit; 1r1w), a valid bit and two expired bits per VL in flops, output FIFO
8 deep. The beat, verdict, descriptor and output FIFOs and the VL result FIFO are km_fifo_sync
(prim).

Ingress pipeline
----------------

======== =====================================================================================
stage    work
======== =====================================================================================
s0       input register; destination compare with CT_MARKER, PCF ID, station address; VL
         lookup request (index = destination low VL_W bits, active and transition) into the
         channel's request FIFO of the shared table
s1..     delay line of the beats with their s0 classification, 2 × NUM_CH + 1 stages
s2       PCF fields (beat number, length, Ethertype, MAC flags), as without the table
s(V-1)   window compare of the SFD time against the 8 registers
s(V)     frame stage: VL fields popped from the result FIFO (both banks); class (VL / BE),
         unknown VL, station filter, admission to the beat FIFO, window take, byte count, SN
         (last byte)
c0..c4   at eop of an admitted frame: state read (c0); RAM data, t + JIT − BAG and t − BAG per
         rule set (c1); compares with B and B + BAG per rule set (c2); reasons, verdict and new
         base (c3); verdict out and state write (c4). Verdict 4 cycles after eop
writer   rsv pulse → ack (ok, head) → beats (first in the ack cycle) → fin (keep, len) with the
         verdict → descriptor to the redundancy manager when kept
======== =====================================================================================

Receive latency from s0: the frame stage, admission, verdict, descriptor, host RX stream and VL
events come V cycles after s0 (bench 12 ns, flight 16 ns; 2 × NUM_CH cycles more than a
per-channel table read at s0, bench 8 ns, flight 12 ns). PCF fields still leave at s2, so the
sync engine's receive pipeline figure and the permanence timing do not change.

Shared VL table
---------------

=========================  ============================================================================
item                       rule
=========================  ============================================================================
request                    at s0 of a VL sop (CT_MARKER, not the PCF ID) into the channel's two-entry
                           request FIFO, with ``active`` and ``transition`` sampled at s0
slots                      ``slot_q`` 0, 1, .., NUM_CH − 1, free-running from reset; in slot c the head
                           of FIFO c reads both bank RAMs (the old one only if its ``transition``)
latency                    read at most 2 × NUM_CH − 1 cycles after the push; RAM data, bank select and
                           fields into the channel's result FIFO the cycle after the read, inside
                           ``VLT_LAT`` = 2 × NUM_CH + 2 cycles from s0
result FIFO (ingress)      three entries, popped by the VL sop at the frame stage; asserted never empty
                           there. A missing answer reads as an unknown VL
request FIFO               two entries; asserted: no push into a full FIFO
JIT read-back              takes a slot whose channel FIFO is empty: at most 4 × NUM_CH − 1 cycles of
                           wait, ack 4 × NUM_CH + 2 cycles after the request at most (bench 10, flight
                           14), below TBUS_TIMEOUT (16); asserted. Without traffic it answers as a
                           private table (2 cycles)
writes                     never wait: FLAGS, SIZE and BAG snooped, JIT owned (acked the next cycle),
                           each into its lane of the shadow bank's word under the write mask
``vlt_old_busy``           high while a queued or incoming lookup has ``transition`` set or an
                           ``active`` other than the current one, i.e. will read the shadow bank; the
                           commit's release and the shadow VL writes after a BANK write wait for it
                           (``units/host.rst``): the VL write at most VLT_LAT cycles; the release as long as
                           new lookups keep arriving in TRANSITION (24 cycles by a model with runts on
                           three channels)
=========================  ============================================================================

Demand is one lookup per frame, at 10G one per 33.6 cycles per channel on average, against one
read per cycle for all channels. The FIFO depths rest on a model of 2- and 3-word frames at random
alignments (sops at least 2 cycles apart), not on a proof; the assertions above watch them. Answers
carry no sequence number: a lost or late answer would shift the pairing of answers and sops on
that channel until reset, with the tag compare refusing a wrong VL's fields as ``unknown_vl``.

The input is never backpressured. A frame enters the beat FIFO at sop only with two free
entries and room for its verdict (4 frames); otherwise it is dropped whole and counted
``no_buffer``. Inside a frame a non-eop beat needs two free entries, so the eop beat always
fits; a frame that lost a beat is freed at fin (``keep = 0``) and counted ``no_buffer``.

The reservation request is a one-cycle pulse. Reservation, writes and fin of one frame finish
before the next reservation; a frame costs ``9 + ack latency`` cycles at the writer, against
33.6 cycles per minimum frame at 10G. A private smoke run at one beat per 1.6 cycles in bursts
with ack latency 1-7 kept up without loss.

Checks and counters
-------------------

The verdict is made at eop; the first failing check in this order decides:

================================== =================== ===========================================
check                              drop counted as     note
================================== =================== ===========================================
destination = PCF, not a good PCF  port ``pcf_drop``   Ethertype 0x891D, 60 bytes, no MAC flag
VL lookup: valid, rx_en, tag,      port ``unknown_vl`` at sop, nothing buffered
TT or RC
BE: station, broadcast, promisc    port ``addr_drop``  at sop, nothing buffered
beat FIFO full                     port ``no_buffer``  whole frame
MAC error flag                     (MAC counters)      freed
len + 4 > MFS                      KM_VC_MFS_DROP      [R11]
TT: no open window took the frame  KM_VC_TT_DROP
RC: t + JIT < B + BAG              KM_VC_BAG_VIOL      GCRA on base B, below [R6]
SN integrity (flag set)            KM_VC_INTEGRITY     SN 0, or PSN+1 .. PSN+1+MCFL in 1..255;
                                                       any refusal sets PSN = SN
reservation refused, every check   port ``no_buffer``  whole frame
passed
accepted                           KM_VC_RX_OK         + KM_VC_TT_RX for TT, one cycle later
================================== =================== ===========================================

Policing keeps a base B per VL and channel, not TAT = B + BAG, so that each rule set is
checked with its own bank's BAG and a BAG change applies from the first frame after the swap:

=========================== =================================================================
state                       frame at t, rule set r
=========================== =================================================================
fresh or expired            passes policing; B = t
history                     passes if t + JIT_r >= B + BAG_r; on acceptance
                            B = max(t, B + BAG_p), p the set that passed (active first)
=========================== =================================================================

Example: BAG 128 ms becomes 1 ms at a swap, JIT 0.5 ms; the last old frame at −1 ms leaves
B = −1 ms. Frames at 0, +1, +2 ms pass (t + 0.5 >= B + 1), each setting B = t.

A frame with a MAC error counts only its MAC counter: ``unknown_vl``, ``addr_drop`` and
``no_buffer`` found at sop are counted at eop, and not for such a frame. VL events go out at
fin, whether or not the buffer reserved: a frame the checks refuse counts their reason
(``mfs_drop``, ``tt_drop``, ``bag_violation``, ``integrity_err``), one they accept but the
buffer refused counts ``no_buffer``. A frame the beat FIFO cannot take at sop is never checked
and counts ``no_buffer``.

Receive state: a frame the checks accept writes tag, PSN = SN and B, even one later refused by
the buffer. A refused frame of a VL with state (not fresh, no MAC error, whatever check refused
it) writes PSN = SN and keeps B, so integrity resynchronizes: after a loss past MCFL one frame
is dropped as ``integrity_err`` and the next in sequence is accepted. Fresh state (reset, tag
mismatch) accepts any SN and has no policing history; a refused fresh frame writes nothing.
An ingress-refused PCF is counted ``pcf_drop`` from here (no drop goes uncounted). The sync
engine counts its own verdict two cycles after the PCF leaves here; PCF-addressed frames are at
least 8 beats apart, so the two sources of one channel never pulse in the same cycle.

Expiry of stored times
----------------------

Compares are wrap-safe on 40 bits and right only for differences below 2^39 ns (550 s); a VL
silent longer would alias. A sweep in km_ing_check and in km_redundancy reads one VL of its
state RAM every 16 cycles, in a cycle the frame path leaves free (a pass: 16 NUM_VL cycles,
2 us bench, 33 us flight). A stored time with ``now − time`` in [2^38, 2^39) ns (275 s and
more in the past) is marked expired three cycles after the read, unless its VL was written in
between; a write of that time clears the mark. An expired time compares as past:

============== ====================== ===================================================
unit           time                   expired means
============== ====================== ===================================================
km_ing_check   policing base B        frame passes policing, B = t (PSN kept, SN checked)
km_redundancy  last delivery deadline late: SN need not be ahead
km_redundancy  SN-0 delivery deadline no SN 0 within SKEW_MAX (cleared by an SN-0 delivery)
============== ====================== ===================================================

A time is marked only if the sweep sees its age inside [2^38, 2^39): local time never jumps,
so every VL is visited there many times. km_rc_shaper already expires idle pacing state (see
sched).

Acceptance windows
------------------

The walker restarts at every cc_pulse (and when cc_valid rises, or on a swap) with the active
bank and cc_start, reads entries 0..count-1 and offers each as absolute ``[cc_start + open,
cc_start + close)``. A window is loaded into a free register when local time reaches its open
time; an entry that is already past its retire time is skipped. A frame's SFD time hits a
register with its VL and ``open <= t < close``; the lowest hit takes the frame and the
register is freed [R6]. A register is also freed when a later frame's SFD time passes its
close (frames arrive in SFD order) or when local time passes close + retire lag. Registers left
over from the previous bank stay until then [S1]. No cycle origin (cc_valid low): no windows.

Retire lag, from the port rate of the active bank; during TRANSITION the longer of the old and
new rates' lags: 128 ns (10G), 512 ns (1G), 4096 ns (100M). It covers the time from a frame's
SFD to its compare at that rate (at 10G about 40 to 50 ns plus 4 × NUM_CH ns for the frame stage
at s(V)), so the first TT frame after reset or a rate change finds its
window. For the commit check a window occupies a register from its open
time to close + lag; with all 8 busy a due window waits (late windows drop frames as TT_DROP).

Redundancy manager
------------------

r0 takes one descriptor per cycle, lowest channel first, and registers it (rs); the VL table,
deliver-all and state lookups are made from that register, so the grant never drives a RAM
address or the deliver-all mux. A VL descriptor waits while a descriptor of the same VL is in
rs..r4, so the state read always sees the previous update and no forwarding is needed (same-VL
copies one per 6 cycles, different VLs one per cycle). A host read of SKEW takes the RAM port
for one cycle, two after its request; r0 takes nothing the cycle before. r0 also waits unless
the output FIFO has room for everything in flight.

Decision (first-valid-wins): BE, deliver-all and fresh state (tag mismatch, reset) deliver. The
ingress fresh flag is per channel and does not count here: after a restart the first copy is
delivered once, not once per channel [R2]. SN 0 delivers unless an SN 0 was delivered within SKEW_MAX. Otherwise deliver if
SN is 1..127 ahead of the last delivered SN L in the 1..255 cycle, or the frame's SFD time is
more than SKEW_MAX after the last delivery. Else ``keep = 0`` and KM_VC_REDUNDANT. A delivery
writes tag, L, and the deadlines ``t + SKEW_MAX`` (SKEW_MAX as configured at that delivery).

Bank swap and TRANSITION
------------------------

Tables are read from bank ``active``; the table bus writes the other bank. While
``transition`` is high (TRANSITION after a swap) a frame that either bank accepts is accepted
[S1]:

======================== ===========================================================================
what                     during TRANSITION
======================== ===========================================================================
VL lookup (ingress)      both banks read at sop, each giving a rule set (valid, rx_en, tag, class
                         TT/RC, MFS, BAG, JIT, MCFL, integrity); a VL frame if either set knows it,
                         ``unknown_vl`` only if neither does
verdict (ingress)        MFS, window (TT), GCRA (RC) and SN checked per set; passes if either set
                         passes. A refusal counts the active set's reason if the active bank knows
                         the VL, else the old set's
class (pool, RX queue)   the active set's class if it knows the VL, else the old set's
policing, SN state       not banked: one state per VL and channel; each set is checked with its own
                         BAG against the base; the base advances by the BAG of the set that passed
                         (the active one if both)
windows                  the walker restarts on the swap (as on every cycle pulse) and walks the new
                         bank from the new cycle; windows already in the registers, from the old
                         bank, stay open until they close or take their frame
deliver-all (redundancy) set in either bank
SKEW_MAX (redundancy)    the smaller of the two banks, written into the deadlines at delivery
======================== ===========================================================================

The descriptor carries no bank, so the redundancy manager cannot use the bank a frame was
accepted under: it applies "either bank" to every descriptor it takes while ``transition`` is
high, which is the more permissive rule (deliver-all if either bank sets it, the smaller
SKEW_MAX). A VL that leaves deliver-all, or whose SKEW_MAX grows, can therefore see a redundant
copy delivered during TRANSITION; no copy is dropped that either bank would deliver. A descriptor
that reaches the redundancy manager after TRANSITION uses the new bank only, so TRANSITION should
cover the network delay plus the longest frame at the slowest rate, plus the receive path to the
redundancy manager (V cycles from s0 to the frame stage, above).

Outside TRANSITION the old rule set is never valid. A swap without a commit (bank written while
disabled) behaves as before, except that the walker restarts on the new bank at once.

Tables owned and snooped
------------------------

================ ================ ==========================================================
word             owner            here
================ ================ ==========================================================
ACC, ch = CH     km_ingress[CH]   ack and read-back of entry words and the count word;
                                  out-of-range words acked with 0
VL FLAGS, SIZE   km_buf_mgr       snooped by the shared VL table (id, flags, MFS, MCFL) and the
                                  redundancy manager (deliver-all)
VL BAG           km_rc_shaper     snooped by the shared VL table
VL JIT           km_ing_vltab     ack and read-back (shared table, in a free slot)
VL SKEW          km_redundancy    ack and read-back
================ ================ ==========================================================

Not built yet
-------------

* No counter for a window waiting on full registers (the commit check is meant to exclude it).
* The channel enable does not gate receive; frames of a disabled channel are still filtered.
* A swap in mid-cycle (bank written while disabled) re-walks the new bank for the current cycle:
  a window open in both banks is then held twice and can take two frames.
