rtl/rx/km_ing_pkg.sv
rtl/rx/km_ing_vltab.sv
rtl/rx/km_ing_acc.sv
rtl/rx/km_ing_win.sv
rtl/rx/km_ing_pcf.sv
rtl/rx/km_vl_expiry.sv
rtl/rx/km_ing_check.sv
rtl/rx/km_ing_wr.sv
rtl/rx/km_ingress.sv
rtl/rx/km_red_vltab.sv
rtl/rx/km_redundancy.sv
