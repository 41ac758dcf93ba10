rtl/ptr_pkg.sv
rtl/lib/asap7/fakeregfile_128x64.sv
rtl/lib/ptr_ram_rf.sv
rtl/ptr_mdp.sv
rtl/chk/ptr_mdp_chk.sv
dv/unit/mdp/ptr_mdp_tb.sv
