// Shared widths, record fields and status codes of the LDPC block.

// Every unit includes the whole file and uses only part of it.
// verilator lint_off UNUSEDPARAM

// SIZES
localparam integer MZ_AXI_DATA_W = 512;
localparam integer MZ_AXI_STRB_W = 64;
localparam integer MZ_AXI_ADDR_W = 64;
localparam integer MZ_AXI_ID_W = 4;
localparam integer MZ_AXIL_ADDR_W = 12;
localparam integer MZ_AXIL_DATA_W = 32;
localparam integer MZ_TAG_W = 8;
localparam integer MZ_NUM_QUEUES = 8;
localparam integer MZ_QUEUE_W = 3;
localparam integer MZ_INGRESS_LLRS = 64;
localparam integer MZ_MAX_BURST = 64;
localparam integer MZ_MAX_RD_OUTSTANDING = 32;
localparam integer MZ_MAX_WR_OUTSTANDING = 16;
localparam integer MZ_DESC_BYTES = 64;
localparam integer MZ_CPL_BYTES = 64;
localparam integer MZ_CBS_BYTES = 16;
localparam integer MZ_DRAIN_ENTRIES = 8;
localparam integer MZ_HB_W = 128;
localparam integer MZ_ZC_W = 9;
localparam integer MZ_MAX_ZC = 384;
localparam integer MZ_MAX_COLS = 68;
localparam integer MZ_MAX_ROWS = 46;
localparam integer MZ_MAX_E = 32768;
localparam integer MZ_SOFT_LLRS = 64;  // soft readout chunk
localparam integer MZ_DEC_DEPTH = 6;  // last read to first write of a sub-layer
localparam integer MZ_DEC_DRAIN_GAP = 2;  // last write to next read at a checked iteration boundary
localparam integer MZ_DEC_Q_BANKS = 3;  // sub-layer u reuses the Q bank of sub-layer u - 3

// AXI IDS
localparam [3:0] MZ_RID_DESC = 4'd0;
localparam [3:0] MZ_RID_HARQ = 4'd1;
localparam [3:0] MZ_RID_ENC = 4'd2;
localparam [3:0] MZ_WID_HARQ = 4'd8;  // queue q writes with ID q

// DESCRIPTOR FIELDS (bit positions in the 512-bit beat, byte 0 in bits 7:0)
localparam integer MZ_D_HARQ_ADDR = 0;  // 64 bits
localparam integer MZ_D_IN_ADDR = 64;  // 64 bits
localparam integer MZ_D_OUT_ADDR = 128;  // 64 bits
localparam integer MZ_D_CBS_ADDR = 192;  // 64 bits
localparam integer MZ_D_OP = 256;  // 2 bits
localparam integer MZ_D_BG = 258;
localparam integer MZ_D_NEW_DATA = 259;
localparam integer MZ_D_HARQ_EN = 260;
localparam integer MZ_D_TERM_EN = 261;
localparam integer MZ_D_ED_EN = 262;
localparam integer MZ_D_SOFT_EN = 263;
localparam integer MZ_D_TAG = 264;  // 8 bits
localparam integer MZ_D_MAX_ITER = 272;  // 8 bits
localparam integer MZ_D_ED_LIMIT = 280;  // 8 bits
localparam integer MZ_D_ZC = 288;  // 9 bits
localparam integer MZ_D_HARQ_KEEP = 297;
localparam integer MZ_D_CBG_EN = 298;
localparam integer MZ_D_CBG_MAX = 300;  // 4 bits, N
localparam integer MZ_D_COVER_COLS = 304;  // 7 bits
localparam integer MZ_D_C = 312;  // 8 bits
localparam integer MZ_D_KP = 320;  // 16 bits
localparam integer MZ_D_K = 336;  // 16 bits
localparam integer MZ_D_F = 352;  // 16 bits
localparam integer MZ_D_NCB = 368;  // 16 bits
localparam integer MZ_D_TBS = 384;  // 24 bits
localparam integer MZ_D_EA_COUNT = 408;  // 8 bits
localparam integer MZ_D_EA = 416;  // 16 bits
localparam integer MZ_D_EB = 432;  // 16 bits
localparam integer MZ_D_QM = 448;  // 4 bits
localparam integer MZ_D_RV = 452;  // 2 bits
localparam integer MZ_D_OFFSET = 456;  // 3 bits
localparam integer MZ_D_T0 = 464;  // 10 bits
localparam integer MZ_D_TD = 480;  // 8 bits
localparam integer MZ_D_CBGTI = 488;  // 8 bits, groups carried
localparam integer MZ_D_COOKIE = 496;  // 16 bits

