# Unit benches that kill mutants of dv/mutants/mutants.tsv without the top-level bench. Not in
# TESTS: make mutants runs each on the unmutated copy, so CI runs them once, there.
run_unit_host_regs:
	dv/scripts/vtest.sh unit_host_regs tb_host_regs --timescale 1ns/1ps rtl/cfg/km_cfg_pkg_bench.sv \
	  rtl/km_pkg.sv rtl/host/km_host_pkg.sv rtl/host/km_host_regs.sv rtl/host/km_host_regs_chk.sv \
	  dv/unit/mutants/tb_host_regs.sv -- +seed=1

run_unit_stats_port:
	dv/scripts/vtest.sh unit_stats_port tb_stats_port --timescale 1ns/1ps rtl/cfg/km_cfg_pkg_bench.sv \
	  rtl/km_pkg.sv rtl/host/km_host_pkg.sv -f rtl/prim/files.f -f rtl/prim/chk.f \
	  rtl/stats/km_stats_port.sv rtl/stats/km_stats_port_chk.sv dv/unit/mutants/tb_stats_port.sv \
	  -- +seed=2

run_unit_phy_tx_gearbox:
	dv/scripts/vtest.sh unit_phy_tx_gearbox tb_phy_tx_gearbox --timescale 1ns/1ps \
	  rtl/cfg/km_cfg_pkg_bench.sv rtl/km_pkg.sv rtl/phy/km_phy_pkg.sv rtl/phy/km_phy_tx_gearbox.sv \
	  rtl/phy/km_phy_tx_gearbox_chk.sv dv/unit/mutants/tb_phy_tx_gearbox.sv -- +seed=3

# km_phy_xgmii_tx only for the shared checker's bind
run_unit_phy_byte_tx:
	dv/scripts/vtest.sh unit_phy_byte_tx tb_phy_byte_tx --timescale 1ns/1ps \
	  rtl/cfg/km_cfg_pkg_bench.sv rtl/km_pkg.sv rtl/phy/km_phy_pkg.sv rtl/prim/km_sync_2ff.sv \
	  rtl/prim/km_sync_gray.sv rtl/prim/km_rst_sync.sv rtl/phy/km_phy_xgmii_tx.sv \
	  rtl/phy/km_phy_byte_tx.sv rtl/phy/km_phy_tx_chk.sv dv/unit/mutants/tb_phy_byte_tx.sv \
	  -- +seed=4

run_unit_phy_rx_mux:
	dv/scripts/vtest.sh unit_phy_rx_mux tb_phy_rx_mux --timescale 1ns/1ps rtl/cfg/km_cfg_pkg_bench.sv \
	  rtl/km_pkg.sv rtl/phy/km_phy_pkg.sv rtl/phy/km_phy_rx_mux.sv rtl/phy/km_phy_rx_mux_chk.sv \
	  dv/unit/mutants/tb_phy_rx_mux.sv -- +seed=5

run_unit_ing_vltab:
	dv/scripts/vtest.sh unit_ing_vltab tb_ing_vltab --timescale 1ns/1ps rtl/cfg/km_cfg_pkg_bench.sv \
	  rtl/km_pkg.sv -f rtl/prim/files.f -f rtl/prim/chk.f rtl/rx/km_ing_vltab.sv \
	  rtl/rx/km_ing_vltab_chk.sv dv/unit/mutants/tb_ing_vltab.sv -- +seed=6

# the commit controller with its image checker and sequencer; zlib CRC through the CRC bench's
# reference
run_unit_host_commit:
	dv/scripts/vtest.sh unit_host_commit tb_host_commit --timescale 1ns/1ps \
	  rtl/cfg/km_cfg_pkg_bench.sv rtl/km_pkg.sv -f rtl/prim/files.f -f rtl/prim/chk.f \
	  rtl/buf/km_buf_pkg.sv rtl/host/km_host_pkg.sv rtl/host/km_host_imgchk.sv \
	  rtl/host/km_host_commit_seq.sv rtl/host/km_host_commit.sv rtl/host/km_host_commit_chk.sv \
	  dv/unit/mutants/tb_host_commit.sv dv/unit/crc32/crc32_ref.cpp -LDFLAGS -lz -- +seed=7
