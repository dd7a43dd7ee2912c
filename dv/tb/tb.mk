# Top-level tests: km_tb_top against the C reference model (dv/model), bench configuration
# unless named flight; stimulus from dv/tests/cases.
TB_SV := dv/tb/km_tb_dpi_pkg.sv dv/tb/km_tb_clk.sv dv/tb/km_tb_xgmii.sv dv/tb/km_tb_gmii.sv \
  dv/tb/km_tb_mii.sv dv/tb/km_tb_wb.sv dv/tb/km_tb_avst_src.sv dv/tb/km_tb_avst_sink.sv \
  dv/tb/km_tb_tbus_mon.sv dv/tb/km_tb_preempt_mon.sv dv/tb/km_tb_top.sv
TB_C := dv/tb/km_tb.c dv/tb/km_tb_case.c dv/tb/km_tb_prog.c dv/tb/km_tb_sb.c dv/tb/km_tb_pcap.c \
  dv/tb/km_tb_txchk.c dv/tb/km_tb_commit.c dv/tb/km_tb_pcfchk.c dv/tb/km_tb_order.c \
  dv/tb/km_tb_phy.c dv/tb/km_tb_sync.c dv/tb/km_tb_stats.c dv/tb/km_tb_diag.c \
  dv/tb/km_tb_cmtload.c dv/tb/km_tb_early.c dv/tb/km_tb_syncchk.c dv/tb/km_tb_line.c \
  dv/tb/km_tb_image.c dv/tb/km_tb_vlpoll.c dv/tb/km_tb_chen.c dv/tb/km_tb_preempt.c \
  dv/model/kmm_es.c dv/model/kmm_pcf.c dv/model/kmm_net.c dv/model/kmm_line.c dv/model/kmm_pool.c
# the time base's broadcast in km_top, probed for the block's local time
TB_TIME_PATH ?= u_dut.time_all_time
TB_FLAGS := -CFLAGS -I$(CURDIR)/dv/model -CFLAGS -I$(CURDIR)/include -LDFLAGS -lz \
  +define+KM_TB_TIME_PATH=$(TB_TIME_PATH)
TB_BENCH := -f rtl/km_bench.f -f rtl/km_chk.f $(TB_SV) $(TB_C) $(TB_FLAGS)
TB_FLIGHT := -f rtl/km_flight.f -f rtl/km_chk.f $(TB_SV) $(TB_C) $(TB_FLAGS)
TB_CASES := dv/tests/cases

# $(1) test, $(2) sources, $(3) case file, $(4) extra plusargs; one shared build per configuration
tb_run = VTEST_OBJ=$(or $(TB_OBJ),build/tb_obj_$(if $(findstring km_flight,$(2)),flight,bench)) \
  dv/scripts/vtest.sh $(1) km_tb_top $(2) -- +test=$(1) +outdir=build/$(1) \
  +case=$(TB_CASES)/$(3) $(4)

TESTS += tb_be_loop tb_be_reset tb_rx_vl tb_tx_tt_10g tb_tx_tt_1g tb_tx_tt_100m tb_sync_sc tb_flight_smoke tb_pcap
TESTS += tb_reg_reset

run_tb_be_loop:
	$(call tb_run,tb_be_loop,$(TB_BENCH),be_loop.txt,+seed=11)

# every register's reset value from the register map, and TIME_HI, read before programming
run_tb_reg_reset:
	$(call tb_run,tb_reg_reset,$(TB_BENCH),reg_reset.txt,+seed=21)

run_tb_be_reset:
	$(call tb_run,tb_be_reset,$(TB_BENCH),be_reset.txt,+seed=18)

run_tb_rx_vl:
	$(call tb_run,tb_rx_vl,$(TB_BENCH),rx_vl.txt,+seed=12)

run_tb_tx_tt_10g:
	$(call tb_run,tb_tx_tt_10g,$(TB_BENCH),tx_tt_10g.txt,+seed=13 +measure=tt_sof_error_xgmii +measure_rate=0)

run_tb_tx_tt_1g:
	$(call tb_run,tb_tx_tt_1g,$(TB_BENCH),tx_tt_1g.txt,+seed=14 +measure=tt_sof_error_gmii +measure_rate=1)

run_tb_tx_tt_100m:
	$(call tb_run,tb_tx_tt_100m,$(TB_BENCH),tx_tt_100m.txt,+seed=15 +measure=tt_sof_error_mii +measure_rate=2)

run_tb_sync_sc:
	$(call tb_run,tb_sync_sc,$(TB_BENCH),sync_sc.txt,+seed=19 +ppm0=100)

run_tb_flight_smoke:
	$(call tb_run,tb_flight_smoke,$(TB_FLIGHT),flight_smoke.txt,+seed=16)

# mixed traffic on every rate; vtest.sh decodes the pcap files, each of which must hold frames
run_tb_pcap:
	VTEST_PCAP_ARGS=--nonempty $(call tb_run,tb_pcap,$(TB_BENCH),pcap_mix.txt,+seed=17)
