rtl/ptr_pkg.sv
rtl/ptr_kill.sv
dv/unit/kill/ptr_kill_tb.sv
