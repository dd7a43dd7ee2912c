# Findings against the km_tt_sched unit bench

## unit_tt_sched seeds 25 and 47: guards without the PCF span

`units/sched.rst`, decision: every guard (RESERVE, PREEMPT, any) comes forward by `n x span`,
`n` the held PCFs and the next IN before it, `span` a PCF's line time plus the lane pad
(75, 736, 7360 ns). The bench's `lower_priority_checks` and `stall_step` take their guards from
`next_guard_ps`, `guard_all` and `cut_and_boundary_ok`, which use the entries' free-by times as
they are; no PCF span is subtracted.

Seed 25, 100 Mbit/s (build/unit_tt_sched_s25/run.log):

    ERROR [100M] @1099513658580 ns: queue 1 (len 215) started over queue 0 (len 1464, head
    32866 ns, never aborted), which fits before 474.400 us: projected 348.008 us..467.048 us

With one PCF before the guard: 474.400 - 7.360 = 467.040 us < 467.048 + 0.640 (pad), so queue 0
does not fit and queue 1 going first follows the priority rule.

Seed 47, 100 Mbit/s (build/unit_tt_sched_s47/run.log):

    ERROR [100M] @1099513660406 ns: scheduler idle 200 ns with queue 4 head (len 1483) that fits:
    projected 349.204 us..469.764 us, guard 474.400 us

Queue 4: 469.764 + 0.640 > 467.040, the same case. The same run also reports queues 1 to 3
(ends 369.524, 361.524, 360.724 us) idle against the same guard; those fit even with one span
subtracted, so they are not explained by this finding and are not diagnosed. The design's PCF
count (`nres_q` in km_sch_proj) at these cycles was not traced.

## unit_tt_sched seed 45: due bound 1 ns below the design's projection

    ERROR [1G] @1099512047396 ns: KM_TTM_PREEMPT TT for 40.000 us pushed 196 ns ahead, not due:
    projected start at most 39.948 us (39.951 us in whole ns)

A trace of km_sch_proj on this seed (bound debug module, not committed): the due flag came from
`proj_start` = 39.953 us, which is `line_now` = now (39.794 us) + 159 ns, the 159 ns from a fill
of 12 words sampled two cycles before that `now`. The bench's `start_up` pairs each fill with its
own sample time (39.790 us + 12 x 6.4375 + 26 + 48 + 7 = 39.948 us) and `held_due_check` allows
`EARLY_TOL_PS` = 4 ns; the design is 4.75 ns above (4 ns of pipeline skew, 0.75 ns rounding the
FIFO term up to the ns). `units/sched.rst` gives `now + fill x word time + ...` without saying at
which cycle each is taken. Not decided whether the bench's bound or the design's skew is wrong;
a copy of the design with `now` delayed to the fill's cycle passes seeds 25, 45 and 47 but fails
seed 6 (a lower frame past a RESERVE dispatch at 1 Gbit/s), so it was not taken.
