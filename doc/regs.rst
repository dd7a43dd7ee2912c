Register map
============

Wishbone B4 pipelined slave, 32-bit data with byte selects, byte address ``A[19:0]``
(``wb_adr_i`` carries ``A[19:2]``). ``A[19:16]`` selects a window. The C view is
``include/km_regs.h``; it and this page describe the same map.

======  ================  ====================================================  =============
window  base              contents                                              table bus
======  ================  ====================================================  =============
0       0x00000           registers (below)                                     –
1       0x10000           VL table, shadow bank: word = ``A[15:2]``             KM_TBL_VL
2       0x20000           dispatch tables, shadow bank: channel ``A[15:14]``,   KM_TBL_DISP
                          word ``A[13:2]``
3       0x30000           acceptance tables, shadow bank: as window 2           KM_TBL_ACC
4       0x40000           per-VL counters: word = 16 × VL + counter             KM_TBL_STAT
5       0x50000           per-port counters and statistics status               KM_TBL_STAT
6       0x60000           permanence log: word = ``A[15:2]``                    KM_TBL_SYNC
7-15    –                 unmapped                                              –
======  ================  ====================================================  =============

Every window access is one table-bus request with the word address; the owner answers within
16 core cycles. Table and counter writes are whole words.

Error responses
---------------

A request gets exactly one ACK or ERR, in order. ERR (read data 0, nothing written) for:

* an address in an unmapped window, an unused register offset, or an out-of-range table word
  (channel ≥ NUM_CH, entry ≥ table size other than the count word, VL word 5-7, counter index
  out of range);
* a write to a read-only register;
* a window write with ``wb_sel_i`` other than 0xF;
* a write to BANK while CTRL.EN = 1 or while the shadow bank is locked;
* a write of a reserved code: rate 3 in any RATE field, ROLE 3 in SYNC_CTRL;
* a CTRL or SYNC_CTRL write that enables the sync engine as SM or SC with a failing
  configuration check (SYNC_CFG[2:0], below);
* a write to windows 1-3 or RATE, or a COMMIT write with START = 1, while the shadow bank is
  locked (COMMIT_STATUS.LOCKED); reads of windows 1-3 are served;
* a table-bus request that no owner acknowledges within 16 core cycles.

A request of an abandoned bus cycle (``wb_cyc_i`` dropped while it was outstanding) is still
executed; its response is discarded.

Registers (window 0)
--------------------

Access: RW read/write, RO read-only (write = ERR), WP write pulses a one-cycle ``*_we``, W1C
write one to clear. Reserved bits read 0 and ignore writes. Times are in ns unless noted.
Register writes honour ``wb_sel_i``.

Identification and configuration
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

======  ===========  ======  ===================================  ===========
offset  name         access  fields                               reset
======  ===========  ======  ===================================  ===========
0x000   ID           RO      0x4B4D4143 ("KMAC")                  –
0x004   VERSION      RO      [31:16] major, [15:0] minor          0x00010000
0x008   CFG0         RO      [7:0] NUM_CH, [31:16] NUM_VL         –
0x00C   CFG1         RO      [15:0] NUM_SCHED, [31:16] NUM_ACC    –
0x010   CFG2         RO      BUF_BYTES                            –
======  ===========  ======  ===================================  ===========

Global
~~~~~~

======  ==============  ======  ================================================  ==========
offset  name            access  fields                                            reset
======  ==============  ======  ================================================  ==========
0x020   CTRL            RW      [0] EN block enable, [1] BE_PROMISC               0
0x024   CH_EN           RW      [NUM_CH-1:0] channel enables                      0
0x028   BANK            RW      [0] BANK_SEL: active bank; write only while EN=0  0
0x02C   RATE            RW      shadow-bank port rate, channel c in [2c+1:2c]     0 (10G)
                                (0 10G, 1 1G, 2 100M)
0x030   RATE_ACTIVE     RO      active-bank port rates, same layout               0
0x034   CT_MARKER       RW      critical-traffic marker, destination[47:16]       0
0x038   PCF_VL_ID       RW      [15:0] PCF destination low bytes                  0
0x03C   STATION_MAC_LO  RW      station address [31:0]                            0
0x040   STATION_MAC_HI  RW      [15:0] station address [47:32]                    0
======  ==============  ======  ================================================  ==========

