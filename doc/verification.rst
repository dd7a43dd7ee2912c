Verification plan
=================

One transaction-level reference model in C (``dv/model``) and one top-level testbench
(``dv/tb``), both written from the specification. Unit benches exist only for km_buf_mgr,
km_tt_sched and km_sync_engine (their own pages), km_ing_check and km_redundancy (below),
km_rx_mac and km_phy_rx_gearbox (Mutants, below). Every test is a make fragment that runs
through ``dv/scripts/vtest.sh`` from random initial state with assertions on.

Environment
-----------

::

  dv/tests/cases (scapy, zlib FCS)                   reference model (C, DPI)
        │ config, host frames, net frames             end system: writer, TT rings and dispatch,
        ▼                                             RC eligibility, receive verdicts, counters
  km_tb.c ── WB programming (km_regs.h) ─► WB B4 master ───────┐       network: switch per channel
     │  ▲                                                      ▼       (delay, transparent clock),
     │  └── scoreboard ◄── Avalon-ST sinks ×3 ◄─────────── km_top ◄──► echo/ES/SM/CM peers
     └────────────────────► Avalon-ST sources ×3 ─────────►   ▲
                            XGMII / GMII / MII PHY models ◄───┘ per channel, pcap + manifest

* Clocks: clk_core 500 MHz, clk_wb 200 MHz and six PHY clocks per channel (156.25, 125, 25 MHz,
  each direction), every one with its own offset of up to ±100 ppm and start phase from the seed.
  Once traffic runs, a PHY clock of a rate that no configuration of the case gives its channel
  stops low for good (parked, ``km_tb_clk_idle`` in ``km_tb_phy.c``; the spec's unused adapter,
  units/phy.rst), which saves its time steps; not in cases that reset the block in the middle,
  stop a clock of the channel, force a frame's rate or let the partner follow commits.
  ``+no_clk_park`` keeps every clock running. The transmit pins of a parked adapter must still
  be idle at the end of the run.
* PHY models: one per rate per channel; the configured rate carries the network's frames, the
  others idle or are parked. Transmit monitors decode /S/ (lane 0 or 4), preamble, /T/, /E/, TX_EN/TX_ER and
  time-stamp the start of frame; receive drivers put /S/ on lane 0 or 4, inject /E/ or RX_ER,
  keep a 12-byte gap and report the SFD time at the pins.
* Local time of the block: the time base's broadcast (``u_dut.time_all_time``, define
  ``KM_TB_TIME_PATH``) interpolated between core edges; it gives the cycle origin, the dispatch
  times and the receive stamps the model uses. The testbench asserts it strictly increasing.
* Pin times: a transmitted symbol counts from the PHY clock edge that launches it (one PHY cycle
  before the edge that samples it), the convention of the documented PHY latencies; a received
  SFD counts from the edge at which the block samples it. LAUNCH_COMP is programmed as the
  specification derives it (2.5 PHY cycles + 1 ns: 17, 21, 101 ns; ``units/sched.rst``).
* Reset: rst_n starts high and falls before the first clock edge (asynchronous resets see an
  edge), is held 50 core cycles, and the first register access waits 4 core cycles per VL entry
  for the table owners' RAM sweeps.
* Host ports: random gaps on the sources, random backpressure on the sinks; the sinks assert that
  a beat is held until taken.
* Programming: every register and table entry through ``include/km_regs.h``; tables go to the
  shadow bank, then BANK_SEL while disabled. Counters are cleared after programming and read back
  at the end.
* Phases: reset, program, enable, first traffic at a communication-cycle boundary, run, drain
  (until every expectation is met or overdue), counter readback. A watchdog on core cycles fails
  the test with ``TEST FAILED: watchdog``.
* Readback in the SM and SC roles, where PCFs never stop: the block counts a transmit frame at
  MAC done, before its end at the pins, and a receive frame at MAC end, after its SFD, while the
  model counts both at the pins. The counters are read only on a quiet line: every pin idle for
  2 us and, as SM, the block's next IN at least 10 us away (up to 8 integration cycles, else an
  error). A frame that starts on any pin from the first read to 4 us after the last port
  counter answer fails the test, so the comparison stays exact.
* pcap: one file per channel and direction (classic format, ns stamps, FCS kept) and a manifest
  of what the testbench wrote. ``vtest.sh`` decodes every pcap a run wrote with tshark
  (``km_pcap_check.py``, one tshark call per file) in the same run; a mismatch with the manifest,
  or no tshark, fails the test. tb_pcap, tb_diag_irq and model_selftest also need a frame in
  every file.
* Background load (``load`` records): each stream carries a frame template built by scapy in
  the case generator (Ethertype 0x88B5 for BE, 0x88B6 for TT/RC, then a ``KmLoad`` payload: a
  32-bit index and fill bytes). The testbench draws gaps and lengths from its seed and sends the
  template's first bytes with the frame's index in the stream, so every host frame comes from
  scapy. A periodic peer end system (``peer es`` with a period) sends its scapy template, padded
  to 59 bytes, with the SN and FCS the network model adds. PCFs of the network model's SMs and
  compression masters are built by the model (``kmm_pcf.c``), as their fields (cycle,
  membership, transparent clock) follow the simulation.

Checks
------

=================================  ==========================================================
what                               how
=================================  ==========================================================
frame content                      every transmitted frame byte-exact against the model
                                   (writer padding, SN, MAC padding, FCS by zlib)
channel and replication            a frame appears on every channel of its mask, no other
order                              per channel: TT in dispatch order, RC per VL, BE FIFO
TT time                            start of frame within 16 ns (XGMII), 24 ns (GMII), 42 ns
                                   (MII, one PHY plus one core cycle) of cc_start + offset
RC                                 never before max(previous eligibility + BAG, admission);
                                   never after eligibility + the jitter bound
receive verdict                    delivered or dropped as the model says; deliveries matched
                                   on channel and bytes, in order per VL and channel
receive stamp                      within one PHY cycle + 4 ns of the SFD at the pins
counters                           every km_port_evt_t and km_vl_evt_t counter equals the model;
                                   tt_empty may exceed it by the slots before the first traffic
                                   cycle; statistics overflow bit clear
protocol                           WB: one response per request, none unanswered for 4,000
                                   cycles; Avalon-ST RX: valid and beat held until ready;
                                   unit checkers bound in by ``rtl/km_chk.f``
pcap                               every test: tshark frame count, destinations, Ethertypes,
                                   lengths and FCS status equal the manifest; VL destinations
                                   are configured VLs
IFG at the pins (``opt pin_ifg``)  per channel and adapter, from /T/ or TX_EN low to the
                                   line's next start: at least 12 bytes at 1G and 100M; at
                                   10G the deficit idle count within 0..3 (below, Transmit
                                   line across port-rate changes)
=================================  ==========================================================

Tests
-----

=================  ===========  ==============================================================
test               config       checks
=================  ===========  ==============================================================
model_selftest     –            model known cases: CRC, writer checks and padding, SN wrap,
                                TT staging and empty slots, RC eligibility, every receive drop
                                reason, GCRA babbler, SN wrap with a loss on one channel,
                                first-valid-wins and deliver-all, PCF layout and acceptance,
                                permanence order through two switches, 1/2/3 correction, echo
                                peer and transparent clock; pcap decoded by tshark
tb_be_loop         bench 10G    160 BE frames, masks 1/2/3, 60-1514 bytes, host → both
                                channels → switch → echo peer → block → host
tb_be_loop_asap7   bench 10G,   tb_be_loop's case on the ASAP7 macro mapping and the macro
                   macros       models (tape-out RAM path, below); own build
tb_tx_pause_asap7  bench 1G +   tb_tx_pause's case on that build: TT, RC and BE out, so the RC
                   10G, macros  descriptor macros carry traffic
tb_rx_vl_asap7     bench 10G,   tb_rx_vl's case on that build: TT and RC in, through the
                   macros       redundancy state macros
tb_be_reset        bench 10G    as tb_be_loop with a block reset in the middle of traffic,
                                reprogramming, and traffic again
tb_rx_vl           bench 10G    TT/RC from peers on both channels: first-valid-wins,
                                deliver-all, SN wrap with 255 lost on ch1 only, TT frame lost on
                                ch0 only, babbling TT (outside window, second in a window) and
                                RC (GCRA), SN jump past MCFL, MFS, unknown VL and tag mismatch,
                                FCS, runt, oversize, PHY error, PAUSE, station filter, broadcast,
                                PCF of another domain, /S/ on lane 4
tb_tx_tt_10g       bench 10G    free-running role, reservation mode: 32 TT VLs 80 ns apart on
                                both channels, 10,240 TT frames under 4 RC VLs of 1,518-byte
                                frames at BAG and 1,514-byte and random BE, 98.3 % offered;
                                MEASURED start-of-frame error (target 16 ns), at least 10,000
                                frames required
tb_tx_tt_1g        bench 1G     as above, 32 TT VLs 720 ns apart in a 40 us cycle, 2 RC VLs,
                                10,240 TT frames, 97.9 % offered (target 24 ns)
tb_tx_tt_100m      bench 100M   as above, 4 TT VLs, 64 frames (checked at 42 ns: no stated
                                target)
tb_sync_sc         bench 10G    SC role, two peer SMs (IN every 20 us, 10 ns apart) through
                                switches of 800 and 1,100 ns, clk_core at +100 ppm; MEASURED
                                synchronized time against global time from cycle 100 (target
                                40 ns); synchronized time never steps back
tb_flight_smoke    flight 10G   three channels: TT, RC, BE out on all, VL frames in, echo
tb_pcap            bench 1G +   mixed traffic, then tshark decode of every pcap
                   100M
=================  ===========  ==============================================================

Tape-out RAM path
-----------------

``make lint`` (``lint_asap7``) and the ``*_asap7`` tests build the bench with
``KM_ASAP7_MACROS``, so every RAM wrapper over 4,096 bits is the macro tiling of
``syn/ram_map.md``, on behavioural models of the platform macros in ``dv/macro`` (written by
``gen_macros.py`` from the LEF pin lists and ``syn/config.mk`` KM_MACROS; the platform's own
Verilog models are not used).

======================  =====================================================================
model                   behaviour
======================  =====================================================================
fakeram*, 15 types      one port: write on clk with ce_in and we_in; read with ce_in, we_in low;
(km_fakeram_model)      rd_out on the next edge; after a write or an idle cycle rd_out is X
fakeregfile*, 3 types   1R1W: write on wclk with wen_in, only bits with wmask_in set; read on
(km_fakeregfile_model)  rclk with ren_in; rdata_out is X after an rclk edge without ren_in; a
                        read of the word written on the same edge returns the old word
                        (assumed, as ``km_ram_1r1w`` needs: the Liberty files do not say)
both                    contents X at the start; with ``+km_macro_random`` (the Verilator
                        runs) a fresh random word instead of X, so a design that uses a stale
                        macro output fails in two-state simulation; controls asserted known
======================  =====================================================================

The bench instantiates fakeram7_256x256 (packet buffer), fakeram7_256x32 (VL counters),
fakeregfile_128x64 (descriptors, queue links, RC descriptors) and fakeregfile_64x64 (redundancy
state); ``lint_asap7`` also lints each of the 18 models on its own. unit_macro_models checks the
models (fakeram_32x46, fakeregfile_32x46) against plain arrays: 20,000 random cycles, reads of
written words only, masked writes, reads on the write's edge, and stale outputs that must not
repeat the last read word (at most 50 times by chance).

Runs at the first writing: tb_be_loop_asap7, tb_tx_pause_asap7, tb_rx_vl_asap7 and
unit_macro_models pass (5, 23, 6 and 0.01 s of CPU; the bench build with macros takes 75-170 s
on the shared machine). tb_tx_tt_10g's case on that build passes (3.3 ns over 10,240 TT frames)
in 70 s of CPU and is not in the suite. unit_macro_models fails, as it should, on models with
the stale output held (6,665 of 19,115 stale cycles equal to the last read), the write mask
ignored, or a blocking write. Each macro-mapped RAM of the bench is written and read in at
least one of the three tests; what they do not exercise is in the known issues.

Gate level
----------

Two targets outside CI take the bench netlist of ``make synth CFG=bench`` (the flow's
``1_2_yosys.v``, or Verilog written by OpenROAD from ``1_synth.odb``; ``GATE_NETLIST=<file>``
names another) with the ASAP7 cell models read from the flow's platform folder and the macro
models of ``dv/macro``. Without a netlist both fail.

=============  ==========================================================================
target         what
=============  ==========================================================================
gate_test      Verilator, ``km_tb_top`` and the C model as ``tb_run`` builds them, on
               tb_be_loop's case (``+seed=11``, ``+km_macro_random``); ``km_gate_top.sv``
               stands in for km_top around the netlist (module renamed ``km_top_netlist``);
               the netlist flattened first by Yosys with the Liberty cell functions
               (``dv/gate/cell_eq.sh`` proves the combinational ones equal to the Verilog
               models, the two flop types compared by hand)
gate_x         Icarus, no DPI: ``km_gate_x.sv`` drives every input idle, starts every flop
               X (nothing forced), holds rst_n low 400 ns (10 MII cycles: two-flop
               synchronizers plus margin), then checks every core cycle from the first
               after release to the 800th that each control output is 0 or 1, and prints
               each one that is not
=============  ==========================================================================

gate_x's control outputs: ``wb_ack_o``, ``wb_err_o``, ``wb_stall_o``, ``irq_o``, the three
``avst_tx_*_ready_o``, the ``avst_rx_*_valid_o``, ``_sop_o`` and ``_eop_o``, ``xgmii_txc_o``
with the ``xgmii_txd_o`` byte of every lane it marks as control (idle, start, terminate),
``gmii_tx_en_o``, ``gmii_tx_er_o``, ``mii_tx_en_o``, ``mii_tx_er_o``. Data, counted but not
failed: ``wb_dat_o`` (qualified by ack), the ``avst_rx_*`` data, empty, channel, vl and ts
(qualified by valid), XGMII data lanes, ``gmii_txd_o`` and ``mii_txd_o`` (qualified by tx_en).
Icarus does not parse the macro models' concurrent assertions, so ``dv/gate/icarus_models.py``
runs copies in which each is the same check as an immediate one; its ``ERROR`` fails the run.

The testbench probes km_top's ``time_all_time`` (local time, cycle counters), ``host_all_bank``
(commit swaps) and the table bus (``+tbus_mon``). A flattened netlist keeps none of them by
name: ``dv/gate/probes.py`` looks for each bit under the names the flow may give it (the km_top
net, the driving unit's output port, the time base's registers; a flop's Q as the inverse of its
QN) and ties the rest to 0. With every ``ns`` bit found the test runs with the time probe;
otherwise the testbench estimates local time from core cycles (free-running role, as in
be_loop), and these checks do not run on the netlist: local time strictly increasing, the
cycle-counter and swap checks (none in be_loop) and the table-bus latency monitor (off in
be_loop). The RTL's bound checkers (``rtl/km_chk.f``) need RTL internals and are not built.
``build/gate_test/probes.txt`` lists what was found.

Runs on the bench netlist of ``make synth CFG=bench`` (commit 758cf86, 423,308 cells): gate_x
passes (every control output known from cycle 1 to 800, no macro write with an unknown address
or mask; the macro checks test each port whole, as Icarus 13 gives 1 for ``$isunknown`` of a
known concatenation, and ``km_gate_x_models.sv`` checks those checks first); gate_test passes
(216 BE frames delivered, 0 errors, the counts of the RTL run; build 22 min, run 146 s). Runs
at the first writing, before a bench netlist existed:
``make gate_x GATE_UNIT=km_time_base`` (the unit synthesized alone by ``dv/gate/synth_unit.sh``
with the same flow, 7,331 cells) passes: every output bit known from the second cycle after
reset to the 400th (Icarus compile 2 s, 121 MB; run 6 s); with reset never asserted it fails,
as it should. On that netlist a Q taken as the inverse of QN matched the output port in all 83
flops that drive it. ``gate_test``'s stand-in and testbench build were run once with the RTL in
place of the netlist (no probe found, time estimated): be_loop passes as ``tb_be_loop`` does
(217 deliveries, 0 errors).

RAM wrapper and FIFO unit benches
---------------------------------

``dv/unit/ram`` (km_ram_1r1w, km_ram_1p) and ``dv/unit/fifo_sync`` (km_fifo_sync), each shape a
test on the flop model (``unit_ram_<shape>``, ``unit_fifo_sync_<shape>``) and on the macro
models (``..._asap7``: ``KM_ASAP7_MACROS``, ``dv/macro``, ``--x-assign unique``,
``+km_macro_random``); one build per bench and path. Expected words come from the reference
memory (``tb_ram_ref_pkg``: old word on a same-edge read, per-bit mask, bits unwritten since
reset not compared) and the reference queue (``tb_fifo_ref_pkg``). Stimulus has its own
generator (xorshift, ``+seed``, seed 1), so it does not move with the design's ``$urandom``
calls.

==============  =========================================================================
bench           checks
==============  =========================================================================
RAM             every word written then read (last word of 96, 576, 9,216, 20, 48 deep);
                directed same-address, mask, same-row and buffer sequences on the first,
                last and a random row; 12,000 random cycles on four hot rows in four
                write/read mixes; ``rdata`` held on cycles without a read; reset twice with
                a read pending (contents forgotten, ``rdata`` still from the first edge in
                reset); on the macro build, macro count and type against the area rule
FIFO            count, full, not_empty and head against the queue every cycle; directed
                push into empty, a push on the edge after a pop from k = 1..6 words, full
                and empty runs; 20,000 random cycles in six push/pop mixes (one pops every
                cycle); reset when full and half full; storage tiling on the macro build
==============  =========================================================================

Shapes and the tiling each must get from the area rule (worked out by hand from
``units/ram.rst``, Macros and the area rule; the rows that are in its instance table agree):

=================================================  =========================================
shapes (words × bits)                              tiling
=================================================  =========================================
1r1w 32×46, 64×64, 64×128, 128×64                  rf32, rf64, rf64 1×2, rf128
1r1w 256×8, 256×17, 96×32                          rf64 f4, rf128 f2, rf64 f2 (48 rows)
1r1w 4096×12, 1024×105                             rf128 8×1 f4, rf128 8×2
1p 576×32, 9216×32, 128×8, 4096×23                 rf128 3 f2, 36 f2, rf32 f4, rf128 16 f2
1p 256×101, 4096×105, 48×9                         r_256x128, r7_2048x39 2×3, r_64x20
1r1w 20×13, 1p 20×9; FIFO 4×42, 8×119              flops
FIFO 32×71                                         2 rf32
=================================================  =========================================

Cover points, printed with their counts; one with no hit fails the test: read after write,
first and last word, every word written and read, ``rdata`` held, reset with a read pending;
1R1W also same-address read and write, partial and empty masks; under a fold also back-to-back
writes to one row, a read of a neighbour slot after a write, same-row other-slot read and
write, and the row write buffer as the specification runs it (fill, read of the buffered row,
that read with a write to the row, merge, replace, held by a write or by a read, drain, reset
with it full). FIFO: push into empty, push and pop together (also at one word), a push or a
push and pop on the edge after a pop from three words or more (a storage word on its way to the
output stage), push to full, pop at full, pop to empty, 2 × DEPTH pops in a row, DEPTH pushes
in a row, reset not empty and full.

``rdata`` held between reads is the km_ram_1p port's contract and, for both wrappers, the hold
register of units/ram.rst (Wrappers); a read-select flop that comes out of reset pointing at a
macro shows as ``rdata`` changing with no read, as the idle macro output is fresh noise.

Runs at the first writing (run CPU 0.04 to 0.23 s a test; a build 75 to 350 s of wall time on
the shared machine, 4 builds for the 42 tests):

* RTL with the FLOP_MAX_BITS rule: the 18 RAM flop tests pass; of the 18 macro tests 6 pass and
  12 fail on the tiling only (no data error), listed in ``dv/known_failures.txt``. The FIFO
  tests do not build (no km_fifo_sync); listed too.
* Wrappers with the area rule, folds and the row write buffer: all 36 RAM tests pass, each
  tiling as in the table above.
* km_fifo_sync on the FLOP_MAX_BITS wrappers: 5 of 6 pass, 32×71 on macros fails on the tiling
  (flops); with the area-rule wrappers all 6 pass.
* One-line faults applied to scratch copies, each caught on every shape it was run on (four
  folded 1R1W shapes for the buffer, two 1R1W and two 1P shapes for the reset, the three FIFO
  shapes): buffer merge mask not ORed, no read overlay from the buffer, buffer drained on a
  direct-write cycle, read valid reset to 1; FIFO in-flight word and bypass word swapped, stage
  room not counting the read in flight.

Not run: seeds other than 1. The same-row X of the planned macro models is not in ``dv/macro``
(units/ram.rst, Open), so the benches see the row write buffer through its data only.

