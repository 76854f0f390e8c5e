// ============================================================================
// bhn_defs.vh : shared flit fields, opcodes and codes
// ============================================================================
`ifndef BHN_DEFS_VH
`define BHN_DEFS_VH

// ----------------------------------------------------------------------------
// Common widths
// ----------------------------------------------------------------------------
`define BHN_ADDR_W          48
`define BHN_LINE_W          42
`define BHN_NODE_W          6
`define BHN_TAG_W           8
`define BHN_TGT_W           64
`define BHN_BEAT_W          256
`define BHN_TS_W            32
`define BHN_CAUSE_W         4
`define BHN_STATUS_W        2
`define BHN_STATE_W         2

// ----------------------------------------------------------------------------
// REQ flit, mesh to slice
// ----------------------------------------------------------------------------
`define BHN_REQ_W           68
`define BHN_REQ_OP          4:0
`define BHN_REQ_SRC         10:5
`define BHN_REQ_TAG         18:11
`define BHN_REQ_ADDR        66:19
`define BHN_REQ_GRANTED     67
`define BHN_REQ_OP_W        5

// ----------------------------------------------------------------------------
// RSP flit, both directions
// ----------------------------------------------------------------------------
`define BHN_RSP_W           80
`define BHN_RSP_OP          3:0
`define BHN_RSP_NODE        9:4
`define BHN_RSP_TAG         17:10
`define BHN_RSP_STATUS      19:18
`define BHN_RSP_STATE       21:20
`define BHN_RSP_FWD         22
`define BHN_RSP_DIRTY       23
`define BHN_RSP_ADDR        71:24
`define BHN_RSP_DBID        79:72
`define BHN_RSP_OP_W        4

// ----------------------------------------------------------------------------
// SNP flit, slice to mesh, multicast by target vector
// ----------------------------------------------------------------------------
`define BHN_SNP_W           143
`define BHN_SNP_OP          2:0
`define BHN_SNP_TGT         66:3
`define BHN_SNP_TAG         74:67
`define BHN_SNP_RQ_NODE     80:75
`define BHN_SNP_RQ_TAG      88:81
`define BHN_SNP_ADDR        136:89
`define BHN_SNP_CAUSE       140:137
`define BHN_SNP_EPOCH       142:141
`define BHN_SNP_OP_W        3

// ----------------------------------------------------------------------------
// DAT flit, both directions, one 256-bit beat
// ----------------------------------------------------------------------------
`define BHN_DAT_W           278
`define BHN_DAT_OP          2:0
`define BHN_DAT_NODE        8:3
`define BHN_DAT_TAG         16:9
`define BHN_DAT_BEAT        17
`define BHN_DAT_STATUS      19:18
`define BHN_DAT_STATE       21:20
`define BHN_DAT_DATA        277:22
`define BHN_DAT_OP_W        3

// ----------------------------------------------------------------------------
// REQ opcodes
// ----------------------------------------------------------------------------
`define BHN_OP_READ_SHARED  5'h00
`define BHN_OP_READ_UNIQUE  5'h01
`define BHN_OP_UPGRADE      5'h02
`define BHN_OP_WRITE_BACK   5'h03
`define BHN_OP_WRITE_CLEAN  5'h04
`define BHN_OP_EVICT        5'h05
`define BHN_OP_TX_READ_SH   5'h06
`define BHN_OP_TX_READ_UN   5'h07
`define BHN_OP_TX_REG_READ  5'h08
`define BHN_OP_TX_REG_WRITE 5'h09
`define BHN_OP_ATOM_SWAP    5'h0a
`define BHN_OP_ATOM_CAS     5'h0b
`define BHN_OP_ATOM_ADD     5'h0c
`define BHN_OP_ATOM_AND     5'h0d
`define BHN_OP_ATOM_OR      5'h0e
`define BHN_OP_ATOM_XOR     5'h0f
`define BHN_OP_TX_BEGIN     5'h10
`define BHN_OP_COMMIT       5'h11
`define BHN_OP_ABORT        5'h12
`define BHN_OP_CREDIT_RET   5'h13

// ----------------------------------------------------------------------------
// RSP opcodes
// ----------------------------------------------------------------------------
`define BHN_RSP_COMP        4'h0
`define BHN_RSP_COMP_DBID   4'h1
`define BHN_RSP_RETRY_ACK   4'h2
`define BHN_RSP_CRD_GRANT   4'h3
`define BHN_RSP_SNP_RESP    4'h8
`define BHN_RSP_COMP_ACK    4'h9
`define BHN_RSP_ABORT_ACK   4'ha

