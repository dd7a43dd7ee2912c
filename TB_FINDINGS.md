# Test bench findings

## unit_tt_sched: "count clamp" expects the dispatch count word clamped on write

Test: `make run_unit_tt_sched` (seed 5, second pass seed 15), dv/unit/tt_sched/tb_tt_sched.sv,
task `program_table`:

    disp_write(int'(TBL_COUNT_ADDR), NUM_SCHED + 8);
    disp_expect(int'(TBL_COUNT_ADDR), NUM_SCHED, "count clamp");

Log (build/unit_tt_sched/run.log), once per rate pass, 8 in all:

    ERROR [10G] @1099511431240 ns: count clamp: word 800 reads 00000028, expected 00000020
    ...
    TEST FAILED: 8 errors

No other error is reported; the rest of the run (walk, commit, held start errors) completes.

Reasoning. The register map (regs.rst, COMMIT_STATUS.CODE) gives code 2, "dispatch count >
NUM_SCHED", and code 5, "acceptance count > NUM_ACC". The commit controller finds them by
reading the count word over the table bus and comparing it with the table size
(km_host_commit, `tb_rdata_i > NUM_SCHED`), and the image CRC covers the count as the host wrote
it (spec, commit image). With the count word clamped on write both codes were unreachable and an
image with a count past the table was walked as a full table (tb_commit_count, a known failure
until now). km_sch_walk now reads the count back as written (32 bits) and clamps only the walk's
own copy, so tb_commit_count passes with codes 2 and 5. The check above takes its expected value
from the old unit text ("clamped to NUM_SCHED", units/sched.rst, now changed); from the register
map the expected read-back of a written NUM_SCHED + 8 is NUM_SCHED + 8 (0x28 on the bench).

The merged dispatch RAM is not the cause: a copy of this branch with only km_sch_walk's count
read-back put back to the clamped value (not committed) passes unit_tt_sched, unit_tt_sched_s1
and unit_tt_sched_s2.

The check was not edited. The seeded runs unit_tt_sched_s1 .. s11 run the same task; s1 was run
on this branch and fails the same way (4 count-clamp errors, no other), s2 .. s11 were not run.
