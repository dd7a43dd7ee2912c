Kintamani-MAC specification
===========================

Triple-channel time-triggered Ethernet end-system MAC: TT, RC and BE traffic over up to 1,024
virtual links at 100 Mbit/s, 1 Gbit/s and 10 Gbit/s per channel. This page fixes the structure,
the interfaces between units, clocks, formats and tables. Unit internals are in ``units/``, the
register map in ``regs.rst``, the review of the plan in ``design_review.rst``, open items in
``known_issues.rst``.

Block diagram
-------------

::

  clk_wb            clk_core (500 MHz, 64-bit frame paths)                       PHY clocks, per channel
  Wishbone ──► km_host_if ── regs, bank, rate, table bus ─────────────► every unit
  Avalon-ST TX ─► km_host_if ─► km_buf_mgr writers ─► packet SRAM ─► readers ─► km_tt_sched[c] ─► km_tx_mac[c] ─► km_phy_if[c] ─► XGMII|GMII|MII
                                  │ RC          ▲ release                        ▲ PCF slots  ▲ launch (Gray)
                                  └─► km_rc_shaper                                │            │
  Avalon-ST RX ◄─ km_host_if ◄─ RX queues ◄─ km_redundancy ◄─ km_ingress[c] ◄─ km_rx_mac[c] ◄─ km_phy_if[c] ◄─ rx
                                                                │ PCF  ▲ VL     │ PAUSE ─► km_tx_mac[c]
                                                                │      └─ km_ing_vltab (shared by every channel)
                                                                ▼
                                          km_sync_engine ─► km_time_base ─► time to every unit
  km_stats ◄─ events from every unit; diagnostic frame ─► km_buf_mgr BE or RC writer

Units
-----

======================  =======  ==================================================  ==========================
unit                    inst     does                                                owns
======================  =======  ==================================================  ==========================
km_host_if              1        WB slave and CDC, registers, table bus, bank,       port-rate table
                                 interrupts, Avalon-ST stages
km_buf_mgr              1        packet SRAM, cells, descriptors, queues, writers,   packet, link, descriptor,
                                 readers, pools                                      queue RAMs; VL words 0-1
km_rc_shaper            1        per-VL RC queues, BAG eligibility sweep             VL word 2 (BAG), BAG state
km_tt_sched             per ch   dispatch walk, staging, guard, preemption,          dispatch tables
                                 arbitration, projection, launch, PCF serializer
km_tx_mac               per ch   preamble, pad, FCS, IFG/DIC, abort, PAUSE timer     –
km_phy_if               per ch   XGMII/GMII/MII adapters, FIFOs, rate mux, launch    FIFOs
                                 hold, SFD mark
km_rx_mac               per ch   lane 0/4 start, checks, SFD stamp, PAUSE decode     –
km_ingress              per ch   parse, VL lookup, MFS, windows, GCRA, SN            acceptance tables;
                                 integrity, station filter                           receive state
km_ing_vltab            1        VL receive fields for every channel's lookups, in   VL word 3 (JIT), VL
                                 fixed slots                                         receive RAMs
km_redundancy           1        first-valid-wins or deliver-all                     VL word 4 (SKEW_MAX)
km_time_base            1        local time, cycle origins and counters, slew        –
km_sync_engine          1        PCF build/accept, transparent clock, permanence,    permanence log
                                 protocol
km_stats                1        counters, diagnostic frame                          counter RAM
======================  =======  ==================================================  ==========================

All types are in ``rtl/km_pkg.sv``; all sizes derive from ``rtl/cfg/km_cfg_pkg_<config>.sv``.

Interfaces
----------

Every stream is valid/ready (transfer when both are high; valid and data hold until accepted),
except the receive path from PHY to ingress, which never backpressures.

==================================  ===================  ===================================================
signal (km_top net)                 type                 meaning
==================================  ===================  ===================================================
host_all_regs                       km_regs_t            register file contents; ``*_we`` one-cycle pulses
host_all_bank                       km_bank_t            active bank, commit state, swap pulse
host_all_rate[c]                    km_rate_e            active port rate of channel c
host_all_tbus / all_host_tbus       km_tbus_req/rsp_t    table bus; responses OR-ed
time_all_time                       km_time_t            local time, cycle starts and numbers, sync_ok
sync_time_ctl                       km_tctl_t            rate trim, correction, origin, sync_ok
host_buf_tx[3]                      km_avst_tx_t         host frames tt, rc, be (channel = VL or mask)
buf_host_rx[3]                      km_avst_rx_t         host RX frames tt, rc, be; ``avst_rx_tt_vl_o``
                                                         and ``avst_rx_rc_vl_o`` carry the frame's
                                                         16-bit VL ID
