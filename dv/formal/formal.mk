# Formal proofs of small control blocks (SymbiYosys) and the same properties as concurrent SVA
# on a random Verilator run of each block.

# formal_<block>.<task>: task of dv/formal/<block>/<block>.sby
FORMAL_RUNS := formal_sch_held.prove_rest formal_sync_perm.prove formal_sch_held.prove_order \
  formal_async_fifo.cover formal_async_fifo.prove formal_sync_perm.cover formal_sch_held.cover \
  formal_sch_held.prove_window formal_host_tbus.cover formal_host_tbus.prove \
  formal_host_tbus.prove_late formal_host_commit.prove formal_host_commit.cover

.PHONY: formal $(FORMAL_RUNS)

# Every task must end PASS; FAIL, UNKNOWN (undecided), TIMEOUT, ERROR or a missing tool fail it.
# A task listed in dv/known_failures.txt may end FAIL (a counterexample), and nothing else.
# One task at a time: a prove task already runs its base case and induction step side by side,
# two solvers, one per core of a 2-core machine.
FORMAL_JOBS ?= 1

formal:
	@mkdir -p $(BUILD)/formal
	@rm -f $(BUILD)/formal/summary.txt
	@$(MAKE) --no-print-directory -k -j$(FORMAL_JOBS) $(FORMAL_RUNS); rc=$$?; \
	  echo "formal: $$(grep -c ': PASS' $(BUILD)/formal/summary.txt) of $(words $(FORMAL_RUNS))" \
	    "tasks passed, $$(grep -c ': known failure' $(BUILD)/formal/summary.txt) known failure(s)"; \
	  exit $$rc

# one sby task, work directory build/formal/<block>/<task>, log beside it
$(FORMAL_RUNS): formal_%:
	@block=$(basename $*); task=$(subst .,,$(suffix $*)); dir=$(BUILD)/formal/$$block/$$task; \
	  mkdir -p $(BUILD)/formal/$$block; rm -f $$dir/status; \
	  if command -v sby > /dev/null; then \
	    sby -f -d $$dir dv/formal/$$block/$$block.sby $$task > $$dir.log 2>&1; \
	  else echo "sby not on PATH" > $$dir.log; fi; \
	  result=ERROR; secs=; [ -f $$dir/status ] && read -r result _ secs < $$dir/status; \
	  echo "formal $$block $$task: $$result$${secs:+ in $$secs s} ($$dir.log)" \
	    | tee -a $(BUILD)/formal/summary.txt; \
	  grep -h "summary: .*\(failed\|unreached\|counterexample\)" $$dir.log || true; \
	  [ "$$result" = PASS ] || { [ "$$result" = FAIL ] && \
	    awk '!/^#/ {print $$1}' dv/known_failures.txt | grep -qxF '$@' && \
	    echo "formal $$block $$task: known failure (dv/known_failures.txt)" \
	      | tee -a $(BUILD)/formal/summary.txt; }

TESTS += formal_sva_async_fifo formal_sva_sch_held formal_sva_sync_perm formal_sva_host_tbus \
  formal_sva_host_tbus_late formal_sva_host_commit

run_formal_sva_async_fifo:
	$(UNIT_VTEST) formal_sva_async_fifo tb_async_fifo_sva $(UNIT_OPT_O0) --timescale 1ps/1ps \
	  rtl/prim/km_sync_2ff.sv rtl/prim/km_sync_gray.sv rtl/prim/km_rst_sync.sv \
	  rtl/prim/km_async_fifo.sv -f rtl/prim/chk.f dv/formal/async_fifo/km_async_fifo_fv.sv \
	  dv/formal/async_fifo/tb_async_fifo_sva.sv -- +seed=7

# -O1 for these two: at -O0 their runs take 20 to 50 times as long (19-44 CPU s against 1)
run_formal_sva_sch_held:
	$(UNIT_VTEST) formal_sva_sch_held tb_sch_held_sva $(UNIT_OPT_O1) --timescale 1ns/1ps \
	  rtl/cfg/km_cfg_pkg_bench.sv rtl/km_pkg.sv rtl/sched/km_sch_pkg.sv rtl/sched/km_sch_held.sv \
	  rtl/sched/km_sch_held_chk.sv dv/formal/sch_held/km_sch_held_fv.sv \
	  dv/formal/sch_held/tb_sch_held_sva.sv -- +seed=11

run_formal_sva_sync_perm:
	$(UNIT_VTEST) formal_sva_sync_perm tb_sync_perm_sva $(UNIT_OPT_O1) --timescale 1ns/1ps \
	  rtl/cfg/km_cfg_pkg_bench.sv rtl/km_pkg.sv rtl/time/km_sync_pkg.sv rtl/time/km_sync_perm.sv \
	  dv/formal/sync_perm/km_sync_perm_fv.sv dv/formal/sync_perm/tb_sync_perm_sva.sv -- +seed=13

HOST_TBUS_SVA_SRC := rtl/cfg/km_cfg_pkg_bench.sv rtl/km_pkg.sv rtl/host/km_host_pkg.sv \
  rtl/host/km_host_tbus.sv rtl/host/km_host_ctl.sv rtl/host/km_host_ctl_chk.sv \
  dv/formal/host_tbus/km_host_tbus_fv.sv dv/formal/host_tbus/tb_host_tbus_sva.sv

run_formal_sva_host_tbus:
	$(UNIT_VTEST) formal_sva_host_tbus tb_host_tbus_sva $(UNIT_OPT_O0) --timescale 1ns/1ps \
	  $(HOST_TBUS_SVA_SRC) rtl/host/km_host_tbus_chk.sv -- +seed=17

# Owners that answer after the timeout break the bus contract that km_host_tbus_chk asserts, so
# that checker is left out here: the run shows where the master's own properties fail.
run_formal_sva_host_tbus_late:
	$(UNIT_VTEST) formal_sva_host_tbus_late tb_host_tbus_sva $(UNIT_OPT_O0) --timescale 1ns/1ps \
	  $(HOST_TBUS_SVA_SRC) -- +seed=19 +late_acks

run_formal_sva_host_commit:
	$(UNIT_VTEST) formal_sva_host_commit tb_host_commit_sva $(UNIT_OPT_O0) --timescale 1ns/1ps \
	  rtl/cfg/km_cfg_pkg_bench.sv rtl/km_pkg.sv rtl/buf/km_buf_pkg.sv rtl/host/km_host_pkg.sv \
	  rtl/prim/km_crc32_64.sv rtl/host/km_host_imgchk.sv rtl/host/km_host_commit_seq.sv \
	  rtl/host/km_host_commit.sv \
	  rtl/host/km_host_commit_chk.sv \
	  dv/formal/host_commit/km_host_commit_fv.sv dv/formal/host_commit/tb_host_commit_sva.sv \
	  -- +seed=23
