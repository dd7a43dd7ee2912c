RAM mapping on ASAP7
====================

Status: planned, not built. Figures are computed from the platform LEF sizes and the RAM
inventory of an elaboration of both configurations; nothing below has been synthesized.

Every array of the block, in both configurations, goes onto a fakeram (one port) or fakeregfile
(1R1W) macro wherever the macro with its 2 µm halo is smaller than the flops. A few things change
to make that work: arrays read at one address are merged behind a write mask, deep narrow
arrays are folded or put on single-port macros, the FIFOs move behind a wrapper, one shared
receive VL table replaces the per-channel copies, and the paths that the slower macro output
lengthens get a pipeline stage.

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
r_512x8       fakeram_512x8                1 port  512×8       376
r7_128x64     fakeram7_128x64              1 port  128×64      530
r7_256x32     fakeram7_256x32              1 port  256×32      569
r_256x128     fakeram_256x128              1 port  256×128     1,823
r7_256x256    fakeram7_256x256             1 port  256×256     3,278
r7_2048x39    fakeram7_2048x39             1 port  2048×39     4,151
============  ===========================  ======  ==========  ===============

The regfiles have a bit write mask and separate read and write clocks (both on the core clock
here); the single-port macros have ``ce_in``, ``we_in`` and no mask. Flops: a 64 × 32 array is
1,280 µm² and about 9,700 cells, so 0.625 µm² and 4.7 cells a bit; over the whole bench design
the arrays average 3.0 to 3.8 cells a bit (below).

Rule, evaluated at elaboration in the wrapper: the tiling (macro type, fold, rows × columns) of
least area with halo, the one with fewer macros if it is within 5 %; a macro only if that area
is below DEPTH × WIDTH × 0.625 µm². This replaces FLOP_MAX_BITS. The break-even is about 340
bits for a 1R1W array (rf32) and 230 bits for a single-port one (r_64x20).

Wrappers
--------

