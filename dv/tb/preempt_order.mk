# An RC or BE frame cut by a PREEMPT dispatch goes out again before the frame behind it; case from
# dv/tests/gen/gen_preempt.py.
TESTS += tb_preempt_order

run_tb_preempt_order:
	$(call tb_run,tb_preempt_order,$(TB_BENCH),preempt_order.txt,+seed=91)
