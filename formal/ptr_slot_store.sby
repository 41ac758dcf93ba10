# Slot table reads against serial evaluation of its writes, bounded model
# check from reset with one lane, as in the small build, and 16 slots. Init
# takes the two cycles after reset, so depth 6 leaves two cycles of writes
# and merges before the last read checked, which reads them through the pool.
[tasks]
one

[options]
mode bmc
depth 6
multiclock off
timeout 900

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D NARROW --top ptr_slot_store_fv ptr_cfg_pkg.sv ptr_pkg.sv ptr_slot_pkg.sv ptr_slot_store_pkg.sv ptr_ram_1p.sv ptr_slot_bank.sv ptr_slot_queue_entry.sv ptr_slot_queue_drain.sv ptr_slot_queue.sv ptr_slot_store_read.sv ptr_slot_store.sv ptr_slot_forward_chk.sv ptr_slot_store_fv.sv
prep -top ptr_slot_store_fv

[files]
cfg_slot/ptr_cfg_pkg.sv
../rtl/ptr_pkg.sv
../rtl/ptr_slot_pkg.sv
../rtl/ptr_slot_store_pkg.sv
../rtl/lib/ptr_ram_1p.sv
../rtl/ptr_slot_bank.sv
../rtl/ptr_slot_queue_entry.sv
../rtl/ptr_slot_queue_drain.sv
../rtl/ptr_slot_queue.sv
../rtl/ptr_slot_store_read.sv
../rtl/ptr_slot_store.sv
../rtl/chk/ptr_slot_forward_chk.sv
ptr_slot_store_fv.sv
