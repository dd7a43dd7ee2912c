rtl/stats/km_stats_evq_chk.sv
rtl/stats/km_stats_vl_chk.sv
rtl/stats/km_stats_port_chk.sv
rtl/stats/km_stats_chk.sv
