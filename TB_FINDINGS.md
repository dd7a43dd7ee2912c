# Test bench findings: free lists, release pipeline, settle

## Code-16 LEAD minimum (new: 26 + (NUM_CH + 1) x SETTLE_MAX cycles)

New minimum, 10G / 1G / 100M: bench 228 / 342 / 1,494 ns, flight 274 / 388 / 1,540 ns (was
126 / 240 / 1,392). `km_host_imgchk` takes it from `km_buf_pkg::SETTLE_MAX`.

Searched: `reg lead` in dv/tests/cases/*.txt, `lead` and the old figures in dv/tests/gen/*.py,
dv/model/*.c, dv/tb/*.c, dv/unit/*.

No case's LEAD is refused now that was accepted before. Cases that set LEAD at a rate with
dispatch entries:

| case | LEAD, ns | rate(s) | new minimum | verdict |
|---|---|---|---|---|
| tx_free_by_check, tx_free_by_edge, tx_ifg_dic, tx_resv_hole, tx_resv_mix_10g | 1300 | 10G | 228 | accepted, as before |
| tx_free_by_edge_1g, tx_late, tx_late_cut, tx_resv_mix_1g | 13000 | 1G | 342 | accepted, as before |
| tx_lead_commit | 13000 | 1G, 100M | 342, 1,494 | as before |
| tx_lead_100m, tx_resv_mix_100m | 130000 | 100M | 1,494 | accepted, as before |
| tx_lead_cycle | 20000 | 1G | 342 | refused for the cycle length, as before |
| commit_sync_frozen_mid | 25000 | 10G | 228 | accepted, as before |
| tx_lead_edge | 1391 | 100M, then 1G | 1,494 / 342 | refused at 100M, accepted at 1G, as the case expects |
| tx_lead_edge_1g | 239 | 1G, then 10G | 342 / 228 | refused at 1G, accepted at 10G, as the case expects |
| tx_lead_short | 125 | 10G, 1G, 100M | 228 / 342 / 1,494 | refused at each, as the case expects |

Every other case leaves LEAD at its reset value, 2000 ns, above every new minimum (flight cases
included).

Mirrored minimum: dv/tests/gen/gen_tx_line.py line 14,
`LEAD_MIN = {"10G": 126, "1G": 240, "100M": 1392}`. tx_lead_edge (LEAD_MIN["100M"] - 1 = 1391)
and tx_lead_edge_1g (LEAD_MIN["1G"] - 1 = 239) are meant to sit 1 ns under the minimum; with the
new minimum they are 103 ns under at 100M and 103 ns under at 1G (bench), so their verdicts
hold but they no longer test the edge. tx_lead_short (LEAD_MIN["10G"] - 1 = 125) is still under
every rate. The generator's table would follow the new figures: bench 228 / 342 / 1,494
(flight 274 / 388 / 1,540). Not edited.

## Unit bench tb_buf_mgr: figures from the old settle

- dv/unit/buf_mgr/tb_buf_mgr.sv line 146: `POP_LAT_MAX = 2 + (NUM_CH + 1) * 13 + 4` (bench 45,
  flight 58) counts 13 cycles a settle. With SETTLE_MAX it would be
  `2 + (NUM_CH + 1) * SETTLE_MAX + 4`: bench 63, flight 86. In the seed-5 run the measured
  maximum was 2 cycles (`MEASURED ttpop_latency_max = 2 cycles (bound 45) over 6912 pops`), so
  the old bound did not fire. Not edited.
- line 307 comment: "sum of limits stays below NUM_CELLS - 1 - 4 - writers". Pool room is now
  NUM_CELLS - 2 - 8 - NUM_WR (bench 241); the bench's limits sum to 240, so only the per-pool
  limit still binds and no expected value changes.

## Per-settle bound fires in unit_buf_mgr (design or plan, not the bench)

`a_settle_cycles` (km_buf_settle_chk, settle <= SETTLE_MAX = 19 cycles in bench) fails in
unit_buf_mgr, seed 5, at 6,951,000 ps (cycle 3475, the "not armed" step after the "armed commit"
phase: the armed commit falls and the undo pass starts). The failure message breaks the cycles
down by state (VLRD, VLWAIT, VLDAT, PROBE, DECIDE, ...):

    settle past 19 cycles, per state from VLRD: 1 1 1 24 1 1 1 1 1 0

The same binary re-run with `+verilator+error+limit+100000` reports this one settle only (15
failing cycles, one settle of 34 cycles) and then `146801 cycles, 0 errors, TEST PASSED`. The
probe waited 24 cycles for the txq ring: `km_buf_txq` issues a settle probe only with its ring
idle and its ring release buffer empty, after pops, pushes and flushes. The plan's 13 steps
count a probe answered at once; ring waits (ring ops of other VLs, ring releases drained
through the release pipeline at one per 2 cycles) are not in SETTLE_MAX. Which of them held
this probe was not traced.

unit_buf_mgr_flight, seed 9, fails the same way, three settles over the bound (the re-run with
`+verilator+error+limit+100000` then ends `247358 cycles, 0 errors, TEST PASSED`):

| settle, cycles | phase | VLRD VLWAIT VLDAT PROBE DECIDE APP ACT ADD RCD WRITE |
|---|---|---|
| 7395 to 7507 | admission | 1 1 1 123 1 1 1 1 1 (WRITE not yet counted) |
| 7837 to 7952 | armed commit | 1 1 1 126 1 1 1 1 1 |
| 8282 to 8289 | not armed | 1 1 1 18 1 1 1 1 1 |

The same bench and seed on the design before these changes (commit d9f70a5, settle without the
VL register, release pipeline one op per cycle), with only this km_buf_settle_chk and
km_buf_pkg copied in, shows the same three settles: probe 125, 127 and 21 cycles
(`VLRD VLDAT PROBE ...: 1 1 125 ...`, `1 1 127 ...`, `1 1 21 ...`), test passed otherwise. The long
probes are therefore not from the release pipeline or the VL register: the ring answers a settle
only after its pops, pushes and flushes, and SETTLE_MAX (and the code-16 minimum built on it)
does not count that wait. The bench run of the old design was not repeated.

What holds the ring: a scratch monitor bound to km_buf_txq in that old-design copy (not
committed) counted, while a probe waited (`stl_vld_i && !stl_rdy_o`):

    g_ch[0..2].u_txq probe held 121 cycles: ring busy 61, rrel 0, pop 120, push 0, flush 0
    g_ch[0..2].u_txq probe held 123 cycles: ring busy 62, rrel 0, pop 122, push 0, flush 0
    g_ch[0..2].u_txq probe held 17 cycles: ring busy 9, rrel 0, pop 16, push 0, flush 0

A TT pop was requested in every one of those cycles on every channel: pops go before a settle
in the ring, and each takes 2 cycles. The bench drives them (`drive_sched`, tb_buf_mgr.sv line
878): with `tt_pop_pct` 30 to 50 per cycle and up to two pops outstanding, a channel pops about
every 2 cycles. The scheduler pops once per dispatch entry it stages, and each dispatch puts a
TT frame on the line, at least 92 byte times (37 cycles at 10G, units/sched.rst). A sustained
pop every 2 cycles per channel is about 18 times that rate; whether the specification bounds
the spacing of dispatch offsets themselves was not checked. The long settles in this bench come
from that stimulus. Not edited.

Still open, for the plan rather than the bench: SETTLE_MAX counts a probe and a ring write
answered at once. At spec rates a probe or write can still meet one pop, push or flush already
in the ring (2 cycles each), which the 13 steps do not count. The 13 top-level tests run here
did not hit the bound.
