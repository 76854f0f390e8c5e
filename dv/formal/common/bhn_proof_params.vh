// ============================================================================
// bhn_proof_params.vh : parameter list of a proof top
// ============================================================================
    parameter NUM_CORES   = 4,
    parameter SETS        = 2,
    parameter WAYS        = 2,
    parameter SHARER_FMT  = 0,
    parameter TRACKERS    = 4,
    parameter RQ_ENTRIES  = 2,
    parameter EVB_ENTRIES = 2,
    parameter WBB_LINES   = 2,
    parameter WOT_ENTRIES = 2,
    parameter ACK_ENTRIES = 2,
    parameter EVQ_ENTRIES = 2,
    parameter DIR_BANKS   = 1,
    parameter DMA_ENTRIES = 2
