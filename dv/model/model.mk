# Reference-model self-test (C known cases over DPI, no RTL), and tshark decoding its pcap.
MODEL_C := dv/model/kmm_es.c dv/model/kmm_pcf.c dv/model/kmm_net.c dv/model/kmm_line.c dv/model/kmm_pool.c \
  dv/model/kmm_selftest.c \
  dv/tb/km_tb_pcap.c

TESTS += model_selftest

run_model_selftest:
	VTEST_PCAP_ARGS=--nonempty dv/scripts/vtest.sh model_selftest kmm_selftest_tb \
	  dv/model/kmm_selftest_tb.sv $(MODEL_C) -CFLAGS -I$(CURDIR)/dv/model -LDFLAGS -lz -- \
	  +pcap=build/model_selftest/model_ch0_tx.pcap