buf_shp_desc / shp_buf_rel          km_txdesc_t          RC frames to the shaper and released back
buf_sch_qhead[c][5]                 km_qhead_t           heads of RC0..RC3 and BE of channel c
sch_buf_ttpop / buf_sch_ttpop_rsp   km_tt_pop(_rsp)_t    stage the oldest TT frame of a VL
sch_buf_cmd                         km_rd_cmd_t          send or drop a queue head (TT: the staged cell)
buf_sch_beat + buf_sch_meta         km_beat_t, meta      frame bytes destination through SN
sch_txm_beat + sch_txm_meta         km_beat_t, meta      buffer or PCF frame, rate and hold tagged
txm_all_done                        km_txdone_t          per frame, in send order: done or aborted
txm_sch_held_sop, _sop_lane4        pulse, bit           per held frame's /S/ in the MAC: on lane 4 (10G)
txm_phy_xgmii + txm_phy_rate        km_xgmii_t           line words with hold; rate changes between frames
sch_phy_launch_gray[c][3]           Gray count           one step per held frame, per adapter
phy_rxm_xgmii, phy_rxm_sfd          km_xgmii_t, pulse    received words; one pulse per SFD
rxm_ing                             km_rxmac_t           beats without FCS, SFD stamp, error flags
ing_buf_rsv/wr/fin                  km_rxw_*             reserve at sop, write at line rate, keep or free
ing_vlt_req[c] / vlt_ing_rsp[c]     km_vlt_req/rsp_t     VL lookup at s0 with its bank state; fields of the
                                                         active and (TRANSITION) old bank within
                                                         ``VLT_LAT``; never waits
vlt_host_old_busy                   bit                  a queued VL lookup will read the shadow bank: the
                                                         commit's release and shadow VL writes wait
ing_red / red_buf                   km_rxdesc_t/deliv_t  accepted frames, delivery verdict
ing_sync_pcf                        km_pcf_rx_t          well-formed PCF with its SFD stamp
sync_sch_slot                       km_pcf_slot_t        PCF to send at a dispatch time, or behind the line
                                                         with the wait added to tc (no guard)
all_sta_evt[c], all_sta_vlevt       km_port/vl_evt_t     counter events
==================================  ===================  ===================================================

Table bus: ``req.vld`` is a one-cycle pulse of the request's tag (one-hot, ``TBUS_TAG_W`` = 4
bits), one request outstanding; the owner answers exactly once within ``TBUS_TIMEOUT`` (16)
cycles with ``ack`` equal to that tag and ``rdata`` (both zero otherwise). The master moves to
the next tag after each timeout and takes only an ack equal to the current one, so a late
answer never ends another request unless four timeouts came between; two answers OR-ed on the
bus match no tag. Host accesses always address
the shadow bank (``~active``). VL words have one owner each (acks and answers reads); other units
snoop writes.

Receive latency
~~~~~~~~~~~~~~~

From a beat's ingress input register (s0), in core cycles of 2 ns; ``VLT_LAT = 2 × NUM_CH + 2``
(bench 6, flight 8):

==============================================  ============================================
path                                            latency
==============================================  ============================================
VL lookup to its fields in the channel          at most ``VLT_LAT``
frame stage: class, admission, window take      ``VLT_LAT`` (bench 12 ns, flight 16 ns)
verdict                                         eop at the frame stage + 4
descriptor, host RX stream, VL events           as before the shared table + 2 × NUM_CH
                                                (bench 8 ns, flight 12 ns)
PCF fields to the sync engine                   s2, unchanged
table-bus JIT read-back ack                     at most 4 × NUM_CH + 2 cycles after the
                                                request (bench 10, flight 14), below
                                                ``TBUS_TIMEOUT``
==============================================  ============================================

The redundancy manager decides on SFD times, so first-valid-wins and SKEW_MAX do not move;
TRANSITION must cover the longer receive path (``units/rx.rst``).

Clocks, resets and crossings
----------------------------

=============  ==========  ==============================================================
clock          frequency   domain
=============  ==========  ==============================================================
clk_core       500 MHz     everything except the two below
clk_wb         200 MHz     Wishbone slave front end of km_host_if
PHY clocks     156.25 /    per channel: XGMII tx/rx, GMII tx/rx, MII tx/rx adapters
               125 / 25
=============  ==========  ==============================================================

One ``rst_n`` (active low, asynchronous assert) feeds one ``km_rst_sync`` per domain; no domain is
reset alone. Crossings, all through the wrappers: WB requests and responses (two
``km_async_fifo``), every PHY adapter's data (``km_async_fifo``), launch and skip counts into PHY
clocks (``km_sync_gray``), transmit flush requests into PHY clocks (``km_rst_sync``), SFD marks,
underrun events, flush levels and PHY clock toggles into clk_core (``km_sync_2ff``),
``irq_o`` into clk_wb (``km_sync_2ff``). Nothing else crosses.

