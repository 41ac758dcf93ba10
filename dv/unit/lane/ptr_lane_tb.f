rtl/ptr_pkg.sv
rtl/lib/ptr_csa.sv
rtl/lib/ptr_mul.sv
rtl/ptr_lane.sv
rtl/chk/ptr_lane_chk.sv
dv/unit/lane/ptr_lane_tb.sv
