rtl/ptr_pkg.sv
rtl/ptr_slot_pkg.sv
rtl/lib/asap7/fakeram7_2048x39.sv
rtl/lib/asap7/fakeram7_256x256.sv
rtl/lib/asap7/fakeram7_256x32.sv
rtl/lib/asap7/fakeram7_128x64.sv
rtl/lib/ptr_ram_1p.sv
rtl/lib/ptr_ram_nr1w.sv
rtl/ptr_slot_undo.sv
rtl/chk/ptr_slot_undo_chk.sv
dv/unit/slot/ptr_slot_undo_tb.sv
