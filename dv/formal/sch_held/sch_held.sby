# km_sch_held: sorted held list, count, no loss or duplication, guard summaries (bench config).
# prove_order proves the list shape and prove_window the free-by window, each on its own;
# prove_rest assumes both and proves the rest, the rising free-by lemma included.
[tasks]
prove_order
prove_window
prove_rest
cover

[options]
timeout 400
prove_order: mode prove
prove_order: depth 2
prove_window: mode prove
prove_window: depth 2
prove_rest: mode prove
prove_rest: depth 2
cover: mode cover
cover: depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL km_cfg_pkg_bench.sv km_pkg.sv km_sch_pkg.sv km_sch_held.sv km_sch_held_fv.sv km_sch_held_fv_top.sv --top km_sch_held_fv_top
prep -top km_sch_held_fv_top
# The shape does not read free-by times and the free-by window does not read the order: dropping
# the assumptions a task does not need only widens what it proves.
prove_order: chformal -assume -remove c:u_fv.m_rise c:u_fv.m_window_free
prove_order: chformal -assert -remove c:u_fv.l_window_free c:u_fv.l_rising c:u_fv.a_count c:u_fv.a_head_vld c:u_fv.a_head_first c:u_fv.a_no_loss_no_dup c:u_fv.a_guard_* c:u_fv.a_pcf_list
prove_window: chformal -assume -remove c:u_fv.m_rise c:u_fv.m_window c:u_fv.m_room c:u_fv.m_pop
prove_window: chformal -assert -remove c:u_fv.a_* c:u_fv.l_compact c:u_fv.l_window c:u_fv.l_rising
prove_rest: chformal -assert -assert2assume c:u_fv.a_sorted c:u_fv.a_capacity c:u_fv.l_compact c:u_fv.l_window c:u_fv.l_window_free

[files]
rtl/cfg/km_cfg_pkg_bench.sv
rtl/km_pkg.sv
rtl/sched/km_sch_pkg.sv
rtl/sched/km_sch_held.sv
dv/formal/sch_held/km_sch_held_fv.sv
dv/formal/sch_held/km_sch_held_fv_top.sv
