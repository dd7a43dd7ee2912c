rtl/time/km_sync_pkg.sv
rtl/time/km_sync_pcf_rx.sv
rtl/time/km_sync_perm.sv
rtl/time/km_sync_eval.sv
rtl/time/km_sync_log.sv
rtl/time/km_sync_tx.sv
rtl/time/km_sync_select.sv
rtl/time/km_sync_rate.sv
rtl/time/km_sync_cfg.sv
rtl/time/km_sync_integ.sv
rtl/time/km_sync_proto.sv
rtl/time/km_sync_engine.sv
rtl/time/km_time_slew.sv
rtl/time/km_time_host_add.sv
rtl/time/km_time_base.sv
