# Oversize receive frames of 1,519 to 2,048 bytes: RX, OVERSIZE and RX_OCTETS in full (at most
# 2,047 a frame) against the model; case from dv/tests/gen/gen_rx_oversize.py.
TESTS += tb_rx_oversize

run_tb_rx_oversize:
	$(call tb_run,tb_rx_oversize,$(TB_BENCH),rx_oversize.txt,+seed=91)
