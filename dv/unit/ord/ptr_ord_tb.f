rtl/ptr_pkg.sv
rtl/ptr_slot_pkg.sv
rtl/lib/asap7/fakeram7_128x64.sv
rtl/lib/asap7/fakeram7_2048x39.sv
rtl/lib/asap7/fakeram7_256x256.sv
rtl/lib/asap7/fakeram7_256x32.sv
rtl/lib/ptr_ram_1p.sv
rtl/lib/ptr_csa.sv
rtl/lib/ptr_mul.sv
rtl/ptr_ord_pkg.sv
rtl/ptr_ord_bank.sv
rtl/ptr_ord_report.sv
rtl/ptr_ord.sv
rtl/chk/ptr_ord_bank_chk.sv
rtl/chk/ptr_ord_chk.sv
dv/unit/ord/ptr_ord_tb.sv
