rtl/ptr_pkg.sv
rtl/lib/asap7/fakeram7_128x64.sv
rtl/lib/asap7/fakeram7_2048x39.sv
rtl/lib/asap7/fakeram7_256x256.sv
rtl/lib/asap7/fakeram7_256x32.sv
rtl/lib/ptr_ram_1p.sv
rtl/lib/ptr_ram_1r1w.sv
rtl/lib/ptr_csa.sv
rtl/ptr_thr.sv
rtl/chk/ptr_thr_chk.sv
dv/unit/thr/ptr_thr_tb.sv
