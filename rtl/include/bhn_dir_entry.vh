// ============================================================================
// bhn_dir_entry.vh : directory entry fields, states and encoder operations
// ============================================================================
// Included inside a module body, where NUM_CORES and TAG_W are in scope.
// Not every includer reads every name.
/* verilator lint_off UNUSEDPARAM */

// ----------------------------------------------------------------------------
// Directory state
// ----------------------------------------------------------------------------
localparam ENTRY_STATE_W = 2;
localparam [ENTRY_STATE_W-1:0] DS_I = 2'd0;
localparam [ENTRY_STATE_W-1:0] DS_S = 2'd1;
localparam [ENTRY_STATE_W-1:0] DS_E = 2'd2;
localparam [ENTRY_STATE_W-1:0] DS_POISON = 2'd3;

// ----------------------------------------------------------------------------
// Sharer encoder operations
// ----------------------------------------------------------------------------
localparam [2:0] ENC_KEEP = 3'd0;
localparam [2:0] ENC_OWNER = 3'd1;
localparam [2:0] ENC_ADD = 3'd2;
localparam [2:0] ENC_REMOVE = 3'd3;
localparam [2:0] ENC_CLEAR = 3'd4;
localparam [2:0] ENC_MARK = 3'd5;

// ----------------------------------------------------------------------------
// Geometry
// ----------------------------------------------------------------------------
localparam ENTRY_CORE_W = $clog2(NUM_CORES);
localparam ENTRY_PTR_W = 6;
localparam ENTRY_PTRS = 3;
localparam ENTRY_GROUPS = 16;
localparam ENTRY_GROUP_SIZE = (NUM_CORES > ENTRY_GROUPS) ? NUM_CORES / ENTRY_GROUPS : 1;
localparam ENTRY_GROUP_SH = $clog2(ENTRY_GROUP_SIZE);
localparam ENTRY_SPTRS = 2;
localparam ENTRY_SPTR_W = ENTRY_CORE_W + 3;

// ----------------------------------------------------------------------------
// Common fields
// ----------------------------------------------------------------------------
localparam ENTRY_STATE = 0;
localparam ENTRY_TAG = ENTRY_STATE + ENTRY_STATE_W;

// ----------------------------------------------------------------------------
// Format 0, pointers or coarse vector
// ----------------------------------------------------------------------------
localparam F0_COARSE = ENTRY_TAG + TAG_W;
localparam F0_SHARERS = F0_COARSE + 1;
localparam F0_PVALID = F0_SHARERS + ENTRY_PTRS * ENTRY_PTR_W;
localparam F0_SPEC_RD = F0_PVALID + ENTRY_PTRS;
localparam F0_EPOCH = F0_SPEC_RD + ENTRY_PTRS;
localparam F0_SPEC_WR = F0_EPOCH + 2 * ENTRY_PTRS;
localparam F0_OVF = F0_SPEC_WR + 1;
localparam F0_END = F0_OVF + 1;

// ----------------------------------------------------------------------------
// Format 1, exact vector and speculative pointers
// ----------------------------------------------------------------------------
localparam F1_VECTOR = ENTRY_TAG + TAG_W;
localparam F1_SPTR = F1_VECTOR + NUM_CORES;
localparam F1_SPEC_WR = F1_SPTR + ENTRY_SPTRS * ENTRY_SPTR_W;
localparam F1_OVF = F1_SPEC_WR + 1;
localparam F1_END = F1_OVF + 1;

/* verilator lint_on UNUSEDPARAM */
