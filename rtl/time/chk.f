rtl/time/km_sync_engine_chk.sv
rtl/time/km_sync_proto_chk.sv
rtl/time/km_sync_tx_chk.sv
rtl/time/km_time_base_chk.sv