Timing constraints of the crossings (``syn/constraints.sdc``; reset recovery and removal are
timed everywhere else):

* into a ``km_sync_2ff`` first flop (Gray pointers, launch and skip counts, levels, toggles): max
  delay of the smaller of the two periods, clock latency left out, no hold check; a Gray bus
  then skews by at most one step;
* async FIFO word, ``mem_q`` to the read register: the same; the word is read only after its
  write pointer has crossed;
* ``rst_n`` and flush requests into a ``km_rst_sync``: false path; the synchronizer's two flops
  retime the release.

Frame formats
-------------

* Beat: ``data[63:0]`` with byte 0 in ``[7:0]`` (first on the wire), ``empty`` counts unused high
  bytes at eop.
* VL frame: destination = CT_MARKER (32 bits) ‖ VL ID (16 bits); VL index = VL ID low
  ``log2(NUM_VL)`` bits, the full ID is the tag. TT and RC frames carry a one-byte SN as the last
  byte before the FCS; the writer pads to 59 bytes first, so MAC padding never applies. SN is 0
  for the first frame after reset, then 1..255, wrapping to 1.
* MFS: frame size from destination through FCS.
* Host TX frames: destination through payload, no SN, no FCS. Host RX frames: destination through
  SN (VL) or payload (BE), FCS stripped.
* PCF (our layout): 64 bytes with FCS, Ethertype 0x891D, destination CT_MARKER ‖ PCF_VL_ID, source
  station address; payload, multi-byte fields most significant byte first:

  ==========  ==========================================
  bytes       field
  ==========  ==========================================
  0-3         integration cycle
  4-7         membership
  8           sync priority
  9           sync domain
  10          type in [3:0]: 1 IN, 2 CS, 3 CA; [7:4] 0
  11-15       0
  16-23       transparent clock, ns × 2^16
  24-45       0
  ==========  ==========================================

* PAUSE: destination 01-80-C2-00-00-01 or the station address, Ethertype 0x8808, opcode 1,
  quanta at payload bytes 2-3, 64 to 1,518 bytes with a good FCS; a quantum is 512 bit times of
  the port rate; it holds BE only.

Time
----

``time_ns``: 64-bit ns plus a 16-bit fraction (24 bits inside km_time_base), +INC + slew every
core cycle, INC nominally 2 ns, ``|slew| <= SLEW_MAX < INC``, never loaded. Units compare times as
wrap-safe differences on 40 bits (``km_time_ge``), right up to 549 s apart. A per-VL time kept
across an idle time (shaper pacing, policing base, redundancy deadlines) is expired by a
background sweep well before that (the shaper once passed, ingress and redundancy at 275 s), and
an expired time compares as past. Synchronized time is (integration cycle,
``time_ns - ic_start``); the communication cycle is ``2^CC_LOG2`` integration cycles. Dispatch
times and transmit stamps refer to start of frame (/S/, the first preamble octet) at the PHY
interface; receive stamps to the SFD there. Static delays per port and rate are registers.

Loss of synchronization (SM, SC role): the integration and communication cycles keep counting
on local time from the last origin, with ``sync_ok`` low. TT staging stops (frames already
staged are launched, [T1]); RC and BE traffic keeps flowing, acceptance windows keep their
cycle, and a commit past its point of no return swaps at its target's local start. The next
origin (integration, or CA) restarts the cycles on the network's timeline (``units/time.rst``).

Tables
------

=============  =========  =========================  ==============================================
table          per        entries flight / bench     entry (32-bit words)
=============  =========  =========================  ==============================================
dispatch       channel    256 / 32, two banks        w0 offset in the cycle (ns); w1 pre_sel[21:20]
                                                     res_sel[19:18] mode[17:16] VL index[15:0];
                                                     w2 res_by, w3 pre_by (ns); count at 0x800
acceptance     channel    256 / 32, two banks        w0 open offset, w1 close offset (ns), w2 VL
                                                     index; count at 0x800
VL             –          1,024 / 64, two banks      w0 vl_id[31:16] flags[15:0]; w1 mcfl[31:24]
                                                     rc_depth[23:16] mfs[10:0]; w2 BAG (ns);
                                                     w3 jitter tolerance (ns); w4 SKEW_MAX (ns)
port rate      channel    1, two banks               km_rate_e: 0 10G, 1 1G, 2 100M
=============  =========  =========================  ==============================================

VL flags: 0 valid, 1 tx enable, 2 rx enable, [4:3] class (0 TT, 1 RC), 5 deliver-all, 6 SN
integrity check, [9:8] RC level, [14:12] transmit channel mask. Dispatch and acceptance entries
are sorted by offset. Dispatch modes: 0 reservation, 1 shuffling, 2 preemption. ``res_by`` and
``pre_by`` are the host's free-by times of the next RESERVE and PREEMPT entry (selector 0 none,
1 this cycle, 2 next cycle; ``units/sched.rst``). After reset VL words 0-1 read 0 in both banks.
Words 2-4 are undefined until written, so write every VL's words before a bank's first commit.