Addresses are written as on the wire from bit 47 down: the first octet sent is ``[47:40]``.

Time and synchronization
~~~~~~~~~~~~~~~~~~~~~~~~

==============  ==================  ======  ===========================================  ==========
offset          name                access  fields                                       reset
==============  ==================  ======  ===========================================  ==========
0x100           SYNC_CTRL           RW      [1:0] ROLE (0 free, 1 SM, 2 SC),             0
                                            [15:8] DOMAIN, [23:16] PRIORITY
0x104           OWN_MEMBERSHIP      RW      membership bits this SM sends                0
0x108           IC_DUR              RW      integration cycle                            20000
0x10C           CC_LOG2             RW      [3:0] communication cycle = 2^n ICs          0
0x110           MAX_TX_DELAY        RW      maximum transmission delay                   5000
0x114           PRECISION           RW      [15:0]                                       40
0x118           SM_DISPATCH         RW      SM IN dispatch offset in the IC              0
0x11C           EXPECTED_PIT        RW      expected IN permanence offset in the IC      5000
0x120           COLDSTART_TIMEOUT   RW                                                   60000
0x124           LISTEN_TIMEOUT      RW                                                   100000
0x128           CS_OFFSET           RW      CSO                                          5000
0x12C           CA_OFFSET           RW      CAO                                          5000
0x130           THRESHOLDS          RW      [5:0] SYNC, [13:8] ASYNC                     0x0201
0x134           PI_SHIFT            RW      [4:0] KP, [12:8] KI                          0x0402
0x138           SLEW_MAX            RW      [23:0] 2^-24 ns per core cycle               0x020000
0x13C           HOST_CORR           WP      signed ns, added once to the host term       0
0x140 + 4c      WIRE_DELAY[c]       RW      [15:0] port c                                0
0x150 + 16c+4r  TX_DELAY[c][r]      RW      [15:0] static send delay, port c, rate r     0
0x180 + 16c+4r  RX_DELAY[c][r]      RW      [15:0] static receive delay                  0
0x1C0           TIME_LO             RO      time_ns[31:0]; the read latches TIME_HI      –
0x1C4           TIME_HI             RO      time_ns[63:32] as latched                    0
0x1C8           IC_NUM              RO      integration cycle number                     –
0x1CC           CC_NUM              RO      communication cycle number                   –
0x1D0           TIME_STATUS         RO      [0] IC_VALID, [1] CC_VALID, [2] SYNC_OK      –
                                            (1 in FREE role, whatever EN)
0x1D4           SYNC_STATE          RO      [2:0] km_sync_state_e                        –
0x1D8           SYNC_MEMBERSHIP     RO      last selected in-schedule membership         –
0x1DC           SYNC_LAST_CORR      RO      last correction, signed ns                   –
0x1E0           SYNC_EVENTS         RO      [15:0] clique events, [31:16] integrations   –
0x1E4           INT_WINDOW          RW      [23:0] integration window; 0 the first IN    0
0x1E8           MEMB_IGNORE         RW      membership bits of no configured SM          0
0x1EC           SYNC_CFG            RO      configuration checks, below                  –
==============  ==================  ======  ===========================================  ==========

Rate index r: 0 10G, 1 1G, 2 100M. HOST_CORR reads back the last value written. SYNC_STATE:
0 integrate, 1 listen, 2 CS wait, 3 CA wait, 4 sync, 5 stable, 6 free.

INT_WINDOW above ``IC_DUR − PRECISION − 64`` acts as that bound (a whole cycle, recommended);
after an async clique restart the next integration always uses the bound. MEMB_IGNORE bits are masked
off every membership before it is counted. Bounds and the integration rule: ``units/sync.rst``.

SYNC_CFG (recomputed within 4 core cycles of a register write; the enabled channels are CH_EN
at the active-bank rates):

===  ==============  ====================================================================
bit  name            set when
===  ==============  ====================================================================
0    FRAME           an enabled channel c at rate r has MAX_TX_DELAY < PCF frame time(r) +
                     WIRE_DELAY[c] + RX_DELAY[c][r] + 200 (frame 5,200 / 520 / 52 ns at
                     100M / 1G / 10G: SFD and 64 bytes)