Transmit-side tests
-------------------

Cases from ``dv/tests/gen/gen_tx_cases.py``, make fragment ``dv/tb/tx.mk``. Checks beside the
scoreboard (``dv/tb/km_tb_txchk.c``), each turned on by a case option (test case format); the
testbench also writes REF_LIMIT (``reg ref_limit_*``) and counts ``abort`` per cut frame:

* RC jitter: per VL, start minus eligibility against 40 us + sum over the port's VLs of
  (20 + MFS) x 8 / bandwidth, capped at 500 us (reference document, maximum jitter of an end
  system); MEASURED per VL. Backlog: the least delay of a VL's last quarter of frames against
  its first, with the host sending at BAG [T3].
* Priority: no RC or BE frame starts while a higher RC level has had a frame eligible for longer
  than the slack the pipeline allows (``units/mac.rst``, PAUSE and priority reaction: writer and
  enqueue, one sweep, shaper stages and FIFO, settle, then the frame in progress behind the tail
  of the one before it): 1,038 ns at 1G in the bench, was 3,000 ns. The documented bound adds
  the VL's slot in the pass, 4v ns for VL index v (up to 1,290 ns), and the shaper's credit
  waits, 2 (W + E) ns; the check leaves both out.
* Ties [T10]: per channel and level, frames leave in (pass, VL index) order, the pass being the
  first sweep start at or after the eligibility, for some phase of the 256 ns bench pass;
  eligibilities within 8 ns of a pass start are not judged. The run must show ties where the
  lower index arrived later.
* PAUSE: no BE start on the paused channel from the PAUSE frame's end plus the reaction the
  pipeline allows (the frame in progress: 151, 737, 7,177 ns at 10G, 1G, 100M,
  ``units/mac.rst``; was 8 us) to the end of quanta x 512 bit times at its rate; a BE frame
  waiting at the end starts within the case's release slack (8 us: RC and TT may go first); BE
  on the other channel must start meanwhile; MEASURED hold per PAUSE.
* Missing BE replicas: with ``be_drop 1`` or ``2`` only above ``be_drop_len`` and only if
  ``q_drop`` or ``hol_drop`` counts them exactly; with ``be_drop 3`` (tb_tx_pause,
  tb_tx_pause_station, tb_tx_rate) the model follows the BE queues and says which replica drops.
  Aborted frames count ``abort`` and must come again complete, in order.
* SHUFFLE entries: TT may be late by at most one maximum frame at the rate, never early.

=============  ==========  ================================================  ==============
test           config      what                                              review
=============  ==========  ================================================  ==============
tb_rc_jitter   bench 1G    six RC VLs, BAG 50-250 us, MFS 128-1518, four     T3
                           levels, host at BAG, random BE 64-1514 bytes;
                           MEASURED jitter per VL (bound 70.9 us) and
                           backlog growth
tb_rc_prio     bench 1G    per 40 us: a 1,514-byte BE frame on the line,     T10
                           then RC levels 3, 2, 1, 0 queued behind it, each
                           level in descending VL order; priority and tie
                           order checks
tb_tx_pause    bench 1G +  PAUSE of 390 and 100 quanta on ch0 (1G), 3,000    T9
               10G         on ch1 (10G); TT, RC and BE (mask 3) throughout;
                           BE reference limit 6 per channel
tb_tx_modes    bench 10G   per 40 us cycle preempt, reserve, preempt,        T8, T2
               + 1G        shuffle, preempt entries; maximum-length BE at
                           every phase of the cycle (back to back on 10G);
                           aborts on both channels required
tb_tx_hol      bench 1G    TT every 9.3 us, reserve (ch0) and preempt        T8
                           (ch1): 1,514-byte BE frames never fit and leave
                           by HOL_TIMEOUT (100 us), counted ``hol_drop``
tb_tx_rate     bench 10G   ch1 1G, 100M, 10G, 1G, 100M at four commits       T7, T8, T9
               + 1G/100M   (``bank``/``commit`` records), long BE frames
                           draining, BE reference limit 2, TT at offset 0
                           of each switch cycle at the new rate; BE heads
                           that cannot fit at 100M drop at HOL_TIMEOUT
                           (500 us); the model follows the BE queues
=============  ==========  ================================================  ==============

Run time of an earlier run on an unloaded 8-core machine, build shared: tb_rc_jitter 62 s,
tb_rc_prio 43 s, tb_tx_pause 26 s, tb_tx_modes 64 s, tb_tx_hol 40 s, tb_tx_rate 66 s,
tb_tx_tt_1g 140 s (6.3 ms of simulated time for 10,016 frames).

TT, RC and BE on two channels at each rate are tb_tx_tt_10g, tb_tx_tt_1g and tb_tx_tt_100m. Line
projection with a full PHY FIFO [T2] has no probe of its own: back-to-back BE under reservation
(tb_tx_tt_*, tb_tx_modes) would make TT late if it ran early. Not covered at the top level: the
held-frame launch after loss of synchronization [T1] (the network model's SMs cannot stop, and
the model does not follow sync state) and held frames beside PCF slots [T4] (needs the SM role).

Transmit line: reservation, lateness, IFG, BAG and lead
-------------------------------------------------------

Cases from ``dv/tests/gen/gen_tx_line.py``, make fragment ``dv/tb/tx_line.mk``. The model's
transmit line (``dv/model/kmm_line.c``, driven from ``km_tb_line.c``) follows every frame on the
pins of each channel and judges, for every test:

* Media reservation: no RC or BE frame (whole or cut) that starts before a staged RESERVE
  dispatch, or a PREEMPT dispatch unless it is cut, is still on the line (frame, preamble, IFG)
  past that dispatch plus the launch limit, however many entries stand before it.
* TT start: at dispatch within the launch limit (16, 24, 42 ns); behind a TT frame that
  overlaps by the schedule itself, at its line end (plus up to the lane pad); a SHUFFLE frame
  behind a lower frame, or behind TT frames one delayed, at most one maximum frame late. A
  RESERVE or PREEMPT frame behind TT frames that a lower frame delayed must still be on time:
  the free-by times (``units/sched.rst``) keep the chain in front of it free.
* Frames are judged at their end. After a commit that raises the rate, lower frames on the new
  adapter may start behind an old-rate TT frame still draining on the old one and end first;
  that TT frame is judged against the line as it was before them.
* Lateness: a RESERVE or PREEMPT frame later than dispatch + 16, 24, 64 ns counts ``tt_late``,
  a SHUFFLE frame ``shuffle_late``, whatever is in front; where the model's line end leaves
  the verdict within the block's projection margin (lane pad, two words, 48 ns) the counter may
  exceed the model by those frames.
* The host image carries each entry's free-by times for RESERVE and PREEMPT, from the bank's
  VL MFS and port rate (``km_tb_image.c``); ``commit ... code<n>:<ch>[:<entry>]`` expects a
  refusal with that code, ``nextbad<ch>:<entry>`` corrupts that entry's RESERVE free-by word.
* ``opt measure_min``: the launch measurement needs that many TT frames; with a stated target
  (XGMII, GMII) the testbench also requires the requirements' 10,000 whatever the case says.
  The held-order tests (``opt sync_tt``) check each TT frame against the same limits but print
  their launch error as a ``tb:`` line, since their few frames are no measurement of the
  target. ``opt load_min``: the
  case's host frames offer that share of each channel's line (frames with padding, SN, FCS,
  preamble and IFG over the stimulus), MEASURED with the share the line was busy from the first
  to the last TT frame; ``opt ifg_check``: back-to-back TT frames on ch0 at 10 Gbit/s keep the
  deficit idle count within 3 bytes at every gap, so each run totals at least 12 bytes a gap
  less 3, MEASURED mean.

==================  ==========  =============================================  ============
test                config      what                                           case
==================  ==========  =============================================  ============
tb_tx_resv_hole     bench 10G   lead 1.3 us; per 5 us slot SHUFFLE entries at  RESERVE hole
                                0.50, 0.57, 0.64, 0.71, 0.78 us and RESERVE
                                at 0.85 us (64-byte frames, MFS 64) under
                                1,514-byte BE at 88 % of the line, 25 cycles
tb_tx_resv_mix_*    bench 10G,  random mode mixes (seeds 101-103): runs of 5   RESERVE hole
                    1G, 100M    to 8 mostly SHUFFLE entries ended by RESERVE
                                or PREEMPT up to a frame later; lead 1.3,
                                13, 130 us; 1,514-byte BE at 77 % (100M:
                                62 %) plus random BE and a 1,518-byte RC VL
tb_tx_late          bench 1G    PREEMPT under back-to-back 1,514-byte BE at    lateness
                                many phases (97 us cycle), RESERVE 200 ns
                                behind a SHUFFLE entry, SHUFFLE behind lower
                                frames; counters against the model
tb_tx_late_cut      bench 1G    16 PREEMPT entries per channel one BE frame    lateness
                                and a TT frame apart, the step swept by 25 ns
                                over 800 ns: the BE frame in front ends at
                                every phase of the dispatch
tb_tx_ifg_dic       bench 10G   24 RESERVE entries 70 ns apart, 69-byte        IFG / DIC
                                frames (89 bytes with preamble and IFG), 100
                                cycles: 2,300 back-to-back gaps
tb_tx_bag_commit    bench 1G    RC BAG 1 ms, frame at 0, commit at 0.1 ms to   BAG at a
                                BAG 2 ms, next frame at 0.15 ms: not before    commit
                                2 ms (last release + new BAG)
tb_tx_lead_100m     bench 100M  lead 130 us in a 400 us cycle: a TT frame      lead
                                written 100 us before its dispatch waits a
                                cycle; commit accepted
tb_tx_lead_short    bench 10G   lead 227 ns, under every rate's minimum (228,  lead
                                342, 1,494 ns): entries on ch1 at 10G, 1G,
                                100M refused (code 16, ch1); no entries
                                accepted
tb_tx_lead_edge     bench 1G    lead 1,493 ns: ch1 to 100M refused (code 16),  lead
                                at 1G accepted
tb_tx_lead_edge_1g  bench 10G   lead 341 ns: ch1 to 1G refused (code 16), at   lead
                                10G accepted
tb_tx_lead_cycle    bench 1G    lead 20 us = IC_DUR 10 us << CC_LOG2 1: a      lead
                                commit with entries refused (code 16, ch0)
tb_tx_lead_commit   bench 1G    COMMIT_LEAD 13,064 ns = lead 13,000 + 64:      lead
                                refused (code 16, ch0), both commits
==================  ==========  =============================================  ============

tb_tx_tt_10g and tb_tx_tt_1g now carry maximum-length traffic: 32 RESERVE entries per channel
in one cluster (80 ns apart at 10G, 720 ns at 1G), RC VLs of 1,518-byte frames at BAG, BE of
1,514 bytes plus random lengths, about 98 % of the line offered (HOL_TIMEOUT off); each needs
10,240 TT frames sent and at least 10,000 measured (``opt measure_min``), and 90 % offered
(``opt load_min``).

Runs (bench, seeds as in ``tx_line.mk``). Before the free-by guards, the 24-bit lead, the
lateness counters, the BAG rule and the commit checks:

* tb_tx_resv_hole failed: 131 BE frames ran across RESERVE dispatches (up to 1.2 us), 173 TT
  frames outside their window; tt_late 474 where the model had 87 and shuffle_late 0 (433).
* tb_tx_resv_mix_10g, _1g and _100m failed: RESERVE and PREEMPT frames up to 1.9 us late behind
  TT frames that a lower frame had delayed; at 100M also lower frames across RESERVE dispatches.
* tb_tx_late failed on shuffle_late (0, model 30); tb_tx_bag_commit: the RC frame 1.85 ms before
  max(last release + new BAG, arrival); tb_tx_lead_100m: TT frames staged 64.5 us ahead (the
  16-bit lead); tb_tx_lead_short: the 100M commit armed and switched (no code 16).
* tb_tx_ifg_dic failed: 2,300 back-to-back gaps all of 11 bytes (mean 11.0), the deficit never
  carried.

After: tb_tx_resv_hole, tb_tx_resv_mix_10g, _1g, _100m, tb_tx_late, tb_tx_late_cut,
tb_tx_bag_commit, tb_tx_lead_100m, tb_tx_lead_short, tb_tx_lead_edge and tb_tx_lead_commit
pass. tb_tx_late_cut's 32 phases show no PREEMPT frame late: an abort that comes after the FCS
was not produced. tb_tx_tt_1g passes: 4.5 ns over 10,240 TT frames, 97.9 % of the line offered,
84.3 % busy; tb_tx_tt_10g passed then: 3.3 ns over 10,240 frames, 97.8 % offered, 94.7 % busy
(before the scheduler stopped restarting its settle count on guard changes that move a guard
later, the entry after a run of empty slots left 67 and 73 ns late).
tb_tx_free_by_check passes (code 15, ch0, entry 2, then the same tables accepted). tb_tx_ifg_dic
fails (``known_failures.txt``).

unit_tt_sched follows the four-word entries: the bench computes each table's free-by times
(its longest TT frame at the slowest rate the table runs at), writes and reads back four words
per entry, takes the RESERVE guard and the PREEMPT cut rule from the free-by times of every
entry not yet sent, and gives each done the frame's start at its PHY model in whole ns; tt_late
and shuffle_late are range-checked between the frames late at the pins and those whose upper
projected start at the push is late. It runs seed 5 with a second pass on seed 15
(unit_tt_sched) and seeds 1-4, 6-11, 18, 25, 32, 42, 45, 47 and 58 (unit_tt_sched_s1 ...),
one build. Guards come forward by the PCF span (75, 736, 7,360 ns) for the held PCFs dispatched
before them, and the due check takes the projection in whole ns rounded up, as ``units/sched.rst``
says; seeds 18, 32, 42 and 58 found the projection's ``line_free`` fault, 25, 45 and 47 those two
bench rules. Seeds 1-60 pass (run once). All pass on the design with the free-by guards. Seeds 3 and 9 failed before on a PREEMPT frame pushed ahead
of the bench's upper projection; with the free-by guards and this bench they pass, and the old
failure was not reproduced on the old design (not rerun there). A first run on the newest
scheduler stopped on its own ``a_guard`` assertion in the seed-15 pass at 100 Mbit/s, cleared
by the checker's fix (the fit judged against the guard it was computed from).
Its MAC model reports each held /S/, a random half of the 10G ones on lane 4 (lane 0 after a
rate change), which must start at dispatch + 0.2 ns within a cycle (25-34 a pass, within 1.0
ns); its upper projection adds line times in whole ns, as line_free does (without, seeds 2 and
3 failed on a 10G push 4-5 ns ahead of it after a chain of lower frames).

Code 16 now takes LEAD below the rate's pipeline minimum (then 126, 240, 1,392 ns; 228, 342, 1,494
ns since the settle bound SETTLE_MAX) or not below the
cycle length, so the commit cases are back at the LEAD and COMMIT_LEAD they had before the
longest-frame rule (LEAD 2 us, the reset value; tb_phy_dead_tx COMMIT_LEAD 60 us, its first
commit 120 us ahead). On the design before the change tb_tx_lead_short passed its commit
checks (a BE load then overran ch1 at 100M in the accepted set, since changed),
tb_tx_lead_edge and tb_tx_lead_edge_1g failed (code 16 on ch0, at 1G and 10G, then also on the
set that should arm), tb_tx_lead_cycle failed (armed at LEAD = cycle length; ``tt_empty`` 8).
With the change: tb_tx_lead_short, tb_tx_lead_edge, tb_tx_lead_edge_1g, tb_tx_lead_cycle and
tb_tx_lead_commit pass; tb_tx_rate passes (TT frames of the cycles before each target at the
active rate); tb_tx_modes passes (24 lower frames cut on ch0, 65 on ch1); tb_tx_ifg_dic fails
on the gap count (``known_failures.txt``); tb_phy_dead_tx and tb_sync_loss_launch stop in reset
on ``a_stall_in_reset`` (seed 61), no verdict, as does tb_phy_dead_rx (seed 62); tb_commit,
tb_commit_early, tb_rx_rate_cable, tb_rx_rate_cable0 and tb_tx_lead_100m (LEAD 130 us in
the 400 us cycle, commit armed) pass; tb_commit_b failed on a ch0 frame aborted without a
PREEMPT dispatch due: the abort for a RESERVE free-by time also took frames that had never
crossed a PREEMPT guard (a RESERVE guard 2 ns before the projected end, after the start). With
that abort limited to frames that crossed a PREEMPT guard since their start, tb_commit_b passes.

With held frames at 10G on lane 0 or 4 (the launch of a lane-4 /S/ 3 ns earlier), tb_tx_ifg_dic
passes: 2,300 back-to-back gaps in 100 runs, 11 to 15 bytes, mean 11.870 (23 gaps a run, 12 a gap
less 3), worst deficit 3; tb_tx_tt_10g passes at 4.1 ns. On that change tb_commit (which passed
in the last CI run before it) failed as tb_commit_b did: a ch0 BE frame aborted with no PREEMPT
entry in any bank. The scheduler cut
any lower frame whose recorded end crossed a RESERVE guard, and that end, from the start cycle's
projection, can lie a cycle past a guard the frame fitted. With the cut for a RESERVE guard
limited to frames that crossed a PREEMPT guard, tb_commit and tb_commit_b pass (no frame
aborted).

On main at 9e6fd2c tb_tx_tt_10g passes: 4.1 ns over 10,240 TT frames (p99 4.1 ns, target 16 ns),
98.3 % of the line offered on each channel, 94.6 % busy from the first to the last TT frame
(3,200 us).

Run times of earlier runs on the shared machine (about 15 us of simulated time a second):
tb_tx_resv_hole 39 s, mix_10g 110 s, mix_1g 200 s, mix_100m 410 s, tb_tx_late 275 s (before
shortening to 16 cycles), tb_tx_late_cut 155 s, tb_tx_ifg_dic 66 s, tb_tx_bag_commit 120 s,
tb_tx_lead_100m 220 s, tb_tx_lead_short 43 s, tb_tx_tt_10g 314 s (510 s at load 18),
tb_tx_tt_1g 450 s: about 40 CPU-minutes together, 20 minutes of the CI run on 2 cores.

Aborted frames and the frame behind them
----------------------------------------

Case from ``dv/tests/gen/gen_preempt.py``, make fragment ``dv/tb/preempt_order.mk``, checks in
``dv/tb/km_tb_preempt.c`` (record ``ptrial``, ``dv/tests/gen/README.rst``). A trial: a BE
blocker holds the port while a long frame Y (1,518 bytes on the wire) and a short frame X (68
or 69) are written behind it in one queue, RC1, RC3 or BE (for RC one VL, SN n and n + 1). A
PREEMPT entry, with a RESERVE entry 200 ns (10G) or 1.5 us (1G) behind it, falls at a swept time
after Y's start. ch0 at 10G (four trials a 20 us cycle), ch1 at 1G; LEAD 400 ns, so that the
PREEMPT entry's pop can come after Y has started.

========  ==================================================  ===============  ===============
variant   PREEMPT dispatch after Y's start                    10G, step        1G, step
========  ==================================================  ===============  ===============
early     around the cut rule's limit for starting Y          430-730, 4 ns    760-1,060, 20
late      around Y's end: the abort near the end of its       1,100-1,400, 4   12,200-12,536,
          stream                                                               24
missing   no frame for the PREEMPT entry (``tt_empty``): the  450-1,150, 8     760-1,060, 20
          guard falls back to the RESERVE entry
          (``units/sched.rst``, preemption)
========  ==================================================  ===============  ===============

The times are the generator's plan, from Y's start measured on this bench (949 ns after the
trial start at 10G, 1,570 ns at 1G); the test prints each sweep's measured range. Checks:

* A cut Y comes again complete before X, and each is sent complete once (the scoreboard's queue
  order too); a cut frame is the head of its queue in the model (its bytes on the pins, less a
  GMII /E/ byte).
* SN of every RC VL with the integrity flag on the pins by the receive rule (``units/rx.rst``:
  SN 0 or PSN + 1 .. PSN + 1 + MCFL, MCFL 0): no frame a receiver would count
  ``integrity_err``.
* TT frames at dispatch within 16 ns (10G) and 24 ns (1G), media reservation, the port and VL
  counters at readback: the line checks and the scoreboard, as in every test.
* Aim: each of the 18 sweeps (channel, queue, variant) must hold trials with Y cut and trials
  without, or the window has moved off the cut.

With LEAD 400 ns the missing variant at 10G has the cut before the empty pop for dispatches up
to about 700 ns after Y's start and the empty pop first (cut for the RESERVE entry) beyond; at
1G the cut always comes first. Not covered: a lower class that could go ahead of the hidden
queue (no frame waits in another queue during a trial; the priority check would flag a short
lower frame that legally fits where Y does not), 100 Mbit/s, the flight configuration.

