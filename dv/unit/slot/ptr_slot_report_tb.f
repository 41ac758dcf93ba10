rtl/ptr_pkg.sv
rtl/ptr_slot_pkg.sv
rtl/lib/ptr_pipe.sv
rtl/lib/ptr_csa.sv
rtl/lib/ptr_mul.sv
rtl/ptr_slot_report.sv
rtl/chk/ptr_slot_report_chk.sv
dv/unit/slot/ptr_slot_report_tb.sv
