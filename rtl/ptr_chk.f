rtl/chk/ptr_fifo_chk.sv
rtl/chk/ptr_ram_nr1w_chk.sv
rtl/chk/ptr_lib_bind.sv
rtl/chk/ptr_lane_chk.sv
rtl/chk/ptr_csr_chk.sv
rtl/chk/ptr_csr_axi_chk.sv
rtl/chk/ptr_acct_chk.sv
rtl/chk/ptr_ing_chk.sv
rtl/chk/ptr_ref_chk.sv
rtl/chk/ptr_dec_buf_chk.sv
rtl/chk/ptr_dec_chk.sv
rtl/chk/ptr_top_chk.sv
rtl/chk/ptr_ord_bank_chk.sv
rtl/chk/ptr_ord_chk.sv
rtl/chk/ptr_xrp_chk.sv
rtl/chk/ptr_fence_chk.sv
rtl/chk/ptr_slot_bank_chk.sv
rtl/chk/ptr_slot_queue_chk.sv
rtl/chk/ptr_slot_queue_drain_chk.sv
rtl/chk/ptr_slot_store_chk.sv
rtl/chk/ptr_acct_loop_chk.sv
rtl/chk/ptr_slot_undo_chk.sv
rtl/chk/ptr_slot_return_chk.sv
rtl/chk/ptr_slot_account_chk.sv
rtl/chk/ptr_slot_report_chk.sv
rtl/chk/ptr_slot_peek_chk.sv
rtl/chk/ptr_kill_chk.sv
rtl/chk/ptr_thr_chk.sv
rtl/chk/ptr_aud_chk.sv
rtl/chk/ptr_slot_forward_chk.sv
rtl/chk/ptr_slot_path_chk.sv
rtl/chk/ptr_mdp_chk.sv
