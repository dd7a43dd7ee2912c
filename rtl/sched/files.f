rtl/sched/km_sch_pkg.sv
rtl/sched/km_sch_dur.sv
rtl/sched/km_sch_held.sv
rtl/sched/km_sch_next_in.sv
rtl/sched/km_sch_walk.sv
rtl/sched/km_sch_pcf_tx.sv
rtl/sched/km_sch_launch.sv
rtl/sched/km_sch_proj.sv
rtl/sched/km_sch_preempt.sv
rtl/sched/km_sch_cmt.sv
rtl/sched/km_sch_late.sv
rtl/sched/km_sch_tx.sv
rtl/sched/km_sch_hol.sv
rtl/sched/km_tt_sched.sv
rtl/sched/km_rcs_tbl.sv
rtl/sched/km_rcs_out.sv
rtl/sched/km_rc_shaper.sv
