rtl/ptr_pkg.sv
rtl/lib/asap7/fakeram7_128x64.sv
rtl/lib/asap7/fakeram7_2048x39.sv
rtl/lib/asap7/fakeram7_256x256.sv
rtl/lib/asap7/fakeram7_256x32.sv
rtl/lib/ptr_ram_1p.sv
rtl/ptr_ref.sv
rtl/chk/ptr_ref_chk.sv
dv/unit/ref/ptr_ref_tb.sv
