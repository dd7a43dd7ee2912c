# Testbench and model findings of the transmit path

Test results whose cause is in the reference model or the testbench, not in the RTL. The model
and testbench were not changed here. The probes named below are small C programs built outside
the repository against the unchanged model sources. They are not committed.

## tb_tx_bag_commit: the model restarts RC pacing when a commit changes the BAG

Run: `make run_tb_tx_bag_commit` (seed 67), unchanged RTL.

```
tb: commit 0 of bank 1 for cycle 2 (ok) at 132994 ns, CRC 0xb5b82cd8
%Error: tb 2105702.4 ns: RC frame later than its jitter bound: ch0 len 305 at 2103289.3 ns
%Error: tb 2105706.4 ns: RC frame later than its jitter bound: ch1 len 305 at 2103293.1 ns
```

The transmit pcap of each channel has the two RC frames of VL 5 at 103,494 ns and
2,103,192 / 2,103,195 ns (pcap time). Traffic starts at 102,992 ns, so the first frame arrives
and is eligible at 102,992 ns and the second arrives at 252,992 ns, after the commit's target
cycle (BAG 1 ms to 2 ms). The block sends the second frame at first eligibility + 2 ms + the
sweep and line delay, as `units/sched.rst` (km_rc_shaper) says: "a BAG changed by a commit
applies from the last release: BAG 1 ms, a frame at 0, a commit at 0.1 ms to 2 ms, the next
frame is eligible at 2 ms". The case's own description says the same.

The model, `dv/model/kmm_es.c` lines 236-246, `rc_pace()`:

```c
if (es->rc_elig_valid[v] && es->rc_bag[v] == bag && es->rc_elig[v] + bag > elig)
  elig = es->rc_elig[v] + bag;
```

`es->rc_bag[v] == bag` makes any BAG change restart pacing at the arrival. A probe that
includes `kmm_es.c` unchanged and calls `rc_pace(es, 5, 1000000, 102992)` then
`rc_pace(es, 5, 2000000, 252992)` prints

```
model elig frame1 102992 frame2 252992 (t_max 752992 with rc_jitter_max 500000)
```

so the model expects the second frame between 252,992 and 752,992 ns, and the block's start at
2,103,289 ns is flagged. The final RTL of this branch fails the same way, at the same times. By the specification the condition should be only
`es->rc_elig_valid[v] && es->rc_elig[v] + bag > elig` (last eligibility + the active BAG, or
the arrival if later). That is what the model computed before the commit that added
`rc_pace()`. Then `t_min` = 2,102,992 ns and `t_max` = 2,602,992 ns, and the block's start is
inside that window.

## tb_tx_resv_mix_10g: inverted SHUFFLE window after a cut frame in the line model

Run: `make run_tb_tx_resv_mix_10g` (seed 62), unchanged RTL.

```
%Error: tb 909264.1 ns: TT SHUFFLE frame of VL 23 on ch1 started -0.6 ns from its dispatch
time 909174, allowed -16.0 to -303.8 (in front: line free)
```

The ch1 transmit pcap has the frame in front: a BE frame cut (aborted) at 208 bytes at
908,630.0 ns pcap time (908,603.4 ns block time, offset taken from the VL 23 frame at
909,200.0 pcap, 909,173.4 block). Its line end with IFG is 388 ns before the dispatch. The line
is free, and the SHUFFLE frame starts at its dispatch, within the 16 ns launch limit. This
agrees with `units/sched.rst`: a held frame starts at `max(proj_start, dispatch)`, and a SHUFFLE
frame may wait for a cut frame's rest but need not.

The model, `dv/model/kmm_line.c`, `kmm_tt_launch()`. Line 57 keeps the free-line window
(±bound) only if `l->free + stream + margin <= d`. For a cut frame, stream is 1,518 × 0.25 =
379.5 ns, and margin is 3 × 6.4 + 48 = 67.2 ns. Here the sum is d + 58.5 ns, so the SHUFFLE branch
is taken. Lines 68-71 of that branch:

```c
x->lo = (earliest > d ? earliest : d) - bound;
x->hi = (lower || l->pushed) && l->free + stream > d
            ? d + kmm_line_ns(rate, KMM_MAX_FRAME) + bound
            : l->free + margin + bound;
```

`l->free + stream` is d − 8.7 ns, so `hi = l->free + margin + bound`, which drops the stream that
line 57 counted. This gives d − 305 ns, below `lo` = d − 16 ns, and no start can pass. A probe
that calls `kmm_line_frame(es, 1, KMM_RATE_10G, KMM_CLS_BE, 908603.4, 208, 1)` and then
`kmm_tt_launch()` for a SHUFFLE entry at 909,174 (bound 16) prints

```
line free 908785.8 (dispatch - 388.2)
window -16.0 to -305.0 from dispatch, behind -1
```

On the RTL with lane-4 held starts at 10G (`make run_tb_tx_resv_mix_10g`, same seed) the same
frame starts 3.6 ns before its dispatch. Its launch moved 3 ns earlier for a lane-4 /S/, and
that moved the /S/ word one PHY cycle earlier, which is inside the launch spread. The window is
again inverted (−16.0 to −307.0 ns).

By the specification the late end of the window should include the stream, like line 57:
`hi = max(d, l->free + stream + margin) + bound`. That is d + 74.5 ns here, and the block's
start at −0.6 ns is inside the window.

## tb_tx_tt_10g and tb_tx_tt_1g: the offered-load check never runs

Run: `make run_tb_tx_tt_10g` (seed 13) prints

```
MEASURED run_tb_tx_tt_10g line_load_ch0 = -nan % (target 90 %), -nan % in frames sent whole, over 0 us
```

The case has `opt load_min 90`. `dv/tb/km_tb_case.c` lines 417-419 pass an option to
`tb_cmtload_opt()` before `tb_line_opt()`, and `tb_cmtload_opt()` (`km_tb_cmtload.c` line 18) also
takes `load_min`. So the commit-load window is used, and it is empty in a case without commits
(`win` = 0, load = NaN). `km_tb_line.c`'s `load_min` stays 0. The check
`if (load < (double)cl.load_min)` is false for NaN, so it passes without measuring. The offered
and busy shares that `km_tb_line.c` would print (`line_load_chN = ... % offered`) are not printed
at all. A check that cannot run should fail. Found while looking at the tb_tx_tt_10g result; the
block is not involved.
