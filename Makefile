# Kintamani-MAC: lint, test, elab, synth. Each test fragment in dv/ adds its name to TESTS and a
# rule run_<name> that writes build/<name>/result (PASS or FAIL on its first line).
SHELL := /bin/bash
CONFIGS := bench flight
BUILD := build
VERILATOR ?= verilator
JOBS ?= $(shell nproc 2>/dev/null || echo 2)
TESTS :=

.PHONY: all lint test elab synth mutants clean
all: lint test elab

include $(wildcard dv/*/*.mk dv/unit/*/*.mk)

# ---------------------------------------------------------------- lint
lint: $(addprefix lint_,$(CONFIGS))
lint_%:
	@mkdir -p $(BUILD)/lint_$*
	$(VERILATOR) --lint-only -Wall --top-module km_top -f rtl/km_$*.f -f rtl/km_chk.f \
	  --Mdir $(BUILD)/lint_$* 2>&1 | tee $(BUILD)/lint_$*/verilator.log; test $${PIPESTATUS[0]} -eq 0
	slang --top km_top -f rtl/km_$*.f -f rtl/km_chk.f 2>&1 | tee $(BUILD)/lint_$*/slang.log; \
	  test $${PIPESTATUS[0]} -eq 0

# ---------------------------------------------------------------- elab
elab: $(addprefix elab_,$(CONFIGS))
elab_%:
	@mkdir -p $(BUILD)/elab_$*
	TMPDIR=/tmp syn/elab.sh $* $(BUILD)/elab_$*

# ---------------------------------------------------------------- test
# the first top-level test of each configuration builds the bench that the others reuse, so the
# rest can run in parallel
TESTS_FIRST := tb_be_loop tb_flight_smoke
test:
	@mkdir -p $(BUILD)
	@$(MAKE) --no-print-directory -k $(addprefix run_,$(filter $(TESTS_FIRST),$(TESTS))); true
	@$(MAKE) --no-print-directory -k -j $(JOBS) $(addprefix run_,$(filter-out $(TESTS_FIRST),$(TESTS))); true
	@dv/scripts/summary.sh $(BUILD) $(TESTS)

# ---------------------------------------------------------------- mutants
# the deliberate faults of dv/mutants/mutants.tsv, each on a copy under build/mutants
mutants:
	dv/scripts/mutants.sh

# ---------------------------------------------------------------- synth
synth:
	syn/synth.sh bench $(BUILD)/synth_bench

clean:
	rm -rf $(BUILD)
