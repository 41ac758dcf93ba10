rtl/ptr_pkg.sv
rtl/lib/asap7/fakeram7_2048x39.sv
rtl/lib/asap7/fakeram7_256x256.sv
rtl/lib/asap7/fakeram7_256x32.sv
rtl/lib/asap7/fakeram7_128x64.sv
rtl/lib/ptr_ram_1p.sv
rtl/ptr_dec_buf.sv
rtl/ptr_dec_ntc.sv
rtl/ptr_dec.sv
dv/unit/dec/ptr_dec_tb.sv
rtl/chk/ptr_dec_buf_chk.sv
rtl/chk/ptr_dec_chk.sv
