rtl/sched/km_sch_held_chk.sv
rtl/sched/km_sch_next_in_chk.sv
rtl/sched/km_sch_preempt_chk.sv
rtl/sched/km_sch_cmt_chk.sv
rtl/sched/km_sch_late_chk.sv
rtl/sched/km_sch_launch_chk.sv
rtl/sched/km_tt_sched_chk.sv
rtl/sched/km_rc_shaper_chk.sv
