rtl/prim/km_ram_1p_chk.sv
rtl/prim/km_ram_1r1w_chk.sv
rtl/prim/km_fifo_sync_chk.sv
rtl/prim/km_async_fifo_chk.sv
rtl/prim/km_crc32_64_chk.sv
rtl/prim/km_ram_1p_asap7_chk.sv
rtl/prim/km_ram_1r1w_asap7_chk.sv