==================  ======================================================================
wrapper             change
==================  ======================================================================
km_ram_1r1w         ``rst_n`` port; ``wmask[WIDTH-1:0]`` (bit mask, as the macro's); fold
                    F = 2, 4, 8 words per macro row when F × WIDTH fits the macro width:
                    row address ``raddr >> log2 F``, slot by the low bits, the user's word and
                    mask shifted into the slot; row count need not be a power of two
km_ram_1p           ``rst_n`` port; row count need not be a power of two (9,216 words on 5
                    rows of 2,048). No mask, no fold: users that write fields separately move
                    to km_ram_1r1w
km_ram_*_asap7      the area rule; read-select flops (read valid, row, fold slot) reset; the
                    hold register for ``rdata`` stays (data, not reset)
km_fifo_sync (new)  synchronous first-word-fall-through FIFO in prim/: storage in km_ram_1r1w,
                    a two-entry output stage so that ``head`` is a flop, bypass into the output
                    stage when the storage is empty (push to head in 1 cycle, as now); ports as
                    km_rx_fifo, plus the checker (no push when full, no pop when empty, head
                    stable until popped, count bound)
==================  ======================================================================

The flop model inside km_ram_1r1w applies the mask per bit; a read of the address written on the
same edge still returns the old word. Merged users tie the mask to field enables; all other
instances tie it to ones.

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

In each merged RAM the writes of one cycle go to one address (km_rc_shaper: enqueue writes vlq
on even cycles, the sweep writes vlq and pace at one VL on odd ones). Not merged: km_rc_shaper
link and cell descriptor (read at one address but written at two
addresses in one cycle), km_rcs_tbl BAG and depth (single port, 40 bits do not fit
r7_2048x39).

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
km_buf_lq (3 TX queues)  4096 × 23     one op per cycle, none after a pop: push      1p, 2 r7_2048x39 per
                                       and push-front write, pop reads; never a      queue
                                       read and a write in one cycle
km_buf_lq (RX queues)    4096 × 105    as above                                      1p, 2 × 3 r7_2048x39
km_rc_shaper link        4096 × 12     two-cycle slots: sweep reads at D2 and        1r1w fold 4, 8 rf128; a
                                       enqueue writes at W, both on even cycles:     single port needs W moved
                                       1 R + 1 W per slot                            to odd and is larger
km_rc_shaper cell desc   4096 × 18     read with the link, written at enqueue W      1r1w fold 2, 16 rf128
                                       (even): 1 R + 1 W per slot                    (7,436 against 8,302 for
                                                                                     2 r7_2048x39)
km_rcs_tbl BAG, depth    2048 × 32, 8  sweep R on even, enqueue R on odd cycles;     1p: BAG 1 r7_2048x39,
                                       table-bus W only in a cycle without a read    depth 4 r_512x8
                                       (as now)
km_stats_vl counters     9216 × 32     km_ram_1p already: R and W phases of the      1p, 5 r7_2048x39 (36
                                       counter update                                r7_256x32 are 1 % less)
=======================  ============  ============================================  =========================

A fold keeps the 1R1W contract, so its users do not change. km_buf_lq already serializes its
operations, so a single port costs it nothing; the shaper's two-cycle slots would allow a single
port too, but folding is smaller there. The 1,024-deep VL-indexed arrays of 63 to 128 bits use
the rf128 rows at full width (8 macros per 64 bits) and keep their shape.

Arrays outside the wrappers
---------------------------

Found with a search for unpacked arrays in rtl/ and confirmed by the memories Yosys infers.

=================================  ===============  ====================================================
array                              bench / flight   plan
=================================  ===============  ====================================================
km_ing_wr beat FIFO (per ch)       32 × 71          km_fifo_sync; 2 rf32 per channel
km_ing_wr verdict, desc FIFOs      4 × 112-126      km_fifo_sync, flops
km_redundancy output FIFO          8 × 119 / 127    km_fifo_sync, flops (3 rf32 plus the output stage
                                                    are larger)
km_rcs_out (shaper output memory)  4 × 32 / 41      storage in km_fifo_sync (flops), credits stay
km_sch_launch FIFO (per ch)        4 × 42           km_fifo_sync, flops
km_stats_evq (packed, per source)  8 × AW           km_fifo_sync, flops
km_async_fifo (PHY, Wishbone)      8 × 10 to 73     already the CDC wrapper; flops (576 bits: 2 rf32
                                                    are 419 µm² against 360)
km_ing_win window registers        8 × 86 / 90      stay registers: compared in parallel every cycle
km_buf_rdeng read buffer (packed)  4 × 256          stays: tagged reorder buffer, 6 rf32 are larger
=================================  ===============  ====================================================

Shared receive VL table
-----------------------

km_ing_vltab moves out of km_ingress to one instance in km_top, serving every channel. Flight:
2 banks × 1,024 × 104 bits on 32 rf128, instead of 3 × 2 × 4 RAMs on 192; the FLAGS-written
flop vector is kept once instead of per channel.

::

  ingress[c] s0 ─► req FIFO[c] (2) ─┐
                                    ├─ slot mux ─► bank 0 RAM ─┐ bank select, fields
  host JIT read (table bus) ────────┘              bank 1 RAM ─┴──► rsp FIFO[c] (2, in ingress[c])
  slot_q: 0, 1, .., NUM_CH-1, 0, ..  (free-running counter, reset)

================================  ===================================================================
item                              rule
================================  ===================================================================
request                           at s0 of a VL sop, into a two-entry request FIFO per channel
arbitration                       fixed slots: channel c reads only when ``slot_q == c``, the head of
                                  its FIFO; both bank RAMs are read in the slot (TRANSITION needs both)
worst-case wait                   2 × NUM_CH - 1 cycles: NUM_CH - 1 to the slot, NUM_CH more behind
                                  an older request of the same channel
latency s0 → fields registered    fixed ``VLT_LAT = 2 × NUM_CH + 2`` cycles (bench 6, flight 8; was
                                  2); results wait in a two-entry FIFO in the channel, popped
                                  when the VL sop reaches the frame stage (checker: never empty
                                  there), as a second result can land before the first is used
why two entries are enough        at the line two sops are at least two XGMII words (6.4 cycles)
                                  apart; only the adapter's start wait (a burst of at most
                                  RX_WAIT_FILL_MAX = 4 words) brings them closer, and a frame takes
                                  at least two words, so at most two requests of a channel fall in
                                  2 × NUM_CH cycles. The checker asserts no push into a full FIFO
host JIT read-back                takes a slot whose channel FIFO is empty; with at most two
                                  requests per channel in three slots, it waits at most
                                  3 × NUM_CH cycles
bank state                        the request carries ``active`` and ``transition`` sampled at s0,
                                  so the result is what a lookup at s0 gave: the retired bank stays
                                  locked against table writes from the swap to the end of
                                  TRANSITION (km_host_commit), far longer than the wait
writes (table bus)                write port, never wait; FLAGS, SIZE, BAG snooped, JIT owned (ack)
================================  ===================================================================