localparam [1:0] MZ_OP_DECODE = 2'd0;
localparam [1:0] MZ_OP_ENCODE = 2'd1;

// COMPLETION RECORD FIELDS
localparam integer MZ_C_STATUS = 0;  // 8 bits
localparam integer MZ_C_TAG = 8;  // 8 bits
localparam integer MZ_C_COOKIE = 16;  // 16 bits
localparam integer MZ_C_SQ_INDEX = 32;  // 16 bits
localparam integer MZ_C_QUEUE = 48;  // 3 bits
localparam integer MZ_C_DESC_ERR = 56;  // 8 bits
localparam integer MZ_C_NUM_CB = 64;  // 8 bits
localparam integer MZ_C_CB_PASSED = 72;  // 8 bits
localparam integer MZ_C_MAX_ITER = 80;  // 8 bits
localparam integer MZ_C_TB_CRC_OK = 88;
localparam integer MZ_C_HARQ_RD_ERR = 89;
localparam integer MZ_C_HARQ_WR_ERR = 90;
localparam integer MZ_C_FALLBACK = 91;
localparam integer MZ_C_DATA_WR_ERR = 92;
localparam integer MZ_C_IN_RD_ERR = 93;
localparam integer MZ_C_CBG_CTX_ERR = 94;
localparam integer MZ_C_TB_CRC = 96;  // 24 bits
localparam integer MZ_C_CBG_ACK = 120;  // 8 bits
localparam integer MZ_C_ITER_SUM = 128;  // 32 bits

// COMPLETION STATUS
localparam [7:0] MZ_ST_OK = 8'd0;
localparam [7:0] MZ_ST_DECODE_FAIL = 8'd1;
localparam [7:0] MZ_ST_DESC_ERR = 8'd2;
localparam [7:0] MZ_ST_ABORTED = 8'd3;
localparam [7:0] MZ_ST_WRITE_ERR = 8'd4;
localparam [7:0] MZ_ST_FETCH_ERR = 8'd5;
localparam [7:0] MZ_ST_IN_RD_ERR = 8'd6;

// DESCRIPTOR ERROR CODES
localparam [7:0] MZ_DE_NONE = 8'd0;
localparam [7:0] MZ_DE_OP = 8'd1;
localparam [7:0] MZ_DE_ZC = 8'd2;
localparam [7:0] MZ_DE_K = 8'd3;
localparam [7:0] MZ_DE_FILLER = 8'd4;
localparam [7:0] MZ_DE_TBS = 8'd5;
localparam [7:0] MZ_DE_E = 8'd6;
localparam [7:0] MZ_DE_QM = 8'd7;
localparam [7:0] MZ_DE_ALIGN = 8'd8;
localparam [7:0] MZ_DE_TAG = 8'd9;
localparam [7:0] MZ_DE_NCB = 8'd10;
localparam [7:0] MZ_DE_ITER = 8'd11;
localparam [7:0] MZ_DE_KEEP = 8'd12;
localparam [7:0] MZ_DE_CBG_MAX = 8'd13;  // codes 13 to 16 are checked right after code 5
localparam [7:0] MZ_DE_CBGTI_EMPTY = 8'd14;
localparam [7:0] MZ_DE_CBGTI_RANGE = 8'd15;
localparam [7:0] MZ_DE_CBG_EA_COUNT = 8'd16;

