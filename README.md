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
| syn/ | elaboration check, synthesis and timing scripts for ASAP7 |

## Build and test

Needs Verilator 5.052, slang, Yosys with read_slang, SymbiYosys, eqy, ccache, Python 3 with scapy, tshark
and zlib; `.ci/run` installs the missing packages and runs the test command:

```
make lint test elab mutants
```

- `make lint`: Verilator -Wall and slang on both configurations, with the checkers.
- `make test`: unit, formal-property and top-level tests from random initial state with
  assertions on; prints `test: N passed, N failed` and the measured figures.
- `make elab`: Yosys elaborates the whole design of both configurations and fails on a latch,
  combinational loop, undriven or multiply driven net.
- `make mutants`: the deliberate one-line faults of `dv/mutants/mutants.tsv`, each applied to a
  copy under `build/mutants` and run against its test (or proved equivalent with eqy); fails on
  an unwaived survivor. Needs ccache and eqy.
- `make formal`: SymbiYosys proofs of three control blocks (not part of the CI command).
- `make synth`: bench configuration through Yosys and OpenROAD timing on ASAP7 (not part of CI).

## Measured results

Figures from `make test` (bench configuration, one seed each; the test that measures each is
named) and `make synth`. Targets are the requirements' figures.

| figure | measured | target | where |
|---|---|---|---|
| TT start of frame against its scheduled time, XGMII, media reservation, 1,518-byte RC and 1,514-byte BE frames in the mix, about 98 % of the line offered (94.7 % busy) | 3.3 ns worst over 10,240 frames (the test fails below 10,000) | 16 ns | `make test`, tb_tx_tt_10g |
| same on GMII (about 98 % offered, 84.3 % busy) | 4.5 ns worst over 10,240 frames | 24 ns | `make test`, tb_tx_tt_1g |
| RC VL output jitter at 1 Gbit/s, six VLs, BAG 50–250 µs, Lmax 128–1,518 | 24.9 µs worst VL | 70.9 µs (40 µs + Σ(20 + Lmax) × 8 / 1 Gbit/s) | `make test`, tb_rc_jitter |
| RC VL output jitter at 1 Gbit/s with the block as SM (20 µs integration cycles), ten VLs of 1,518-byte frames eligible just after a PCF (flight) | 114.9 µs worst VL | 163.0 µs | `make test`, tb_pcf_rc_jitter |
| synchronized time against the network model's global time after 100 integration cycles of 20 µs, two peer SMs, clk_core at +100 ppm | 2.5 ns | 40 ns | `make test`, tb_sync_sc |
| same, three peer SMs with their own oscillators (+28, +59, −47 ppm) and synchronization, INs queued behind 1,505-byte frames at the switch egress ports, clk_core at +100 / −100 ppm | 1.9 ns / 2.3 ns | 40 ns | `make test`, tb_sync_net_queue_p100 / tb_sync_net_queue_m100 |
| same through a compression master per channel (own oscillators, compressed point + 1 µs delay) | 2.0 ns / 1.9 ns | 40 ns | `make test`, tb_sync_net_cm_p100 / tb_sync_net_cm_m100 |
| commits under full load (at least 90 % of every line: TT, RC levels 0–3, maximum-length BE), TT VL masks and classes changing, port-rate changes between every pair of rates, each on its named cycle, no TT or RC frame lost, duplicated or truncated | 52 of 52 on their named cycle (5 of them moved while armed; plus 3 late and 3 bad-CRC commits refused), load 93.2 % and 92.2 %; flight: 22 of 22 (target 20), load 91.0–93.3 %, failing on a late TT frame and counters (known issues) | 50 | `make test`, tb_commit_load, tb_commit_load_flight |
| clk_core setup slack, bench, slow corner (ASAP7 WC), after synthesis, before placement, no wires | +300.1 ps worst (previous RTL, not rerun on this one; the time base's upper 56-bit add, since split) | ≥ 0 at 2 ns | `make synth` |

`.ci/run` (`make lint test elab`) on a clean clone of the final RTL with an empty HOME, on 6 of
the 8 cores (`taskset -c 2-7`): 30 min 43 s, 116 tests: 108 passed, 4 failed, 3 known failures. Of the
4, tb_tx_free_by_check (a commit code renumbered) and unit_ing_check_flight (its reset began low
at time 0) were fixed and rerun to a pass; tb_tx_resv_mix_10g and tb_tx_bag_commit are listed
in `dv/known_failures.txt` with their reasons. A 2-core run (`taskset -c 0,1`) of a
slightly earlier commit had done 66 of 116 tests after 49 min when the work stopped (about
100 min projected, over the 90 min allowed): see the known issues.
`make mutants` (31 rows: 30 drawn faults and the fragment rule), in full under `taskset -c 0,1`
from an empty `build/mutants` (cold compiler cache) on the shared 8-core machine (load 11-14):
28 min 30 s, over the 25 min asked; it passes: of the 30 drawn faults 26 killed, 2 proved
equivalent with eqy, 2 waived; k1 killed. An earlier full run (load 12-18, 35 min 38 s) had m26
surviving, which then got its unit bench. About 10 of the 28 minutes are the unmutated builds
of the 9 benches with the cache empty; a mutant rebuild takes 3-30 s, or about 100 s when the
fault changes the simulation model's header (5 of 29).
Table and results: `dv/mutants/mutants.tsv`, `doc/verification.rst`.
`make formal` and `make synth` were not rerun on this RTL: of `make formal`, the sch_held
prove_rest and cover tasks pass and prove_order was stopped undecided (known issues); the other
two blocks' tasks and the synthesis figures above come from the previous RTL (about 793,000
cells, bench).
