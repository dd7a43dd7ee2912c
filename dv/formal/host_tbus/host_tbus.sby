# km_host_tbus in km_host_ctl: one request at a time, own answer or timeout, no request before
# the clear after reset, port protocol (bench config). prove: owners that answer in time, early
# or never; prove_late: owners that may also answer after the timeout, within the tag's limit;
# cover: also past it, deep enough for the late answer after four timeouts.
[tasks]
prove
prove_late
cover

[options]
timeout 240
prove: mode prove
prove: depth 20
prove_late: mode prove
prove_late: depth 24
cover: mode cover
cover: depth 85
cover: vcd_sim on

[engines]
smtbmc bitwuzla

[script]
prove: read_slang -D FORMAL km_cfg_pkg_bench.sv km_pkg.sv km_host_pkg.sv km_host_tbus.sv km_host_ctl.sv km_host_tbus_fv.sv km_host_tbus_fv_top.sv --top km_host_tbus_fv_top
prove_late: read_slang -D FORMAL -D LATE_ANSWERS km_cfg_pkg_bench.sv km_pkg.sv km_host_pkg.sv km_host_tbus.sv km_host_ctl.sv km_host_tbus_fv.sv km_host_tbus_fv_top.sv --top km_host_tbus_fv_top
cover: read_slang -D FORMAL -D LATE_ANSWERS -D STALE_ANSWERS km_cfg_pkg_bench.sv km_pkg.sv km_host_pkg.sv km_host_tbus.sv km_host_ctl.sv km_host_tbus_fv.sv km_host_tbus_fv_top.sv --top km_host_tbus_fv_top
prep -top km_host_tbus_fv_top

[files]
rtl/cfg/km_cfg_pkg_bench.sv
rtl/km_pkg.sv
rtl/host/km_host_pkg.sv
rtl/host/km_host_tbus.sv
rtl/host/km_host_ctl.sv
dv/formal/host_tbus/km_host_tbus_fv.sv
dv/formal/host_tbus/km_host_tbus_fv_top.sv