Demand: one lookup per frame, at 10G one per 33.6 cycles per channel at most on average, against
one read per cycle shared by NUM_CH channels. No ingress input waits, so the ingress still never
backpressures.

Latency budget, to be written into doc/spec.rst and doc/units/rx.rst with the RTL:

=====================  ==========================================================================
unit                   effect
=====================  ==========================================================================
km_ingress             frame stage at s(VLT_LAT) instead of s2: 2 × NUM_CH more beat stages
                       (about 80 flops each) between s0 and the frame stage; admission, verdict
                       and descriptor 2 × NUM_CH cycles later (bench 8 ns, flight 12 ns). The
                       window compare moves with the frame stage (to the stage before it), so
                       compare and take stay one cycle apart and no register is reloaded
                       between them. The retire lag (128 ns at 10G) covers SFD to the compare,
                       now 4 × NUM_CH ns longer: checked when built, raised by that if short
km_ingress PCF path    PCF fields still leave at s2 (no VL lookup): the sync engine's
                       RX_PIPE_NS (200 ns) and the permanence timing do not change
km_redundancy          descriptors 2 × NUM_CH cycles later; its decisions use SFD times: no
                       effect on first-valid-wins or SKEW_MAX. TRANSITION, which must cover the
                       path to the redundancy manager, grows by the same 4 × NUM_CH ns
host RX, statistics    2 × NUM_CH cycles more from SFD to the host stream and the VL events
table bus              JIT read-back ack up to 3 × NUM_CH + 2 cycles after the request (was 2):
                       flight 11, inside TBUS_TIMEOUT (16)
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
rc_shaper tbl BAG               1p    128×32     r7_128x64 1×1   1  530 / 2,560     2048×32     r7_2048x39 1×1   1   4,151 / 40,960
rc_shaper tbl depth             1p    128×8      r_64x20 2×1     2  283 / 640       2048×8      r_512x8 4×1      4   1,505 / 10,240
buf txq[c] queue links          1p    2×256×19   r7_256x32 1×1   2  1,137 / 6,080   3×4096×23   r7_2048x39 2×1   6   24,904 / 176,640
buf txq[c] TT ring              1r1w  2×64×53    rf64 1×1        2  791 / 4,240     3×1024×63   rf128 8×1        24  11,154 / 120,960
buf cells link                  1r1w  256×8      rf64 1×1 f4     1  396 / 1,280     4096×12     rf128 8×1 f4     8   3,718 / 30,720
buf cells descriptor            1r1w  256×35     rf128 2×1       2  929 / 5,600     4096×43     rf128 32×1       32  14,872 / 110,080
buf rxq queue links             1p    256×101    r_256x128 1×1   1  1,823 / 16,160  4096×105    r7_2048x39 2×3   6   24,904 / 268,800
buf packet SRAM bank            1p    2×256×256  r7_256x256 1×1  2  6,556 / 81,920  2×4096×256  r7_256x256 16×1  32  104,896 / 1,310,720
buf vltab words (merged)        1r1w  64×128     rf64 1×2        2  791 / 5,120     1024×128    rf128 8×2        16  7,436 / 81,920
buf vltab SN                    1r1w  64×8       rf32 1×1 f2     1  210 / 320       1024×8      rf128 1×1 f8     1   465 / 5,120
stats port events               1r1w  64×32      rf64 1×1        1  396 / 1,280     96×32       rf64 1×1 f2      1   396 / 1,920
stats port octets               1r1w  4×64       flops           –  160             6×64        flops            –   240
stats VL counters               1p    576×32     r7_256x32 3×1   3  1,706 / 11,520  9216×32     r7_2048x39 5×1   5   20,753 / 184,320
sync engine log                 1r1w  16×128     rf32 1×3        3  629 / 1,280     16×128      rf32 1×3         3   629 / 1,280
redundancy output FIFO          1r1w  8×119      flops           –  595             8×127       flops            –   635
==============================  ====  =========  ==============  =  ==============  ==========  ===============  ==  ===================

=====================================  ==========================  ==========================
total                                  bench                       flight
=====================================  ==========================  ==========================
macros now (present rule)              19, 14,630 µm²              757, 450,237 µm² (a trial
                                                                   synthesis had 753)
array bits in flops now                110,316 (68,948 µm²)        24,216
macros planned                         48, 25,391 µm²              313, 299,115 µm²
  of which packet SRAM                 2, 6,556 µm²                32, 104,896 µm²
