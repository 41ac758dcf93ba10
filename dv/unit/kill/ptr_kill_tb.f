rtl/ptr_pkg.sv
rtl/ptr_kill.sv
rtl/chk/ptr_kill_chk.sv
dv/unit/kill/ptr_kill_tb.sv
