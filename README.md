# Kintamani-MAC

Triple-channel time-triggered Ethernet end-system MAC in SystemVerilog: time-triggered (TT),
rate-constrained (RC) and best-effort (BE) traffic over up to 1,024 virtual links on redundant
channels at 100 Mbit/s, 1 Gbit/s and 10 Gbit/s, with a hardware time base and clock
synchronization, redundancy management, a cycle-targeted bank commit of its tables, time stamps
and counters.

```
 clk_wb        clk_core 500 MHz, 64-bit frame paths                                  PHY clocks per channel
 Wishbone ─► km_host_if ─ registers, bank/commit, rate, table bus ────────► every unit
 Avalon-ST TX ─► km_buf_mgr writers ─► packet SRAM ─► readers ─► km_tt_sched ─► km_tx_mac ─► km_phy_if ─► XGMII|GMII|MII
                      └─► km_rc_shaper ─┘                          ▲ PCF slots                ▲ launch
 Avalon-ST RX ◄─ RX queues ◄─ km_redundancy ◄─ km_ingress ◄─ km_rx_mac ◄─ km_phy_if ◄─ rx
                                                   └─ PCF ─► km_sync_engine ─► km_time_base ─► time
 km_stats ◄─ events from every unit; diagnostic frame ─► BE or RC writer
```

## Features

- Two shipped configurations: flight (3 channels, 1,024 VLs, 256 schedule entries per channel
  per bank, 256 KiB buffer) and bench (2 channels, 64 VLs, 32 entries, 16 KiB).
- Transmit MAC per channel, 64-bit: preamble and SFD, padding, CRC-32, IFG with deficit idle
  count at 10 Gbit/s, abort for preemption, PAUSE honoured for BE only.
- Receive MAC: start on lane 0 or 4, FCS, runt, oversize and PHY-error checks, SFD time stamp,
  PAUSE decode.
- PHY interface per channel: XGMII, GMII and MII adapters with their own clock crossings, rate
  per port switched at a frame boundary (receive keeps the old adapter open for TRANSITION),
  launch hold for TT and PCF frames, a monitor per PHY clock so that a stopped clock cannot
  hang the port.
- Time base with fractional increment, rate trim and slew-limited correction; integration and
  communication cycle counters.
- Synchronization engine: PCF transmit and acceptance, transparent clock, permanence queue and
  log, SM/SC/free-running roles, CS/CA startup, integration on the best IN of a window and
  selection by membership count then priority, PI rate loop, clique detection, configuration
  checks (SYNC_CFG).
- TT scheduler per channel: two-bank dispatch tables, reservation (length-aware guard),
  shuffling and preemption (abort and requeue), arbitration TT > RC0..RC3 > BE, HOL time-out,
  one launch event per held frame; PCFs without a guard, launched when the line is free with the
  wait in their transparent clock; frames of an armed bank sent at its port rate.
- RC shaper: per-VL queues and BAG eligibility sweep, BAG state kept across a table switch.
- Ingress filter: VL lookup, MFS, acceptance windows, GCRA policing on a base time checked with
  each bank's BAG, SN integrity per VL and channel, station filter; redundancy manager with
  first-valid-wins or deliver-all; stored per-VL times expire before the 40-bit compares alias.
- Frame buffer: two-bank packet SRAM, cell chains, pools with reservations, replication to every
  channel of a frame's mask, per-channel queues and limits; at a commit, TT frames not yet sent
  move to the new bank's channels or class.
- Host interface: Wishbone B4 pipelined slave, Avalon-ST per class and direction, shadow-bank
  loading, commit with image CRC and checks, named target cycle and TRANSITION, interrupts.
- Statistics: per-port and per-VL counters in RAM with atomic read-and-clear, diagnostic frame.

What is not built or not yet met is in `doc/known_issues.rst`.

## Layout

| path | contents |
|---|---|
| rtl/ | RTL; `km_bench.f`, `km_flight.f` select a configuration, `km_chk.f` adds the bound assertion checkers |
| include/km_regs.h | register map for software |
| doc/ | specification (`spec.rst`), register map, unit sections, verification plan, design review, known issues |
| dv/ | C reference model, top-level testbench, unit benches, formal harnesses, stimulus (`dv/tests/cases`, written by `dv/tests/gen`) |
| syn/ | elaboration check, synthesis, layout and timing scripts for ASAP7 |