Results (seed 91): the test passes with 0 errors, 1,148 RC frames in SN order, TT start error
at most 4.5 ns over 1,410 TT frames, ch0 cutting 421 long frames and ch1 80; every sweep has
cut and uncut trials (10G: 36-60 cut of 76-88, 1G: 7-10 of 15-16). 133 s of CPU, 4 ms of
simulated time. The test does not show the scheduler's hold to be needed: no trial puts a lower
decision between a cut frame's stream end and its done, and with the hold tied off and
``a_requeued_first`` removed it passed too, also with the missing variant at 1G swept over the
whole long frame (a case not in the suite): with LEAD 400 ns the empty pop comes after the done
at 1G, so the PREEMPT guard still stops X. tb_preempt_window_1g (below) shows the hold.

The requeue window
~~~~~~~~~~~~~~~~~~

Cases from ``dv/tests/gen/gen_preempt_window.py``, make fragment ``dv/tb/preempt_window.mk``,
checks in ``dv/tb/km_tb_preempt.c`` with the monitor ``dv/tb/km_tb_preempt_mon.sv`` (records
``ptrial`` and ``opt window_min``, ``dv/tests/gen/README.rst``).

Window. A lower decision takes X, the frame behind a cut frame Y, only from the cycle after Y's
stream end E (its eop beat taken by the MAC; the scheduler streams Y's rest until then) to Y's
done d (the cycle after its /T/ word is taken by the PHY interface; from d + 1 the buffer hides
the queue and puts Y back at its head): cycles E + 1 to d. X must also fit then, so the PREEMPT
entry's frame must prove missing (its empty pop) between the abort A and d, the guard falling
back to the RESERVE entry behind. From ``units/mac.rst`` and ``units/sched.rst``:

=====  =================================  ================================================  ============================
rate   A to d: the /T/ word behind at     A to E: the latest cut leaves (tail + 32 − pad)   window E + 1 .. d
       most 3 MAC words                   / (1 − stream factor) of projected line, then
                                          a cycle per beat of the rest
=====  =================================  ================================================  ============================
10G    8 to 14 cycles (6.4 ns a word);    (52 + 32 − 7) / 0.656 = 117 ns, about 40 ns of    empty: the done always
       measured 16 to 28 ns               stream; measured 44 ns or more                    comes first
1G     87 to 90 cycles (64 ns a word);    (368 + 32 − 64) / 0.965 = 348 ns, a few cycles    open while fewer than about
       measured 174 to 180 ns             of stream                                         85 beats are left; measured
                                                                                            2 to 120 ns long
=====  =================================  ================================================  ============================

A trial as in tb_preempt_order: a BE blocker, Y (1,518 bytes on the wire) and X (68 or 69) in
RC0, RC1, RC2, RC3 (one VL each, SN n and n + 1) or BE, on both channels of the case's rate
(the second 2 us or 2.25 us later, so the host writers never hold one channel for the other);
the PREEMPT entry never gets a frame, a RESERVE entry 400 ns (10G) or 2 us (1G) behind it.

==================  ===========================================================================
test                what
==================  ===========================================================================
tb_preempt_window   both channels 1G, LEAD 640 ns (the empty pop at dispatch − LEAD lands between
_1g (seed 94)       the abort, 630 to 780 ns before dispatch near Y's end, and the done); one
                    trial per 30 us cycle, PREEMPT 8.4 to 12.4 us after Y's start in 200 ns
                    steps; each of the 10 sweeps (channel, queue) needs 8 trials in the window
tb_preempt_window   both channels 10G, LEAD 228 ns (the bench minimum); three trials per 13.5 us
_10g (seed 93)      cycle, PREEMPT 1.0 to 1.3 us after Y's start in 10 ns steps; measures the
                    window, needs none
==================  ===========================================================================

Checks: those of tb_preempt_order (order on the pins against the model: Y again complete before
X, the scoreboard's queue order, SN integrity, TT times, counters), and per cut from the monitor:

* No lower decision from the abort until Y's head is back and unchanged for 6 cycles
  (``units/sched.rst``, preemption).
* Reach: a trial counts when in a cycle from E + 1 to d the scheduler was idle and settled, the
  MAC gate open, no held frame or HOL drop going, and Y's queue the first lower queue whose head
  is valid, stable and fits: every term of the lower decision but the hold, read from km_tt_sched
  by hierarchical reference; E, d and the head from km_top's nets.

Results on main at 9e6fd2c: tb_preempt_window_1g passes, 185 of 194 cuts reach the window, at
least 17 a sweep (the case requires 8). The first run, with the same count, gave ch0 19 in each
queue and ch1 RC0 19, RC1 18, RC2 18, RC3 17, BE 18, the decision due at E + 1 each time;
windows 2 to 120 ns long, the done 174 to 178 ns after the abort; SN order over 336 RC frames,
TT start error at most 4.5 ns over 210 frames; 117 s of CPU, 3.3 ms simulated. In that run
tb_preempt_window_10g passed: 250 cuts, none with the done after the stream end (done 16 to
28 ns after the abort); 28 s of CPU; and tb_preempt_order passed unchanged (137 s).

With ``lower_hold_o`` of km_sch_preempt tied to 0 on a copy, tb_preempt_window_1g fails at
81.7 us on ``a_requeued_first``; with that assertion also removed there, on the testbench's own
checks: in each of the 185 reached trials X went first (the trial check, the scoreboard's queue
order, SN integrity) and a lower decision fell inside the window, 1,231 errors.
tb_preempt_window_10g passes on that copy. Not covered: a lower class decided ahead of Y's
hidden or not yet stable queue (no frame waits in another queue during a trial), 100 Mbit/s,
the flight configuration.

Receive, synchronization and commit tests
-----------------------------------------

Cases from ``dv/tests/gen/gen_rx_sync.py``, make fragment ``dv/tb/rx_sync.mk``. Environment
additions: the model refuses the reservation of every frame of a class whose RX pool limit is
below one maximum frame (a frame the checks accept counts ``no_buffer``, one they refuse its VL
reason), and judges every other reservation by the RX pool ledger (below, Interpretations);
``bank``/``commit`` case records load a table set
into the shadow bank with its image CRC (zlib, the specification's image order), write
COMMIT_CRC, COMMIT_CYCLE and COMMIT, and read COMMIT_STATUS and RATE_ACTIVE after TRANSITION
(``km_tb_commit.c``); the model takes dispatch and acceptance tables per communication cycle
from the bank of that cycle, swaps tables and rates at the named cycle's start, flushes TT rings
a channel no longer dispatches, and keeps old-bank windows that run past the boundary;
``opt perm_log`` reads the permanence log at the end and checks it against the model's
permanence order.

================  ==========  ===============================================  ==============
test              config      what                                             review
================  ==========  ===============================================  ==============
tb_rx_babble      bench 10G   TT VL: three frames per window (one accepted)    R6
                              and one outside, both channels; RC VL at 4x its
                              BAG on ch0 (GCRA); well-behaved TT and RC VLs
                              beside them delivered untouched
tb_rx_sn          bench 10G   RC SN 240 → 29 across the wrap, losses within    R2
                              MCFL on each channel, then 4 lost on ch1
                              (one integrity_err on ch1, which resynchronizes
                              and delivers SN 20 when ch0's copy has a bad
                              FCS), sender restart at SN 0; TT SN wrap with
                              255 lost on ch0
tb_rx_err         bench 1G +  runt 63/64, oversize 1519/1518, PHY error, FCS,  R7, R11
                  100M        unknown and rx-disabled VL, station filter,
                              MFS 100 at 100/101/102 bytes, RX TT pool of 8
                              cells (no_buffer), on GMII and MII
tb_pcf_order      bench 10G   SC; SM A on ch1 (1,100 ns switch) sends 10 ns    S5, S8, S10
                              before SM B on ch0 (800 ns) and arrives ~290 ns
                              later; the log shows A then B every cycle,
                              positions 8-10 ns apart; PCFs of another
                              domain, types 0/4/0x11, tc past MAX_TX_DELAY
                              refused (pcf_drop); host BE and RC frames with
                              Ethertype 0x891D or the PCF destination
                              refused at the writer
tb_commit         bench 10G   56 commits, one every two cycles (53 switch,     T5, T6, S1,
                  + 1G        two late, one bad CRC) under TT, RC and BE:      S2, R1, R2,
                              dispatch offsets and modes, VL BAGs, windows,    R3, R4
                              ch1 10G/1G; one bank dispatches at offset 0
                              on the cycle of its switch and rate change;
                              18 frames sent into an old window that runs
                              past the boundary; index 10 re-used with
                              another VL ID (fresh state). Every TT frame at
                              its new-bank time; DONE, ACTIVE and
                              RATE_ACTIVE after each commit
tb_commit_b       bench 10G   tb_commit without the re-used index: another     as tb_commit
                  + 1G        draw of lengths and times
tb_commit_early   bench 10G   six commits from the first cycle after enable,   T6
                  + 1G        COMMIT_LEAD just lowered from its reset value
================  ==========  ===============================================  ==============

Results at the first writing of this section: tb_rx_babble, tb_rx_sn, tb_rx_err, tb_pcf_order
and tb_commit passed; tb_commit_b failed on the scheduler's ``a_guard`` assertion and
tb_commit_early on four commits refused as late (COMMIT_LEAD read as its reset value). Both were
fixed and pass on the current design (``make run_tb_commit_b run_tb_commit_early``); the
current state of every test is ``make test``'s summary and ``known_failures.txt``.

Not covered here: CS/CA and the SM role in the permanence log (INs only), two PCFs of one
channel and type resident together, deliver-all and VL changes of receive fields across a
commit (either-bank verdicts during TRANSITION beyond the TT windows), a commit with a changed
channel mask (binding at admission), TT ring flush on a commit (no case drops a VL from a
channel), no_buffer from a pool that fills (only a pool below one maximum frame), rate changes
to 100 Mbit/s at a commit (tb_tx_rate does them).

Receive path and statistics tests
---------------------------------

Cases from ``dv/tests/gen/gen_rx_stats.py``, make fragment ``dv/tb/rx_stats.mk``. Environment
additions: ``net`` options ``badsfd`` and ``preer`` (GMII/MII: a wrong SFD, rx_er in the
preamble; the model counts ``sfd_drop``), a frame on a closed adapter after TRANSITION counts
``adapter_drop`` and a frame cut by a dead transmit clock ``phy_dead``; ``opt ctr_clear`` sets
READ_CLEAR and reads every VL and port counter in turn under traffic, adding each value to the
counter's sum, and the readback checks sum + last read against the model; ``opt diag`` and
``opt irq`` (``km_tb_diag.c``) enable the diagnostic frame and IRQ_ENABLE, check each
diagnostic frame's content, period and counters, read IRQ_STATUS on every rise of irq_o, clear
it (W1C) and check masked sources only in IRQ_STATUS; ``km_diag_check.py`` decodes the
diagnostic frames from the pcap with tshark.

===================  ==========  ============================================  =========
test                 config      what                                          fails on
===================  ==========  ============================================  =========
tb_rx_rate_tt        bench       both channels through all six rate pairs,     retire lag
                     all rates   one commit every 3 cycles; ch1's first frame  of the last
                                 after a boundary TT at the centre of a ±1 us  frame's rate
                                 window, ch0's 200 ns before its close; ch0
                                 at 100M from reset, first frame TT
tb_rx_frag,          bench 10G   fragments of 1-5 bytes, runts of 44/63 bytes  rx, fcs_err,
tb_rx_frag_mii       + 1G, 100M  with good and bad FCS to the station, to a    addr_drop,
                                 foreign address and to a VL, each followed    octets
                                 by a good frame
tb_rx_babble_pool    bench 10G   babbling TT (4 per cycle, one outside the     no VL
                     + 1G        window) and RC at 4x BAG, RX TT and RC pools  reason
                                 of 8 cells: tt_drop, bag_violation,           counted
                                 no_buffer
tb_rx_port_drops     bench 1G    wrong SFD and rx_er in the preamble on GMII   not counted
                     + 100M      and MII, a commit swaps the rates, the
                                 partner's frame on the old rate after
                                 TRANSITION
tb_tx_pause_station  bench 1G    PAUSE of 64, 200 and 1000 bytes to the        delivered
                     + 10G       station address holds BE on its channel       as BE
tb_stats_clear       bench 10G   line-rate minimum frames both ways,           clear
                                 READ_CLEAR reads of every VL and port         returns 0
                                 counter, two in flight
tb_diag_irq          bench 1G    diagnostic frame every 5 integration cycles   DIAG_SENT
                     + 100M      on both channels (content, period, counters;  before the
                                 tshark decode); DIAG_SENT and one commit      frame left
                                 each ok, late, bad CRC by interrupt,
                                 RX_AVAIL masked
tb_irq_sync          bench 10G   SC role behind two SMs: SYNC_CHANGE and       –
                                 RX_AVAIL by interrupt, DIAG_SENT masked
===================  ==========  ============================================  =========

The last column is what each test found on the design before the SN resync, retire-lag,
MAC-error, counting, PAUSE, read-and-clear and DIAG_SENT changes; all pass after them.
tb_irq_sync and the commit interrupts of tb_diag_irq passed on both. Per-port counters under
line-rate events on every channel are tb_stats_load and tb_stats_load_flight (every port
counter exact at the end) and tb_stats_clear (read and cleared under load); STATS_OVF is not
driven by any test. Run time on a loaded 8-core machine: tb_rx_rate_tt 156 s, tb_irq_sync
111 s, the others 11-59 s.

TT frames across a VL move; the block as synchronization master
---------------------------------------------------------------

Cases from ``dv/tests/gen/gen_tt_pcf.py``, make fragment ``dv/tb/tt_pcf.mk``. Model additions:

* Commit with a TT VL whose class or mask changes [boundary sweep of a moved VL]: before the new
  bank first stages (at the latest at the boundary), a frame of that VL not yet started on any
  channel is rebound: to the new mask's rings if it stays TT, else released as RC of the new
  bank at the boundary (its BAG state from there). Leftover copies of a frame started on some
  channel are flushed and counted ``tt_flush``. VLs with the same class and mask keep [T5].
* PCFs without a guard [PCF guard and RC jitter]: ``opt pcf_check`` follows every frame on the
  pins; an IN's slot is ``ic_start + SM_DISPATCH`` of its cycle (time-base probe). With the line
  free before the slot (lane pad and projection margin included) it must start at the slot
  within the TT limit of its interface (16, 24 ns); behind a frame it must start at that
  frame's end + IFG (plus pad and margin), and that frame must have started before the slot
  (a due PCF goes ahead of any lower frame not yet started). The transparent clock minus
  TX_DELAY must equal start − slot within the same limit.
* The peer SMs and compression masters judge each IN of the block (from the third cycle after
  integration): permanence point from their arrival and the transparent clock, against
  ``ic × IC_DUR + EXPECTED_PIT`` of global time, within PRECISION.
* Compression master (``peer cm``): one IN per SM of a cycle inside its window, memberships
  ORed, the compressed permanence point the value, mean of two or median; its transparent
  clock makes that point the permanence point at every receiver.
* Permanence log: one resident PCF per channel and type until its permanence point; a newcomer
  replaces it only if it wins, else it is not logged [S5].
* ``opt host_sync``: in the sync roles host frame times count from an integration cycle start.
* model_selftest adds hand-worked cases: a frame staged on one channel only (its other copy
  flushed), an unstarted one moved to its first new dispatch, a TT frame released as RC at the
  boundary; PCF launch and transparent clock; a compressed IN's permanence point and membership.

================  ==========  ===============================================  ==============
test              config      what                                             review
================  ==========  ===============================================  ==============
tb_tt_move        bench 10G   commit for cycle 9 (first traffic cycle 1):      T5, boundary
                              VL 5 ch0 → ch1 and VL 6 TT (both channels) →     sweep of a
                              RC (ch1, level 1); back for cycle 15. Before     moved VL
                              each switch VL 5 is written once before its
                              last old dispatch (leaves there only) and once
                              after it (first new dispatch, other channel);
                              VL 6 after its last TT dispatch (RC at the
                              boundary); VL 9 widens ch0 → both and back,
                              written likewise: the later frame at its
                              first dispatches on the new mask, the earlier
                              never on the added channel. VL 7 (TT) and
                              VL 8 (RC) unchanged. No loss, no copy;
                              ``tt_flush`` 0 (an unstarted frame's copies
                              move, they are not flushed)
tb_pcf_rc_jitter  flight 1G   SM, 20 us cycles, one peer SM on both channels   PCF guard and
                              through switches of 800 and 1,100 ns; every      RC jitter
                              200 us ten 1,518-byte RC frames (ten VLs, ch0)
                              written 100 ns after the PCF slot: per-VL
                              jitter within 40 + 10 × 12.304 = 163 us; at
                              least 10 PCFs behind an RC frame with the wait
                              in tc (MAX_TX_DELAY 16 us covers it);
                              synchronized within 40 ns
tb_sm_dispatch    bench 10G   SM on ch0 (10G) and ch1 (1G), one peer SM per    PCF guard,
                  + 1G        channel (970 and 1,030 ns), a compression        S5, S8
                              master per channel (3 us window), BE on ch0:
                              MEASURED IN start error per interface and tc
                              error; compressed INs back in the permanence
                              log in permanence order; synchronized within
                              40 ns; no IN for a slot already past when
                              integration sets the origin
================  ==========  ===============================================  ==============

Results (seeds 51-53, unit seeds 5 and 15) on the design with the scheduler's PCF rule and the
buffer's rebinding:

* tb_tt_move passes: every moved frame at its first new dispatch or as RC of the new bank,
  nothing on a channel it was not due on, ``tt_flush`` 0 on both channels.
* tb_pcf_rc_jitter passes: worst RC jitter 114.9 us of 163.0 us; 18 INs behind an RC frame
  (waits up to 11.9 us), each with the wait in tc (within 5 ns); at most 82 ns after the line
  end; idle-line INs within 4.7 ns of the slot; at the peer within 15 ns of schedule.
  With the network model's switch egress queues it fails: 15 INs reach the peer with tc past
  MAX_TX_DELAY, having waited for the same RC frame in the block and at the switch egress
  (``known_issues.rst``); RC jitter, IN waits and their tc as above. Before the quiet-line
  readback it also failed there: port 0 ``tx_octets`` read 64 above the model, a PCF (SOF
  881,997 ns) still on the pins at the read (882,571 ns). Read on a quiet line, the port
  counters match; it began 0-7 us after the drain in the SM and SC tests run with it, the
  port reads were answered within 1.4 us, and no frame reached the pins meanwhile.
* tb_sm_dispatch fails on one point: the IN of the integration cycle is requested at the
  origin's own pulse and leaves about 10 us after its slot, which had passed when integration
  set the origin (its tc then exceeds MAX_TX_DELAY: every receiver must refuse it). Otherwise
  IN start error 4.5 ns (XGMII), 5.4 ns (GMII); 5 INs behind a BE frame, tc within 5 ns; at the
  peers within 26 ns; the permanence log in order; synchronized within 23 ns. tb_pcf_rc_jitter
  prints the same IN without judging it (``opt pcf_past_slot``).
* unit_tt_sched failed 21 checks, all on PCF start times, while they still expected a waiting
  PCF right after the real line end; with the PCF window below it passes.

Before the buffer's change tb_tt_move failed: at each switch the VL 5 frame written after its
last old dispatch was flushed (missing on ch1 at 188.7 us and on ch0 at 308.7 us), the VL 6
frame due as RC of bank 1 was never sent, and the widened VL 9's frame left on ch0 only;
``tt_flush`` read 2 on ch0 and 3 on ch1.
Before the scheduler's change tb_pcf_rc_jitter failed: the slot reaches the scheduler at the
integration-cycle pulse, 2 us before its dispatch, so no guard held the RC frames, and 15 INs
left up to 10.6 us late with their tc unchanged (out of schedule at the peer); tb_sm_dispatch
saw no IN wait; the unit bench failed on guards held for PCFs and tc.

Synchronized time sat 8.5 ns behind global time with one peer SM (tb_pcf_rc_jitter) and
18 ns behind with the compression masters: the PHY lag of the testbench, not in the tc (see
"Synchronization against the network model"). With the lag in the tc, tb_sm_dispatch is within
4.5 ns (mean −1.7 ns).
Run times on a loaded 8-core machine: tb_tt_move 10 s, tb_sm_dispatch 25 s,
tb_pcf_rc_jitter 34 s (flight), unit_tt_sched 28 s.

The flight configuration runs tb_pcf_rc_jitter because the bench's 256 cells cannot hold ten
maximum frames beside the RX reservations: a writer held back by its pool makes the frames
eligible late and hides the fault. The unit bench dv/unit/tt_sched follows the same PCF rule:
no guard for PCF slots, a due PCF head goes ahead of lower frames, it waits only for a frame
that started before its dispatch, and the wait is in its transparent clock (collected from the
MAC stream, checked at the line start).

PCF start window in the unit bench. A PCF leaves at ``max(dispatch, line_free + pad)`` on the
scheduler's projection, so a late one is checked against bounds the bench computes from what it
drives and sees (fill, the frames on the MAC stream, ``path_lat``, aborts), not against the real
line end:

===========  ==================================================================================
bound        from
===========  ==================================================================================
earliest     real line end + IFG, and the earliest projection + pad (exact word and byte times,
             no 48 ns), less one cycle
latest       the upper projection + pad + one cycle: rounded word and byte times, each term
             rounded up to the ns, 48 ns and the pad in the FIFO term, abort tail; the fill may be
             one cycle older than ``now`` (an input register)
tc           ``start − dispatch`` within 1 ns (launch in ns, stepped on the next core edge)
===========  ==================================================================================

Seeds 5/15 (make), 7/23, 101/202 pass. Late PCFs start up to 118 ns (10G), 662 ns (1G) and
5.9 us (100M) after the real line end; the tightest starts are 0.2 ns above the lower bound at
10G and 0 ns at 100M, and 0 to 2 ns under the upper bound at 10G (10 to 12 ns at 1G and 100M).
In 39 to 42 of about 45 late PCFs a seed the lower bound is past the real line end, so a PCF
leaving right after the real end fails (a run needs at least one).
Seeds 3/9 fail one non-PCF check, unchanged and failing the same way before this change: in
the phase "1G after reset" of seed 9 a PREEMPT TT for 249.300 us is pushed 250 ns ahead, which
the bench's upper projection (249.248 us) does not yet call due; its whole-ns projection
(249.277 us) would.

Held frames in the sync roles
-----------------------------

Cases from ``dv/tests/gen/gen_held_order.py``, make fragment ``dv/tb/held_order.mk``, checks in
``dv/tb/km_tb_order.c``. Model and testbench additions:

* ``opt sync_tt``: TT expectations in the SC and SM roles. Once the host time base is set
  (``opt host_sync``) the dispatch times follow the block's cycle origin from the time-base
  probe, as in the free-running role; host times count from a communication-cycle start, and a
  new origin after a loss of sync moves both.
* ``opt sync_gap a``, ``opt sync_resume b``: the peer SMs send no IN for cycles a .. b − 1
  (counted from the first host cycle). STABLE rides over one cycle below SYNC_THRESHOLD, so
  clique detection restarts the block at the end of cycle a + 1; the model stages no dispatch
  whose staging time (dispatch − LEAD) is at or after that point. The block integrates on the
  IN of cycle b and the walk starts with cycle b + 1. Frames left in the rings leave at the
  first dispatches after that, in ring order.
* ``opt order_check n``: per channel, held frames (TT and PCF IN) start in dispatch-time order,
  TT first on equal times; at least n neighbour pairs of each relation (TT after, before, on
  the slot) and one TT behind a PCF that a lower frame pushed back. TT start-of-frame error
  MEASURED per interface.

===================  ==========  ===============================================  ==============
test                 config      stimulus and checks                              covers
===================  ==========  ===============================================  ==============
tb_sync_loss_launch  bench 10G   SC, two peer SMs; TT entries at 20/60, 1,000/    T1
                     + 1G        1,100, 5,000 and 13,000 ns (ch0/ch1), RC and
                                 BE. No IN for cycles 14-19: sync goes at the
                                 end of cycle 15, when the frames of the first
                                 two entries of cycle 16 are on their way to the
                                 PHY (pushed 27 and 44 ns before the cycle end)
                                 or staged;
                                 each leaves once at its dispatch time, later
                                 entries are not sent, BE goes on. From cycle 21
                                 TT again; ch1 to 10G at cycle 26 and back to
                                 1G at cycle 32 by commits: the first frames at
                                 each new rate on time
tb_pcf_tt_order      bench 10G   SM, one peer SM per channel; cc = 4 ICs with a   T4
                     + 1G        PCF slot at 1,000 ns of each; RESERVE TT
                                 entries 100 ns (10G) or 800 ns (1G) after the
                                 slot, before it, on it, and before and after
                                 with room for a short lower frame; RC of two
                                 levels, BE of random lengths. Held frames in
                                 dispatch order (TT first on ties), TT within
                                 16/24 ns, each PCF at the later of slot and
                                 line-free time with the wait in tc
                                 (``pcf_check``), in schedule at the peers
===================  ==========  ===============================================  ==============

Results (seeds 61, 62):

* tb_sync_loss_launch passes, before and after the scheduler's change of the PCF rule: 2 frames
  per channel staged across the loss leave at their dispatch times, none of the later entries
  is sent, 16 BE frames per channel go out while the block is out of sync; after
  resynchronization 72 TT frames per channel, 24 of them on ch1 at 10G, all within 4.9 ns
  (XGMII) and 4.8 ns (GMII) of dispatch. 32 s. On a copy of the scheduler that pushes a
  launch-queue entry only while ``sync_ok`` is high (the fault of T1) it fails: the offset-1,000
  frames, pushed after the loss, are never launched, both ports stay idle (no BE frame out of
  sync or after it, no TT after resynchronization), watchdog.
* tb_pcf_tt_order, before the change: a PCF behind a TT frame on its slot (68-74 ns at 10G,
  703-708 ns at 1G) or behind a lower frame left with a transparent clock of TX_DELAY only,
  42 INs out of schedule at the peers; twice on ch1 a RESERVE TT frame left late (210 and
  273 ns) behind a PCF that a lower frame had pushed back.
* tb_pcf_tt_order, after the change, fails once: on ch1 (1G) at 721,703 ns (entry at 1,800 ns
  of an integration cycle) the TT frame leaves 280.7 ns late (``tt_late`` 1, model 0). A
  481-byte BE frame started 4.5 us before it, 3.7 us before the PCF slot at 1,000 ns and
  before the cycle's pulse, so before the slot reached the scheduler; it ended 313 ns after the
  slot, the PCF followed it (wait in tc correct) and ended after the TT dispatch time. Every
  other check holds: TT order kept (36 after, 48 before, 24 on the slot, 2 behind a pushed-back
  PCF), 61 PCFs behind a frame with tc within 5 ns of TX_DELAY + wait, all INs in schedule at
  the peers (within 14 ns), TT within 4.7 ns on XGMII. It also shows the IN of the integration
  cycle sent after its slot had passed, as the SM tests above. 55 s.

Limits: with ``sync_tt`` the dispatch times come from the block's own cycle origin (the time
base probe), so these tests check launch against it, not the origin (tb_sync_sc and
tb_sync_cc_start do that); the moment of the loss comes from the clique rule, not from the
block. At 1G the TT entries sit 800 ns from the slot, since a PCF takes 672 ns there. A TT frame
behind a pushed-back PCF needs a short lower frame at the right moment; the seed gives 2-3.

Dead PHY clocks and rate changes on the cable
---------------------------------------------

Cases from ``dv/tests/gen/gen_phy_dead.py``, make fragment ``dv/tb/phy_dead.mk``, support in
``dv/tb/km_tb_phy.c``. ``opt clk_stop`` holds one PHY clock low for a time (``km_tb_clk``); a
receive model back from a stop starts clean. The model's rules: a PHY clock without an edge for at
most 2 us is dead; on transmit the frame on the wire and later frames for that adapter are lost
until the clock returns (2 us to see it) or a commit moves the port to another rate. The
scheduler still paces frames at the line rate, so the frames lost must fit the dead line (their
preamble, frame and IFG add up to at most the time from the start of the frame in progress to
that end, plus one maximum frame), and a queue (the TT ring, BE, RC per VL) loses nothing behind
one of its frames that went out after that end; an RC or BE frame eligible before the end that
breaks either rule must be sent (the frames let go missing are listed in the run log; none
before the stop), and the cut frame must not end
whole or more than six PHY cycles after the clock returns; on receive the cut frame is a PHY error
(rx, phy_err; rx_octets anything up to its length). ``opt partner_rate`` makes the link partner
follow commits: a frame goes at the partner's rate when it starts, none ends past a rate-changing
boundary, it arrives one cable delay later at the adapter of its own rate, and during TRANSITION
both adapters receive, after it only the active one; its stamp is judged at its own rate
(``opt ts_tol``).

=================  ==========  ===============================================  ==============
test               config      what                                             case
=================  ==========  ===============================================  ==============
tb_phy_dead_tx     bench 10G   ch1 on MII: TT (2 VLs), RC and BE; its MII       dead PHY clock
                   + 100M/1G   transmit clock stops 8 us into a TT frame; a
                               commit moves ch1 to GMII at 400 us; the clock
                               returns at 450 us; a commit moves ch1 back to
                               MII at 700 us; at 758 us the clock stops again
                               inside a TT frame and returns at 790 us with
                               no commit. TT times on GMII and MII, ch0
                               untouched, DONE and RATE_ACTIVE, no stale half
                               frame, only the rule's frames missing
tb_phy_dead_rx     bench 10G   ch1's GMII receive clock stops 6 us into a       dead PHY clock
                   + 1G/10G    1,500-byte frame, 14 us before a commit moves
                               ch1 to XGMII; frames every 2 us on XGMII from
                               500 ns after the boundary (inside the mux's
                               stuck-frame limit of two maximum frames); the
                               clock returns, a commit moves ch1 back to GMII
tb_rx_rate_cable   bench 10G   ch1 and its partner go from 10G to 1G at the     rate change on
                   + 1G        400 us boundary over 500 ns of cable: a 64-byte  the cable
                               RC frame ending 2.4 ns before the boundary, a
                               TT frame before it (windows in both banks), RC
                               and BE on both sides, RC every 13 us from a
                               peer behind the switch, a 10G frame inside
                               TRANSITION (received) and one after it (not);
                               each delivered once, stamps within 4 ns of the
                               SFD at their own rate
tb_rx_rate_cable0  bench 10G   the same without cable delay and without the     as above
                   + 1G        10G frame inside TRANSITION: the control, which
                               PHY models without cable delay would give
=================  ==========  ===============================================  ==============

Results on the working tree of this writing (before the PHY interface's fix): tb_rx_rate_cable0
passes (stamp error at most 2.0 ns at 10G, 1.0 ns at 1G). tb_rx_rate_cable fails: the RC frame
that ends 2.4 ns before the boundary (SFD 455 ns after it), the TT frame before it (SFD 315 ns
after) and the 10G frame 7.5 us after the boundary are not delivered and not counted.
tb_phy_dead_tx fails: when the MII clock returns, the frame it cut goes on to its end, whole
(9 us after the return), and ch1's TT frames after the 400 us boundary leave 62 to 159 us late on
GMII; after the second stop the first TT frame on MII is 485 ns late. tb_phy_dead_rx fails: the
first two frames on XGMII after the boundary (500 ns and 2.5 us after it) are lost uncounted;
the cut frame itself ends as a PHY error after the mux's stuck-frame limit. Run time 15 to 32 s
each, the build shared.

Synchronization-client cycles, commit re-check and counter load
---------------------------------------------------------------

Cases from ``dv/tests/gen/gen_sync_stats.py``, make fragment ``dv/tb/sync_stats.mk``.
Environment additions:

* ``opt sc_cycles 1`` (``km_tb_sync.c``): the model derives a client's cycles from the INs it
  sees: the first IN released integrates (origin cycle = its cycle number, start = permanence
  point − EXPECTED_PIT); the communication cycle starts at the first integration cycle whose low
  CC_LOG2 bits are zero; TT dispatch starts with the communication cycle after that (the walk
  starts with the cycle after ``cc_valid`` rises); acceptance windows from the first cycle on.
  An IN released with another cycle number than the model's is out of schedule: the model takes
  the new origin from it at once and stages nothing for four cycles (the block's restart and new
  integration; ``tt_empty`` allows those slots). When the block's ``ic_valid`` or ``cc_valid``
  rises, its cycle number and start must match the model's (12 ns: two receive stamps), and
  ``cc_valid`` must not rise before the model's first boundary. Commit targets count from the
  current cycle. ``opt enable_at`` holds CTRL.EN until a global time, so the first IN seen has a
  chosen cycle number; ``peer sm ... jump=<n> jump_at=<ns>`` adds n to the SM's cycle numbers
  from that time.
* Commit kinds ``recheck`` (COMMIT_STATUS ARMED and LOCKED 20 us after COMMIT, then FAILED code
  11, unlocked, bank unchanged at the named time) and ``nocycle`` (FAILED code 12).
* ``opt ctr_poll <n>`` (``km_tb_stats.c``): n per-VL counter reads always in flight during the
  run, round robin over every counter of every valid VL; each value must not fall below the
  previous read of that counter nor exceed the model's count. ``+tbus_mon``
  (``km_tb_tbus_mon.sv``) times every VL counter request on the table bus to the statistics
  unit's answer against the unit's bound of 8 core cycles, MEASURED as the worst case.
* ``opt be_drop 3`` (``kmm_es.c``, ``km_tb_txchk.c``): the model follows each channel's BE
  queue: a push while the queue holds the reference limit of replicas not yet released (the one
  on the line included, as an aborted one goes back to the head) drops (``q_drop``); the block
  releases a frame at its done, up to the MAC and PHY tail (724 ns at 1G) before its end at the
  pins, so a push at the limit inside that window may go either way, and is counted ``q_drop``
  if it never shows; a head that has not started HOL_TIMEOUT after it became head drops
  (``hol_drop``), the next head's time running from there; no other missing replica goes free.
  Used by tb_tx_rate, tb_tx_pause and tb_tx_pause_station.

=====================  ==========  ==============================================  ======
test                   config      what                                            review
=====================  ==========  ==============================================  ======
tb_commit_cycle_load   bench 10G   SC, one peer SM, CC_LOG2 0: a commit armed for  S4
                                   a cycle 20 ahead; at 200 us the SM's cycle
                                   numbers jump by 1,000,000, the client loses
                                   sync and integrates on the far number: the
                                   commit ends with code 11, unlocked; a commit
                                   in the new numbering then switches the
                                   dispatch table on its named cycle
tb_sync_cc_start       bench 10G   SC, CC_LOG2 3, enabled so that it integrates    S7
                                   on integration cycle 13: cc_valid at cycle
                                   16's start with the model's cycle 2; a commit
                                   between integration and that boundary fails
                                   with code 12; TT frames queued before it leave
                                   from cycle 3 at their dispatch times; window
                                   frames before the boundary drop (tt_drop),
                                   later ones are taken; a commit lands on cycle
                                   5 with new offsets and windows
tb_stats_load          bench 10G   both channels, both ways, 64-byte frames every  R5
                                   70 ns per channel for 100 us: eight RC VLs in
                                   (rx_ok, redundant, copies 300 ns apart), eight
                                   RC VLs and BE out (tx); two per-VL counter
                                   reads in flight throughout; every counter
                                   equals the model at the end, the overflow flag
                                   stays clear
tb_stats_load_flight   flight 10G  the same on three channels; transmit RC at a    R5
                                   BAG of 8.9 us (above the 4.1 us sweep) with BE
                                   filling the line
=====================  ==========  ==============================================  ======

Results on this branch: all four pass; the worst VL counter answer is 8 core cycles (the
bound) in both configurations, over about 4,200 reads.

tb_tx_rate, seed 46 (the known failure before this section): on ch1 at 100 Mbit/s (cycles 10
on, from 2,003 us) the BE replicas admitted at 2,079.6 us (1,321 bytes) and 2,132.4 us (1,408
bytes) are longer than the 90 us left between the two reservation dispatches of the cycle, so
neither ever fits [T8]: the first heads the queue until HOL_TIMEOUT (1 ms, reset value) and is
dropped with ``hol_drop`` at 3,079.6 us, the second a HOL_TIMEOUT later. The test read its
counters at 2,604 us, before either drop, and counted every missing replica as ``q_drop``: the
model was wrong, not the design (nothing was lost uncounted). The case now sets HOL_TIMEOUT to
500 us, drains until every head is resolved, and uses ``be_drop 3``.

Testbench audit: decoding, slacks, counts and model-decided losses
------------------------------------------------------------------

=====================  ======================================================================
hole                   now
=====================  ======================================================================
pcap files of most     ``vtest.sh`` decodes every pcap a run writes, one tshark call per file,
tests never read       against its manifest; a mismatch or no tshark fails the test. Cut
                       frames under 18 bytes (no header or no FCS for tshark) are matched by
                       length. About 2-4 s a test.
PAUSE hold slack 8 us  the frame in progress plus the documented pipeline (``units/mac.rst``,
                       PAUSE and priority reaction): 151 / 737 / 7,177 ns at 10G / 1G / 100M;
                       the release of a waiting frame keeps the case's 8 us (RC and TT first)
priority slack 3 us    writer, sweep, shaper, settle and the frame in progress: 1,038 ns at 1G
                       in the bench, VL 0's bound for every VL (VL index v: 4v ns more)
launch frame count     the testbench requires 10,000 measured TT frames for the XGMII and GMII
                       targets whatever the case says; the held-order tests print their launch
                       error as a per-frame check, not as the target
commit count           a commit run under load without ``commit_min`` fails; 50 bench, 20
                       flight (its case)
offered load 90 %      ``opt load_min`` was taken by the commit-load options only, so the
                       launch tests printed a line load of -nan and never compared the offered
                       load; both checks now get it
RX no_buffer           the RX pool ledger decides (Interpretations); a frame the block refuses
                       where the pool certainly had room, or delivers where it certainly had
                       none, fails
BE drops at PAUSE      tb_tx_pause and tb_tx_pause_station follow the BE queues (``be_drop 3``)
dead PHY losses        line capacity and queue order (Dead PHY clocks)
load frames            scapy templates in the generators, periodic peer ES frames too
=====================  ======================================================================

Sensitivity, on a scratch copy of the model: with the BE pool and sum limits raised (96 to 192
and 242 to 642 cells), tb_be_loop fails on its one refused frame (166,383 ns), which the real
limits leave undecided (40..144 of 96 pool cells possibly held).

Runs at the audit (seeds of the make fragments, bench and flight builds of the design then; the
present figures are in the test sections): all 90 top-level tests and model_selftest, plus
unit_crc32 for ``vtest.sh`` without pcaps. 88 pass; tb_tx_ifg_dic, tb_tx_bag_commit and
tb_tx_resv_mix_10g fail as listed (``known_failures.txt``, the last at a new time). tb_commit_b
and tb_commit_load_flight, listed before, pass with the new load frames (known issues,
weaknesses). Figures: PAUSE holds 204.22 / 153.67 / 54.21 us with no BE start past the
frame-in-progress slack, 2 pushes at the limit left either way (tb_tx_pause); no priority
inversion at 1,038 ns (tb_rc_prio); 10,240 TT frames measured at 3.3 ns (XGMII, 98.3 % offered)
and 4.5 ns (GMII, 98.2 %); 52 of 52 and 22 of 22 commits on their named cycle; tb_be_loop and
tb_be_reset each refuse one BE frame where the pool windows decide nothing, no frame against the
rule in any test; tb_phy_dead_tx loses 6 and 2 frames (114.4 and 36.0 us of line) within the
rule. Found by the new checks and fixed in the testbench: cut frames under 18 bytes in the pcap
check (tb_tx_hol, tb_commit_load), the shadowed ``load_min``, and tb_pcf_tt_order, whose
pushed-back PCF case the new draws missed (now a swept BE pair, 16 cycles). The pcap check adds
186 s over the 92 runs (about 2 s each, 5 % of their 3,534 CPU seconds). Unit benches other than
unit_crc32 and the formal tasks were not run (untouched).

Cover points
------------

Counted by the model and printed at the end of each run (``model receive verdicts``, ``model
writer verdicts``): every receive verdict (deliver, fcs, runt, oversize, phy_err, pause, pcf,
pcf_drop, unknown_vl, addr, mfs, tt_window, bag, integrity, redundant), every writer verdict, and
per channel the frames seen per class and aborted. tb_rx_vl hits every receive verdict except
``pcf`` (accepted PCF), which tb_sync_sc hits; no_buffer is not provoked on purpose.

The SVA cover properties of the bound checkers (``rtl/**/km_*_chk.sv``) and of the formal
harnesses run in Verilator (``dv/formal/*/km_*_fv.sv``) are cover points too. ``make coverage``
reports every one of them, and the model's, hit or missed.

Code coverage
-------------

``make COVERAGE=1 test`` builds every bench once with ``--coverage-line --coverage-user``
(``dv/scripts/vtest.sh``); each run writes ``build/<test>/coverage.dat``. ``make coverage``
(``dv/scripts/coverage.sh``) merges them with ``verilator_coverage`` into
``build/coverage/merged.dat``, ``coverage.info`` (lcov) and ``annotated/`` (source with counts),
and ``dv/scripts/coverage_report.py`` writes ``build/coverage/summary.txt``:

===============  ==============================================================================
figure           counts
===============  ==============================================================================
line             Verilator's line points in ``rtl/``: every statement block and every if, else
                 and case arm written on its own line
branch           every decision arm: the if, else-if, else and case arms among the line points,
                 plus Verilator's branch points (both arms of an if without else or with its
                 arms on one line, both arms of ``?:``)
cover points     each SVA cover property (over all its instances and parameterizations), each
                 receive and writer verdict of the plan above, and each class seen on transmit
                 per channel (from the same runs' ``run.log``)
===============  ==============================================================================

* A point counts once per source location (file, line, column, kind): hit if any instance in
  any test, bench or configuration hit it. The benches and models (``dv/``) are not
  instrumented (``dv/coverage.vlt``). Toggle and expression coverage are not collected.
* Exclusions: ``dv/coverage_waivers.txt``, a file pattern, a line range and a reason each, for
  code that no tested configuration can reach; cover properties are never excluded. A waiver
  that matches no point fails the target.
* The target fails when a figure is below 90 % or a cover point is missed, unless that figure
  (``coverage line``, ``coverage branch``) or point (its name as printed) is listed in
  ``doc/known_issues.rst``; it fails when a test of ``make test`` has no result or, unless it is
  in ``dv/known_failures.txt``, no ``coverage.dat`` (an assertion failure stops the simulator
  before it writes one).
* Verilator 5.052 never counts an if or case arm that ends in ``return`` inside a function,
  and package functions carry no points; such arms stay in the figures as missed
  (``doc/known_issues.rst``). Constant functions, run only at elaboration, are waived.
* In coverage builds the run-once C++ (Verilator's slow files, among them the registration of
  every coverage point in one function) is compiled at -O0, the per-cycle code and Verilator's
  runtime at -O2, all with link-time optimization: each assertion's check of the runtime's
  assertion control (``assertCtlGet``, 16 % of a coverage run of tb_sync_sc without it) is then
  inlined. Plain builds stay at -O1 without it.

Not yet covered
---------------

* Synchronization: SM startup and clique detection have one top-level case each
  (tb_sync_cold_sm, tb_sync_clique); the rest of the protocol is in the unit bench.
* Commit: cycle-targeted bank switch, 50 commits under traffic, rate change at a commit (not
  built in the RTL either), the commit landing on a TT dispatch and a rate change.
* tt_late and tt_flush at the top level.
* no_buffer from a full RX pool is judged by the ledger, but no test fills a pool on purpose;
  TT and RC frames are not allowed to be refused for room (a strict check the ledger does not
  relax).
* The STATS_OVF interrupt (no test overflows an event FIFO).
* Run time: each test builds its own model through vtest.sh (35-50 s on 8 cores); the ten
  tests take about 6 minutes with three in parallel on 8 cores.

Held-list proof after the free-by guards
----------------------------------------

``dv/formal/sch_held`` checks the guards as the earliest RESERVE and PREEMPT free-by time over
the held TT entries (``units/sched.rst``), with free-by times rising along a table as an
environment assumption. formal_sva_sch_held failed before the change (a_guard_pre at 17 ns,
seed 11) and passes after it (seed 11, guards from a later TT entry in about 11,000 cycles of
each kind); a scratch copy of the held list that keeps the last entry's free-by time instead
trips a_guard_res at 51 ns. SymbiYosys: ``prove_order`` now proves the list shape without the
free-by assumptions and ``prove_window`` the free-by window on its own; with ``prove_rest`` and
the cover task all four pass (``dv/formal/README.rst`` has the times).

Table bus and commit proofs
---------------------------

``dv/formal/host_tbus`` proves km_host_tbus inside km_host_ctl against a reference of the bus
contract: one request at a time, none before the clear after reset, the own owner's answer or
the timeout exactly TBUS_TIMEOUT + 1 cycles after vld, the port protocol. With owners inside
the contract (``prove``, formal_sva_host_tbus) it passed; with owners that may answer a
timed-out request late (``prove_late``, formal_sva_host_tbus_late) a late answer was taken as
the next request's. Two scratch faults were caught by ``prove``: the timeout one cycle early
(``a_done``) and the open gate removed (``a_no_req_before_open``). Since the table bus tags its
requests (``vld`` and ``ack`` are the one-hot tag) the owners echo the tag: late answers carry
that of their timed-out request, up to three timeouts back and possibly OR-ed with the own
answer, and all five checks pass, the late one with 554 late answers ignored while a request
waited, 66 of them OR-ed with the own answer (seed 19). The cover task reaches a late answer
four timeouts back that the master takes, the limit of the tag. Two scratch faults were caught
by ``prove_late``: a master that takes any ack (``a_done``, ``a_result``, ``l_state``; the random
run ``a_done`` at 815 ns) and a tag that never moves (``l_tag``).

``dv/formal/host_commit`` proves the arm, swap and transition steps of km_host_commit
(``dv/formal/README.rst``); formal_sva_host_commit runs them over 65 commits of empty tables
with random VL words (seed 23): 27 commit swaps, each with its TRANSITION end, 25 releases, 36
failing (CRC, late, sync), 39 direct swaps and 23 target cycle starts that had to swap; a settle
pass or old-bank entry held DONE past TRANSITION's end for 33,501 cycles. The transition ends at
cc_start + TRANSITION whatever the settle (``a_transition_window``; the random run catches a
transition held until DONE) and DONE comes at the release (``a_done_at_release``). One-line
faults caught by ``prove``: a swap without sync or FROZEN (``a_swap_cause``), no swap with sync
unless FROZEN (``a_hit_swaps``), arming during a settle pass (``a_arm_after_checks``) and the
transition timed from local time instead of the cycle start (lemma ``l_end``).

Interpretations
---------------

Where the specification leaves a choice, the model takes this reading; a test that fails on one
of these lines may need the specification settled rather than the design changed.

==================================  ===========================================================
point                               model
==================================  ===========================================================
port rx, rx_octets                  every received frame counts, PAUSE included ("any verdict")
rx_octets of an oversize frame      its length, destination through FCS, as received (register
                                    map); a frame cut by a stopped receive clock counts from
                                    nothing to its length
MAC errors                          exactly one of phy_err, runt, oversize, fcs_err, in that
                                    order (specified); a fragment of 4 bytes or less is a runt
VL rx_ok                            frames delivered to the host (register map), not copies that
                                    pass ingress
first-valid-wins, fresh state       the redundancy state per VL (last delivered SN and time) is
                                    fresh after reset or a tag change: only the first copy is
                                    delivered, not the first copy of each channel
SN 0                                new unless a 0 was delivered within SKEW_MAX
refused BE host frame               port q_drop on each channel of its mask
VL tx                               frames admitted, not replicas sent
MAC check order                     PHY error, runt, oversize, FCS, then PAUSE, PCF, VL, station
BE loss for lack of RX buffer       the RX pool ledger (``kmm_pool.c``, ``units/buf.rst``): every
                                    frame an RX writer reserves for holds 24 cells from sop
                                    (SFD to 8 bytes + 300 ns later), n cells from fin (the last
                                    byte to 300 ns later) to the host reader's free (the port
                                    taking beat n_beats - 24 to 200 ns after the last beat; a
                                    frame the checks refuse: fin + 300 ns). A BE frame must be
                                    refused when the cells certainly held leave no 24 in its pool
                                    or in the sum (NUM_CELLS - 9 - NUM_WR), and delivered when
                                    the cells possibly held, with every TX pool at its limit,
                                    leave room; between those the windows decide nothing and
                                    either is accepted. Every refused frame counts no_buffer
==================================  ===========================================================

Model limits
------------

* Transaction level: no arbitration timing; RC checked against eligibility and a jitter bound,
  BE order only.
* The transparent compression master (no ``delay``, tb_sm_dispatch) ORs memberships inside a
  fixed window and sends at its end with the compressed point in its tc; the one with a delay
  is described under "Synchronization against the network model".
* Without the time-base probe the testbench assumes free-running cycles from local time 0.
* Host admission uses the active bank only: a TT or RC frame decided while a commit is armed
  whose VL passes only in the shadow bank (which then binds, ``units/buf.rst``) is refused by
  the model, so no top-level case decides such a frame while armed (tb_stall_commit's frames
  decided while armed pass in the active bank).

Receive policing and window-register tests
------------------------------------------

Policing keeps a base time B per VL and channel without the BAG: a rule set passes if
t + JITTER_TOL >= B + BAG; on acceptance B = max(t, B + BAG) with the BAG of the set that passed
(the active one first); fresh state sets B = t; a rejected frame leaves B alone. During TRANSITION
the old bank's entry of the same VL is a second rule set. A B more than 2^38 ns old is expired by a
background sweep and compares as past. The model (``rc_police`` in ``kmm_es.c``) keeps 64-bit
times, so it needs no expiry; the model self-test has the BAG change in both directions.

Unit bench ``dv/unit/ing_check`` (``unit_ing_check``; ``unit_ing_check_flight`` with 1,024 VLs)
drives km_ing_check's verdict port and ``now_i`` and checks every verdict against its own model
of the rules above, SN integrity (SN 0, PSN+1 .. PSN+1+MCFL in the 1..255 cycle), MFS (len + 4),
the window flag and fresh state by tag, in order, within 16 cycles. Time starts 250 s before the 40-bit wrap; long silences are jumps of
``now_i`` below 2^38 ns with 4,000 cycles (20 per VL in flight) between them, more than one
pass of the sweep (one VL per 16 cycles).

Top-level cases from ``dv/tests/gen/gen_police.py``, make fragment ``dv/tb/police.mk``. Options:
``opt rx_no_drop 1`` fails the test if any VL drop counter (tt_drop, bag_violation, integrity,
mfs_drop) counts, in the block or the model; ``commit ... win<ch>:<entry>`` expects the commit
refused with code 8 at that channel and entry.

=================  ==========  ===============================================  ==============
test               config      what                                             review
=================  ==========  ===============================================  ==============
unit_ing_check     bench,      idle: RC VLs silent 600 s across the wrap        [idle VL
                   flight      (steps of 200 s), the first frame after it       expiry],
                               passes policing, an SN jump after it is still    [BAG kept
                               an SN error (expired is not fresh), the JIT      after a
                               edge to the ns; 2,048 times (flight 200) a       commit], S1,
                               frame 474 s after its B at a random phase of     R2, R6, R11
                               the sweep after a jump, then frames inside the
                               BAG (a stale expiry write would pass them);
                               BAG 128 ms → 1 ms (JIT
                               0.5 ms) at a commit, last old frame 1 ms before
                               the boundary, 130 frames every 1 ms all pass,
                               then 1 ms → 128 ms (old set passes in
                               TRANSITION only); VL only in the old set, MFS
                               of one set, tag change, SN 0; 6,000 random
                               frames over 6 VLs on two tags with commits,
                               TRANSITION, losses, restarts, MAC errors, BE;
                               a reset under traffic
tb_rx_bag_commit   bench 10G   RC VL 5 BAG 128 us → 1 us (JIT 0.5 us) at a      [BAG kept
                               commit: frames 1 us before the boundary, then    after a
                               every 1 us for 130 us on both channels; VL 6     commit], S1
                               1 us → 64 us, sender at 1 us through 5 us of
                               TRANSITION then at 64 us; no drop allowed
tb_rx_win8         bench 10G   12 back-to-back 64-byte TT frames in ±135 ns     R8
                               windows (6 registers by the commit rule) and
                               8 windows open together, their 8 back-to-back
                               frames in reverse order so the first needs the
                               8th register; both channels, deliver-all; a
                               commit to such tables accepted; a 9th window
                               on ch1 refused (code 8, ch 1, entry 20), also
                               when it opens at the first window's close +
                               128 ns; one ns later it is accepted
=================  ==========  ===============================================  ==============

Results at this writing, with the base-time km_ing_check (base time, expiry sweep, its bound
checker): unit_ing_check, unit_ing_check_flight, tb_rx_bag_commit and tb_rx_win8 pass. On the
design before it, the unit benches do not build (no ``now_i``) and tb_rx_bag_commit fails: VL 5
counts bag_violation 252 (126 frames on each channel, 1 to 126 us after the boundary) and 8
integrity errors after them; VL 6 counts bag_violation 8 and integrity 6 (the active BAG of
64 us went into the stored TAT while the old set passed). tb_rx_win8 passed there too.

Sensitivity, private runs: stand-ins for km_ing_check that keep TAT with the BAG, have no
expiry, or write a stale expired flag fail the BAG-change case, the idle case and the
after-jump frames. On km_ing_check itself, no expiry mark, a mark never cleared, and a mark
written over a frame's write (also without the unit's checker, which catches it too) each fail
unit_ing_check. NUM_WIN = 7 fails tb_rx_win8 at run time (the first frame of the 8-window group
dropped every cycle) and at every commit check. Run time: unit_ing_check 10 s,
unit_ing_check_flight 6 s (about 30 s to build each), tb_rx_bag_commit and tb_rx_win8 22 s each
(top-level build shared).

Not covered: expiry of the redundancy deadlines at the top level (the unit bench covers policing
only); a stored time left more than 2^39 ns without a sweep (the sweep is given time by design);
TT windows and SN rule sets of two banks in the same frame at the top level (the model applies
the old bank only to RC policing); trunc (in-frame buffer loss) only on BE frames in the unit
bench, as its effect on VL receive state is not specified.

Sync engine unit bench
----------------------

Unit bench ``dv/unit/sync_engine`` (``unit_sync_engine``; ``unit_sync_engine_flight`` with three
channels), model ``km_sync_ref_pkg.sv`` from ``units/sync.rst`` and ``regs.rst``. Besides the frame
path, selection, PI loop, cliques and CS/CA startup it follows the IN key (counted bits, then
priority, MEMB_IGNORE masked) in the queue, the slots and the selection, integration on the best
candidate of a window (the bound after an async clique, catch-up of a passed cycle), and SYNC_CFG
against the registers 4 cycles after every change. Directed: SYNC_CFG on both sides of each
bound; a 3,000 ns window (a count-0 IN, a win on count, one on priority, a tie, one after it);
INT_WINDOW above the bound; the catch-up at the bound; a slot and a selection decided by masked
counts and a cycle of ignored bits only; an SM in LISTEN whose coldstart timeout, a CS and a CA
fall in an open window, and one in CA_WAIT with listen_timeout and a CA in it. Both builds pass (seed 23); with the model's key, slot key, selection
mask or catch-up undone, the bench fails. Gaps: ``known_issues.rst``.

Buffer manager unit bench: TT frames across a commit
----------------------------------------------------

Unit bench ``dv/unit/buf_mgr`` (``unit_buf_mgr``, ``unit_buf_mgr_flight``). Its model follows the
commit rule of ``units/buf.rst``: a pop marked ``nb`` while armed settles the VL against the
shadow bank (unstarted frames copied to the channels it adds, then *moved*: an old-bank pop
misses on them); at the swap every VL is settled against the new active bank. The bench's
scheduler stand-in sends ``nb`` = 0 unless a phase asks for it, and its shaper takes RC
descriptors of moved TT frames beside the RC writer's. A hit the model does not expect is
reported and dropped with a command, so one fault does not leak cells into later phases.
Each directed frame is also checked against the channels it should go out on, written by hand.

=========================  ==========================================================  ======
phase                      cases (old bank -> new)                                     review
=========================  ==========================================================  ======
bank swap sweep            no pops before the swap: TT -> invalid flushed (1 + 1);     T5, R3
                           TT -> RC sent as RC on both channels; {0,1} -> {0}: ch1
                           copy released without count; tx_en off and unchanged VLs
                           sent on both
commit with TT frames      armed commit: {0} -> {1} with nb pops on ch1 before the     T5, R1,
                           swap and an old-bank miss on ch0; {0} -> {0,1} with one     [TT
                           started and one unstarted frame, by nb pop and at the       frames
                           swap (one frame admitted while armed); {0,1} -> {0} with    across
                           a started frame (ch1 flushed); TT -> RC2 {0,1} (nb pop      a
                           misses); TT -> invalid, BE, mask 0 (all flushed);           commit]
                           unchanged VL with an nb pop; new-bank pops before and
                           after the post-swap pass reaches the VL. tt_flush 3 + 5
settle round robin         armed, nine VLs TT on every channel in both banks, three    buffer
                           rounds of ``nb`` pops on every channel at once (each        section
                           channel from its own VL): every pop held for its own
                           settle; while one is held each other channel is served at
                           most once, and it sees at most NUM_CH + 1 settles (ring
                           probes on ch0 counted); MEASURED hold in cycles
=========================  ==========================================================  ======

The round-robin phase tells round robin from a fixed priority only with three channels
(unit_buf_mgr_flight): with two, any arbiter that serves a waiting channel alternates, since
the channel just served asks again a cycle after its answer. Results: unit_buf_mgr 54 held
pops, worst hold 26 cycles, 2 settles counted (bound 3); unit_buf_mgr_flight 81 held pops,
served ch2, ch0, ch1 in turn, worst 39 cycles, 3 settles (bound 4). Both pass. On a scratch
copy of the design with the settle's pop arbiter made fixed priority (lowest channel first),
unit_buf_mgr_flight fails: ch2 held while ch0 and ch1 are each served twice, and
``a_pop_wait_bound`` fires.

Results at this writing, on main's design: both fail with one error each, the same fault. VL 50
goes {0} -> {0,1}; its unstarted frame b is popped on ch1 by a new-bank dispatch right after
the swap (a triggered settle copies it there) and sent; when the post-swap pass reaches VL 50
it copies b to ch1 again, and the next ch1 pop of VL 50 hits it (bench seed 5 at cycle 59118,
head 177 length 62; flight seed 9 at cycle 109943): b would go out twice on ch1. The rule's
table sets *moved* after an append at the swap too ("as before"), which would make the second
settle leave it. Every other check passes, counters included.

Not covered: a started frame of a VL that becomes RC (the model flushes every copy left; the
table reads "copies on channels not in N's mask"); appends into a full ring or onto a disabled
channel; a commit armed before the previous pass ends.

Over-rate run. unit_buf_mgr_overrate (seed 5) drives TT pops at 30-100 % a cycle with two in
flight per channel, past the specified pop rate, where a settle may exceed SETTLE_MAX; it runs
with ``+km_settle_cycles_off``, which turns off ``a_settle_cycles`` alone (a plusarg of
``km_buf_settle_chk``), and the bench MEASURES the longest settle against SETTLE_MAX. All 16
phases run and every other check and assertion counts. Result: it passes, the longest
settle 33 cycles over 595 settles (SETTLE_MAX 19). It is not a known failure.

Channel disables under traffic
------------------------------

Cases from ``dv/tests/gen/gen_chen.py``, make fragment ``dv/tb/chen.mk``; record ``chen`` and
``opt chen_live`` (``dv/tests/gen/README.rst``). The model takes the register map's CH_EN (RW,
no restriction) and the buffer unit's Queues and commands: at a disable each RC or BE replica
then queued on the channel is sent once or counted ``q_drop`` (the scoreboard takes either,
never both, and the port counters are read at the end), its TT rings count ``tt_flush``, and the
dispatch walk restarts with the communication cycle after the enable.

======================  ========  ===============================================================
test                    config    what
======================  ========  ===============================================================
tb_chen_lower           bench     ch0 10G, ch1 1G. Per trial a long BE frame holds the port while
                        10G + 1G  one frame waits in the queue under test and one in each lower
                                  queue; CH_EN bit c is cleared from 16 ns before to 16 ns after
                                  the scheduler takes the head, in 2 ns steps, at three Wishbone
                                  clock phases, for RC0-RC3 and BE on both channels (510 trials),
                                  and set 3.3 us after the trial starts. The channel must send
                                  the next trial's BE frame (``opt chen_live``), a TT frame every
                                  cycle and at the end one frame of every class; the other
                                  channel sends every RC and BE frame. The clear's centre
                                  (1,597 and 1,017 ns after the trial start) was measured on the
                                  bench, so each sweep (channel, queue) must see the queue's
                                  frame flushed in some trials and taken by the scheduler first
                                  in others, or the test fails ("missed the scheduler's
                                  decision")
tb_chen_settle          bench     no traffic on ch1, TT, RC and BE on ch0. CH_EN bit 1 cleared
                        10G       and set 500 ns later at 200, 900 and 1,600 ns into each pass:
                                  the pass of the BANK write at programming (from the enable),
                                  two post-swap passes, two undo passes after a COMMIT_CYCLE write
                                  refused with code 11; ``a_settle_cycles`` on, ch0's frames at
                                  their dispatch times and eligibilities
tb_chen_settle_flight   flight    the same with three channels, ch1 cut. Spaced for flight's
                        10G       sizes: the RC VL's frames 5 us apart (a shaper pass is 4.1 us),
                                  each COMMIT ahead of its target by the shadow load, the image
                                  walk's 95 us and COMMIT_LEAD (10 cycles for a bank's first
                                  load, else 7), the next one after the 41.2 us settle pass
======================  ========  ===============================================================

Results (seeds of the make fragment). tb_chen_lower passes with 0 errors, 130 TT frames on
each channel, 112 s of CPU; per sweep, of 51 trials, ch0 RC0-RC3 flushed 20-22 and taken 23-25,
BE 26 and 25; ch1 13-18 and 33-38. In 6 or 7 trials of each ch0 RC sweep the queue's frame had
left before the clear (a trial's RC frame sent ahead of its blocker), reported and counted for
neither side. It catches a decided lower frame that misses its queue head (``a_cmd_queue``), and
its sweep check fails all ten sweeps when every clear is moved 300 ns later. tb_chen_settle and
tb_chen_settle_flight pass; they catch a settle held behind the disable flush
(``a_settle_cycles``).

Redundancy manager unit bench
-----------------------------

Unit bench ``dv/unit/redundancy`` (``unit_redundancy``; ``unit_redundancy_flight`` with three
channels and 1,024 VLs) drives km_redundancy's ports: ingress descriptors per channel
(valid/ready, at most one per 9 cycles per channel), the time input, the bank control and the
table bus (FLAGS snooped for deliver-all, SKEW owned: acked and read back), with random ready on
the output. Its own model takes each descriptor in acceptance order and keeps 64-bit deadlines,
so it needs no expiry:

=====================  =======================================================================
descriptor             delivered if
=====================  =======================================================================
BE                     always
deliver-all            always (active bank, or either bank in TRANSITION), with its channel
fresh (reset, tag)     always; an SN-0 record of the previous VL ID is dropped
SN 0                   no SN 0 delivered with t <= its t0 + SKEW_MAX
SN 1..255              1..127 ahead of the last delivered SN, or t > last delivery + SKEW_MAX
=====================  =======================================================================

A delivery stores SN and deadlines with the SKEW_MAX of that moment (the smaller bank's in
TRANSITION). Every output is checked in order: keep, and the descriptor unchanged; REDUNDANT
events per VL against the drops. Arbitration: a channel may be taken while a lower one waits
only if the lower one's VL was taken in the last 5 cycles (rs..r4). Directed cases carry a
verdict worked out by hand that the model must agree with.

``unit_redundancy`` (bench) and ``unit_redundancy_flight`` (flight) cover R2, T10, S1 and the
idle-VL expiry of stored deadlines:

* 1..127 ahead (127, 128, 254, across the wrap, from SN 0); the SKEW_MAX edge to the ns; the SN 0
  rule on its own deadline; fresh by tag, SN 0 after a tag change; deliver-all with the channel;
  BE; same-cycle ties (ch 0 wins, ch 1 without ch 0), different VLs in one cycle; SN 250..255,
  1..5 with a loss on one channel; TRANSITION (deliver-all of either bank, the smaller SKEW_MAX).
* 600 s of silence in 200 s steps with a sweep pass after each: a late copy and an SN-0 restart
  are delivered, their next copies are not; 256 times (flight 16) a frame 474 s after its
  deadline at a random phase of the sweep, copies after it must drop.
* 8,000 random frames over 8 VLs with channel latencies up to 20 us, losses, restarts, tag
  changes, ingress fresh flags, host SKEW reads, backpressure and a reset under traffic.

Results at this writing: unit_redundancy and unit_redundancy_flight pass (4 s and 8 s to run,
about 40 s to build each). Sensitivity, private runs on altered copies of km_redundancy without
its checker: no expiry mark fails the two 600 s cases; a mark written over a delivery (no dirty
check) fails twice in the 256 after-jump frames; a mark not cleared by a delivery fails the
copy right after the late one; highest channel first fails the ties and the arbitration check.

The per-channel ingress fresh flag does not make the redundancy state fresh: only the first
copy after a reset or a tag change is delivered (R2; ``units/rx.rst`` says so).

Not covered: descriptors faster than one per 9 cycles per channel; a host SKEW write racing a
delivery of the same VL; the flight configuration meets the write-sweep race only in a few of
its 16 jumps.

Host stalls across a commit, commits across a loss of sync, resets under traffic
--------------------------------------------------------------------------------

Cases from ``dv/tests/gen/gen_stall_reset.py``, make fragment ``dv/tb/stall_reset.mk``.
Environment additions: a ``host`` record may carry ``hold=<beat>:<ns>`` (the host source holds
valid low before that beat of the frame for that long; the model judges the frame when the
block takes its eop beat); ``commit ... synclost <t_check>`` expects FAILED code 14 read at
t_check, nothing switched; ``opt swap_nosync n`` needs n bank swaps (probed on
``u_dut.host_all_bank.swap``) in a cycle where the time base's ``sync_ok`` is low; ``opt
sync_gap`` and ``sync_resume`` count integration cycles, so CC_LOG2 above 0 works (TT staging
resumes with the first communication cycle after the INs' return); ``opt reset_at`` now also
works with commits and the sync roles: a commit in flight at the reset is
dropped unchecked, later commits shift with the stimulus (whole cycles), COMMIT_LEAD and
TRANSITION are written again, the image is written in full, and the integration is measured
afresh. During a reset grace a whole frame with a good FCS on the transmit pins, or a host
delivery, must be one the model expected when the reset began (each once); cut frames are not
judged. After the reset every frame is matched byte for byte against the fresh model and the
counters are read back against it.

=========================  ==========  ========================================================
test                       config      what
=========================  ==========  ========================================================
tb_stall_commit            bench 10G   TT and RC frames held by the source mid-frame: across the
                                       shadow load and COMMIT only (active bank judges: VL 7
                                       and 6 pass at MFS 1518, not the shadow's 100) and across
                                       the swap (new bank: VL 5 on ch1 only, VL 6 refused at
                                       MFS 100, VL 8 admitted on ch1; second commit VL 5 back
                                       to ch0, VL 10 TT to RC: RC frame admitted, TT refused)
tb_commit_sync_lost        bench 10G   SC; INs stop for six cycles, sync lost at the end of the
                                       second; a commit armed before with its point of no
                                       return in the loss: FAILED code 14, bank 0 stays; the
                                       next two commits after the return switch
tb_commit_sync_return      bench 10G   SC; commit armed in the last synchronized cycle, target
                                       eight cycles on: re-checked when sync returns, switches
                                       on its cycle
tb_commit_sync_frozen      bench 10G   SC; commit frozen 2.1 us before its target, sync lost at
                                       the target's start: DONE, bank 1 active, TT on bank 1
                                       after the return (the swap comes 8 ns before the loss,
                                       with ``sync_ok``: with CC_LOG2 0 a loss falls only on a
                                       cycle start)
tb_commit_sync_frozen_mid  bench 10G   SC, CC_LOG2 1, LEAD 25 us: frozen 25.1 us before its
                                       target, sync lost 5 us later (mid-cycle), INs back four
                                       integration cycles after the target: the swap must land
                                       on the target without ``sync_ok`` (one such swap
                                       required), then a commit back
tb_reset_tt_rc             bench 10G   reset with TT frames of VL 3 on both lines, TT, RC and BE
                                       traffic; then reprogramming, traffic and two commits
tb_reset_armed             bench 10G   reset 33 us before an armed commit's swap; then two
                                       commits that switch
tb_reset_transition        bench 10G   reset 2.6 us into a commit's TRANSITION; then two commits
tb_reset_integrate         bench 10G   SC; reset while the first INs are in the permanence
                                       function (before the first integration); integrates again,
                                       MEASURED synchronized time after 30 cycles
=========================  ==========  ========================================================

Results (seeds as in ``stall_reset.mk``): tb_stall_commit, tb_commit_sync_lost,
tb_commit_sync_return, tb_commit_sync_frozen, tb_commit_sync_frozen_mid, tb_reset_armed,
tb_reset_transition and tb_reset_integrate pass. One fails (``known_failures.txt``):

* tb_reset_tt_rc, on one frame before its reset: a 905-byte RC frame of VL 0x0D0B on ch0
  starts 5,239 ns into cycle 3 and is cut at 736 bytes (/E/), 170 ns before a RESERVE dispatch
  at 6,000 ns, with no PREEMPT entry in any bank and no commit issued yet; it is sent again
  whole. The same case without its reset and commits (same seed) shows the same cut.
  Everything after the reset passes.

tb_commit_sync_frozen_mid failed before the time base kept its cycles through a loss of sync
(``units/time.rst``): the target's cycle pulse never came, COMMIT_STATUS read 0x00000143 7 us
after the target's start, and no RC or BE frame left during the loss. With that change it
passes: the swap lands on the target's local start without ``sync_ok`` and each channel sends
26 BE frames during the loss (seed 89). Rerun with that change and the tagged table bus:
tb_stall_commit, tb_reset_armed, tb_reset_transition and tb_reset_integrate pass, tb_reset_tt_rc
fails as above (the same 736-byte cut).

Run time 8-62 s each (one core, shared build).

Not covered: a commit whose point of no return meets a move still waiting for the buffer's pass
(code 11); a reset during the image walk; the re-check itself is seen only through its outcome
(the commit switches on its cycle), not as an event.

Commit target under load; directed commit and host-interface tests
-------------------------------------------------------------------

Cases from ``dv/tests/gen/gen_commit_load.py`` (make fragment ``dv/tb/commit_load.mk``) and
``dv/tests/gen/gen_commit_cases.py`` (``dv/tb/commit_cases.mk``); checks in
``dv/tb/km_tb_cmtload.c`` and ``dv/tb/km_tb_early.c``.

* Named cycle (``opt commit_min n``; a run with ``load_min`` and commits but no ``commit_min``
  fails, so the count under load is always compared: 50 in tb_commit_load, 20 in
  tb_commit_load_flight as its case says): a good commit counts when its COMMIT_STATUS and
  RATE_ACTIVE read right after TRANSITION and the pins show a TT frame at a dispatch entry only
  the new bank has, in the target cycle, and one at an entry only the old bank has, in the
  cycle before. Fewer than n fails. With ``load_min`` at least one commit must also send a
  new-bank TT frame within 400 ns of its boundary on a port whose rate it changes (a commit on
  the cycle of a TT dispatch and a rate change). Every TT and RC frame is matched byte for byte
  by the scoreboard (loss, duplicate, truncation, channel, time).
* Line load (``opt load_min p``, ``load_from``, ``load_to``): per channel, preamble + frame +
  IFG of every frame started in the window (aborted ones included, also MEASURED without them)
  over the window; below p % fails.
* ``commit ... move <t> <cycle>``: COMMIT_CYCLE rewritten while armed; ``movefail``: rewritten
  too near, refused with code 11. The model undoes the VLs it settled early (rings back as
  before, a frame staged meanwhile stays staged) and moves or drops the pending swap.
* ``opt wb_early 1``: ID reads and VL-table writes with read-back queued in the first cycle out
  of reset; each must be answered once, with its own data.
* Model: a VL settles at its own first new-bank staging (not the commit's first), every VL again
  at the boundary (frames admitted since); a frame started under the old bank keeps its copies
  on channels the new bank still sends it on; an RC VL whose BAG changes restarts its pacing;
  a TT/RC host frame with a VL field of NUM_VL or more counts ``tx_vl_drop`` on channel 0.

======================  ========  ===============================================================
test                    config    what
======================  ========  ===============================================================
tb_commit_load          bench     58 commits, each armed two cycles ahead (52 good, 5 of them
                                  moved to the next cycle 6 us before the target, 3 late, 3 bad
                                  CRC), 15
                                  random table sets: TT VL masks and classes (TT ↔ RC), dispatch
                                  offsets near 0, near LEAD and near the cycle end, every mode;
                                  ch1 through every ordered pair of rates (a commit leaving
                                  100 Mbit/s armed 8 cycles ahead), ch0 10G/1G; a TT dispatch at
                                  0-200 ns on every channel whose rate changes; TT, RC levels 0-3,
                                  BE 1,514 bytes and 64-1,514 above line rate, reference limit 2,
                                  host gaps 10 %; at least 50 on the named cycle, 90 % load
tb_commit_load_flight   flight    the same on three channels, 24 commits armed 6 cycles ahead
                                  (8 for the first two, whose shadow loads write all 5,120 VL
                                  words of each bank),
                                  the next one a cycle after the swap (settle pass); 22 good, 2
                                  moved, 1 late, 1 bad CRC; at least 20
tb_commit_swap_pop      bench     VL 5 changes channel at each of 15 commits; its first new
                                  dispatch at LEAD - 8 .. LEAD + 20 ns (staged in the cycles
                                  around the swap); the frame written after its last old
                                  dispatch must leave there
tb_commit_move_lead     bench     VL 9 widened ch0 → both; 5 us before the target (inside
                                  COMMIT_LEAD, before the point of no return) COMMIT_CYCLE moves
                                  two cycles on: no frame on ch1 before the real swap, none
                                  twice; last round: COMMIT_CYCLE and IC_DUR written 1 us before
                                  the target must answer ERR, COMMIT_STATUS ARMED and FROZEN,
                                  the swap on the target, every TT frame on time
tb_commit_recheck_lead  bench     the same rewrite to the target itself (refused, code 11); the
                                  next good commit must not send a stale copy
tb_host_vl_range        bench     TT and RC host frames with VL fields 69, 134 (aliasing VLs 5
                                  and 6) and 1023 beside good ones: ``tx_vl_drop`` on ch0, no VL
                                  counter
tb_commit_cc_len        bench     as tb_commit_recheck_lead, IC_DUR written to 25 us and back
                                  5 us before the target: refused with code 13
tb_commit_ref_limit     bench     VL 9 widened ch0 → both while ch1 holds two staged TT frames
                                  against REF_LIMIT tt 2: the copy added at the commit is refused,
                                  ``q_drop``, the frame leaves on ch0 only
tb_wb_reset             bench     ``opt wb_early 2`` (``+wb_live_reset``): ID reads and VL-table
                                  writes and reads while reset is held, then TT traffic
tb_wb_early_flight      flight    ``opt wb_early 1``: the same from the first cycle after reset,
                                  inside the 1,024-cycle VL-table clear
======================  ========  ===============================================================

unit_buf_mgr (both configurations) also checks every TT pop's answer against
2 + 13 (NUM_CH + 1) + 4 cycles (at most NUM_CH + 1 settles, about 13 cycles each), except pops
within 4 cycles of a swap, and MEASURES the worst. Its stimulus never holds a pop for a settle
(worst 2 cycles over 6,771 pops, before and after the settle changes), so the bound is not
exercised there; ``km_buf_settle_chk`` asserts it in every top-level run.

Every good commit's DONE is read after TRANSITION or the buffer's settle pass, whichever is
longer (128 + SETTLE_MAX NUM_VL core cycles, the register map's figure): 41.2 µs in flight. A shadow load
writes only the VL words that differ from the image last loaded into that bank.

Runs, first on the design before its settle, commit and host-interface changes, then after
them (seeds of the make fragments):

======================  =================================================  ======================
test                    before                                             after
======================  =================================================  ======================
tb_commit_load          52 of 52 on the named cycle, load 93.0 / 91.5 %;   the same (93.2 / 92.2 %,
                        fails: ch0 ``tt_flush`` 6, model 3 (a frame        27 commits with a TT
                        whose mask the commit narrows, popped by the       frame at a rate
                        new bank's first dispatch before the boundary)     change's boundary) and
                                                                           the same failure;
                                                                           passes after the
                                                                           next settle change
tb_commit_load_flight   22 of 22, load 91.2 / 90.8 / 92.3 % (commits       22 of 22, load 92.1 /
                        8 cycles apart, DONE read 1 us after TRANSITION);  91.0 / 93.3 %, 13
                        fails: ``tt_flush`` 2/1/3 against 1/0/2, ch2       commits with a TT
                        ``tt_late`` 1 against 0                            frame at a rate
                                                                           change's boundary;
                                                                           fails: a RESERVE TT
                                                                           frame 258.7 ns late
                                                                           (1G), ch1
                                                                           ``tt_empty`` +1,
                                                                           ``tt_flush`` 1/2
                                                                           against 0/1; on the
                                                                           next settle change
                                                                           the first two only
tb_commit_swap_pop      fails: at the first new dispatch staged 4 ns       passes
                        before the boundary (LEAD − 4) the pop misses,
                        the frame leaves a cycle late and the ring stays
                        a frame behind
tb_commit_move_lead     fails: the copy the settle added on ch1 leaves     frames right, ch1
                        at the real swap as a stale duplicate, the ring    ``tt_flush`` 3 (model
                        stays a frame behind; ch1 tx 38 (model 32),        0); passes after the
                        ``tt_flush`` 3, ``q_drop`` 3                       next settle change
tb_commit_recheck_lead  fails likewise after the next good commit; ch1     as tb_commit_move_lead
                        tx 41 (model 35), ``tt_flush`` 3
tb_commit_cc_len        fails: the commit is not refused (DONE, code 0),   code 13, frames right,
                        it switches, and the settle's copy leaves on ch1   ``tt_flush`` 3; then
                                                                           passes
tb_commit_ref_limit     fails: the added copy leaves on ch1 over the       passes
                        limit, the ring then a frame behind
tb_host_vl_range        fails: ``tx_vl_drop`` 0 (model 30); VL 5 and 6     passes
                        ``tx_drop`` 10 each (the truncated index)
tb_wb_reset             fails: requests accepted during reset are never    passes
                        answered (4,000-cycle time-out)
tb_wb_early_flight      fails: reads answered with other requests' data    passes
                        (the ID for a VL word), from 159 ns after reset
======================  =================================================  ======================

With the point of no return (LEAD + 128 ns before the target) tb_commit_move_lead,
tb_commit_recheck_lead and tb_commit_cc_len first failed as written (their writes 1 µs before
the target answered ERR). Their writes now come 5 µs before the target, and tb_commit_move_lead
gained the refused round (a write that ACKs there is an error); all three pass. A copy of that
case with the refused writes moved to 5 µs before the target fails, as it must (the COMMIT_CYCLE
write ACKs). The settle's undo after a move is no longer reached by these tests (known issues).
tb_commit passed on the same design; tb_commit_load failed there with code 16 on its 1 Gbit/s
and 100 Mbit/s banks (LEAD 2 µs, against that design's code-16 rule), 0 of 52 on the named
cycle.

A first tb_commit_load run, with commits leaving 100 Mbit/s armed two cycles ahead, showed a
1,518-byte frame started at 100 Mbit/s before the arming delay the new bank's first TT
frames on that port by 83 µs (known issues); the case now arms such commits 8 cycles ahead.
The model changes above came from the same runs: each was a case the specification's rule
settles and the model had wrong (checked against the buffer section), not a change to match
the block.

After the changes the flight DONE waits for the settle pass (27 µs), which the case's first
run after them did not allow for (its next commits were refused while locked); the case now
issues a commit a cycle after the swap and reads DONE after the pass.

On main at 9e6fd2c both pass. tb_commit_load: 52 of 52 commits on the named cycle (50 required),
line load 93.0 / 93.2 % over 3,480 us (89.0 / 89.6 % in frames sent whole), TT shuffle lateness
at most 1,192.1 ns against the 1,247 ns of one maximum frame, over 176 TT frames, 152 of them
behind a lower frame. tb_commit_load_flight: 22 of 22 (20 required), 92.6 / 91.6 / 92.6 % over
4,680 us (88.1 / 85.7 / 87.5 %), 1,155.4 ns over 275 TT frames, 227 behind a lower frame. Their
IFG at the pins: below, Transmit line across port-rate changes.

Run times of earlier runs (walltime, 8-core machine at a load of 15-19): tb_commit_load
244-446 s (4.0 ms of simulated time), tb_commit_load_flight 476-825 s (3.8-5 ms), the directed
tests 20-60 s each, builds 3-5 min per configuration. On an unloaded machine expect about half
of that; the two load tests add about 10 CPU-minutes to ``make test``.

Synchronization against the network model
-----------------------------------------

Cases from ``dv/tests/gen/gen_sync_net.py``, make fragment ``dv/tb/sync_net.mk``, checks in
``dv/tb/km_tb_syncchk.c``. Network model (``kmm_net.c``), written from the clock
synchronization section of the reference document (TTEthernet: Theory, Concepts and
Applications, Clock Synchronization Principles: transparent clock, permanence, compression
function, acceptance windows, membership):

::

  SM (own clock) ─link─► switch: store, latency, FIFO per egress port ─link─► block / peers
                          └─ tc += wait + residence + sender's link ─┘
  SM ──IN──► CM (own clock): points in the window after the first ─► median / mean
             ─► IN at that point + compression delay, membership = OR ─► everyone

* Switch egress: one FIFO per port (the block and each peer), busy for preamble, frame and IFG;
  PCFs wait only for earlier PCFs (as if a lower frame were preempted), or behind every earlier
  frame with ``opt switch_fifo 1``; the queueing delay is in the transparent clock with the
  switch latency.
* PHY lag: a network PCF starts on the receive pins a little after the model has it there (the
  PHY model waits for its clock edge, the lane and the frame before it). The testbench predicts
  its SFD when the PHY model takes it, adds the lag to the tc as a switch egress would (FCS
  rebuilt) and checks the SFD against the prediction (1 ns).
* Peer clocks: ``peer sm|cm ... ppm=seed`` draws the peer's oscillator offset from ±100 ppm on
  the seed. ``sync=1``: the SM corrects its clock at each window close of its own cycle from the
  in-schedule INs it hears, by the block's rule (most membership bits, then one value, mean of
  two, median), its own IN included when no compression master is on the network; the
  correction slews in over 2 µs. IN dispatches on whole ns put the rest in the tc.
* Global time: the mean of the clocks of the SMs not marked ``faulty=1`` (simulation time when
  no SM has a clock of its own); the testbench measures synchronized time against it.
* Compression master with ``delay=<ns>``: takes the INs of SMs and the block (one per source)
  inside its acceptance window (SM_DISPATCH + MAX_TX_DELAY ± PRECISION on its clock),
  compresses the permanence points inside the observation window (``window`` ns after the
  first: one value, mean of two, median of an odd count, mean of the middle two), sends the IN
  at the compressed point plus the delay on its clock (tc: the send's rounding) with the union
  of the memberships, and corrects its clock so the compressed point lands on its schedule. On
  such a channel the switch gives INs of SMs and the block to the compression masters only.
  The block's acceptance window follows the reference's: ``EXPECTED_PIT = SM_DISPATCH + 2 ×
  MAX_TX_DELAY + delay``. Without ``delay`` the compression master is the transparent one of
  tb_sm_dispatch (sent at its window close, no delay of its own).
* ``step=<ns> step_at=<ns>``: the SM's clock steps at that global time.

Checks (case options): ``expect_membership`` (SYNC_MEMBERSHIP at the end), ``expect_integrations``,
``expect_cliques``, ``min_cliques`` (SYNC_EVENTS), ``max_ic_losses`` (falls of the block's
IC_VALID after the first integration), ``sync_tol`` (mean error), ``reg int_window``; in the
free role ``opt host_corr <ns> <at>`` writes HOST_CORR when the previous term is done and checks
that time − 2 ns × core cycle moves by exactly that value (2^-16 ns probe), by at most
SLEW_MAX per cycle, and that time never steps back.

========================  =======  ==========================================================
test                      ppm      case
========================  =======  ==========================================================
tb_sync_faulty_early_ch1  ±100     good SM on ch0 (3 bits), faulty SM on ch1 (1 bit) 100 ns
_p100 / _m100                      early; INT_WINDOW 200 ns. One integration, on the good SM
                                   (SYNC_MEMBERSHIP 0x7), no clique event, no loss of cycles,
                                   MEASURED within 40 ns
tb_sync_faulty_early_ch0  ±100     the same with the channels swapped
tb_sync_faulty_late_ch0,  ±100     the faulty SM 100 ns late, on either channel
tb_sync_faulty_late_ch1
tb_sync_prio_degraded     +100     both SMs on both channels: priority 7 with one bit, 30 ns
                                   late (in schedule) against priority 3 with three bits: the
                                   healthy one is selected (0x7, mean error within 8 ns)
tb_sync_sel_member        +100     ch0: 2 bits on time; ch1: 1 bit 25 ns late: ch0's IN alone
                                   (0x3, within 8 ns)
tb_sync_sel_mean          −100     ch0: 2 bits 10 ns early; ch1: 2 other bits 10 ns late: the
                                   mean (0xF, within 5 ns)
tb_host_corr              seed     free role, SLEW_MAX 0.25 ns: +1, −1, −5, +5, +37, −1,000,
                                   +1,000, +40,000, −123,457, +3 ns, each exact and slewed
tb_sync_net_queue         ±100     three synchronizing SMs with their own clocks on both
_p100 / _m100                      channels, 1,505-byte RC frames of a peer ES every 19,980 ns
                                   queue the INs at the switch egress ports (switch_fifo);
                                   MEASURED
tb_sync_net_cm            ±100     the same through a compression master per channel (window
_p100 / _m100                      200 ns, delay 1 µs, own clocks); MAX_TX_DELAY 5 µs,
                                   EXPECTED_PIT 12 µs; MEASURED
tb_sync_join              −100     SC enabled 500 µs after a running cluster of three
                                   synchronizing SMs: one integration, no clique
tb_sync_clique            +100     two synchronizing SMs step 500 ns at 600 µs: the block's
                                   cluster is a clique of its own; clique detection restarts it
                                   and it integrates again (2 integrations, at least one clique
                                   event, one loss of cycles); MEASURED from cycle 100
========================  =======  ==========================================================

Results, bench, seeds as in ``sync_net.mk``:

* Before the integration window (the design at the start of this round): tb_sync_faulty_early_ch1_p100
  fails: the client integrates on the faulty SM, loses its cycles every two integration cycles
  (35 times) and sits 99 ns from global time (MEASURED 100.3 ns). tb_sync_prio_degraded fails:
  SYNC_MEMBERSHIP 0x8 (the degraded master's), 31 ns behind on average. tb_host_corr fails:
  every negative correction is 1 ns short (−1 moves nothing, −5 moves −4, −123,457 moves
  −123,456); positive ones are exact. tb_sync_sel_member passes there too: selection by
  membership across channels was right, only never run at the top level.
* With the PHY lag in the transparent clock, tb_sync_sc on that design went from 11.7 ns
  (mean −8.4 ns) to 2.5 ns (mean −1.2 ns): its PCFs reach the pins 4.9-13.7 ns (mean 9.2 ns)
  after the model's arrival time. Its second IN, 10 ns after the first, waits 58 ns in the
  switch's egress queue, in its tc.
* With the integration window, the membership key and the exact host term, every test above
  passes. MEASURED (ns, worst after cycle 100): faulty early ch1 2.8 / 2.5, early ch0 2.9 / 2.4,
  late ch0 2.9 / 2.4, late ch1 2.8 / 2.5 (+100 / −100 ppm), each with one integration and no
  clique event; prio_degraded 2.2 (0x7); sel_member 2.8 (0x3); sel_mean 2.8 (0xF); net_queue
  1.9 / 2.3 (INs queued up to 1.35 µs); net_cm 2.0 / 1.9; join 3.0; clique 2.2 (two clique
  events, integrated again); cold_sm 2.0 (cycle 0 from the CA, compressed membership 0x7);
  host_corr: all ten exact, at most 0.25 ns off 2 ns per cycle.
* Run time: 85-120 CPU-seconds each (tb_host_corr 51 s), the top-level build shared.
* The other tests whose cases use the network model, run again on the same design with the
  model's queues and peer clocks and the lag in the tc: tb_sync_sc, tb_flight_smoke,
  tb_sync_loss_launch, tb_pcf_order, tb_pcf_tt_order, tb_sm_dispatch, tb_commit_cycle_load,
  tb_sync_cc_start, tb_pcf_rc_jitter, tb_be_loop, tb_be_reset and model_selftest pass
  (tb_pcf_rc_jitter, tb_sm_dispatch, tb_pcf_tt_order, tb_pcf_order, tb_sync_loss_launch,
  tb_sync_net_queue_p100, tb_sync_net_cm_m100 and model_selftest also after the last model
  change, PCFs ahead of lower frames).
  tb_pcf_rc_jitter failed while PCFs queued behind lower frames at the switch (15 of the
  block's INs refused at the peer, tc up to 24 µs behind the block's own 1,518-byte RC frames at
  1 Gbit/s); with PCFs ahead of lower frames it passes as before (114.9 µs worst VL). The
  transmit tests with echo peers (tb_tx_*, tb_rc_*, tb_rx_rate_cable*, tb_pcap) were not run
  again after the model change.

Not covered: a faulty master with more membership bits than the good one (a limit of the fault
hypothesis, ``units/sync.rst``); HOST_CORR written again while a term is still draining; the
most negative HOST_CORR (its slew takes seconds); CS or CA lost, late or from two SMs at once at
the top level; a compression master that fails.

Commit TRANSITION, oversize receive octets and PAUSE reaction
--------------------------------------------------------------

These tests check TRANSITION's end against DONE (register map, COMMIT_STATUS; host unit,
transition), RX_OCTETS of an oversize frame, counted in full (register map, port counter
events), and the last BE start after a PAUSE (MAC unit, PAUSE and priority reaction) with the
PAUSE end swept across the decisions of back-to-back frames.

=====================  ==========  ==============================================  ==========
test                   config      what                                            case
=====================  ==========  ==============================================  ==========
tb_commit_transition   bench 10G   IC_DUR 5 us, TRANSITION 600 ns (under the       TRANSITION
                       to 1G       settle), a commit from 10G to 1G on both
                                   channels; COMMIT_STATUS read every 100 ns
                                   (``trans_poll``): set inside TRANSITION, clear
                                   from 8 ns after it; partner at the bank's
                                   rate, 64-byte broadcasts at 10G 100 and 400 ns
                                   after the swap (kept) and 1.0 and 1.3 us after
                                   TRANSITION's end (``adapter_drop``, not
                                   delivered); MEASURED the end
tb_rx_oversize         bench 10G   frames of 1,519-1,537, 1,600, 1,777, 2,000,     oversize
                       + 1G        2,046, 2,047 (the length field's longest) and
                                   2,048 bytes on both channels, each followed by
                                   a good frame; rx, oversize and rx_octets in
                                   full, at most 2,047 a frame, against the model
tb_pause_sweep_1g      bench 1G    per burst three BE frames of 117, 64 (an        PAUSE
                                   18-byte host frame, padded) and 117 bytes;
                                   a PAUSE of 3 quanta whose end at the pins
                                   steps 240 ns across the burst and 16 ns where
                                   the third frame is decided (54 PAUSEs, the
                                   channels in turn): no BE start later than
                                   737 ns after the PAUSE end while it holds, a
                                   waiting frame within 737 ns of the hold's end;
                                   MEASURED the latest start
tb_pause_sweep_100m    bench 100M  the same at 100M: 3 quanta, steps 2,400 and     PAUSE
                                   160 ns (24 PAUSEs), bound 7,177 ns
tb_pause_sweep_10g     bench 10G   the same at 10G: 16 quanta, steps 24 and 2 ns   PAUSE
                                   (56 PAUSEs), bound 151 ns (150.2 by the
                                   terms)
unit_rx_mac            bench       as before, and oversize frames of 1,519-1,534   oversize
                                   bytes (every end lane, FCS bad on some),
                                   1,600-1,999 in steps of 37, 2,000, 2,046,
                                   2,047 and 2,048: event octets in full (2,047
                                   for the last), oversize, the first 1,514 bytes
                                   delivered flagged
=====================  ==========  ==============================================  ==========

The register map saturates RX_OCTETS at 2,047 a frame (the rx event's 11 bits), so the
2,048-byte frame counts 2,047 in the model and the unit bench. The sweeps place the fine steps
from the specification's figures (idle decision to /S/, wire times) where the third frame is
decided behind the padded one.

Results (seeds of the make fragments): tb_commit_transition passes (last read set 504 ns,
first clear 644 ns after the cycle start); it catches TRANSITION held until DONE.
tb_rx_oversize, tb_rx_vl and unit_rx_mac pass; they catch RX_OCTETS that stop counting past
MAX_FRAME. formal_sva_host_commit and ``formal_host_commit`` prove and cover pass (above).
tb_pause_sweep_10g passes at 108.4 ns worst (42 of 56 PAUSEs with a frame in progress),
tb_pause_sweep_1g at 564.1 ns (37 of 54) and tb_pause_sweep_100m at 5,028.3 ns (16 of 24); the
1G and 100M sweeps catch a lower frame decided with more than the decision gate's 64 bytes
ahead of it in the MAC.

PAUSE reaction corner cases
---------------------------

The last BE start after a PAUSE end (MAC unit, PAUSE and priority reaction: 151 / 737 / 7,177 ns
at 10G / 1G / 100M) in two cases its derivation does not cover by itself: frames the MAC pads
after their stream has ended, and old-rate bytes still ahead of a new-rate frame after a commit.
Cases from ``dv/tests/gen/gen_pause_corner.py``, make fragment ``dv/tb/pause_corner.mk``, checks
of ``pause_check`` and ``pause_sweep`` (above): every BE start inside a hold later than the bound
at the port's rate then is an error, a frame waiting at the hold's end starts within the bound,
and MEASURED gives the latest start in a hold at the bound of that start's rate. With
``pause_rate_case`` the run must also show its case, or it fails: a BE frame that is the first
frame at the new rate after a swap, with an old-rate TT frame on the pins at the boundary,
starts inside a hold whose PAUSE ended after the swap.

=======================  ==========  ==============================================  =========
test                     config      what                                            case
=======================  ==========  ==============================================  =========
tb_pause_short_10g       bench 10G   bursts of ten BE host frames of 1 to 16 bytes   short
                                     (one and two beats, lengths drawn afresh each
                                     burst, the MAC pads each to 60), the channels
                                     in turn; a PAUSE of 16 quanta whose end steps
                                     2 ns over two frame periods (134 ns) from the
                                     fourth frame's predicted start less the bound
                                     (67 PAUSEs); bound 151 ns (150.2 by the terms)
tb_pause_short_1g        bench 1G    the same at 1G: 3 quanta, steps of 16 ns over   short
                                     1,344 ns (84 PAUSEs), bound 737 ns
tb_pause_rate_1g         bench 1G    IC_DUR 10 us; commits swap both channels from   rate
                         to 10G      1G to 10G and back every two cycles (30 to
                                     10G). The 1G bank's TT frame (205 bytes,
                                     RESERVE 600 ns before the boundary) still on
                                     the line 1.2 us past the swap; three BE frames
                                     written behind it, held by the armed boundary;
                                     a 10G PAUSE of 60 quanta ending 60 to 1,800 ns
                                     after the swap in steps of 60 (ch1 30 ns
                                     later), a BE frame written inside each hold;
                                     the 10G bank's TT at 2.5 us; bound 151 ns.
                                     TT launch windows, lateness counters and the
                                     scoreboard (no frame lost, duplicated or cut)
                                     as in every test
tb_pause_rate_100m       bench 100M  the same from 100M: IC_DUR 20 us, TT frame of   rate
                         to 10G      65 bytes 2 us before the boundary (4.8 us past
                                     it), 200 quanta, PAUSE ends 60 to 5,460 ns
                                     after the swap in steps of 300 (ch1 150 ns
                                     later, 19 commits to 10G), the 10G bank's TT
                                     at 6 us
tb_pause_rate_10g_1g     bench 10G   the same from 10G to 1G, ``pause_rate_case``:   rate
                         to 1G       IC_DUR 10 us, the 10G bank's TT frame of 1,205
                                     bytes 100 ns before the boundary (870 ns past
                                     it), a 1G PAUSE of 10 quanta ending 600 to
                                     1,400 ns after the swap in steps of 40 (ch1
                                     20 ns later, 21 commits to 1G), the 1G bank's
                                     TT of 65 bytes at 3.5 us; bound 737 ns
tb_pause_rate_1g_100m    bench 1G    the same from 1G to 100M: IC_DUR 40 us, the 1G  rate
                         to 100M     bank's TT frame of 1,205 bytes 2 us before the
                                     boundary (7.7 us past it), 7 quanta, PAUSE
                                     ends 5,800 to 9,000 ns in steps of 100 (ch1
                                     50 ns later, 33 commits to 100M), the 100M
                                     bank's TT of 65 bytes at 30 us; bound 7,177 ns
tb_pause_rate_100m_1g    bench 100M  tb_pause_rate_100m's frames to 1G with          rate
                         to 1G       ``pause_rate_case``: 20 quanta at 1G, PAUSE
                                     ends 2,400 to 5,400 ns in steps of 50 (ch1
                                     25 ns later, 61 commits to 1G), the 1G bank's
                                     TT at 8 us; bound 737 ns
=======================  ==========  ==============================================  =========

The fine steps come from the specification's figures (idle decision to /S/, 84 line bytes per
padded frame, the old frame's wire time), not from the design. The rate cases send the PAUSE at
the new rate once the new adapter is open (a 72-byte PAUSE takes 57.6 / 576 / 5,760 ns at 10G /
1G / 100M, so the first end is that far after the swap), so its quanta and the bound are both
of the new rate. A new bank at a slower rate gets a short TT frame (the old bank's long one
would fill its cycle), dispatched after the first BE frame behind the old frame has room.

Results on main at 9e6fd2c (seeds of the make fragment): the last BE start after the PAUSE end
at the receive pins, worst of the run, against the target the test prints (the bound at the new
rate):

=====================  ==========  ==========  ======================================
test                   worst       bound       PAUSEs with a frame in progress
=====================  ==========  ==========  ======================================
tb_pause_rate_1g       81.5 ns     150.2 ns    9 of 60
tb_pause_rate_100m     1.7         150.2       1 of 38
tb_pause_rate_10g_1g   499.8       737         6 of 42
tb_pause_rate_1g_100m  246.1       7,177       6 of 66
tb_pause_rate_100m_1g  519.3       737         22 of 122
=====================  ==========  ==========  ======================================

The rate cases catch a decision made behind old-rate words, the idle end of the last IFG
included: without the GAP chunk tb_pause_rate_100m failed at 634.1 ns, and tb_pause_rate_1g_100m
and _100m_1g gave 206.1 and 690.3 ns (the latter with 27 BE frames behind the 100M frame); lower
decisions now wait until the old adapter has taken the GAP word (MAC unit, Decision gate). On
commit 67e461d, with the same worst figures (wall-clock on the shared machine, at most three
runs side by side): tb_pause_rate_10g_1g 5 BE frames behind the 10G frame in a hold, latest
85.7 ns after the PAUSE end, 59 s; _1g_100m 6 behind the 1G frame, latest 246.1 ns, 286 s;
_100m_1g 4 behind the 100M frame, latest 80.1 ns, 278 s; tb_pause_rate_1g 85 s, _100m 79 s.
tb_pause_short_10g and _1g, not in the runs on 9e6fd2c, pass there at 120.1 ns (67 of 67 PAUSEs
with a frame in progress, 9 s) and 666.0 ns (81 of 84, 31 s): they catch a decision made while a
short frame's pad is still to frame.

From 10G to 100M the case cannot be formed, so no test has it: a 100M PAUSE ends 5.8 us after
the swap at the earliest, and the BE frame behind the 10G frame (870 ns past the boundary)
starts about 1.0 us after it (a trial run of that shape, seed 126: 0 of 18 PAUSEs met one). On
commit 67e461d the pause sweeps pass as before (tb_pause_sweep_10g / 1g / 100m at
108.4 / 564.1 / 5,028.3 ns), and so do tb_tx_pause, tb_tx_pause_station and tb_tx_rate, which
share the BE destination test with ``pause_rate_case`` in ``km_tb_txchk.c``; tb_tx_rate passes
on 9e6fd2c too. Not covered: the flight configuration, short frames at 100M, PAUSE ends before
the swap (a PAUSE of the new rate there meets a closed adapter), and a PAUSE of the old rate
taken by the old adapter during TRANSITION (the MAC loads its quanta in bit times of the port
rate, ``units/mac.rst``; the testbench counts them at the receiving adapter's rate).

GAP chunk after a port-rate change (``units/mac.rst``), runs on commit 67e461d (seeds of the
make fragments, bench and flight builds): ``make lint`` clean; unit_rx_mac and unit_crc32 pass;
the PAUSE cases above; tb_rc_prio 0 inversions (slack 1,038 ns) and 0 tie-order violations over
1,100 RC frames; tb_tx_pause_station holds 199.83 / 153.68 / 51.33 us; tb_tx_tt_10g 4.1 ns over
10,240 TT frames (98.3 % offered, 94.6 % busy), tb_tx_tt_1g 4.5 ns (98.2 %, 83.8 %); tb_commit
and tb_commit_b TT shuffle lateness 760.0 / 755.8 ns against 1,247; tb_commit_transition
504..644 ns; tb_commit_load 52 of 52 commits on the named cycle, load 93.0 / 93.2 %, shuffle
lateness 1,192.1 ns; tb_commit_load_flight 22 of 22, load 92.6 / 91.6 / 92.6 %, 1,155.4 ns;
tb_phy_dead_tx loses 6 and 2 frames (114.4 and 36.0 us of line) within the rule; tb_phy_dead_rx,
tb_rx_port_drops, tb_be_loop and tb_flight_smoke pass, and so do the other rate-change cases
tb_commit_early, tb_rx_rate_cable, tb_rx_rate_cable0, tb_rx_rate_tt, tb_sync_loss_launch
(7.5 ns), tb_tx_lead_100m, tb_tx_lead_commit, tb_tx_lead_cycle, tb_tx_lead_edge,
tb_tx_lead_edge_1g, tb_tx_lead_short and tb_tx_ifg_dic (mean gap 11.870 bytes, 11 to 15, deficit
3). Coverage builds of tb_pause_rate_100m and tb_pause_rate_1g hit c_gap_flush 66 and 101 times,
c_gap_wait for 12,123 and 1,860 cycles and c_gap_wait_two for 0 and 1,860: about 319 cycles (one
640 ns MII word) per swap to 10G from 100M, and 31 + 31 cycles (two 64 ns GMII words) per swap
from 1G, as the lane arithmetic gives for their 65- and 205-byte frames (p = 5 and 1). Not run
on that commit: the rest of ``make test``, the suite's coverage, elab, formal and mutants. On
main at 9e6fd2c tb_tx_tt_10g, tb_commit_load and tb_commit_load_flight give the same figures.

Transmit line across port-rate changes
--------------------------------------

The IFG at the pins of every rate, and three cases where a rate change meets a return to the
old rate, a block reset or a disabled port. Check ``opt pin_ifg`` (``km_tb_line.c``, measured by
the line monitors): on each line (channel and adapter) from the end of a frame (/T/ on XGMII,
TX_EN low on GMII and MII; /T/ is the IFG's first byte) to that line's next start. GMII and MII:
at least 12 bytes (IEEE 802.3 4.4.2, interFrameGap of 96 bit times; MII counts nibbles). XGMII:
the deficit idle count of IEEE 802.3 46.3.1.4, taken on the line as ``deficit = max(0, deficit
+ 12 - gap)`` at every gap and required within 3, which is the same as every gap at least 9
bytes and every run of n consecutive gaps at least 12 n - 3. Across a rate change a gap counts
on its own line only: the old line's last frame is checked against that line's next frame,
which comes after a return to its rate, and the first frame on the new line against the last
one that line carried, if any. A block reset starts every line afresh (no gap across it). With
the check, the first XGMII /S/ of a channel after a frame at another rate must be on lane 0
(MAC unit, /S/ placement). Cases from ``dv/tests/gen/gen_pause_corner.py`` (tb_pause_rate_back)
and ``dv/tests/gen/gen_rate_edge.py`` (make fragment ``dv/tb/rate_edge.mk``); make targets
``run_tb_pause_rate_back``, ``run_tb_rate_reset`` and ``run_tb_rate_disabled``.

======================  ==========  ==============================================
test                    config      what
======================  ==========  ==============================================
tb_pause_rate_back      bench 100M  IC_DUR 40 us; commits B1 100M to 10G and B2
                        to 10G and  back to 100M one cycle later, 18 times; the
                        back        old bank's TT frame RESERVE 1 us before B1,
                                    475 to 492 host bytes so that it ends on the
                                    MII pins 1,960 to 600 ns before B2 in 80 ns
                                    steps (ch1 40 ns later); a 60-byte BE frame
                                    written at B1 + 5 us, decided once the MAC
                                    lets go of the old frame; a 400-byte BE frame
                                    written 300 ns before B2, held by the armed
                                    boundary and sent at 100M. ``rate_back 4``:
                                    at least 4 returns to an MII line whose last
                                    frame was still on its pins when the 10G /S/
                                    came (a decision precedes its /S/); the MII
                                    gap to the next 100M frame by ``pin_ifg``,
                                    every frame by the scoreboard
tb_rate_reset           bench 100M  IC_DUR 20 us; both ports 100M to 10G at cycle
                        to 10G,     4, the old bank's TT frames ending on the MII
                        reset       pins 500 ns (ch0) and 3 us (ch1) after the
                                    swap, two 10G BE frames a port held for it; a
                                    block reset 300 ns after the swap
                                    (``reset_old_rate 3``: both old frames still
                                    on the MII pins, or the run fails). After it
                                    the testbench programs the block again, the
                                    same traffic runs with a swap to 10G at cycle
                                    4 and back at 8; register reset values read
                                    after both resets (``reset_regs``), port
                                    counters against the model from the reset on
tb_rate_disabled        bench 100M  IC_DUR 40 us; TT and BE at 100M for three
                        to 10G,     cycles; CH_EN 0 at cycle 4; ch1's MII
                        disabled    transmit clock stops 5 us later, ch0's 100
                                    ns before the swap to 10G at cycle 6 (at its
                                    next edge: 64 ns before it in the run),
                                    both for good on an idle line (``clk_stop ...
                                    idle``: no frame cut or missing); CH_EN 3 at
                                    the swap + 20 us, then BE and TT at 10G.
                                    ``rate_starts 2``: each port's first XGMII
                                    /S/ seen and on lane 0; every frame delivered
======================  ==========  ==============================================

The check is also on in tb_pause_rate_1g, _100m, _10g_1g, _1g_100m and _100m_1g
(``pause_corner.mk``), tb_commit_load and tb_commit_load_flight (``commit_load.mk``), tb_tx_rate
(``tx.mk``) and tb_rate_wait_lane (below). Results on main at 9e6fd2c, the fragments' seeds; in
brackets the gaps a port and, where given, those of them after a frame at another rate on the
channel:

======================  ======================================================================
test                    IFG at the pins: 10G worst deficit / min gap; 1G, 100M min gap
======================  ======================================================================
tb_pause_rate_1g        10G 3 / 9 bytes (179 gaps, 29); 1G 1,036 bytes (63, 30)
tb_pause_rate_100m      10G 3 / 9 (113, 18); 100M 176.5 (41, 19)
tb_pause_rate_10g_1g    10G 0 / 11,283 (45, 21); 1G 12.0 (125, 20)
tb_pause_rate_1g_100m   1G 12.0 (133-140, 33); 100M 12.0 (126-133, 32)
tb_pause_rate_100m_1g   1G 12.0 (365, 60); 100M 177.0 (125, 61)
tb_commit_load          10G 3 / 9 (3,380 and 1,492 gaps); 1G 12.0; ch1 100M 12.0
tb_commit_load_flight   10G 3 / 9 on each port (2,207-4,271 gaps); 1G 12.0; 100M 12.0
tb_tx_rate              ch0 10G 3 / 9 (542); ch1 10G 2 / 11 (19), 1G 12.0 (43), 100M 12.0 (25)
tb_pause_rate_back      10G 0 / 199,888 (11, 11); 100M 12.0 (81, 12): 18 returns (4 required)
                        with the 10G /S/ 13.1 to 338.9 ns before the old frame's end on the MII
                        pins, MII gaps after a return 15.5 to 26.5 bytes
tb_rate_reset           10G 0 / 12 (11-12); 100M 12.0 (14-16): both old frames still on the MII
                        pins at the reset; the post-reset swap's MII return gaps 1,137 and
                        972.5 bytes; register reset values and the counters as specified
tb_rate_disabled        first XGMII /S/ of both ports on lane 0 after the enable; 100M 20.0
                        (5); 10G gaps from 12,587 bytes (10, no back-to-back 10G frames); every
                        frame delivered
======================  ======================================================================

Every test of the table passes. Run times of the first run (the design before the GAP word,
wall-clock at a load of 7-8, three jobs): tb_pause_rate_1g 103 s, _100m 134 s, _10g_1g 67 s,
_1g_100m 352 s, _100m_1g 366 s, tb_commit_load 264 s, tb_commit_load_flight 620 s, tb_tx_rate
195 s, tb_pause_rate_back 217 s, tb_rate_reset 28 s, tb_rate_disabled 46 s.

In tb_pause_rate_back the 10G frame goes before B2 in 12 of the 18 steps a port (the MII gaps
after another rate); in the others it waits for B2 and leaves at 100M. Before B2 the MAC's
decision gate holds it until the MII adapter has taken the GAP word, the idle end of the old
frame's last IFG (MAC unit, Decision gate), so its decision follows the old frame's 640 ns MII
word grid from its fixed dispatch. The adapter takes words ahead of its pins by as much as its
FIFO and gearbox hold (PHY unit, FIFOs), so the 10G /S/ can come before the old frame's end on
the MII pins. While B2 is armed a lower frame must fit before it after ``line_free``, the old
frame's projected end with its 12-byte IFG at 100M (``units/sched.rst``), so the MII IFG is over
before B2 whenever a 10G frame went in between, and the 100M frame after B2 starts at least
15.5 bytes after the old frame. The return this test forms therefore cannot show an old IFG cut
short (its idle lanes lost); a shape with the next MII frame queued right behind the old IFG is
not reached (known issues). Not covered: the flight configuration of the three cases, XGMII as
the old rate of a return, a reset at other offsets from the swap or one shown to meet the GAP
word still in the MAC, a disabled port whose stopped clock cuts a frame, and a clock that stops
while the GAP word waits (tb_rate_disabled stops both clocks on an idle line).

Lower-frame wait after a rate change, by the old frame's FCS lane
------------------------------------------------------------------

After a commit to 10G, a lower frame waits until the old adapter has taken the GAP word, the
idle end of the old frame's last IFG, and no old-rate word is left in the MAC (MAC unit,
Decision gate). tb_rate_wait_lane measures that wait at the pins, from the old frame's
/T/ (TX_EN low) on GMII or MII to the /S/ of the BE frame behind it on XGMII, with the old
frame's length swept over the eight lanes its FCS can start on. Check ``opt rate_wait_1g`` and
``rate_wait_100m`` (``km_tb_line.c``): every trial within its bound, at least n trials from
each rate and every lane among them, or the run fails; MEASURED is the worst margin per rate.
Case from ``dv/tests/gen/gen_rate_wait.py``, make fragment ``dv/tb/rate_wait.mk``.

The bound. A held frame at 1G or 100M starts on lane 0 (MAC unit, /S/ placement), so its
destination is on lane s = 0; with L bytes destination through FCS the FCS starts on lane
p = (s + L + 4) mod 8 and /T/ is on lane p + 4, in the next word from p = 4. /T/ and 11 idles
make the IFG, so the last IFG word holds p idle lanes, or for p = 0 it is the full idle word
that ends the IFG. The old adapter takes a word before it sends it (PHY unit, latency), so it
has taken that last word by the time its first lane is due on the pins, 12 − p (p = 0: 4) byte
times after /T/, at most two old word times from the /T/ word's start. Then the gate flag (two
cycles old) and the decision add 3 core cycles, and the BE /S/ follows within the decision to
/S/ on an idle 10G line (MAC unit, PAUSE and priority reaction), 77 ns:

===  ========  ================================  =========  ==========
p    /T/ lane  /T/ to the last IFG word          from 1G    from 100M
===  ========  ================================  =========  ==========
0    4         4 bytes (full idle word last)     115 ns     403 ns
1    5         11 (3 + a full idle word)         171        963
2    6         10                                163        883
3    7         9                                 155        803
4    0         8 (next word)                     147        723
5    1         7                                 139        643
6    2         6                                 131        563
7    3         5                                 123        483
===  ========  ================================  =========  ==========

Bound = (12 − p) × byte time + 6 ns + 77 ns, from the specification's figures, not from a run.

====================  ==========  ===========================================================
test                  config      what
====================  ==========  ===========================================================
tb_rate_wait_lane     bench 100M  IC_DUR 30 us; commits swap both ports to 10G (bank 1, no
                      (ch0), 1G   TT) and back one cycle later, 24 times. The old bank's TT
                      (ch1) to    frame, RESERVE 2 us (ch0) / 600 ns (ch1) before the
                      10G         boundary, of 64 to 87 / 305 to 328 bytes (one more a
                                  trial: every p three times) ends 3.8 to 5.6 / 1.9 to 2.1 us
                                  past it; a BE frame a port written behind it, held by the
                                  armed boundary, is the port's first XGMII frame. With
                                  ``pin_ifg`` and ``rate_starts 48`` (each such /S/ on lane 0)
                                  and the scoreboard
====================  ==========  ===========================================================

Results on main at 9e6fd2c (seed 133): tb_rate_wait_lane passes. Over 24 trials from each rate,
every FCS lane among them, the wait from /T/ to the BE /S/ and the worst margin (bound − wait,
MEASURED as ``rate_wait_margin_1g`` and ``_100m``):

=========  ====================  ==============================
old rate   wait                  worst margin
=========  ====================  ==============================
1G         20.6 to 82.1 ns       87.7 ns, at FCS lane p = 3
100M       −338.3 to 224.6 ns    735.9 ns, at p = 4
=========  ====================  ==============================

48 first XGMII starts after another rate, each on lane 0 (``rate_starts 48``); IFG at the pins:
10G 0 / 74,771 bytes (23 gaps a port), 1G from 3,436 bytes, 100M from 303 bytes (27 gaps a
port). A negative wait is a 10G /S/ before the old frame has left its pins: the gate waits only
until the old adapter has taken the GAP word, and the adapter takes words ahead of its pins by
as much as its FIFO and gearbox hold (PHY unit, FIFOs); tb_pause_rate_back shows the same
overlap (13.1 to 338.9 ns). The bound counts none of that buffering, so an extra wait shorter
than the margins passes (known issues). At the first writing (the design before the GAP word)
both checks were shown to fire by hand: with 700 ns taken off the bound 5 of 5 1G trials failed,
and a case of 5 trials had 3 lanes a rate reported missing; that run took 69 and 96 s
wall-clock, 69 and 74 s CPU, at a load of about 6. Not covered: the flight configuration, an old
frame that is not held (s other than 0), 10G as the old rate, and a lower frame behind a stopped
old PHY clock.

Mutants
-------

``make mutants`` (``dv/scripts/mutants.sh``) applies each one-line fault of
``dv/mutants/mutants.tsv`` to a copy of the repository (``build/mutants/<id>``: rtl, dv,
include, Makefile), never to ``rtl/``, and runs the row's test there. The faults are deliberate
test bugs. A row's old text must occur exactly once on its line. The verdict is KILLED when the
test fails; a build error, a simulator crash or the 600 s wall-clock limit is an error, not a
kill (the testbench's cycle watchdog is a kill). Every named test first runs on an unmutated
copy and must pass. Rows marked ``eqy`` are proved equivalent instead
(``dv/scripts/mutant_eqy.sh``: the module against its mutated copy, bench configuration, once
per parameter set). The target fails on a survivor the table does not waive, on any error and on
a failed proof.

The lines: ``dv/mutants/draw.sh`` drew them once with shuf, seeded, 15 control and 15 datapath,
from ``dv/mutants/candidates.sh`` (logic lines of the simulated RTL; no checkers, packages,
macro maps, declarations, reset branches or assertions, and not the receive descriptor's len
field). Each fault is an inverted condition, an off-by-one, a wrong operand or a lost load. The
test is the cheapest that runs the line: a unit bench that holds the module, else a short bench
test. ``k1`` is the receive MAC's fragment rule (a byte more needed to deliver), not drawn.

Tests added for survivors:

======================  =======  ==========================================================
test                    config   checks
======================  =======  ==========================================================
unit_rx_mac             bench    km_rx_mac at 10G against the receive error table: fragments
                                 of 1-12 bytes after good frames (4 bytes or fewer not
                                 delivered, 5 and more delivered flagged runt), runts with
                                 bad FCS, 64, 65, 100 and 1,518 bytes with good and bad FCS,
                                 oversize frames up to 2,047 bytes; per frame the rx event's
                                 octets and its one error, the delivered bytes and flags; FCS
                                 by zlib
unit_phy_rx_gearbox     bench    km_phy_rx_gearbox: 200 GMII/MII frames of 1-80 bytes under
                                 random input gaps and output holds; every word against the
                                 XGMII layout (start word, bytes from lane 0, /T/, /I/ control
                                 characters above it)
tb_reg_reset            bench    every register with a reset value in the register map read
                                 before programming, then TIME_LO and TIME_HI (0)
tb_tx_free_by_edge_1g   bench    free-by words at the dmin edge (736 ns): one 1 ns late on ch0
                                 entry 0, then on ch1 entry 2, refused with code 15 at that
                                 channel and entry; the exact image accepted and run
tb_tx_free_by_edge      bench    the same at 10G (74 ns); fails, known issue
tb_commit_count         bench    dispatch and acceptance count words of NUM_SCHED + 1 and
                                 NUM_ACC + 1 on one channel refused with codes 2 and 5
======================  =======  ==========================================================

Unit benches that kill the rows once run on the top-level bench (``dv/unit/mutants``, expected
values from the register map, the specification and the unit documents). They are not in
``make test``: ``make mutants`` runs each once on the unmutated copy, so CI runs them there.

======================  =======  ==========================================================
test                    config   checks
======================  =======  ==========================================================
unit_host_regs          bench    reset values, per-rate arrays written and read back, the
                                 TIME_LO/TIME_HI latch, COMMIT_STATUS fields, RO errors
unit_host_commit        bench    km_host_commit with image checker and sequencer on a
                                 table-bus model: codes 2, 5, 1, 12 and 15, free-by words at
                                 dmin and 1 ns past it; CRC by zlib
unit_stats_port         bench    event bursts on every channel, each counter word read in a
                                 quiet gap; octet LO/HI pairs, write clear, read-and-clear
unit_phy_tx_gearbox     bench    random XGMII words out as bytes, lane 0 first, hold on lane 0,
                                 the held byte count every cycle
unit_phy_byte_tx        bench    GMII frames from a FIFO model, held and not; a held frame's
                                 first byte only after its launch
unit_phy_rx_mux         bench    frames with idles, SFD toggles before or after the start
                                 word; every frame whole, one SFD pulse per frame
unit_ing_vltab          bench    shadow-bank writes of every VL's words, JIT read-back,
                                 lookups on each channel after a swap and during TRANSITION
======================  =======  ==========================================================

Verdicts (line numbers as drawn): the 14 rows now on the unit benches above from
``mutants.sh`` on those rows alone (2 jobs, 14 killed, 707 s), each bench passing on the
unmutated copy; the other 17 from the last full run on the earlier table (``taskset -c 0,1``,
cold cache, 28 min 30 s), m05 then waived on tb_pcap:

====  ========  =================================  ========================  ======================
id    kind      line                               test                      verdict
====  ========  =================================  ========================  ======================
m01   control   buf/km_buf_rd.sv:100               unit_buf_mgr              killed
m02   control   buf/km_buf_vltab.sv:143            unit_buf_mgr              killed
m03   control   stats/km_stats_port.sv:181         unit_stats_port           killed
m04   control   host/km_host_commit.sv:200         unit_host_commit          killed
m05   control   phy/km_phy_tx_gearbox.sv:60        unit_phy_tx_gearbox       killed
m06   control   phy/km_phy_byte_tx.sv:144          unit_phy_byte_tx          killed
m07   control   host/km_host_commit.sv:694         unit_host_commit          killed
m08   control   rx/km_redundancy.sv:275            unit_redundancy           killed
m09   control   time/km_sync_eval.sv:47            unit_sync_engine          killed
m10   control   rx/km_red_vltab.sv:64              unit_redundancy           killed
m11   control   rx/km_ing_vltab.sv:140             unit_ing_vltab            killed
m12   control   time/km_sync_eval.sv:66            unit_sync_engine          killed
m13   control   host/km_host_regs.sv:461           unit_host_regs            killed
m14   control   phy/km_phy_xgmii_tx.sv:115         eqy                       equivalent (eqy)
m15   control   host/km_host_commit.sv:278         unit_host_commit          killed
m16   data      phy/km_phy_rx_mux.sv:129           unit_phy_rx_mux           killed
m17   data      buf/km_buf_rxw.sv:174              unit_buf_mgr              killed
m18   data      host/km_host_regs.sv:220           unit_host_regs            killed
m19   data      time/km_sync_select.sv:256         unit_sync_engine_flight   killed
m20   data      time/km_sync_select.sv:249         unit_sync_engine          killed
m21   data      host/km_host_regs.sv:271           unit_host_regs            killed
m22   data      buf/km_buf_settle.sv:369           unit_buf_mgr              killed
m23   data      host/km_host_regs.sv:93            unit_host_regs            killed
m24   data      buf/km_buf_txw.sv:237              eqy                       equivalent (eqy, 3 sets)
m25   data      mac/km_rx_mac.sv:223               unit_rx_mac               killed
m26   data      phy/km_phy_rx_gearbox.sv:64        unit_phy_rx_gearbox       killed
m27   data      host/km_host_imgchk.sv:276         unit_host_commit          killed
m28   data      sched/km_sch_pcf_tx.sv:75          unit_tt_sched             killed
m29   data      time/km_sync_select.sv:66          unit_sync_engine          killed
m30   data      stats/km_stats_port.sv:178         unit_stats_port           killed
k1    control   mac/km_rx_mac.sv:241               unit_rx_mac               killed
====  ========  =================================  ========================  ======================

Control 15, datapath 15 as drawn (the draw's own split: a line counts as control on a
condition, compare, case or select, or a valid, ready, enable, state or counter target). The
table has no waiver left; m14 (case selector state_nxt for state_q, read
after its default) and m24 (the writer's unused VL words set to ones) are proved equivalent.
