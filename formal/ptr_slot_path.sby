# Slot records of the resolve and write stages against serial evaluation,
# bounded model check from reset through the store, resolve and write stages.
# Init takes the two cycles after reset and a beat writes five cycles after
# its read. Depth 9 with one lane judges at the write stage the beat that
# read three cycles after reset, after two cycles of lane writes, and depth 8
# with two lanes the beat that read two cycles after reset, after one. The
# limit is twice that of the other files because the front end of the
# two-lane model alone took 15 minutes of wall time on a loaded machine,
# against about 2.5 minutes of process time for the whole task.
[tasks]
one
two

[options]
mode bmc
# Depth 10 no longer ends within the limit since the resolve stage takes all
# four ways of the row: its last step ran 10 minutes in the solver unsolved.
one: depth 9
two: depth 8
multiclock off
timeout 1800

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D NARROW --top ptr_slot_path_fv ptr_cfg_pkg.sv ptr_pkg.sv ptr_slot_pkg.sv ptr_slot_store_pkg.sv ptr_ram_1p.sv ptr_slot_bank.sv ptr_slot_queue_entry.sv ptr_slot_queue_drain.sv ptr_slot_queue.sv ptr_slot_store_read.sv ptr_slot_store.sv ptr_slot_relate.sv ptr_slot_quantity.sv ptr_slot_resolve.sv ptr_slot_write.sv ptr_slot_path_chk.sv ptr_slot_path_fv.sv
prep -top ptr_slot_path_fv

[files]
one: cfg_slot/ptr_cfg_pkg.sv
two: cfg_slot_two/ptr_cfg_pkg.sv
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
../rtl/ptr_slot_relate.sv
../rtl/ptr_slot_quantity.sv
../rtl/ptr_slot_resolve.sv
../rtl/ptr_slot_write.sv
../rtl/chk/ptr_slot_path_chk.sv
ptr_slot_path_fv.sv