array bits in flops planned            8,556 (5,348 µm²)           12,280
=====================================  ==========================  ==========================

The bench figure of "bits in flops now" counts the 50 wrapper instances of 4,096 bits or less in
the inventory (97,472 bits) and the 12,844 bits outside them; those outside include registers
(window registers, small FIFOs) that are not RAMs and stay in flops.

Bench cell estimate
-------------------

A Yosys generic mapping of bench (``read_slang``, ``proc``, ``opt -fast``, ``memory -nomap``,
``techmap``, no ABC), run for this plan with every array left as a memory, counts 374,911 cells
flat and 394,952 with the hierarchy kept: the logic without any RAM array. The flow's 730,000
to 790,000 less that leaves 335,000 to 415,000 cells for the 110,316 array bits, 3.0 to 3.8 a
bit.

==========================================  ==================
bench after the plan                        cells
==========================================  ==================
logic without arrays (measured above)       375,000 to 395,000
arrays left in flops, 8,556 bits            26,000 to 33,000
wrapper read logic (hold register, row and  about 6,000
slot muxes, 32 instances)
new stages: ingress delay lines and result  about 5,000
FIFOs, km_fifo_sync output stages, cells,
settle
total                                       about 410,000 to 440,000
==========================================  ==================

The RAM mapping alone leaves bench well above 300,000 cells: the rest is logic. Largest units in
the hierarchical count: km_sch_proj 44,830 (2 instances), km_crc32_64 18,910 (5), km_buf_wreng
18,850 (5, of which 6,975 flops of word assembly), km_sch_held 14,358, km_buf_txq 13,802,
km_sync_perm 13,789, km_buf_rdeng 13,425 (5,500 flops of read buffer), km_ing_win 12,650,
km_buf_lq 12,362. The count is without ABC (SYNTH_ARGS = -noabc), so it is of generic gates,
not of mapped standard cells; an ABC-mapped count would be lower (not run).

Pipeline stages for the macro paths
-----------------------------------

A macro output arrives 218 ps after the clock and, with a row mux of up to 32:1 and the wire to
a spread-out tiling, about 0.5 ns later than a flop's. Paths from a RAM output through a compare
or decision into a RAM address or arbitration in the same cycle get a stage; a RAM output that
goes straight into a register, or through one small mux into write data, does not.

===============  =======================================  =================================  ==============================
unit             path                                     stage added                        throughput, latency
===============  =======================================  =================================  ==============================
km_buf_cells     ``lnk_rdata`` → ``head_cur`` →           the popped pointer goes into       one pop per 2 cycles (was 1);
free-list pop    ``lnk_raddr`` of the next pop and the    ``free_head_q`` only; ``pop_gnt``  the spare-cell FIFO (8) covers
                 spare FIFO write: a loop (32:1 row mux   blocked while ``pop_pend_q``       bursts; demand below 0.5 per
                 in the present mapping)                                                     cycle (below)
km_buf_cells     ``desc_rdata`` → forward compare →       s2 register on the descriptor;     one release or add per 2
release          ``rel_to_free`` → ``pipe_free`` →        decision and write-back from s2;   cycles (was 1, 2 when
                 ``rel_issue`` → ``dsc_raddr`` (32 rows)  issue blocked while s1 is busy     freeing), +1 cycle each;
                                                                                             demand below
km_buf_settle    ``vl_rdata_i`` (buffer VL words, no      register on the VL words           +1 cycle per settle; a pass
                 register) → ``km_vl_decode`` → settle    (ST_VLRD, then a wait state)       +NUM_VL cycles (flight +2 µs
                 mode and state                                                              on about 27)
km_buf_settle    ring rows → decisions                    already three decision stages      –
                                                          (A, B, C) in the RTL
km_ing_vltab     bank RAM → bank select → fields →        fields registered in the           in VLT_LAT above
                 broadcast to the channels                channel's result FIFO
km_rc_shaper     data stage: RAM → D2 decide → link       already registered (D1) before     –
                 read address                             D2 in the RTL
km_rc_shaper     ``link_rdata`` → new head mux →          none: one 2:1 mux into write       –
                 vlq|pace write data                      data
km_redundancy    r0 grant → selected descriptor →         already registered (rs) in the     –
                 table and state addresses                RTL; the r1 RAM output goes
                                                          into r2 flops
km_buf_txq ring  ``row_rd`` → pop-hit compare → row       none: into write data and          –
                 write data and the pop response          response flops, no address
