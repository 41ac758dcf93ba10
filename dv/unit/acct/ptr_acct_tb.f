rtl/ptr_pkg.sv
rtl/lib/asap7/fakeram7_128x64.sv
rtl/lib/asap7/fakeram7_2048x39.sv
rtl/lib/asap7/fakeram7_256x256.sv
rtl/lib/asap7/fakeram7_256x32.sv
rtl/lib/ptr_ram_1p.sv
rtl/ptr_fence.sv
rtl/ptr_acct.sv
rtl/chk/ptr_fence_chk.sv
rtl/chk/ptr_acct_chk.sv
dv/unit/acct/ptr_acct_tb.sv
