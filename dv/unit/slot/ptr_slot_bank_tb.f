rtl/lib/asap7/fakeram7_2048x39.sv
rtl/lib/asap7/fakeram7_256x256.sv
rtl/lib/asap7/fakeram7_256x32.sv
rtl/lib/asap7/fakeram7_128x64.sv
rtl/lib/ptr_ram_1p.sv
rtl/ptr_slot_bank.sv
rtl/chk/ptr_slot_bank_chk.sv
dv/unit/slot/ptr_slot_bank_tb.sv