// CB STATUS RECORD FIELDS
localparam integer MZ_S_PASS = 0;
localparam integer MZ_S_CRC_OK = 1;
localparam integer MZ_S_SYN_ZERO = 2;
localparam integer MZ_S_FALLBACK = 3;
localparam integer MZ_S_HARQ_RD_ERR = 4;
localparam integer MZ_S_HARQ_WR_ERR = 5;
localparam integer MZ_S_ITER = 8;  // 8 bits
localparam integer MZ_S_CB_INDEX = 16;  // 16 bits
localparam integer MZ_S_DECIDED_SUM = 32;  // 32 bits
localparam integer MZ_S_APP_WRITES = 64;  // 32 bits
localparam integer MZ_S_CB_CRC = 96;  // 24 bits
localparam integer MZ_S_ED_ITER = 120;  // 8 bits

// CBG CONTEXT RECORD (64 bytes at CBS_ADDR + 64 ceil(C/4))
localparam integer MZ_CBG_GROUPS = 8;
localparam integer MZ_X_C = 0;  // 8 bits
localparam integer MZ_X_M = 8;  // 4 bits
localparam integer MZ_X_TBS = 32;  // 24 bits
localparam integer MZ_X_GROUP = 64;  // group m at MZ_X_GROUP + m * MZ_X_GROUP_W
localparam integer MZ_X_GROUP_W = 32;
localparam integer MZ_X_TERM = 0;  // 24 bits within a group
localparam integer MZ_X_PASSED = 24;  // 8 bits within a group
localparam integer MZ_X_USED = 320;

// CONTEXT TO WRITE (TBM to JFE to OPK, beside the completion record)
localparam integer MZ_XW_W = 393;
localparam integer MZ_XW_EN = 0;  // write a context ahead of the record
localparam integer MZ_XW_CARRIED = 1;  // 8 bits, emptied by a rewrite after a data write error
localparam integer MZ_XW_ADDR = 9;  // 64 bits
localparam integer MZ_XW_REC = 73;  // MZ_X_USED bits of the record

// CRC SELECT
localparam [1:0] MZ_CRC_24A = 2'd0;
localparam [1:0] MZ_CRC_24B = 2'd1;
localparam [1:0] MZ_CRC_16 = 2'd2;

// REGISTER OFFSETS
localparam [11:0] MZ_R_ID = 12'h000;
localparam [11:0] MZ_R_CAPS = 12'h004;
localparam [11:0] MZ_R_CTRL = 12'h008;
localparam [11:0] MZ_R_STATUS = 12'h00C;
localparam [11:0] MZ_R_CMD = 12'h010;
localparam [11:0] MZ_R_ERR = 12'h014;
localparam [11:0] MZ_R_DRAIN = 12'h018;
localparam [11:0] MZ_R_CNT_JOBS = 12'h020;
localparam [11:0] MZ_R_CNT_CBS = 12'h024;
localparam [11:0] MZ_R_CNT_CB_FAIL = 12'h028;
localparam [11:0] MZ_R_CNT_AXI_ERR = 12'h02C;
localparam [11:0] MZ_R_DRAIN_TAG = 12'h040;  // 8 entries, 4 bytes apart
localparam [11:0] MZ_R_QUEUE = 12'h100;  // queue q at MZ_R_QUEUE + q * MZ_R_QUEUE_STRIDE
localparam [11:0] MZ_R_QUEUE_STRIDE = 12'h040;
localparam [11:0] MZ_RQ_SQ_BASE_LO = 12'h00;
localparam [11:0] MZ_RQ_SQ_BASE_HI = 12'h04;
localparam [11:0] MZ_RQ_SQ_SIZE = 12'h08;
localparam [11:0] MZ_RQ_SQ_HEAD = 12'h0C;
localparam [11:0] MZ_RQ_SQ_TAIL = 12'h10;
localparam [11:0] MZ_RQ_CQ_BASE_LO = 12'h14;
localparam [11:0] MZ_RQ_CQ_BASE_HI = 12'h18;
localparam [11:0] MZ_RQ_CQ_SIZE = 12'h1C;
localparam [11:0] MZ_RQ_CQ_HEAD = 12'h20;
localparam [11:0] MZ_RQ_CQ_TAIL = 12'h24;
localparam [11:0] MZ_RQ_CTRL = 12'h28;
localparam [11:0] MZ_RQ_STATUS = 12'h2C;
localparam [11:0] MZ_RQ_IRQ_EN = 12'h30;

