rtl/ptr_pkg.sv
rtl/ptr_slot_pkg.sv
rtl/ptr_slot_store_pkg.sv
rtl/lib/asap7/fakeram7_2048x39.sv
rtl/lib/asap7/fakeram7_256x256.sv
rtl/lib/asap7/fakeram7_256x32.sv
rtl/lib/asap7/fakeram7_128x64.sv
rtl/lib/ptr_ram_1p.sv
rtl/ptr_slot_bank.sv
rtl/ptr_slot_queue_entry.sv
rtl/ptr_slot_queue_drain.sv
rtl/ptr_slot_queue.sv
rtl/ptr_slot_store_read.sv
rtl/ptr_slot_store.sv
rtl/chk/ptr_slot_bank_chk.sv
rtl/chk/ptr_slot_queue_chk.sv
rtl/chk/ptr_slot_queue_drain_chk.sv
rtl/chk/ptr_slot_store_chk.sv
dv/unit/slot/ptr_slot_store_tb.sv
