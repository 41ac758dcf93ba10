rtl/ptr_pkg.sv
rtl/ptr_slot_pkg.sv
rtl/ptr_slot_relate.sv
rtl/ptr_slot_quantity.sv
rtl/lib/ptr_csa.sv
rtl/ptr_acct_loop.sv
rtl/chk/ptr_acct_loop_chk.sv
dv/unit/acct_loop/ptr_acct_loop_tb.sv
