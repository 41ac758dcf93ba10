rtl/lib/ptr_rst_sync.sv
rtl/lib/ptr_sync.sv
rtl/lib/ptr_fifo.sv
rtl/lib/ptr_pipe.sv
rtl/lib/ptr_mul.sv
rtl/lib/ptr_ram_1p.sv
rtl/lib/ptr_ram_nr1w.sv
rtl/lib/ptr_ram_1r1w.sv
rtl/lib/ptr_ram_rf.sv
rtl/lib/ptr_csa.sv
