# km_sch_held: sorted held list, count, no loss or duplication, guard summaries (bench config).
# prove_order proves the list shape on its own; prove_rest assumes that proven shape and proves
# the rest, the rising free-by lemma included (one joint proof takes about twice as long).
[tasks]
prove_order
prove_rest
cover

[options]
timeout 900
prove_order: mode prove
prove_order: depth 2
prove_rest: mode prove
prove_rest: depth 2
cover: mode cover
cover: depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL km_cfg_pkg_bench.sv km_pkg.sv km_sch_pkg.sv km_sch_held.sv km_sch_held_fv.sv km_sch_held_fv_top.sv --top km_sch_held_fv_top
prep -top km_sch_held_fv_top
prove_order: chformal -assert -remove c:u_fv.l_rising c:u_fv.a_count c:u_fv.a_head_vld c:u_fv.a_head_first c:u_fv.a_no_loss_no_dup c:u_fv.a_guard_* c:u_fv.a_pcf_list
prove_rest: chformal -assert -assert2assume c:u_fv.a_sorted c:u_fv.a_capacity c:u_fv.l_compact c:u_fv.l_window

[files]
rtl/cfg/km_cfg_pkg_bench.sv
rtl/km_pkg.sv
rtl/sched/km_sch_pkg.sv
rtl/sched/km_sch_held.sv
dv/formal/sch_held/km_sch_held_fv.sv
dv/formal/sch_held/km_sch_held_fv_top.sv
