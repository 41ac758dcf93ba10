rtl/ptr_pkg.sv
rtl/ptr_ing.sv
rtl/chk/ptr_ing_chk.sv
dv/unit/ing/ptr_ing_tb.sv
