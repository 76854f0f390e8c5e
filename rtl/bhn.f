// ============================================================================
// bhn.f : synthesizable RTL of the slice
// ============================================================================
+incdir+rtl/include
rtl/bhn_ack_table.v
rtl/bhn_age_matrix.v
rtl/bhn_dir_ways.v
rtl/bhn_dir_vectors.v
rtl/bhn_dir_resolve.v
rtl/bhn_conflict_arb.v
rtl/bhn_dir_decide.v
rtl/bhn_secded.v
rtl/bhn_dir_ecc.v
rtl/bhn_dir_pipe.v
rtl/bhn_dir_victim.v
rtl/bhn_dma_check.v
rtl/bhn_dma_table.v
rtl/bhn_dma_resp.v
rtl/bhn_dma_port.v
rtl/bhn_egress.v
rtl/bhn_evict_buffer.v
rtl/bhn_evict_queue.v
rtl/bhn_fifo.v
rtl/bhn_grant_queue.v
rtl/bhn_ingress.v
rtl/bhn_patrol.v
rtl/bhn_maint.v
rtl/bhn_mem_read.v
rtl/bhn_mem_write.v
rtl/bhn_mem_port.v
rtl/bhn_plru.v
rtl/bhn_popcount.v
rtl/bhn_ram_1r1w.v
rtl/bhn_req_queue.v
rtl/bhn_ram_sp.v
rtl/bhn_regs.v
rtl/bhn_scrubber.v
rtl/bhn_sharer_dec.v
rtl/bhn_sharer_enc.v
rtl/bhn_snoop.v
rtl/bhn_spec_set_map.v
rtl/bhn_tracker.v
rtl/bhn_tracker_alloc.v
rtl/bhn_tracker_arb.v
rtl/bhn_tracker_arb2.v
rtl/bhn_tracker_pick.v
rtl/bhn_tracker_cam.v
rtl/bhn_tracker_entry.v
rtl/bhn_tracker_fifo.v
rtl/bhn_tracker_issue.v
rtl/bhn_tracker_retire.v
rtl/bhn_tracker_rsp.v
rtl/bhn_tracker_send.v
rtl/bhn_tx_record.v
rtl/bhn_tx_table.v
rtl/bhn_tx_rsp.v
rtl/bhn_tx_abort.v
rtl/bhn_tx_engine.v
rtl/bhn_wb_buffer.v
rtl/bhn_write_order.v
rtl/bhn_atomic_alu.v
rtl/bhn_xfer_lineop.v
rtl/bhn_xfer.v
rtl/bhn_top.v