localparam [31:0] MZ_ID_VALUE = 32'h4D5A_4C44;

// REGISTER BITS
localparam integer MZ_CTRL_STOP = 0;
localparam integer MZ_STATUS_IDLE = 0;
localparam integer MZ_STATUS_HELD = 1;
localparam integer MZ_STATUS_CLOSED = 2;
localparam integer MZ_STATUS_HELD_TAG = 8;  // 8 bits
localparam integer MZ_CMD_DISCARD = 0;
localparam integer MZ_CMD_DRAIN_CLEAR = 1;
localparam integer MZ_CMD_DRAIN_INDEX = 8;  // 3 bits
localparam integer MZ_QCTRL_ENABLE = 0;
localparam integer MZ_QCTRL_ABORT = 1;
localparam integer MZ_QSTATUS_HALTED = 0;
localparam integer MZ_QSTATUS_ABORT_DONE = 1;
localparam integer MZ_QSTATUS_BUSY = 2;
localparam integer MZ_QSTATUS_RECORD_OUT = 3;
localparam integer MZ_QSTATUS_ERR = 8;  // 8 bits

// JOB IDS
localparam integer MZ_JOB_W = 6;  // {queue, slot}
localparam integer MZ_CB_W = 8;
localparam [7:0] MZ_JOB_ERR_FETCH = 8'hFF;

// CODE-BLOCK PARAMETERS (packed, TBM to DSP, RRC, HCB, engines and OPK)
localparam integer MZ_CBP_W = 464;
localparam integer MZ_P_E = 0;  // 16 bits
localparam integer MZ_P_K0 = 16;  // 16 bits
localparam integer MZ_P_NCB = 32;  // 16 bits
localparam integer MZ_P_ZC = 48;  // 9 bits
localparam integer MZ_P_BG = 57;
localparam integer MZ_P_QM = 58;  // 4 bits
localparam integer MZ_P_NEW_DATA = 62;
localparam integer MZ_P_HARQ_EN = 63;
localparam integer MZ_P_KP = 64;  // 16 bits
localparam integer MZ_P_K = 80;  // 16 bits
localparam integer MZ_P_HARQ_ADDR = 96;  // 64 bits, this block's HARQ area
localparam integer MZ_P_MAX_ITER = 160;  // 8 bits
localparam integer MZ_P_TERM_EN = 168;
localparam integer MZ_P_ED_EN = 169;
localparam integer MZ_P_OFFSET = 170;  // 3 bits
localparam integer MZ_P_ED_LIMIT = 173;  // 8 bits
localparam integer MZ_P_T0 = 181;  // 10 bits
localparam integer MZ_P_TD = 191;  // 8 bits
localparam integer MZ_P_COVER_COLS = 199;  // 7 bits
localparam integer MZ_P_CRC_SEL = 206;  // 2 bits, the engine's CRC
localparam integer MZ_P_JOB = 208;  // 6 bits
localparam integer MZ_P_CB = 214;  // 8 bits
localparam integer MZ_P_C = 222;  // 8 bits
localparam integer MZ_P_TB_CRC_SEL = 230;  // 2 bits
localparam integer MZ_P_PAYLOAD_BITS = 232;  // 16 bits written to the TB buffer
localparam integer MZ_P_SEG_BITS = 248;  // 16 bits, K' - L, covered by the TB CRC
localparam integer MZ_P_OUT_ADDR = 264;  // 64 bits, byte address of the first TB byte of this block
localparam integer MZ_P_CBS_ADDR = 328;  // 64 bits, address of this block's status record
localparam integer MZ_P_LAST_CB = 392;
localparam integer MZ_P_SOFT_EN = 393;
localparam integer MZ_P_HARQ_KEEP = 394;
localparam integer MZ_P_SOFT_ADDR = 400;  // 64 bits, byte address of this block's soft output
// verilator lint_on UNUSEDPARAM
