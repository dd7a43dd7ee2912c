rtl/host/km_host_pkg.sv
rtl/host/km_host_skid.sv
rtl/host/km_host_tbus.sv
rtl/host/km_host_irq.sv
rtl/host/km_host_regs.sv
rtl/host/km_host_imgchk.sv
rtl/host/km_host_commit_seq.sv
rtl/host/km_host_commit.sv
rtl/host/km_host_ctl.sv
rtl/host/km_host_wb.sv
rtl/host/km_host_if.sv