km_time_base     56-bit upper add of the time counter     already split in the RTL           –
                 (not a RAM path)                         (ns[31:8], ns[63:32], registered
                                                          carries); the diagram in
                                                          units/time.rst still shows one
                                                          add and is corrected
===============  =======================================  =================================  ==============================

Free-list demand: three 10G receivers fill a 64-byte cell every 25.6 cycles each, and three host
streams at one 8-byte beat per cycle one every 8 cycles each: 0.49 cells per cycle at most,
under 0.5. Release demand: per 33.6-cycle minimum frame time three transmitted copies and three
received frames, each one release, plus refcount adds at commits, against 16.8 releases the
halved rate allows.

These are the paths found by reading the users of each RAM; the first ``make synth`` with the
macros (slow corner, before placement) lists the rest, and each failing RAM path gets its stage
the same way.

Simulation models
-----------------

dv/macro/ holds a behavioural model of every macro the mapping can pick, one module per file
under the macro's own name (the LEF pin names), built on two shared models:

===================  ==========================================================================
model                behaviour
===================  ==========================================================================
km_sim_regfile       1R1W, ``wclk`` and ``rclk``: write of the masked bits at ``wclk``; read
                     latency 1 at ``rclk``; a read of the word written on the same edge returns
                     the old word (the wrapper's assumption, not given by the platform); with
                     ``ren_in`` low the output goes X
km_sim_ram1p         one port: ``ce_in`` and ``we_in`` at ``clk``, no mask; read latency 1; a
                     write cycle or ``ce_in`` low leaves the output X
both                 contents X until written; X on any address or enable bit gives an X word;
                     under Verilator an X is random (``--x-assign unique``), so a user that
                     reads unwritten or idle output sees noise
===================  ==========================================================================

``make test`` gains ``tb_be_loop_asap7``: the be_loop case on the bench configuration built
with ``+define+KM_ASAP7_MACROS``, ``--x-assign unique`` and dv/macro/, its own Verilator build
(one more build in CI, about as long as the bench one). The wrapper checkers add: no read or write address past DEPTH,
a cover of same-address read and write in one cycle, and the fold slot and row selects known
after reset.

Interface changes, committed first
----------------------------------

======================================  ===================================================================
where                                   change
======================================  ===================================================================
rtl/prim/km_ram_1r1w.sv, km_ram_1p.sv   ``rst_n`` on both; ``wmask`` on km_ram_1r1w; every instance
                                        connects them (mask tied to ones where not merged)
rtl/prim/km_fifo_sync.sv (new)          the FIFO wrapper and its checker; km_rx_fifo is replaced by it
                                        at every instance
rtl/km_pkg.sv                           ``km_vl_rx_t`` (today ``ing_vl_t`` in km_ing_pkg),
                                        ``km_vlt_req_t`` {vld, idx}, ``km_vlt_rsp_t`` {vld, act, old},
                                        ``VLT_LAT = 2 × NUM_CH + 2``
km_ingress ports                        ``ing_vlt_req_o``, ``vlt_ing_rsp_i``; the VL words leave its
                                        table-bus decode (ACC stays)
km_ing_vltab ports                      ``[NUM_CH]`` requests and responses, table bus in and response
                                        out (JIT owner, was ingress 0)
km_top                                  one ``u_ing_vltab``; its table-bus response joins the OR
doc/spec.rst                            units table (km_ing_vltab, 1 instance, owns VL word 3),
                                        interfaces table, the receive latency above
======================================  ===================================================================

Internal only (no interface change): the merges, km_buf_cells, km_buf_settle, km_red_vltab.

Open
----

* km_buf_cells descriptor (flight) stays on 32 rf128 with a 32:1 row mux; narrowing it to 32
  bits (ncells from len, a smaller pool field) would fold it onto 16.
* The same-edge read-write behaviour of fakeregfile is assumed, as in syn/ram_map.md; the
  platform files do not state it.
* r7_2048x39 is 171 µm tall with halo; the 18 of them in flight need a floorplan check.
* The bench estimate comes from a generic mapping without ABC and the present flow totals; the
  first ``make synth`` with the mapping replaces it. Whether the 300,000-cell goal counts
  generic cells (SYNTH_ARGS = -noabc) or ABC-mapped ones decides how much logic must go.
* The bound of two requests per channel in 2 × NUM_CH cycles at the shared VL table rests on
  the PHY adapter's start wait as described in km_phy_if_rx; it is asserted, not yet shown by a
  test with back-to-back runts.
