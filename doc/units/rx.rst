km_ingress, km_redundancy
=========================

Receive filter per channel and the redundancy manager behind it.

::

  rxm[c] ─► s0 ─► s1 ─► s2 frame stage ─┬─ PCF fields ──────────────► sync engine (not buffered)
            │      │     class, admit   ├─ beat FIFO (32) ─► writer ─ rsv, beats, fin ─► buf rxw[c]
            │      │                    └─ eop ─► check c0..c4 ─► verdict FIFO ─┘   │
            │      └─ window compare ◄── win (8 registers) ◄── acc walker           ▼
            └─ VL lookup (vltab) ────────┘                           descriptor FIFO (4)
                                                                          │
  ing[0..NUM_CH-1] ─► red: merge r0 ─► rs ─► r1 RAM ─► r2 ─► r3 decide ─► output FIFO (8) ─► buf

Sub-modules
-----------

============== ==============================================================================
module         does
============== ==============================================================================
km_ing_vltab   VL receive fields, one RAM per bank: snoops FLAGS, SIZE, BAG; owns JIT on ch 0
km_ing_acc     KM_TBL_ACC of the channel (two banks, count word), walker over the active bank
km_ing_win     NUM_WIN window registers, parallel compare with the SFD time, retire, load
km_ing_pcf     PCF field extraction and the Ethertype/length/MAC-flag check
km_ing_check   verdict pipeline: MFS, window, GCRA, SN for each rule set; receive state RAM,
               expiry sweep
km_ing_wr      beat FIFO, reservation, writes, fin, descriptor FIFO, VL events
km_red_vltab   SKEW words (owned, one RAM per bank), deliver-all flag (snooped, two banks)
============== ==============================================================================

Storage
-------

Per ingress channel (bench / flight). RAM contents are never trusted before a write: a flop
vector marks VL entries whose FLAGS word was written and receive-state entries written since
reset (fresh otherwise [R2]). The VL RAMs are one per bank, not a bank address bit, so that
both banks can be read in the same cycle during TRANSITION.

======================== ====== ========================= ============ ==============
what                     kind   depth x width             bench        flight
======================== ====== ========================= ============ ==============
VL flags (id, cls, ...)  1r1w   2 x NUM_VL x 21           2 x 64 x 21  2 x 1024 x 21
VL size (mcfl, mfs)      1r1w   2 x NUM_VL x 19           2 x 64 x 19  2 x 1024 x 19
VL BAG, VL JIT           1r1w   2 x NUM_VL x 32 each      2 x 64 x 32  2 x 1024 x 32
ACC open, close          1r1w   2 NUM_ACC x 32 each       64 x 32      512 x 32
ACC VL                   1r1w   2 NUM_ACC x VL_W          64 x 6       512 x 10
receive state            1r1w   NUM_VL x 64 (tag, PSN,    64 x 64      1024 x 64
                                base B on 40 bits)
written / fresh bits     flops  3 NUM_VL                  192          3072
expired bits             flops  NUM_VL                    64           1024
beat FIFO                fifo   32 x 71 (km_fifo_sync)    –            –
======================== ====== ========================= ============ ==============

Redundancy: SKEW 2 x NUM_VL x 32 (1r1w, one per bank), deliver-all 2 NUM_VL flops, state
NUM_VL x 105 (tag, last SN, last delivery + SKEW_MAX, SN-0 delivery + SKEW_MAX and its valid bit;
1r1w), a valid bit and two expired bits per VL in flops, output FIFO 8 deep. The beat, verdict,
descriptor and output FIFOs are km_fifo_sync (prim).

Ingress pipeline
----------------

======== =====================================================================================
stage    work
======== =====================================================================================
s0       input register; destination compare with CT_MARKER, PCF ID, station address;
         VL lookup issued (index = destination low VL_W bits), both banks during TRANSITION
s1       RAM outputs; window compare of the SFD time against the 8 registers
s2       frame stage: VL fields registered; class (PCF / VL / BE), unknown VL, station filter,
         admission to the beat FIFO, window take, byte count, SN (last byte), PCF fields
c0..c4   at eop of an admitted frame: state read (c0); RAM data, t + JIT − BAG and t − BAG per
         rule set (c1); compares with B and B + BAG per rule set (c2); reasons, verdict and new
         base (c3); verdict out and state write (c4). Verdict 4 cycles after eop
writer   rsv pulse → ack (ok, head) → beats (first in the ack cycle) → fin (keep, len) with the
         verdict → descriptor to the redundancy manager when kept
======== =====================================================================================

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
reservation refused / FIFO full    port ``no_buffer``  whole frame
MAC error flag                     (MAC counters)      freed
len + 4 > MFS                      KM_VC_MFS_DROP      [R11]
TT: no open window took the frame  KM_VC_TT_DROP
RC: t + JIT < B + BAG              KM_VC_BAG_VIOL      GCRA on base B, below [R6]
SN integrity (flag set)            KM_VC_INTEGRITY     SN 0, or PSN+1 .. PSN+1+MCFL in 1..255;
                                                       any refusal sets PSN = SN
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
SFD to its compare at that rate, so the first TT frame after reset or a rate change finds its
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
cover the network delay plus the longest frame at the slowest rate.

Outside TRANSITION the old rule set is never valid. A swap without a commit (bank written while
disabled) behaves as before, except that the walker restarts on the new bank at once.

Tables owned and snooped
------------------------

================ ================ ==========================================================
word             owner            here
================ ================ ==========================================================
ACC, ch = CH     km_ingress[CH]   ack and read-back of entry words and the count word;
                                  out-of-range words acked with 0
VL FLAGS, SIZE   km_buf_mgr       snooped by every ingress (id, flags, MFS, MCFL) and the
                                  redundancy manager (deliver-all)
VL BAG           km_rc_shaper     snooped by every ingress
VL JIT           km_ingress[0]    ack and read-back on channel 0, snooped by the others
VL SKEW          km_redundancy    ack and read-back
================ ================ ==========================================================

Not built yet
-------------

* No counter for a window waiting on full registers (the commit check is meant to exclude it).
* The channel enable does not gate receive; frames of a disabled channel are still filtered.
* A swap in mid-cycle (bank written while disabled) re-walks the new bank for the current cycle:
  a window open in both banks is then held twice and can take two frames.