// ----------------------------------------------------------------------------
// SNP opcodes
// ----------------------------------------------------------------------------
`define BHN_SNP_INV         3'h0
`define BHN_SNP_FWD_SHARED  3'h1
`define BHN_SNP_FWD_UNIQUE  3'h2
`define BHN_SNP_ABORT       3'h3

// ----------------------------------------------------------------------------
// DAT opcodes
// ----------------------------------------------------------------------------
`define BHN_DAT_COMP_DATA   3'h0
`define BHN_DAT_WRITE_DATA  3'h1
`define BHN_DAT_SNP_DATA    3'h2

// ----------------------------------------------------------------------------
// Completion status, RSP and DAT
// ----------------------------------------------------------------------------
`define BHN_ST_OK           2'h0
`define BHN_ST_FAIL         2'h1
`define BHN_ST_ERR          2'h2
`define BHN_ST_NOTSUP       2'h3

// ----------------------------------------------------------------------------
// Cache state granted or reported
// ----------------------------------------------------------------------------
`define BHN_CS_I            2'h0
`define BHN_CS_S            2'h1
`define BHN_CS_E            2'h2

// ----------------------------------------------------------------------------
// Abort causes
// ----------------------------------------------------------------------------
`define BHN_CAUSE_NONE      4'h0
`define BHN_CAUSE_CONFLICT  4'h1
`define BHN_CAUSE_CAPACITY  4'h2
`define BHN_CAUSE_ATOMIC    4'h3
`define BHN_CAUSE_DMA       4'h4
`define BHN_CAUSE_SELF      4'h5
`define BHN_CAUSE_EVICT     4'h6

// ----------------------------------------------------------------------------
// Error log codes
// ----------------------------------------------------------------------------
`define BHN_ERR_NONE        4'h0
`define BHN_ERR_BAD_OPCODE  4'h1
`define BHN_ERR_WRONG_SLICE 4'h2
`define BHN_ERR_MISALIGNED  4'h3
`define BHN_ERR_BAD_SOURCE  4'h4
`define BHN_ERR_NOT_SUPPORT 4'h5
`define BHN_ERR_TX_STATE    4'h6
`define BHN_ERR_UNEXP_RSP   4'h7
`define BHN_ERR_UNEXP_DAT   4'h8
`define BHN_ERR_AXI_READ    4'h9
`define BHN_ERR_AXI_WRITE   4'ha
`define BHN_ERR_DMA         4'hb
`define BHN_ERR_BAD_CREDIT  4'hc

// ----------------------------------------------------------------------------
// Internal request classes, ingress to tracker
// ----------------------------------------------------------------------------
`define BHN_RC_W            4
`define BHN_RC_READ_SHARED  4'h0
`define BHN_RC_READ_UNIQUE  4'h1
`define BHN_RC_UPGRADE      4'h2
`define BHN_RC_WRITE_BACK   4'h3
`define BHN_RC_WRITE_CLEAN  4'h4
`define BHN_RC_DMA_READ     4'h5
`define BHN_RC_DMA_WRITE    4'h6
`define BHN_RC_ATOMIC       4'h7
`define BHN_RC_TX_READ_SH   4'h8
`define BHN_RC_TX_READ_UN   4'h9
`define BHN_RC_TX_REG_READ  4'ha
`define BHN_RC_TX_REG_WRITE 4'hb

// ----------------------------------------------------------------------------
// AXI
// ----------------------------------------------------------------------------
`define BHN_AXI_ID_W        8
`define BHN_AXI_LEN_LINE    8'd1
`define BHN_AXI_SIZE_BEAT   3'd5
`define BHN_AXI_BURST_INCR  2'b01
`define BHN_AXI_OKAY        2'b00
`define BHN_AXI_EXOKAY      2'b01
`define BHN_AXI_SLVERR      2'b10
`define BHN_AXI_DECERR      2'b11

`endif