1    PIT_LOW         EXPECTED_PIT < PRECISION + 64
2    PIT_HIGH        EXPECTED_PIT + PRECISION + 64 >= IC_DUR
3    WINDOW_CLAMPED  INT_WINDOW above its bound (information)
4    ASYNC_MINORITY  THRESHOLDS.ASYNC not 0 and at most half the counted membership bits
                     (32 − bits of MEMB_IGNORE) (information)
===  ==============  ====================================================================

A write that enables the engine as SM or SC while any of SYNC_CFG[2:0] is set gets ERR and
changes nothing: a CTRL write with EN = 1 while ROLE is SM or SC, and a SYNC_CTRL write of
ROLE SM or SC while EN = 1. Write the timing registers before CTRL.EN.

Transmit scheduling
~~~~~~~~~~~~~~~~~~~

=========  ==============  ======  ============================  ==========
offset     name            access  fields                        reset
=========  ==============  ======  ============================  ==========
0x200      LEAD            RW      [23:0] TT staging lead, ns    2000
0x204      HOL_TIMEOUT     RW      head-of-line timeout          1000000
0x210+4r   LAUNCH_COMP[r]  RW      [15:0] launch lead, rate r    0
0x220+4r   PATH_LAT[r]     RW      [15:0] MAC-to-pin latency     0
=========  ==============  ======  ============================  ==========

Buffer
~~~~~~

==============  ===============  ======  ==============================================  =============
offset          name             access  fields                                          reset
==============  ===============  ======  ==============================================  =============
0x300 + 4i      POOL_LIMIT[i]    RW      cells; i: 0 TX tt, 1 TX rc, 2 TX be, 3 RX tt,   NUM_CELLS / 6
                                         4 RX rc, 5 RX be
0x320+16c+4k    REF_LIMIT[c][k]  RW      replicas on channel c of class k (0 tt, 1 rc,   NUM_CELLS
                                         2 be)
==============  ===============  ======  ==============================================  =============

Field width is ``log2(NUM_CELLS) + 1`` bits (13 flight, 9 bench); NUM_CELLS / 6 is 682 flight,
42 bench.

Commit
~~~~~~

======  =============  ======  ===========================================  ==========
offset  name           access  fields                                       reset
======  =============  ======  ===========================================  ==========
0x400   COMMIT         WP      [0] START: writing 1 pulses commit_we        0
0x404   COMMIT_CYCLE   RW      target communication cycle; a write pulses   0
                               commit_cycle_we
0x408   COMMIT_CRC     RW      zlib CRC-32 of the commit image              0
0x40C   COMMIT_LEAD    RW      minimum lead of an arm before the target     200000
0x410   TRANSITION     RW      dual-acceptance time after the switch        10000
0x414   COMMIT_STATUS  RO      fields below                                 0
======  =============  ======  ===========================================  ==========

COMMIT_STATUS:

=======  ==========  =====================================================================
bits     name        meaning
=======  ==========  =====================================================================
0        ARMED       image accepted, waiting for the target cycle
1        LOCKED      from COMMIT to DONE or a failure: shadow writes refused
2        TRANSITION  from the swap until TRANSITION ns after the target cycle start
3        CHECKING    image being read and checked, or the arm decision pending
4        DONE        the last commit switched and released the retired bank
5        FAILED      the last commit failed; CODE says why
6        FROZEN      armed and past the point of no return (LEAD + 128 ns before the target
                     cycle start): COMMIT_CYCLE, IC_DUR and CC_LOG2 writes answer ERR, and the
                     swap lands on the target
8        ACTIVE      active bank
16:12    CODE        0 none, 1 CRC mismatch, 2 dispatch count > NUM_SCHED, 3 dispatch offset
                     not above the previous, 4 dispatch offset ≥ IC_DUR << CC_LOG2,
                     5 acceptance count > NUM_ACC, 6 acceptance open below the previous,
                     7 open ≥ close, 8 more than 8 windows occupied, 9 table-bus timeout,
                     10 late at arming, 11 late on a COMMIT_CYCLE write or cycle jump while
                     armed (or a move still waiting at the point of no return), 12 no cycle
                     origin, 13 IC_DUR or CC_LOG2 changed between COMMIT and the point of no
                     return, 14 no sync (``sync_ok`` low) at the point of no return,
                     15 dispatch w1 selector or w2/w3 free-by time wrong, 16 LEAD below the
                     rate's minimum or not below the cycle, or COMMIT_LEAD too short