## Build and test

Needs Verilator 5.052, slang, Yosys with read_slang, SymbiYosys, eqy, ccache, Python 3 with scapy, tshark
and zlib; `.ci/run` installs the missing packages and runs the test command:

```
make COVERAGE=1 lint test coverage formal elab
make COVERAGE=0 mutants
```

- `make lint`: Verilator -Wall and slang on both configurations, with the checkers, and on the
  bench with the ASAP7 macro mapping (`KM_ASAP7_MACROS`) over the macro models in `dv/macro`.
- `make test`: unit, formal-property and top-level tests from random initial state with
  assertions on; prints `test: N passed, N failed` and the measured figures.
- `make elab`: Yosys elaborates the whole design of both configurations and fails on a latch,
  combinational loop, undriven or multiply driven net.
- `make mutants`: the deliberate one-line faults of `dv/mutants/mutants.tsv`, each applied to a
  copy under `build/mutants` and run against its test (or proved equivalent with eqy); fails on
  an unwaived survivor. Needs ccache and eqy.
- `make COVERAGE=1 test coverage`: the same tests built once with Verilator line and
  cover-property coverage, then `make coverage` merges every test's `build/<test>/coverage.dat`
  and reports the RTL line and branch figures, the exclusions (`dv/coverage_waivers.txt`) and
  every cover point hit or missed into `build/coverage/summary.txt`; it fails below 90 % or on a
  missed point not listed in `doc/known_issues.rst` (counting rules: `doc/verification.rst`,
  Code coverage). Part of the CI command; its cost: see Coverage below.
