# Testbench findings

## tb_commit_load_flight: ch1 `tt_empty` 80 against the model's 79

Run: `make run_tb_commit_load_flight` (flight, seed 62) at f8c893c and again with the scheduler,
buffer and commit changes of this branch; both end with the one error

    %Error: tb 4325038.7 ns: port 1 counter tt_empty = 80, model 79 (+0 before traffic)

The RESERVE frame 258.7 ns late at 2.825 ms that the known-issues entry also names does not
occur in either run (no TT start-window error; load 92.7 / 92.2 / 93.1 %, 22 of 22 commits on
their cycle).

Evidence, from two diagnostic builds that were not committed: a `$display` of every ch1 staging
and pop answer in `km_tt_sched`, and a `printf` beside the model's `tt_empty` count in a copy
of `kmm_es.c` outside the tree. Across the run the block stages exactly the entries of each
cycle's bank (402 stagings on ch1, none missing and none extra). 79 of its 80 misses are the
model's 79, with the same dispatch time and VL. The one extra miss is:

    block: ch1 VL 4, dispatch 4,326,909 ns, staged at local 4,324,909 ns (LEAD 2 us), ring empty
    model: last staging VL 1, dispatch 4,324,992 ns, at now = 4,322,993 ns; nothing after

So the block staged and counted that empty slot after the model's last advance but before the
ch1 `tt_empty` read was answered. Traffic had ended, so every
dispatch was an empty slot, and the staging is correct (`units/sched.rst`, Staging: "a miss is
counted `tt_empty`").

Cause in the testbench:

- `dv/tb/km_tb.c` lines 481-506: `TB_P_DRAIN` calls `run_traffic()`, which does
  `kmm_es_advance(&tb.es, tb.now_dut)` (line 332), and then starts the readback. Line 512,
  `case TB_P_READBACK:`, no longer calls `run_traffic()`. The model's counts are frozen at
  readback start, while the block keeps walking its schedule until each counter is read.
  Role is free (`reg role 0`), so `quiet_role()` is false and the readback does not wait for
  a quiet line.
- `dv/tb/km_tb_prog.c` lines 194-201: the only `tt_empty` slack is
  `cycles * tb.cfg.disp_n[ch]`, for slots before the first traffic cycle, from the *initial*
  tables. On ch1 bank 0 has no entries, so the slack is 0 ("+0 before traffic"). Empty slots
  that the block stages between readback start and the read are not allowed for.

The comparison needs either the model advanced to the time of each counter's answer (e.g.
`kmm_es_advance` in `TB_P_READBACK`, or when the `TB_RD_PORT` answer is checked), or a slack
of the active tables' dispatches between readback start and that answer. The design was not
changed for this finding.