21:20    ERR_CH      channel of a table error (codes 2-9, 15, 16)
31:24    ERR_ENTRY   entry index of a table error, low 8 bits; not defined for codes 2, 5
                     and 16
=======  ==========  =====================================================================

DONE, FAILED, CODE, ERR_CH and ERR_ENTRY hold until the next COMMIT. Codes 1-9, 13, 15 and 16
raise COMMIT_ERR, 10-12 and 14 COMMIT_LATE; either unlocks.

Sequence: load the shadow bank (windows 1-3, RATE); write COMMIT_CRC with zlib's CRC-32 of the
commit image, COMMIT_CYCLE with the target communication cycle and COMMIT with START = 1. The
controller reads the image back over the table bus (about 7 core cycles per word), checks it,
and arms if the target starts at least COMMIT_LEAD ns after that; at the target cycle start all
units switch banks and rates together. After TRANSITION ns, once the buffer has no settle of
the retired bank's frames pending, the retired bank, now the shadow, unlocks and COMMIT_DONE is
raised; arming also waits for that settle (both within 128 + SETTLE_MAX NUM_VL core cycles,
SETTLE_MAX = 17 + NUM_CH: bench 2.7 µs, flight 41.2 µs).
While armed and before FROZEN, writing COMMIT_CYCLE moves the target if the lead still holds,
else it ends the commit with a late error; from FROZEN on the write answers ERR and the target
stays, since the new bank's first dispatches are being staged. BANK still sets the active bank
directly while CTRL.EN = 0. COMMIT reads 0. The image order is in the host unit section and the
specification's Tables section.

Interrupts
~~~~~~~~~~

======  ===========  ======  ============================  =====
offset  name         access  fields                        reset
======  ===========  ======  ============================  =====
0x500   IRQ_STATUS   W1C     sources, below                0
0x504   IRQ_ENABLE   RW      same bits                     0
======  ===========  ======  ============================  =====

====  ============  ==============================================
bit   name          set on
====  ============  ==============================================
0     DIAG_SENT     diagnostic frame left a MAC
1     RX_AVAIL      a frame became available in an RX queue
2     STATS_OVF     a statistics event FIFO overflowed
3     SYNC_CHANGE   sync state changed
4     COMMIT_LATE   commit target not COMMIT_LEAD ahead
5     COMMIT_ERR    commit image check failed
6     COMMIT_DONE   retired bank released
====  ============  ==============================================

A status bit is set on the rising edge of its source; ``irq_o`` = OR(IRQ_STATUS & IRQ_ENABLE),
synchronized to clk_wb.

Diagnosis
~~~~~~~~~

======  ===========  ======  ===================================================  =====
offset  name         access  fields                                               reset
======  ===========  ======  ===================================================  =====
0x600   DIAG_CTRL    RW      [0] EN, [1] RC (send on VL, else BE), [10:8] BE      0
                             channel mask, [31:16] VL index; mask bits past
                             NUM_CH and VL index bits past log2(NUM_VL) are
                             not stored and read 0
0x604   DIAG_PERIOD  RW      [15:0] integration cycles between frames (0 as 1)    1000
======  ===========  ======  ===================================================  =====

Frames go out only while CTRL.EN and DIAG_CTRL.EN are both set; the layout is in the statistics
unit section.

Table windows (1-3)
-------------------

All three address the shadow bank (not BANK_SEL). Layouts are those of the specification's
Tables section:

==========  ===============================  ===============================================
window      word address                     contents
==========  ===============================  ===============================================
VL          8 × VL + w, w < 5                w0 vl_id[31:16] flags[15:0]; w1 mcfl[31:24]
                                             rc_depth[23:16] mfs[10:0]; w2 BAG; w3 jitter
                                             tolerance; w4 SKEW_MAX
dispatch    4 × e + w, e < NUM_SCHED;        w0 offset; w1 pre_sel[21:20] res_sel[19:18]
            0x800 = entry count              mode[17:16] VL index[15:0]; w2 res_by; w3 pre_by
acceptance  4 × e + w, e < NUM_ACC, w < 3;   w0 open, w1 close, w2 VL index
            0x800 = entry count
==========  ===============================  ===============================================