- `make formal`: SymbiYosys proofs of five control blocks (asynchronous FIFO, held list,
  permanence queue, table-bus master, the commit's arm, swap and transition), one task at a
  time; every task must pass but a listed known failure (`dv/formal/README.rst`).
- `make synth`: the flight configuration (`CFG=bench` for the other) through the OpenROAD flow's
  synthesis on ASAP7, then OpenSTA at the slow (WC) and fast (BC) corners, setup, hold,
  recovery and removal; summary in `build/synth_<cfg>/report.txt`; fails on negative slack or a
  check_setup finding (not part of CI).
- `make pnr UNIT=<module>`: one unit of the bench configuration through the OpenROAD flow to a
  routed layout, timed at both corners with extracted parasitics; summary in
  `build/pnr_<module>/report.txt`; fails on a missed sign-off gate (Place and route; not part of
  CI).
- `make gate_test`: the bench netlist of `make synth CFG=bench` under the top-level testbench in Verilator, tb_be_loop's case (not part of CI).
- `make gate_x`: that netlist from X in Icarus, no DPI: every control output known after reset (not part of CI).

## Place and route

`make pnr UNIT=<module>` lays out one unit of the bench configuration (the whole bench top is
far past 40,000 cells) with the stock OpenROAD flow on ASAP7: `syn/config.mk` and
`syn/constraints.sdc` serve every unit (clocks from the unit's clock ports, port delays below,
macros placed by the flow's macro placer with a 2 µm halo). Timing is OpenSTA on the routed
layout with extracted parasitics and propagated clocks, WC and BC libraries. `make pnr` fails
unless every signal net is routed, the detailed router's last violation count is 0, no setup,
hold, recovery or removal slack is negative at either corner, and check_setup finds nothing (a
port without a delay, an unconstrained endpoint, an unclocked flop, a loop); `make synth`
applies the slack and check_setup gates to its netlist. A failed timing run or a missing
report line fails both.

Port delays outside the block, from the clock at the pin; a unit's ports to other units count
from the clock at one of its own flops, as a neighbour's flops hang on the same balanced tree.
The maximum is the block's integration budget: 20 % of the cycle outside a chip port, 30 % to
the neighbour's logic at a unit port. Where a standard gives none, the minimum is 0: an input
may change at the clock edge, an output must not change before it.

| ports | maximum | minimum | the standard's maximum |
|---|---|---|---|
| MII receive (25 MHz) | 8 ns | 8 ns (IEEE 802.3 Clause 22: 10 ns hold, held at the maximum) | 30 ns (10 ns setup) |
| MII transmit | 8 ns | 0 ns (Clause 22: outputs change from 0 ns after TX_CLK) | 15 ns (valid 25 ns after TX_CLK) |
| GMII receive (125 MHz) | 1.6 ns | 0 ns (Clause 35: 0 ns hold at the MAC) | 6 ns (2 ns setup) |
| GMII transmit | 1.6 ns | −0.5 ns (Clause 35: 0.5 ns hold at the PHY) | 2.5 ns (2.5 ns setup at the PHY) |
| XGMII (156.25 MHz) | 1.28 ns | 0 ns | – |
| Wishbone (200 MHz), Avalon-ST and rst_n (500 MHz) | 20 % | 0 ns | – |
| unit to unit | 30 % | 30 ps in (a flop's clock-to-output at the fast corner, 34 ps for DFFHQNx1), 0 ns out | – |

At all four MII and GMII directions the 20 % budget is looser than the interface's own setup
window: the standard lets the outside take more of the cycle than the budget does, so a path
that meets the budget can still miss the standard by the difference.

A per-channel unit is laid out once (channel 0); a unit past 40,000 cells goes by the units it
instantiates. Cells are standard cells after the flow (buffers, clock tree and hold cells
included, fill and taps not); slack in ps, worst over the unit's clocks (per clock in
`build/pnr_<module>/report.txt`); hold is after the flow's repair to its 15 ps margin, which
may add buffers up to half the unit's cells (`syn/hold_repair.tcl`; the flow stops at a fifth,
too few where unit inputs drive RAM write pins with their 50 ps hold). Run time
is the wall clock of `make pnr`, the unit's synthesis included; peak memory is the largest
process's (`/usr/bin/time -v`). RTL is the commit whose RTL the layout ran on; each laid-out
unit's files are the same on main at 02de47d. Every row is under the port minimum delays and
the sign-off gates above. Layouts ran one at a time on a machine shared with other work (two
syntheses and test builds beside km_phy_if), which sets the run times.

| unit | RTL | cells | macros | area µm² | util. | routed | DRC | WC setup | WC hold | BC setup | BC hold | run time | peak memory |
|---|---|---|---|---|---|---|---|---|---|---|---|---|---|
| km_time_base | 4b6a33e | 8,756 | 0 | 1,110 | 44.3 % | yes | 0 | +236.0 | +22.3 | +818.7 | +14.1 | 20 min | 3.6 GB |
| km_rx_mac | 8037c74 | 6,456 | 0 | 873 | 42.7 % | yes | 0 | +622.1 | +19.1 | +989.3 | +17.9 | 32 min | 3.8 GB |
| km_tx_mac | 457b9d1 | 8,543 | 0 | 1,120 | 42.8 % | yes | 0 | +487.7 | +24.8 | +911.1 | +16.5 | 34 min | 4.7 GB |
| km_phy_if | 6d8c0d2 | 17,541 | 0 | 2,500 | 44.0 % | yes | 0 | +435.8 | +22.1 | +596.3 | +14.5 | 60 min | 6.8 GB |
| km_rc_shaper | 8037c74 | 9,624 | 6 | 2,577 | 42.2 % | yes | 0 | +473.4 | +21.6 | +987.2 | +16.5 | 30 min | 5.2 GB |
| km_buf_dist (of km_buf_mgr) | 4b6a33e | 479 | 0 | 52 | 51.6 % | yes | 0 | +434.9 | +23.8 | +587.1 | +21.0 | 5.8 min | 1.3 GB |
| km_sync_log (of km_sync_engine) | 4b6a33e | 1,540 | 3 | 444 | 47.6 % | yes | 0 | +852.6 | +18.3 | +1,104.3 | +11.0 | 12 min | 1.9 GB |
| km_sch_cmt (of km_tt_sched) | 4b6a33e | 1,879 | 0 | 236 | 17.2 % | yes | 0 | +499.0 | +13.5 | +697.1 | +13.8 | 12 min | 2.1 GB |
| km_host_if | | not routed | | | | no (stopped for memory twice, last in detailed routing's pin access) | | | | | | | |
| km_redundancy | | not run | | | | | | | | | | | |
| km_stats | | not run | | | | | | | | | | | |
| km_ingress | | not run | | | | | | | | | | | |
| km_sync_engine | | by its units: km_sync_log above, the other six not run | | | | | | | | | | | |
| km_tt_sched | | by its units: km_sch_cmt above, the other nine not run | | | | | | | | | | | |
| km_buf_mgr | | by its units: km_buf_dist above, the other nine not run | | | | | | | | | | | |

Hold buffers the flow inserted (after CTS, after global routing): km_buf_dist 1 + 0, km_sync_log
552 + 37 (its log RAM's write data comes straight from the unit's inputs), km_sch_cmt 45 + 2,
km_rx_mac 0 + 0, km_time_base 49 + 0, km_tx_mac 1 + 7, km_phy_if 1,320 + 0 (252 endpoints, worst
the GMII transmit outputs at −417 ps: their 0.5 ns hold at the PHY), km_rc_shaper 582 + 1.

km_rc_shaper is the first layout with macros (six register-file macros). An earlier run of it, at
a load of 20-40, took 140 min, mostly CPU starvation: macro placement 11 min at 14 % of a core,
the pin access of global and detailed routing 10 min each, detailed routing 99 min in all; the
run above took 30 min at a load near 8. The pin access's row-pattern step is single-threaded (6.5
to 7 CPU minutes there) and runs in both routing steps; that km_host_if's long global routing
was the same step is likely but was not measured. The units marked not run were not started for
lack of time; they go smallest first by the cell counts below. km_sch_cmt's first run stopped in
pin placement (1,558 ports, 968 slots on the edge of a die sized at 40 %); `syn/config.mk` gives
such pin-limited units 15 % utilisation, and the second run routed. No other floorplan setting
was changed.

Synthesized alone (the flow's synthesis, before layout), cells including macros, for choosing
what to lay out (km_time_base, km_rx_mac, km_tx_mac, km_phy_if and km_sync_engine from the
earlier runs): km_time_base 6,835, km_rx_mac 7,158, km_tx_mac 8,445, km_rc_shaper 8,123 (6
macros), km_redundancy 14,019 (3), km_phy_if 15,569, km_stats 16,176 (4), km_host_if 32,362
(32,171 on the earlier RTL), km_ingress 33,410 (5), km_tt_sched 46,289 (2), km_sync_engine
49,016, km_buf_mgr 104,240 (18). Past 40,000 cells, by unit:

* km_sync_engine: km_sync_log 537 (3 macros), km_sync_cfg 1,706, km_sync_eval 2,681,
  km_sync_tx 3,425, km_sync_pcf_rx 4,110 (per channel), km_sync_perm 7,677, km_sync_proto
  14,972.
* km_tt_sched: km_sch_cmt 1,469, km_sch_hol 1,575, km_sch_next_in 1,788, km_sch_late 1,874,
  km_sch_tx 1,963, km_sch_launch 2,064, km_sch_preempt 2,306, km_sch_walk 4,904 (2),
  km_sch_held 9,144, km_sch_proj 18,155.
* km_buf_mgr: km_buf_dist 308, km_buf_vltab 1,627 (3), km_buf_settle 2,938, km_buf_cells
  4,512 (3), km_buf_txq 5,152 (2, per channel), km_buf_rd 7,194, km_buf_sram 7,273 (2),
  km_buf_rxw 7,287, km_buf_txw 9,264 (traffic class TT, the parameter's default; the RC and BE
  instances differ by that parameter), km_buf_rxq 27,034 (4).

The parents' own glue (km_tt_sched, km_buf_mgr) is not in any of these layouts; the top's
synthesis times it without wires.

The synthesized netlist's checks (`make gate_x`, `make gate_test`, outside CI), on the bench
netlist of the synthesis below (RTL of commit 02de47d, 411,286 cells in Yosys's count): `gate_x`
passes, every control output known from core cycle 1 to 800 after reset and no RAM write with an
unknown address or mask (Icarus compile 88 s at 5.0 GB, run 372 s); `gate_test` passes
(tb_be_loop's case: 216 BE frames delivered, 1 dropped as the model allows, 0 errors, 4 pcap
files decoded clean; build 1,024 s, run 185 s; the netlist flattened by Yosys with the Liberty
cell functions, known issues).

## Measured results

Figures from `make test` (bench configuration, one seed each; the test that measures each is
named) and `make synth`. Targets are the requirements' figures.

| figure | measured | target | where |
|---|---|---|---|
| TT start of frame against its scheduled time, XGMII, media reservation, 1,518-byte RC and 1,514-byte BE frames in the mix, 98.3 % of the line offered (94.6 % busy; the test fails below 90 % offered) | 4.1 ns worst over 10,240 frames (the test fails below 10,000; 3.3 ns before held frames took lane 4) | 16 ns | `make test`, tb_tx_tt_10g |
| same on GMII (98.2 % offered, 83.8 % busy) | 4.5 ns worst over 10,240 frames | 24 ns | `make test`, tb_tx_tt_1g |
| RC VL output jitter at 1 Gbit/s, six VLs, BAG 50–250 µs, Lmax 128–1,518 | 24.3 µs worst VL | 70.9 µs (40 µs + Σ(20 + Lmax) × 8 / 1 Gbit/s) | `make test`, tb_rc_jitter |
| RC VL output jitter at 1 Gbit/s with the block as SM (20 µs integration cycles), ten VLs of 1,518-byte frames eligible just after a PCF (flight) | 114.9 µs worst VL | 163.0 µs | `make test`, tb_pcf_rc_jitter |
| last BE start after the end of a received PAUSE, PAUSE swept across BE bursts with MAC-padded frames, 10G / 1G / 100M; bursts of 1- to 16-byte frames 10G / 1G; after a commit 1G → 10G, 100M → 10G, 10G → 1G, 1G → 100M, 100M → 1G (bound of the new rate) | 108.4 / 564.1 / 5,028.3 ns; 120.1 / 666.0 ns; 81.5, 1.7, 499.8, 246.1, 519.3 ns | 151 / 737 / 7,177 ns (the specification's, MAC unit; not a requirements figure) | `make test`, tb_pause_sweep_10g/_1g/_100m, tb_pause_short_10g/_1g, tb_pause_rate_1g/_100m/_10g_1g/_1g_100m/_100m_1g |
| synchronized time against the network model's global time after 100 integration cycles of 20 µs, two peer SMs, clk_core at +100 ppm | 2.5 ns | 40 ns | `make test`, tb_sync_sc |
| same, three peer SMs with their own oscillators (+28, +59, −47 ppm) and synchronization, INs queued behind 1,505-byte frames at the switch egress ports, clk_core at +100 / −100 ppm | 1.9 ns / 2.3 ns | 40 ns | `make test`, tb_sync_net_queue_p100 / tb_sync_net_queue_m100 |
| same through a compression master per channel (own oscillators, compressed point + 1 µs delay) | 2.0 ns / 1.9 ns | 40 ns | `make test`, tb_sync_net_cm_p100 / tb_sync_net_cm_m100 |
| commits under full load (at least 90 % of every line: TT, RC levels 0–3, maximum-length BE), TT VL masks and classes changing, port-rate changes between every pair of rates, each on its named cycle, no TT or RC frame lost, duplicated or truncated | 52 of 52 on their named cycle (5 of them moved while armed; plus 3 late and 3 bad-CRC commits refused), load 91.7 % and 93.2 %; flight: 22 of 22 (target 20), load 91.9–92.6 % | 50 | `make test`, tb_commit_load, tb_commit_load_flight |
| flight synthesis: standard cells, macros, cell area (LEF footprints) | 709,129 cells, 449 macros; 98,374 µm² standard cells + 204,854 µm² macros | – | `make synth` |
| worst slack, flight, after synthesis (high-fanout nets buffered, hold repaired, no wires, ideal clocks), all clocks, port minimum delays: WC setup / WC hold / BC setup / BC hold | +93.4 / +22.0 / +1,049.0 / 0.0 ps after 2,514 hold delay cells (BC hold −475.8 ps before them, at the GMII transmit outputs' 0.5 ns hold); worst setup path a channel's transmit done entry into its queue-link RAM's write data (`u_buf_mgr.g_ch[2].u_txq`) | ≥ 0 | `make synth` |
| bench synthesis after the RAM mapping: standard cells, macros, area | 411,286 cells, 50 macros; 59,680 µm² standard cells + 16,196 µm² macros | 300,000 cells (goal; not met) | `make synth CFG=bench` |
| worst slack, bench, as above: WC setup / WC hold / BC setup / BC hold | +118.5 / +22.0 / +1,089.5 / 0.0 ps after 2,703 hold delay cells (BC hold −475.8 ps before them); worst setup path a frame-duration stage into the TT projection's end time (`u_tt_sched.u_proj.held_end_q`) | ≥ 0 | `make synth CFG=bench` |

### Coverage

`make COVERAGE=1 test coverage` in the final CI run (218 tests, bench and flight, unit and
top-level; `build/coverage/summary.txt`), counted as `doc/verification.rst` (Code coverage) says:

| figure | measured | target |
|---|---|---|
| RTL line points | 97.8 % (1,664 of 1,701) | 90 % |
| RTL branch points (decision arms) | 97.1 % (3,162 of 3,255) | 90 % |
| SVA cover properties (checkers and the formal blocks' random runs) | 72 of 75 hit | all |
| model cover points (receive and writer verdicts, classes seen per channel) | 35 of 39 hit | all |

Excluded (`dv/coverage_waivers.txt`): the bound checkers' code (326 points, assertion-only)
and constant functions in four files, run only at elaboration (12 points). Missed, all
listed in `doc/known_issues.rst`: `km_rc_shaper_chk.c_drop`, `km_rc_shaper_chk.c_no_credit`,
`km_host_tbus_fv.c_late_ack_past_limit` (reached by the formal cover task only),
`model.tx.disabled`, `model.tx.too_long`, `model.tx.no_chan`, `model.seen.ch2.pcf`; the
largest uncovered areas are listed there too.

Cost of the instrumentation, measured on the shared 8-core machine under load (plain /
coverage): bench top-level build 203 / 179 s (1,088 s before the run-once C++ went to -O0),
unit_tt_sched build 270 / 304 s; run CPU tb_be_loop 4.6 / 7.4 s, tb_commit_move_lead
14.9 / 29.0 s, unit_tt_sched 13.1 / 23.1 s, peak memory 18 / 29 MB (top level). Runs take
1.6-1.9 times as long; `.ci/run` builds the tests with coverage all the same (the requirements'
CI target), which adds to the 2-core time (known issues); the whole `make COVERAGE=1 test`
took 1 h 57 min with `JOBS=3` on the loaded machine.

`.ci/run` (`make COVERAGE=1 lint test coverage formal elab`, then `make COVERAGE=0 mutants`)
on a clean clone of commit 9bf4a6a with an empty HOME, under `taskset -c 2-7` (six cores; the
2-core run below took the other two): passed in 4,765 s. lint clean; make test 218 passed, 0
failed, no known failure; coverage as above; formal 13 of 13 tasks; elab clean on both
configurations; mutants 29 killed, 2 equivalent, none waived or surviving (909 s). It used
21,356 CPU s, so on two cores it takes at least 178 min, over the 90 minutes allowed and over
CI's 120 (known issues); the same commit under `taskset -c 0,1` beside it took 145 min to the
end of coverage, with formal, elab and the mutants still to run when the work stopped. Later
commits change documents and the README only.
`make formal` alone under `taskset -c 0,1`: 520 s, 13 of 13 tasks passed; `make elab` 60 s;
`make lint` 73 s (commit b8c2a08).
The synthesis figures above are of one `make synth` and one `make synth CFG=bench` run each on
the RTL of commit 02de47d (the RTL on main is the same but for the bound checkers), under the
present port delays and with the sign-off gates, both passed, side by side on the 8-core machine
beside test builds and gate-level runs: flight synthesis 48 min and 96 min in all (peak 4.2 GB),
bench 29 min and 69 min in all (peak 2.5 GB). The timing step's hold repair works without a clock
tree; its worst endpoint before repair is a GMII transmit output (0.5 ns hold at the PHY).
`make mutants` (31 rows: 30 drawn faults and the fragment rule), in the CI run above: 29
killed, 2 proved equivalent by eqy, none waived.
Table and results: `dv/mutants/mutants.tsv`, `doc/verification.rst`.
