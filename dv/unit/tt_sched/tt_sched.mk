# km_tt_sched unit bench: seed 5 with a second pass on seed 15 after a reset, then fixed
# seeds one pass each, all on one build.
UNIT_TT_SCHED_SRC := rtl/cfg/km_cfg_pkg_bench.sv rtl/km_pkg.sv \
  -f rtl/prim/files.f -f rtl/prim/chk.f -f rtl/sched/files.f -f rtl/sched/chk.f \
  --timescale 1ps/1ps --no-sched-zero-delay \
  dv/unit/tt_sched/tt_sched_ref_pkg.sv dv/unit/tt_sched/tb_tt_sched.sv
UNIT_TT_SCHED_SEEDS := 1 2 3 4 6 7 8 9 10 11 18 25 32 42 45 47 58
TESTS += unit_tt_sched $(addprefix unit_tt_sched_s,$(UNIT_TT_SCHED_SEEDS))

run_unit_tt_sched:
	VTEST_OBJ=build/unit_tt_sched_obj $(UNIT_VTEST) unit_tt_sched tb_tt_sched $(UNIT_OPT_O1) \
	  $(UNIT_TT_SCHED_SRC) -- +seed=5 +seed2=15

# the seeded runs share one build (vtest.sh builds it once under a lock)
$(addprefix run_unit_tt_sched_s,$(UNIT_TT_SCHED_SEEDS)): run_unit_tt_sched_s%:
	VTEST_OBJ=build/unit_tt_sched_obj $(UNIT_VTEST) unit_tt_sched_s$* tb_tt_sched $(UNIT_OPT_O1) \
	  $(UNIT_TT_SCHED_SRC) -- +seed=$*
