// ============================================================================
// sim.f : RTL, macro models and bound checkers
// ============================================================================
-f rtl/bhn.f
rtl/macros/fakeram7_256x256.v
rtl/macros/fakeram7_256x32.v
rtl/macros/fakeregfile_128x64.v
rtl/macros/fakeregfile_32x46.v
rtl/macros/fakeregfile_64x64.v
rtl/checkers/bhn_conflict_arb_chk.sv
rtl/checkers/bhn_dir_pipe_chk.sv
rtl/checkers/bhn_dir_ecc_chk.sv
rtl/checkers/bhn_dma_port_chk.sv
rtl/checkers/bhn_egress_chk.sv
rtl/checkers/bhn_fifo_chk.sv
rtl/checkers/bhn_ingress_chk.sv
rtl/checkers/bhn_maint_chk.sv
rtl/checkers/bhn_patrol_chk.sv
rtl/checkers/bhn_mem_port_chk.sv
rtl/checkers/bhn_regs_chk.sv
rtl/checkers/bhn_scrubber_chk.sv
rtl/checkers/bhn_secded_chk.sv
rtl/checkers/bhn_sharer_chk.sv
rtl/checkers/bhn_snoop_chk.sv
rtl/checkers/bhn_top_chk.sv
rtl/checkers/bhn_req_queue_chk.sv
rtl/checkers/bhn_tracker_chk.sv
rtl/checkers/bhn_tracker_answer_chk.sv
rtl/checkers/bhn_tracker_line_chk.sv
rtl/checkers/bhn_tracker_alloc_chk.sv
rtl/checkers/bhn_tracker_send_chk.sv
rtl/checkers/bhn_tx_engine_chk.sv
rtl/checkers/bhn_tx_record_chk.sv
rtl/checkers/bhn_xfer_chk.sv
rtl/checkers/bhn_xfer_lineop_chk.sv
