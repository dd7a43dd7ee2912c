rtl/rx/km_ing_check_chk.sv
rtl/rx/km_ing_vltab_chk.sv
rtl/rx/km_ingress_chk.sv
rtl/rx/km_redundancy_chk.sv
rtl/rx/km_vl_expiry_chk.sv
