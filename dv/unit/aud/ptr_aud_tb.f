rtl/ptr_pkg.sv
rtl/lib/asap7/fakeram7_2048x39.sv
rtl/lib/asap7/fakeram7_256x256.sv
rtl/lib/asap7/fakeram7_256x32.sv
rtl/lib/asap7/fakeram7_128x64.sv
rtl/lib/ptr_ram_1p.sv
rtl/lib/ptr_ram_nr1w.sv
rtl/lib/ptr_fifo.sv
rtl/ptr_aud.sv
rtl/chk/ptr_fifo_chk.sv
rtl/chk/ptr_ram_nr1w_chk.sv
rtl/chk/ptr_lib_bind.sv
rtl/chk/ptr_aud_chk.sv
dv/unit/aud/ptr_aud_tb.sv
