rtl/prim/km_ram_map_pkg.sv
rtl/prim/km_sync_2ff.sv
rtl/prim/km_sync_gray.sv
rtl/prim/km_rst_sync.sv
rtl/prim/km_ram_1p_asap7.sv
rtl/prim/km_ram_1p.sv
rtl/prim/km_ram_1r1w_asap7.sv
rtl/prim/km_ram_1r1w.sv
rtl/prim/km_fifo_sync.sv
rtl/prim/km_async_fifo.sv
rtl/prim/km_crc32_64.sv
