// ============================================================================
// tracker_rtl.f : tracker and its checkers
// ============================================================================
+incdir+rtl/include
rtl/bhn_tracker_arb.v
rtl/bhn_tracker_arb2.v
rtl/bhn_tracker_pick.v
rtl/bhn_tracker_fifo.v
rtl/bhn_ram_1r1w.v
rtl/bhn_req_queue.v
rtl/bhn_age_matrix.v
rtl/bhn_grant_queue.v
rtl/bhn_ack_table.v
rtl/bhn_tracker_cam.v
rtl/bhn_tracker_entry.v
rtl/bhn_tracker_alloc.v
rtl/bhn_tracker_rsp.v
rtl/bhn_tracker_issue.v
rtl/bhn_tracker_send.v
rtl/bhn_tracker_retire.v
rtl/bhn_tracker.v
rtl/checkers/bhn_tracker_chk.sv
rtl/checkers/bhn_tracker_answer_chk.sv
rtl/checkers/bhn_tracker_alloc_chk.sv
rtl/checkers/bhn_req_queue_chk.sv
rtl/checkers/bhn_tracker_send_chk.sv
