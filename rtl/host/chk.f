rtl/host/km_host_skid_chk.sv
rtl/host/km_host_tbus_chk.sv
rtl/host/km_host_irq_chk.sv
rtl/host/km_host_regs_chk.sv
rtl/host/km_host_wb_chk.sv
rtl/host/km_host_commit_chk.sv
rtl/host/km_host_ctl_chk.sv
rtl/host/km_host_if_chk.sv
