rtl/lib/asap7/fakeram7_2048x39.sv
rtl/lib/asap7/fakeram7_256x256.sv
rtl/lib/asap7/fakeram7_256x32.sv
rtl/lib/asap7/fakeram7_128x64.sv
rtl/lib/ptr_rst_sync.sv
rtl/lib/ptr_sync.sv
rtl/lib/ptr_pipe.sv
rtl/lib/ptr_mul.sv
rtl/lib/ptr_ram_1p.sv
dv/unit/lib/ptr_lib_tb.sv
rtl/lib/ptr_csa.sv
