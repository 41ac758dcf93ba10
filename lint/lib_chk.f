rtl/chk/ptr_fifo_chk.sv
rtl/chk/ptr_ram_nr1w_chk.sv
rtl/chk/ptr_lib_bind.sv
