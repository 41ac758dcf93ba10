rtl/cfg/large/ptr_cfg_pkg.sv
rtl/ptr_pkg.sv
rtl/ptr_slot_pkg.sv
rtl/ptr_slot_store_pkg.sv
rtl/lib/ptr_rst_sync.sv
rtl/lib/ptr_sync.sv
rtl/lib/ptr_fifo.sv
rtl/lib/ptr_pipe.sv
rtl/lib/ptr_mul.sv
rtl/lib/ptr_ram_1p.sv
rtl/lib/ptr_ram_nr1w.sv
rtl/lib/ptr_ram_1r1w.sv
rtl/lib/ptr_ram_rf.sv
rtl/ptr_ing.sv
rtl/ptr_ref.sv
rtl/ptr_lane.sv
rtl/ptr_mdp.sv
rtl/ptr_fence.sv
rtl/ptr_acct.sv
rtl/ptr_dec.sv
rtl/ptr_csr_update.sv
rtl/ptr_csr_peek.sv
rtl/ptr_csr_axi.sv
rtl/ptr_csr.sv
rtl/ptr_kill.sv
rtl/ptr_thr.sv
rtl/ptr_top.sv
rtl/ptr_dec_buf.sv
rtl/ptr_dec_ntc.sv
rtl/ptr_aud.sv
rtl/ptr_ord_pkg.sv
rtl/ptr_ord_bank.sv
rtl/ptr_ord_report.sv
rtl/ptr_ord.sv
rtl/ptr_xrp.sv
rtl/lib/ptr_csa.sv
rtl/ptr_slot_relate.sv
rtl/ptr_slot_quantity.sv
rtl/ptr_slot_bank.sv
rtl/ptr_slot_account.sv
rtl/ptr_slot_lookup.sv
rtl/ptr_slot_report.sv
rtl/ptr_slot_resolve.sv
rtl/ptr_slot_write.sv
rtl/ptr_slot_peek.sv
rtl/ptr_slot.sv
rtl/ptr_acct_loop.sv
rtl/ptr_slot_undo.sv
rtl/ptr_slot_queue_entry.sv
rtl/ptr_slot_queue_drain.sv
rtl/ptr_slot_queue.sv
rtl/ptr_slot_store_read.sv
rtl/ptr_slot_store.sv
rtl/ptr_slot_return.sv
