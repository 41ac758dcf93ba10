rtl/ptr_pkg.sv
rtl/ptr_slot_pkg.sv
rtl/lib/ptr_pipe.sv
rtl/ptr_xrp.sv
dv/unit/xrp/ptr_xrp_tb.sv
