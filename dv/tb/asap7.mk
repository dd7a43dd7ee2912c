# Top-level tests through the tape-out RAM path: the bench built with KM_ASAP7_MACROS on the
# macro models of dv/macro, their outputs random after a cycle without a read; one own build.
TB_BENCH_ASAP7 = +define+KM_ASAP7_MACROS -f dv/macro/files.f $(TB_BENCH)
TB_ASAP7_OBJ := build/tb_obj_bench_asap7
TB_ASAP7_RUN := +km_macro_random

# BE through the packet buffer, descriptor, queue-link and counter macros; TT, RC and BE out with
# the RC descriptor macros; TT and RC in through the redundancy state macros
TESTS += tb_be_loop_asap7 tb_tx_pause_asap7 tb_rx_vl_asap7

run_tb_be_loop_asap7 run_tb_tx_pause_asap7 run_tb_rx_vl_asap7: TB_OBJ := $(TB_ASAP7_OBJ)

run_tb_be_loop_asap7:
	$(call tb_run,tb_be_loop_asap7,$(TB_BENCH_ASAP7),be_loop.txt,+seed=11 $(TB_ASAP7_RUN))

run_tb_tx_pause_asap7:
	$(call tb_run,tb_tx_pause_asap7,$(TB_BENCH_ASAP7),tx_pause.txt,+seed=43 $(TB_ASAP7_RUN))

run_tb_rx_vl_asap7:
	$(call tb_run,tb_rx_vl_asap7,$(TB_BENCH_ASAP7),rx_vl.txt,+seed=12 $(TB_ASAP7_RUN))