VL index bits past log2(NUM_VL) in dispatch w1 and acceptance w2 are not stored and read 0.
After reset VL words 0-1 read 0 in both banks. Words 2-4 are undefined until written, so write
every VL's words before a bank's first commit.

Byte address of VL word: ``0x10000 + 32 × VL + 4 × w``; dispatch word: ``0x20000 + 0x4000 × c +
4 × word``; acceptance likewise from 0x30000.

Counters (windows 4, 5)
-----------------------

Counters are 32-bit and saturate at 0xFFFFFFFF, except the 64-bit octet counters. Any write to a
counter word clears that counter. With STATS_STATUS.READ_CLEAR set, a read returns the counter and
clears it in the same access: every event is in exactly one read. An event in the cycle of a
clear is counted after it.

Per-VL counters, byte address ``0x40000 + 64 × VL + 4 × k`` (table-bus word ``16 × VL + k``):

===  ==============  ===================================
k    name            counts
===  ==============  ===================================
0    TX              frames admitted for transmit
1    TX_DROP         host frames refused at the writer, or dropped by the shaper at a full VL
                     queue (such a frame is in TX too)
2    RX_OK           frames the ingress filter accepted, every channel (delivered = RX_OK − REDUNDANT)
3    TT_RX           TT frames accepted in a window
4    TT_DROP         TT frames outside an open window
5    BAG_VIOL        RC frames over their GCRA contract
6    INTEGRITY       SN integrity failures
7    REDUNDANT       redundant copies dropped
8    MFS_DROP        frames over MFS on receive
===  ==============  ===================================

Per-port counters, byte address ``0x50000 + 128 × c + 4 × k`` (table-bus word ``0x8000 + 32 × c +
k``):

=====  ==============  =====  ==============
k      name            k      name
=====  ==============  =====  ==============
0      TX              12     PCF_RX
1      RX              13     PCF_DROP
2      FCS_ERR         14     HOL_DROP
3      RUNT            15     TT_EMPTY
4      OVERSIZE        16     TT_LATE
5      PHY_ERR         17     TT_FLUSH
6      PAUSE_RX        18     Q_DROP
7      ABORT           19     TX_OCTETS_LO
8      UNDERRUN        20     TX_OCTETS_HI
9      NO_BUFFER       21     RX_OCTETS_LO
10     UNKNOWN_VL      22     RX_OCTETS_HI
11     ADDR_DROP       23     SHUFFLE_LATE
24     PHY_DEAD        25     SFD_DROP
26     ADAPTER_DROP    27     TX_VL_DROP
=====  ==============  =====  ==============

Reading an ``_LO`` octet word latches its ``_HI`` word; read LO then HI. Octets are the lengths the
MACs report with their tx and rx events.

Reading an ``_LO`` word with READ_CLEAR clears the whole 64-bit counter; the ``_HI`` read then
returns the latched half.

Statistics status, byte address 0x50400 (table-bus word 0x8100): [0] OVF, sticky, set when an
event FIFO overflowed (an event was lost and not counted), any write clears it; [8] READ_CLEAR,
read/write, reset 0.

Port counter events, one per frame:

==============  ============================================================================
counter         counts
==============  ============================================================================
RX, RX_OCTETS   every frame the receive MAC ends, whatever its verdict; octets destination
                through FCS as received, an oversize frame's too, saturating at 2,047 per
                frame (the event's 11-bit length); 0 for a frame skipped for a bad preamble
PHY_ERR,        a frame with a MAC error counts exactly one of these, the first that applies
RUNT,           in this order, and no other receive counter but RX: PHY_ERR, RUNT (under 64
OVERSIZE,       bytes, FCS not checked, including a fragment of 4 bytes or less), OVERSIZE,
FCS_ERR         FCS_ERR
PHY_DEAD        a transmit frame dropped whole or cut by a dead PHY clock; such a frame also
                counts TX and TX_OCTETS
SFD_DROP        a GMII/MII receive frame dropped for a missing or wrong SFD or rx_er before it
ADAPTER_DROP    a receive frame the rate mux drops: from a closed adapter, or a start word
                that waited too long for the other adapter's frame
==============  ============================================================================

Permanence log (window 6)
-------------------------

PERM_LOG (16) entries served by the sync engine; layout in the sync engine's unit section.
