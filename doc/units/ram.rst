RAM mapping on ASAP7
====================

Status: planned, not built, apart from ``rst_n`` on both wrappers (read valid and row flops
reset, connected at every instance), which is built. Figures are computed from the platform LEF
sizes and the RAM inventory of an elaboration of both configurations; nothing below has been
synthesized.

Every array of the block, in both configurations, goes onto a fakeram (one port) or fakeregfile
(1R1W, also under the single-port wrapper) macro wherever the macro with its 2 µm halo is
smaller than the flops. To make that work, arrays read at one address are merged behind a write
mask, deep narrow arrays are folded, the FIFOs move behind a wrapper, one shared receive VL
table replaces the per-channel copies, and paths that the slower macro output lengthens get a
stage.

Macros and the area rule
------------------------

All macros: clock to output 218 ps, setup 50 ps (the platform's .lib files), against a 2 ns
core cycle. Areas include the halo: (x + 4 µm) × (y + 4 µm). The mapping uses:

============  ===========================  ======  ==========  ===============
short name    macro                        ports   words×bits  µm² with halo
============  ===========================  ======  ==========  ===============
rf32          fakeregfile_32x46            1R1W    32×46       210
rf64          fakeregfile_64x64            1R1W    64×64       396 (234 bare)
rf128         fakeregfile_128x64           1R1W    128×64      465
r_64x20       fakeram_64x20                1 port  64×20       142
r_256x128     fakeram_256x128              1 port  256×128     1,823
r7_256x256    fakeram7_256x256             1 port  256×256     3,278
r7_2048x39    fakeram7_2048x39             1 port  2048×39     4,151
============  ===========================  ======  ==========  ===============

The regfiles have a bit write mask and separate read and write clocks (both on the core clock);
the single-port macros have ``ce_in``, ``we_in`` and no mask. Flops: 0.625 µm² and 4.7 cells a
bit (a 64 × 32 array: 1,280 µm², about 9,700 cells); bench arrays average 3.0 to 3.8 (below).

Rule, at elaboration in the wrapper: the tiling (macro type, fold, rows × columns) of least
area with halo, the one with fewer macros if within 5 %; a macro only if that area is below
DEPTH × WIDTH × 0.625 µm². This replaces FLOP_MAX_BITS. Break-even: about 340 bits for a 1R1W
array (rf32), 230 for a single-port one (r_64x20).

Wrappers
--------

==================  ======================================================================
wrapper             change
==================  ======================================================================
km_ram_1r1w         ``rst_n`` port; ``wmask[WIDTH-1:0]`` (bit mask, as the macro's); fold
                    F = 2, 4, 8 words per macro row when F × WIDTH fits the macro width:
                    row address ``raddr >> log2 F``, slot by the low bits, the user's word and
                    mask shifted into the slot; row count need not be a power of two. A
                    folded tiling has a row write buffer (below)
km_ram_1p           ``rst_n`` port; row count need not be a power of two (9,216 words on 5
                    rows of 2,048). No user mask; the rule also tries fakeregfile tilings
                    (``ren = ce & ~we``, ``wen = ce & we``, fold by the slot mask). Users that
                    write fields separately move to km_ram_1r1w
km_ram_*_asap7      the area rule; read-select flops (read valid, row, fold slot) reset; the
                    hold register for ``rdata`` stays (data, not reset)
km_fifo_sync        built. Synchronous first-word-fall-through FIFO in prim/: storage in
                    km_ram_1r1w (DEPTH − 2 words), a two-entry output stage so that ``head``
                    is a flop. A push bypasses into the stage only when the storage holds no
                    unread word, and lands behind a word still in flight from it (push to head
                    in 1 cycle, as before); with no bypass during a read, a push and pop in the
                    read's cycle and a pop next would leave ``head`` empty for a cycle. While
                    the storage holds a word, stage and read in flight hold two. Ports, full and
                    count as the flop FIFO it replaced, cycle for cycle. Checker: no push when
                    full, no pop when empty, head stable until popped, count bound, head in
                    the stage when not empty, and order (a reference queue in the checker
                    compares every popped word)
==================  ======================================================================

The flop model inside km_ram_1r1w applies the mask per bit; a read of the address written on the
same edge still returns the old word. Merged users tie the mask to field enables; all other
instances tie it to ones.

Row write buffer. Under a fold a read and a write of different words often meet on one macro
row (link RAM, fold 4: a pop reads cell 4r+1 while a writer writes 4r+2). The platform states no
behaviour for that (its fakeregfile Verilog model has one ``addr_in`` and OR-writes, matching
neither LEF nor .lib pins), so the macro never sees it: a write whose row is the cycle's read
row goes into a one-row buffer (row, data, mask) instead. The buffer drains in a
cycle with no direct write and another read row, or at once when a new write must take its
place (whose row is then the read row, so the buffer's is not); a new write to the buffered row
merges into it (the new mask wins). One row is always enough. A read of the buffered row takes
the buffered bits over the macro's, from the buffer as it was before the cycle's write, which
keeps the old-word rule. Cost: one row of flops per folded instance (flight 11, bench 9).

Merges
------

Arrays read at one address and written one field at a time become one RAM with a write mask.

=========================  ==========================================  ==========================
unit                       merged arrays (read at one address)         mask lanes
=========================  ==========================================  ==========================
km_ing_vltab (shared)      flags, size, BAG, JIT; one RAM per bank     21 / 19 / 32 / 32
km_ing_acc                 open, close, VL                             32 / 32 / VL_W
km_sch_walk                off, res, pre, info (km_ram_1p → 1r1w)      32 / 32 / 32 / INFO_W
km_rc_shaper               vlq, pace (both read at ``q_raddr``)        vlq_t / pace_t
km_buf_vltab               bank 0-1 × word 0-1 (one ``vl_raddr``)      4 × 32
km_red_vltab               SKEW bank 0 and 1 in one row                2 × 32
=========================  ==========================================  ==========================

In each merged RAM the writes of one cycle go to one address, taken from the RTL:

=============  ===========================================  ====================================
unit           writers                                      one address because
=============  ===========================================  ====================================
km_ing_acc     table bus: one word at ``shadow_addr``       one request a cycle, one lane
km_sch_walk    table bus: one word at the shadow entry      one request a cycle, one lane; it
                                                            waits out a walk read (as on 1p)
km_rc_shaper   init: both lanes at ``init_idx_q``;          enqueue accepted on odd cycles, W
               enqueue W: vlq at ``ew_vl_q``; sweep W:      3 later (even); sweep read on even,
               vlq and pace, or pace alone, at ``sw_vl_q``  W 3 later (odd); init before both
                                                            (asserted in km_rc_shaper_chk)
km_buf_vltab   init: all four lanes at ``init_idx_q``;      ``init_q`` selects one source; a
               table bus: one lane at the written VL        table-bus write is one bank, word
km_red_vltab   table bus: shadow bank lane at the VL        one request a cycle, one lane
=============  ===========================================  ====================================

No two writers meet at two addresses, so every merge of the table is built, apart from
km_ing_vltab's, which is part of the shared VL table (below). Reads: km_ing_acc and km_buf_vltab read all their arrays
together already; km_sch_walk's table-bus read (one RAM before), km_red_vltab's lookup outside
TRANSITION (one bank before) and km_rc_shaper's enqueue read (no pace before) now read the whole
word. Each lane is used only the cycle after a read that addressed it, so read-back and port
cycles do not change. The count words of km_sch_walk and km_ing_acc, registers beside the RAM,
now read back as the host wrote them (32 bits), so the commit's count check (codes 2 and 5)
sees a count past the table; the walks still stop at NUM_SCHED / NUM_ACC.

Not merged: km_rc_shaper link and cell descriptor (written at two addresses in one cycle),
km_rcs_tbl BAG and depth (40 bits do not fold: 16 rf128 against 10 apart).

Deep narrow arrays of flight
----------------------------

Per-cycle access taken from the RTL; R and W count reads and writes.

=======================  ============  ============================================  =========================
array                    words × bits  access (RTL)                                  mapping, why
=======================  ============  ============================================  =========================
km_buf_cells link        4096 × 12     1 R every cycle (TX reader, free-list pop or  1r1w fold 4: 1024 × 48 on
                                       host reader), 1 W every cycle (RX or host     8 rf128; both ports are
                                       writer link, splice, init)                    needed every cycle
km_buf_cells descriptor  4096 × 43     1 R (channel reader, else release or add)     1r1w, 32 rf128: 43 bits
                                       and 1 W (frame end, refcount write-back)      do not fold (see Open)
                                       per cycle
km_buf_lq (3 TX queues)  4096 × 23     one op per cycle, none after a pop: push      1p on rf128 fold 2, 16
                                       and push-front write, pop reads; never a      per queue (7,436; 2
                                       read and a write in one cycle                 fakeram 8,302)
km_buf_lq (RX queues)    4096 × 105    as above                                      1p, 2 × 3 r7_2048x39 (64
                                                                                     rf128 are 29,760)
km_rc_shaper link        4096 × 12     two-cycle slots: sweep reads at D2 and        1r1w fold 4, 8 rf128; a
                                       enqueue writes at W, both on even cycles:     single port needs W moved
                                       1 R + 1 W per slot                            to odd and is larger
km_rc_shaper cell desc   4096 × 18     read with the link, written at enqueue W      1r1w fold 2, 16 rf128
                                       (even): 1 R + 1 W per slot                    (7,436; 2 fakeram 8,302)
km_rcs_tbl BAG, depth    2048 × 32, 8  sweep R on even, enqueue R on odd cycles;     1p on rf128: BAG fold 2,
                                       table-bus W only in a cycle without a read    8 (3,718); depth fold 8,
                                       (as now)                                      2 (929)
km_stats_vl counters     9216 × 32     km_ram_1p already: R and W phases of the      1p on rf128 fold 2, 36
                                       counter update                                (16,731; 5 fakeram 20,753)
=======================  ============  ============================================  =========================

A fold keeps the wrapper's contract, so users do not change. km_buf_lq keeps its single-port
interface, but the rule puts it on folded regfiles, which are smaller; only the 105-bit RX
queues stay on fakeram. The 1,024-deep VL arrays of 63 to 128 bits keep their shape on rf128.

Arrays outside the wrappers
---------------------------

Found with a search for unpacked arrays in rtl/ and confirmed by the memories Yosys infers.

=================================  ===============  ====================================================
array                              bench / flight   plan
=================================  ===============  ====================================================
km_ing_wr beat FIFO (per ch)       32 × 71          km_fifo_sync; 2 rf32 per channel
km_ing_wr verdict, desc FIFOs      4 × 112-126      km_fifo_sync, flops
km_redundancy output FIFO          8 × 119 / 127    km_fifo_sync, flops (3 rf32 and the stage larger)
km_rcs_out (shaper output memory)  4 × 32 / 41      storage in km_fifo_sync (flops), credits stay
km_sch_launch FIFO (per ch)        4 × 42           km_fifo_sync, flops
km_stats_evq (packed, per source)  8 × AW           km_fifo_sync, flops
km_async_fifo (PHY, Wishbone)      8 × 10 to 73     CDC wrapper already; flops (2 rf32: 419 > 360 µm²)
km_ing_win window registers        8 × 86 / 90      stay registers: compared in parallel every cycle
km_buf_rdeng read buffer (packed)  4 × 256          stays: tagged reorder buffer, 6 rf32 are larger
=================================  ===============  ====================================================

Built for the six km_fifo_sync rows: storage of DEPTH − 2 words behind the two-entry stage (beat
FIFO 30 × 71), so the small FIFOs keep their flop count; under the present 4,096-bit rule every
one is in flops. km_sch_launch keeps the lane-4 early mark as one flop per slot beside the FIFO
(the entry is no longer rewritten in place) and compares ``now + 3 ns`` with a marked head's
time, the same sign as ``now`` against that time less 3 ns. No port of the six units moves by a
cycle: no budget in doc/units changes.

Shared receive VL table
-----------------------

km_ing_vltab moves out of km_ingress to one instance in km_top, serving every channel. Flight:
2 banks × 1,024 × 104 bits on 32 rf128, instead of 3 × 2 × 4 RAMs on 192; the FLAGS-written
flop vector is kept once instead of per channel.

::

  ingress[c] s0 ─► req FIFO[c] (2) ─┐
                                    ├─ slot mux ─► bank 0 RAM ─┐ bank select, fields
  host JIT read (table bus) ────────┘              bank 1 RAM ─┴──► rsp FIFO[c] (3, in ingress[c])
  slot_q: 0, 1, .., NUM_CH-1, 0, ..  (free-running counter, reset)      vlt_old_busy ─► km_host_commit

================================  ===================================================================
item                              rule
================================  ===================================================================
request                           at s0 of a VL sop, into a two-entry request FIFO per channel
arbitration                       fixed slots: channel c reads only when ``slot_q == c``, the head of
                                  its FIFO; both bank RAMs are read in the slot (TRANSITION needs both)
worst-case wait                   2 × NUM_CH - 1 cycles: NUM_CH - 1 to the slot, NUM_CH more behind
                                  an older request of the same channel
latency s0 → fields registered    fixed ``VLT_LAT = 2 × NUM_CH + 2`` cycles (bench 6, flight 8; was
                                  2); results wait in a three-entry FIFO in the channel, popped
                                  when the VL sop reaches the frame stage (checker: never empty
                                  there). Two entries are full when a third result lands on the
                                  edge the first is popped (2-word frames, s0 at t, t+3, t+6)
request FIFO depth                a start wait released with fill 3 puts sops 2 cycles apart; a model
                                  of 2- and 3-word frames at random alignments kept two entries and
                                  every result within VLT_LAT. Asserted: no push into a full FIFO
host JIT read-back                takes a slot whose channel FIFO is empty; waits 4 × NUM_CH - 1
                                  cycles at most (flight 11, reached with sops 2 cycles apart on
                                  every channel; bench 7); ack below TBUS_TIMEOUT asserted
bank state                        the request carries ``active`` and ``transition`` sampled at s0,
                                  so the result is what a lookup at s0 gave, as long as no bank it
                                  reads is written before its slot. ``vlt_old_busy``: a queued or
                                  in-slot request has ``transition`` = 1 or ``active`` other than
                                  the current one. km_host_commit takes done (the retired bank's
                                  unlock) only with it low; after a BANK write (disabled, no lock)
                                  shadow VL writes wait on the table bus until it falls: the write
                                  at most VLT_LAT cycles, the release while lookups keep coming
writes (table bus)                write port, never wait; FLAGS, SIZE, BAG snooped, JIT owned (ack)
================================  ===================================================================

Demand: one lookup per frame, at 10G one per 33.6 cycles per channel on average, against one
read per cycle for NUM_CH channels. No ingress input waits: the ingress never backpressures.

Latency budget, to be written into doc/spec.rst and doc/units/rx.rst with the RTL:

=====================  ==========================================================================
unit                   effect
=====================  ==========================================================================
km_ingress             frame stage at s(VLT_LAT) instead of s2: 2 × NUM_CH more beat stages
                       (about 80 flops each); admission, verdict and descriptor 2 × NUM_CH
                       cycles later (bench 8 ns, flight 12 ns). The window compare moves to the
                       stage before the frame stage: compare and take stay a cycle apart.
                       The retire lag (128 ns at 10G) covers SFD to the compare, 40 to 50 ns,
                       now 4 × NUM_CH ns more: it stays (raising it would also change
                       km_host_imgchk's mirrored 128 / 512 / 4096 ns)
km_ingress PCF path    PCF fields still leave at s2 (no VL lookup): the sync engine's
                       RX_PIPE_NS (200 ns) and the permanence timing do not change
km_redundancy          descriptors 2 × NUM_CH cycles later; its decisions use SFD times: no
                       effect on first-valid-wins or SKEW_MAX. TRANSITION, which must cover the
                       path to the redundancy manager, grows by the same 4 × NUM_CH ns
host RX, statistics    2 × NUM_CH cycles more from SFD to the host stream and the VL events
table bus              JIT read-back ack up to 4 × NUM_CH + 2 cycles after the request (was 2):
                       flight 14, bench 10, inside TBUS_TIMEOUT (16)
commit walk            up to 11 more cycles on each of 1,024 JIT words: flight 72 µs becomes up
                       to 95 µs (units/host.rst, walk timing), bench 5 µs about 6 µs
=====================  ==========================================================================

Instances, macros and area
--------------------------

Instances × words × bits, the macro tiling (rows × columns, fold), the macro count n, and area
with halo against the same bits in flops (µm²), after the merges. Arrays not listed (small
FIFOs and registers of the table above) stay in flops: bench 8,300 bits, flight 11,896.

==============================  ====  =========  ==============  =  ==============  ==========  ===============  ==  ===================
array                           kind  bench      macro           n  µm²             flight      macro            n   µm²
==============================  ====  =========  ==============  =  ==============  ==========  ===============  ==  ===================
u_ing_vltab bank RAM (shared)   1r1w  2×64×104   rf64 1×2        4  1,582 / 8,320   2×1024×104  rf128 8×2        32  14,872 / 133,120
ingress[c] acc (open|close|VL)  1r1w  2×64×70    rf64 1×2        4  1,582 / 5,600   3×512×74    rf128 4×2        24  11,154 / 71,040
ingress[c] check state          1r1w  2×64×64    rf64 1×1        2  791 / 5,120     3×1024×64   rf128 8×1        24  11,154 / 122,880
ingress[c] beat FIFO            1r1w  2×32×71    rf32 1×2        4  839 / 2,840     3×32×71     rf32 1×2         6   1,258 / 4,260
redundancy state                1r1w  64×105     rf64 1×2        2  791 / 4,200     1024×105    rf128 8×2        16  7,436 / 67,200
redundancy SKEW (both banks)    1r1w  64×64      rf64 1×1        1  396 / 2,560     1024×64     rf128 8×1        8   3,718 / 40,960
tt_sched[c] walk (merged)       1r1w  2×64×108   rf64 1×2        4  1,582 / 8,640   3×512×112   rf128 4×2        24  11,154 / 107,520
rc_shaper vlq|pace              1r1w  64×105     rf64 1×2        2  791 / 4,200     1024×113    rf128 8×2        16  7,436 / 72,320
rc_shaper link                  1r1w  256×8      rf64 1×1 f4     1  396 / 1,280     4096×12     rf128 8×1 f4     8   3,718 / 30,720
rc_shaper cell desc             1r1w  256×17     rf128 1×1 f2    1  465 / 2,720     4096×18     rf128 16×1 f2    16  7,436 / 46,080
rc_shaper tbl BAG               1p    128×32     rf64 1×1 f2     1  396 / 2,560     2048×32     rf128 8×1 f2     8   3,718 / 40,960
rc_shaper tbl depth             1p    128×8      rf32 1×1 f4     1  210 / 640       2048×8      rf128 2×1 f8     2   929 / 10,240
buf txq[c] queue links          1p    2×256×19   rf128 1×1 f2    2  929 / 6,080     3×4096×23   rf128 16×1 f2    48  22,308 / 176,640
buf txq[c] TT ring              1r1w  2×64×53    rf64 1×1        2  791 / 4,240     3×1024×63   rf128 8×1        24  11,154 / 120,960
buf cells link                  1r1w  256×8      rf64 1×1 f4     1  396 / 1,280     4096×12     rf128 8×1 f4     8   3,718 / 30,720
buf cells descriptor            1r1w  256×35     rf128 2×1       2  929 / 5,600     4096×43     rf128 32×1       32  14,872 / 110,080
buf rxq queue links             1p    256×101    r_256x128 1×1   1  1,823 / 16,160  4096×105    r7_2048x39 2×3   6   24,904 / 268,800
buf packet SRAM bank            1p    2×256×256  r7_256x256 1×1  2  6,556 / 81,920  2×4096×256  r7_256x256 16×1  32  104,896 / 1,310,720
buf vltab words (merged)        1r1w  64×128     rf64 1×2        2  791 / 5,120     1024×128    rf128 8×2        16  7,436 / 81,920
buf vltab SN                    1r1w  64×8       rf32 1×1 f2     1  210 / 320       1024×8      rf128 1×1 f8     1   465 / 5,120
stats port events               1r1w  64×32      rf64 1×1        1  396 / 1,280     96×32       rf64 1×1 f2      1   396 / 1,920
stats port octets               1r1w  4×64       flops           –  160             6×64        flops            –   240
stats VL counters               1p    576×32     rf128 3×1 f2    3  1,394 / 11,520  9216×32     rf128 36×1 f2    36  16,731 / 184,320
sync engine log                 1r1w  16×128     rf32 1×3        3  629 / 1,280     16×128      rf32 1×3         3   629 / 1,280
redundancy output FIFO          1r1w  8×119      flops           –  595             8×127       flops            –   635
==============================  ====  =========  ==============  =  ==============  ==========  ===============  ==  ===================

=====================================  ==========================  ==========================
total                                  bench                       flight
=====================================  ==========================  ==========================
macros now (present rule)              19, 14,630 µm²              757, 450,237 µm² (a trial
                                                                   synthesis had 753)
array bits in flops now                110,316 (68,948 µm²)        24,216
macros planned                         47, 24,664 µm²              391, 291,488 µm²
  of which packet SRAM                 2, 6,556 µm²                32, 104,896 µm²
array bits in flops planned            8,556 (5,348 µm²)           12,280
=====================================  ==========================  ==========================

Bench "bits in flops now": the 50 wrapper instances of 4,096 bits or less (97,472 bits) and the
12,844 bits outside wrappers, which include registers that stay in flops.

Bench cell estimate
-------------------

A Yosys generic mapping of bench (``read_slang``, ``proc``, ``opt -fast``, ``memory -nomap``,
``techmap``, no ABC), run for this plan with every array left as a memory, counts 374,911 cells
flat and 394,952 hierarchical: the logic without arrays. The flow's 730,000 to 790,000 less that
leaves 3.0 to 3.8 cells a bit for the 110,316 array bits. After the plan: that logic, plus
26,000 to 33,000 for the 8,556 bits left in flops, about 6,000 of wrapper read logic (32
instances), 5,000 of row write buffers (9) and 6,000 of new stages (ingress delay lines, result
FIFOs, output stages, cells, settle): about 420,000 to 445,000.

The RAM mapping alone leaves bench well above 300,000 cells: the rest is logic (largest:
km_sch_proj 44,830 in 2 instances, km_crc32_64 18,910 in 5, km_buf_wreng 18,850 in 5). These are
generic gates (SYNTH_ARGS = -noabc); an ABC-mapped count would be lower (not run).

Pipeline stages for the macro paths
-----------------------------------

A macro output arrives 218 ps after the clock and, with a row mux of up to 32:1 and the wire to
a spread-out tiling, about 0.5 ns later than a flop's. Paths from a RAM output through a compare
or decision into a RAM address or arbitration in the same cycle get a stage; a RAM output that
goes straight into a register, or through one small mux into write data, does not.

===============  =======================================  =================================  ==============================
unit             path                                     stage added                        throughput, latency
===============  =======================================  =================================  ==============================
km_buf_cells     ``lnk_rdata`` → ``head_cur`` →           two free lists, each with its      one pop per cycle from
free-list pop    ``lnk_raddr`` of the next pop and the    head registered: a list's pop      whichever list is idle; 0.5
                 spare FIFO write: a loop (32:1 row mux   reads at t, its head loads at      per cycle when one list is
                 in the present mapping)                  t+1, it pops again at t+2          down to its sentinel (below)
km_buf_cells     ``desc_rdata`` → forward compare →       s2 register on the descriptor;     one release or add per 2
release          ``rel_to_free`` → ``pipe_free`` →        decision and write-back from s2;   cycles, a free included (was
                 ``rel_issue`` → ``dsc_raddr`` (32 rows)  issue blocked while s1 is busy;    1, 3 for a free), +1 cycle
                                                          splices leave the pipe (below)     each; budget below
km_buf_settle    ``vl_rdata_i`` (buffer VL words, no      register on the VL words           settle 13 → at most
                 register) → ``km_vl_decode`` → settle    (ST_VLRD, then a wait state)       SETTLE_MAX = 17 + NUM_CH
                 mode and state                                                              cycles (below)
km_ing_vltab     bank RAM → bank select → fields →        fields registered in the           in VLT_LAT above
                 broadcast to the channels                channel's result FIFO
===============  =======================================  =================================  ==============================

Already staged, or one small mux into data: km_buf_settle ring rows (decision stages A, B, C),
km_rc_shaper D1 before D2 and ``link_rdata`` → vlq|pace write data, km_redundancy rs and r2,
km_buf_txq ``row_rd`` → row write data and response flops. km_time_base's upper add (no RAM) is
split in three in the RTL and the text; the diagram in units/time.rst shows two parts (lo,
ns[63:8]) and gets the third.

Free lists. Demand counts two cells for the worst frame: a 10G receiver stores 65 bytes of a
69-byte frame in 2 cells per 35.6 cycles, a host writer 66 bytes (SN included) in 2 cells per 9
beats; three of each take 0.169 + 0.667 = 0.835 pops a cycle, and TX readers, ahead of pops on
the link read port, 0.117 (3 per 25.6 cycles). One list popped every 2 cycles gives 0.5 at most,
so there are two, A and B, each with head, tail, count and sentinel; init links even cells into
A, odd into B. A pop takes an idle list with two cells or more (A on a tie); a splice joins the
list with fewer cells (registered compare), so the lists differ by at most one chain (24 cells).
One list popped every cycle would keep the RAM-to-address loop, about 1 ns on the planned tiling
by estimate, not timed. Pool room loses a cell (NUM_CELLS - 2 - 8 - NUM_WR). The spare FIFO
stays line first, its last NUM_CH cells for receivers; host readers, last on the read port, get
what pops leave (about 0.05 a cycle at full host write load). An RX writer never meets a cell
boundary without its spare (asserted); a host writer can, and holds ready low, as the RTL does
(units/buf.rst drops "never waits" for it). A splice writes ``link[tail]`` and the tail only, a
pop loads the head only, and a list pops only with two cells, so a splice never writes the word
a pending pop reads (asserted).

Release pipeline. A free hands head, tail, count and pool to a two-entry splice queue and goes
on; the splice waits only for RX writers on the link write port (3/8 of cycles at most). Issue
stops only when the queue is full. Per 33.6-cycle minimum frame time at 10G: six frees (three TX
copies at refcount 1, three RX frames) at 2 cycles, 3 TX descriptor reads ahead of them, and in
a post-swap pass up to 9.6 cycles of adds: 24.6 of 33.6. Forwarding: a release issued 2 cycles
after another reads on the edge of the first one's write-back and gets the old word, so s1
compares its address with the previous cycle's write-back and takes that word, registered into
s2; with issue every 2 cycles no other write-back is in between (cover: one descriptor released
twice 2 cycles apart).

Settle. SETTLE_MAX = 13 + 1 (VL register) + 2 (two adds at one per 2 cycles) + 1 + NUM_CH (an
add waits out an issued release and the TX descriptor reads): bench 19, flight 20. A triggered
pop waits up to (NUM_CH + 1) × SETTLE_MAX cycles (bench 114 ns, flight 160 ns; 104 ns today),
where the code-16 LEAD minimum counts 6 settle cycles (units/sched.rst). Its first term becomes
26 + (NUM_CH + 1) × SETTLE_MAX cycles: 10G / 1G / 100M bench 228 / 342 / 1,494 ns, flight 274 /
388 / 1,540 ns (was 126 / 240 / 1,392). km_buf_settle_chk gains the per-settle cycle bound (its
NUM_CH + 1 settles stay). Post-swap pass 128 + SETTLE_MAX × NUM_VL cycles (bench 2.7 µs, flight
41 µs), undo pass SETTLE_MAX × NUM_VL; units/buf.rst (13 cycles, 100 ns, 1.9 and 27 µs) follows.

These paths come from reading each RAM's users; the first ``make synth`` with the macros (slow
corner, before placement) lists the rest, and each failing RAM path gets its stage the same way.

Simulation models
-----------------

dv/macro/ holds a model of every macro the mapping can pick, one module per file under the
macro's own name (the LEF pin names), on two shared models. ``km_sim_regfile`` (1R1W, ``wclk`` and ``rclk``) writes the masked bits and reads with latency
1; a read of the word written on the same edge returns the old word (the wrapper's assumption,
not given by the platform), of the same row under a fold X, and with ``ren_in`` low X.
``km_sim_ram1p`` (``ce_in``, ``we_in``, no mask) reads with latency 1; a write cycle or ``ce_in``
low leaves the output X. In both, contents are X until written and an X address or enable gives
an X word; under Verilator X is random (``--x-assign unique``), so a user that reads unwritten
or idle output sees noise.

``make test`` gains ``tb_be_loop_asap7``: the be_loop case on the bench configuration built
with ``+define+KM_ASAP7_MACROS``, ``--x-assign unique`` and dv/macro/, its own Verilator build
(one more in CI, about as long as the bench one). The wrapper checkers add: no address past
DEPTH; the fold slot and row selects known after reset; a folded macro never sees a read and a
write of one row in a cycle; covers of same-address and of same-row, other-slot accesses.

Interface changes, committed first
----------------------------------

======================================  ===================================================================
where                                   change
======================================  ===================================================================
rtl/prim/km_ram_1r1w.sv, km_ram_1p.sv   ``rst_n`` on both; ``wmask`` on km_ram_1r1w; every instance
                                        connects them (mask tied to ones where not merged)
rtl/prim/km_fifo_sync.sv (new)          the FIFO wrapper and its checker; km_rx_fifo is replaced by it
                                        at every instance
km_host_commit                          ``vlt_old_busy_i`` in done; shadow VL writes wait while it is
                                        high after a BANK write
rtl/km_pkg.sv                           ``km_vl_rx_t`` (today ``ing_vl_t`` in km_ing_pkg),
                                        ``km_vlt_req_t`` {vld, idx}, ``km_vlt_rsp_t`` {vld, act, old},
                                        ``VLT_LAT = 2 × NUM_CH + 2``
km_ingress ports                        ``ing_vlt_req_o``, ``vlt_ing_rsp_i``; the VL words leave its
                                        table-bus decode (ACC stays)
km_ing_vltab ports                      ``[NUM_CH]`` requests and responses, table bus in and response
                                        out (JIT owner, was ingress 0), ``vlt_old_busy_o``
km_top                                  one ``u_ing_vltab``; its table-bus response joins the OR
doc/spec.rst                            units table (km_ing_vltab, 1 instance, owns VL word 3),
                                        interfaces table, the receive latency above
doc/units/ (with the RTL)               host: km_ing_vltab in the old-bank users, walk time; sched:
                                        the code-16 minimum; buf: free lists, pool room, release,
                                        settle figures; time: the diagram
======================================  ===================================================================

Internal only (no interface change): the merges, km_buf_cells, km_buf_settle, km_red_vltab.

Open
----

* km_buf_cells descriptor (flight) stays on 32 rf128 with a 32:1 row mux; narrowing it to 32
  bits (ncells from len, a smaller pool field) would fold it onto 16.
* Unfolded regfile instances still rely on the same-address old word, as in syn/ram_map.md;
  the platform files do not state it. The row write buffer would remove that at one row of
  flops per instance.
* Flight has 391 macros (78 more for the folded single-port arrays); r7_2048x39 is 171 µm tall
  with halo (6 left). Both need a floorplan check.
* The bench estimate comes from a generic mapping without ABC and the present flow totals; the
  first ``make synth`` with the mapping replaces it. Whether the 300,000-cell goal counts
  generic cells (SYNTH_ARGS = -noabc) or ABC-mapped ones decides how much logic must go.
* The shared VL table's request FIFO depth (2) and the host wait (4 × NUM_CH - 1) rest on a
  model of the PHY adapter's start wait, not on a proof; both are asserted, not yet shown by a
  test with back-to-back runts.

Review
------

Reviewed before any of it was built (design review, RAM mapping). Where each fix sits:

====  ==============================================================  ============================
id    fault                                                           fixed in
====  ==============================================================  ============================
M1    queued VL lookup reads the retired bank after its unlock        shared VL table, bank state
M2    free-list pops 0.5 a cycle or less against 0.835                free lists (two lists)
M3    free-list write while a pop is pending: not a fault. Pop of     none needed; asserted (free
      X at t, splice at t+1: it writes ``link[tail]`` and the tail,   lists, last sentence)
      and tail ≠ X as X's list had two cells; the head loads only
      from the pop. A one-cell list does not pop
M4    release budget without frees: 27 to 36.6 of 33.6 cycles         release pipeline
M5    settle growth against the code-16 LEAD minimum                  settle
M6    km_fifo_sync bypass reorders behind an in-flight read           wrappers
M7    same-row, other-slot read and write under a fold                row write buffer
M8    result FIFO full when a third result meets the first pop        shared VL table (3 entries)
M9    JIT read-back waits 11 cycles in flight, not 9                  shared VL table, latency
M10   commit walk grows with the JIT wait                             latency budget
M11   single-port mappings larger than folded regfiles                wrappers, tables, totals
M12   release forwarding distance unstated                            release pipeline
M13   stale figures: settle, pass, retire lag, time diagram           settle, latency, stages
====  ==============================================================  ============================
