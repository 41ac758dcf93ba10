rtl/ptr_pkg.sv
rtl/ptr_slot_pkg.sv
rtl/ptr_csr_update.sv
rtl/ptr_csr_peek.sv
rtl/ptr_csr_axi.sv
rtl/ptr_csr.sv
rtl/chk/ptr_csr_chk.sv
rtl/chk/ptr_csr_axi_chk.sv
dv/unit/csr/ptr_csr_tb.sv