Commit image: the CRC the host writes to COMMIT_CRC is zlib's CRC-32 of these words, each as four
bytes, least significant first, in this order: for channel 0, 1, ... in turn, that channel's
dispatch count and its ``4 × count`` entry words, then its acceptance count and its
``4 × count`` entry words (word 3 of each entry is zero); then for each VL in ascending index its
words 0 to 4; then the port rate of each channel. COMMIT locks the shadow bank, walks and checks
this image, arms if the target communication cycle starts at least COMMIT_LEAD ahead, swaps
every table at that cycle's start, holds TRANSITION, then releases the retired bank once no
old-bank operation is pending (``units/host.rst``). The point of no return is LEAD + 128 ns
before the target's start, ahead of the new bank's first staging: a change of IC_DUR or CC_LOG2
since COMMIT fails the commit before it (code 13), and so does a lack of ``sync_ok`` at it (code
14); from it on (COMMIT_STATUS.FROZEN) COMMIT_CYCLE, IC_DUR and CC_LOG2 writes answer ERR and
the swap lands on the target. BANK selects the active bank directly only while the block is disabled.

A TT host frame is bound at admission: class, channel mask and priority, refcount from the mask
[T5]. A TT frame not started by a commit's boundary is sent under the new bank: at the VL's
first dispatches on its new mask, or once as an RC frame if the VL becomes RC. A frame started
under the old bank is not sent on a channel only the new bank adds; its copies left on channels
the new bank drops are flushed, as are all copies of a VL the new bank does not send, counted
``tt_flush``. The buffer decides this per VL from its rings (``units/buf.rst``).

Port-rate change: transmit moves to the new adapter at the first frame after the swap while the
old adapter drains its FIFO. Receive keeps the old adapter open for TRANSITION, so frames still
on the cable at the old rate arrive; the mux takes whole frames from either adapter, never
interleaved, each stamped with its own adapter's constants. After TRANSITION only the new
adapter's frames are taken (``units/phy.rst``).

Errors and counters
-------------------

==============================  ==========================================  ================
error                           action                                      counter
==============================  ==========================================  ================
PHY error, runt (< 64 bytes,    frame dropped at ingress; one counter, the  port phy_err,
fragments included), oversize,  first in this order, and no ingress or VL   runt, oversize,
FCS                             counter                                     fcs_err
GMII/MII frame without SFD      dropped in the PHY adapter                  port sfd_drop
frame of a closed rx adapter    dropped at the rate mux                     port adapter_drop
TX frame on a dead PHY clock    dropped or cut                              port phy_dead
no RX reservation               frame dropped whole; a frame the checks     port no_buffer
                                refuse counts their reason instead
unknown or disabled VL          dropped                                     port unknown_vl
BE not for this station         dropped                                     port addr_drop
MFS exceeded (receive)          dropped                                     VL mfs_drop
TT outside an open window       dropped                                     VL tt_drop
RC over its GCRA contract       dropped                                     VL bag_violation
SN outside PSN+1..PSN+1+MCFL    dropped; its SN becomes PSN (resync), as    VL integrity_err
                                after any refusal of a known VL's frame
redundant copy                  dropped                                     VL redundant
PCF refused                     dropped                                     port pcf_drop
host frame refused              dropped whole                               VL tx_drop (BE:
                                                                            port q_drop)
TT/RC host frame, VL field      dropped whole                               port tx_vl_drop
>= NUM_VL                                                                   of channel 0
replica over limit, ring full   dropped for that channel                    port q_drop
head-of-line timeout            dropped for that channel                    port hol_drop
empty dispatch slot             nothing sent                                port tt_empty
TT late (RESERVE, PREEMPT)      sent late                                   port tt_late
SHUFFLE late                    sent late                                   port shuffle_late
TX underrun inside a frame      /E/ or TX_ER, frame ends                    port underrun
preemption                      /E/ /T/, frame requeued                     port abort
stats event FIFO overflow       sticky error, interrupt                     status bit
==============================  ==========================================  ================

Configurations
--------------

=====================================  ================  ==============
                                       flight            bench
=====================================  ================  ==============
channels                               3                 2
VLs                                    1,024             64
dispatch / acceptance entries          256               32
packet buffer                          256 KiB, 4,096    16 KiB, 256
                                       cells             cells
=====================================  ================  ==============

Both run all three rates. ``rtl/km_flight.f`` and ``rtl/km_bench.f`` select the configuration;
``rtl/km_chk.f`` adds the bound assertion checkers for simulation and lint.
