// Ermine-DPAS shared definitions, included inside each module body

// Build variants
localparam integer ERM_VARIANT_LP = 0;
localparam integer ERM_VARIANT_DP = 1;

// Array geometry and budgets
localparam integer ERM_STAGES_MAX = 8;
localparam integer ERM_LANES_LP = 16;
localparam integer ERM_LANES_DP = 4;
localparam integer ERM_SLOTS = 10;
localparam integer ERM_SLOT_W = 4;
localparam integer ERM_ROWS_MAX = 8;
localparam integer ERM_ROW_W = 3;
localparam integer ERM_HOLD_ROWS = 80;
localparam integer ERM_HOLD_AW = 7;
localparam integer ERM_CMDQ_DEPTH = 4;
localparam integer ERM_FIFO_ROWS = 64;
localparam integer ERM_CRED_W = 7;
localparam integer ERM_ISN_W = 8;
localparam integer ERM_TAG_W = 8;
localparam integer ERM_LANE_IDX_W = 4;
localparam integer ERM_STAGE_IDX_W = 4;

// Pipeline timing, cycles
localparam integer ERM_L = 4;
localparam integer ERM_M_LAT_LP = 2;
localparam integer ERM_M_LAT_DP = 3;
localparam integer ERM_B_LOAD = 2;
localparam integer ERM_RD_LAT = 2;
localparam integer ERM_REC_BASE = 3;
localparam integer ERM_HIST_DEPTH = 40;
localparam integer ERM_REPLAY_MAX = 48;

// The drain gives up on an issued row after the history depth plus the replay
// budget, which no row with a single fault can reach
localparam integer ERM_DRN_WAIT = ERM_HIST_DEPTH + ERM_REPLAY_MAX;
localparam integer ERM_DRN_WAIT_W = 7;

// Check steps of the LP stage, counted in cycles from M0 (P0 is step M_LAT)
localparam integer ERM_STEP_M0 = 0;
localparam integer ERM_STEP_M1 = 1;
localparam integer ERM_STEP_P0 = 2;
localparam integer ERM_STEP_P1 = 3;
localparam integer ERM_STEP_P2 = 4;
localparam integer ERM_STEP_P3 = 5;

// Port widths
localparam integer ERM_CMD_W = 64;
localparam integer ERM_B_W = 512;
localparam integer ERM_A_W_LP = 256;
localparam integer ERM_A_W_DP = 512;
localparam integer ERM_C_W_LP = 512;
localparam integer ERM_C_W_DP = 256;
localparam integer ERM_R_W = 512;
localparam integer ERM_RUSER_W = 81;
localparam integer ERM_B_BEATS_LP = 8;
localparam integer ERM_B_BEATS_DP = 4;
localparam integer ERM_A_USER_W = 16;
localparam integer ERM_B_USER_W = 32;
localparam integer ERM_APB_AW = 12;
localparam integer ERM_APB_DW = 32;

// Command word fields
localparam integer ERM_CMD_FMT_LSB = 0;
localparam integer ERM_CMD_FMT_W = 4;
localparam integer ERM_CMD_REP_LSB = 4;
localparam integer ERM_CMD_REP_W = 3;
localparam integer ERM_CMD_INFLUSH_BIT = 8;
localparam integer ERM_CMD_OUTFLUSH_BIT = 9;
localparam integer ERM_CMD_ASIGNED_BIT = 10;
localparam integer ERM_CMD_BSIGNED_BIT = 11;
localparam integer ERM_CMD_CZERO_BIT = 12;
localparam integer ERM_CMD_SR_BIT = 13;
localparam integer ERM_CMD_BT_BIT = 14;
localparam integer ERM_CMD_MX_BIT = 15;
localparam integer ERM_CMD_TAG_LSB = 16;
localparam integer ERM_CMD_SEED_LSB = 24;
localparam integer ERM_CMD_SEED_W = 16;

// Reserved command bits per build. Stochastic rounding, its seed and block
// scaling exist in the LP build only, and the transposed B load in both.
localparam [63:0] ERM_CMD_RSVD_MASK_LP = 64'hFFFF_FF00_0000_0080;
localparam [63:0] ERM_CMD_RSVD_MASK_DP = 64'hFFFF_FFFF_FF00_A080;

// Formats
localparam [3:0] ERM_FMT_BF16 = 4'd0;
localparam [3:0] ERM_FMT_FP16 = 4'd1;
localparam [3:0] ERM_FMT_E4M3 = 4'd2;
localparam [3:0] ERM_FMT_E5M2 = 4'd3;
localparam [3:0] ERM_FMT_INT8 = 4'd4;
localparam [3:0] ERM_FMT_INT4 = 4'd5;
localparam [3:0] ERM_FMT_E2M1 = 4'd6;
localparam [3:0] ERM_FMT_E2M3 = 4'd7;
localparam [3:0] ERM_FMT_E3M2 = 4'd10;
localparam [3:0] ERM_FMT_FP64 = 4'd8;
localparam [3:0] ERM_FMT_FP32 = 4'd9;

// Result TUSER fields
localparam integer ERM_RU_POISON_BIT = 0;
localparam integer ERM_RU_FLAGS_LSB = 1;
localparam integer ERM_RU_ROW_LSB = 5;
localparam integer ERM_RU_TAG_LSB = 8;
localparam integer ERM_RU_META_W = 16;
localparam integer ERM_RU_UPAR_BIT = 16;
localparam integer ERM_RU_DPAR_LSB = 17;

// IEEE flag bits
localparam integer ERM_FLAG_W = 4;
localparam integer ERM_FLAG_NV = 0;
localparam integer ERM_FLAG_OF = 1;
localparam integer ERM_FLAG_UF = 2;
localparam integer ERM_FLAG_NX = 3;

// Row sideband layout, parity is even over bits SB_PAR-1..0
localparam integer ERM_SB_VALID = 0;
localparam integer ERM_SB_SLOT_LSB = 1;
localparam integer ERM_SB_ROW_LSB = 5;
localparam integer ERM_SB_ISN_LSB = 8;
localparam integer ERM_SB_FMT_LSB = 16;
localparam integer ERM_SB_INFLUSH = 20;
localparam integer ERM_SB_OUTFLUSH = 21;
localparam integer ERM_SB_ASIGNED = 22;
localparam integer ERM_SB_BSIGNED = 23;
localparam integer ERM_SB_BSEL = 24;
localparam integer ERM_SB_FIRST = 25;
localparam integer ERM_SB_LAST = 26;
localparam integer ERM_SB_PRE_VALID = 27;
localparam integer ERM_SB_PRE_SLOT_LSB = 28;
localparam integer ERM_SB_PRE_BANK = 32;
localparam integer ERM_SB_SR = 33;
localparam integer ERM_SB_SEED_LSB = 34;
localparam integer ERM_SB_MX = 50;
localparam integer ERM_SB_PAR = 51;
localparam integer ERM_SB_W = 52;

// Step control bus
localparam integer ERM_CTL_VALID = 0;
localparam integer ERM_CTL_FMT_LSB = 1;
localparam integer ERM_CTL_INFLUSH = 5;
localparam integer ERM_CTL_OUTFLUSH = 6;
localparam integer ERM_CTL_ASIGNED = 7;
localparam integer ERM_CTL_BSIGNED = 8;
localparam integer ERM_CTL_MX = 9;
localparam integer ERM_CTL_W = 10;

// Check types, one bit each in a cell check vector
localparam integer ERM_CHK_W = 16;
localparam integer ERM_CHK_TYPE_W = 4;
localparam integer ERM_CHK_NONE = 0;
localparam integer ERM_CHK_APAR = 1;
localparam integer ERM_CHK_BPAR = 2;
localparam integer ERM_CHK_BTAG = 3;
localparam integer ERM_CHK_PPAR = 4;
localparam integer ERM_CHK_SBPAR = 5;
localparam integer ERM_CHK_MULRES = 6;
localparam integer ERM_CHK_ALNRES = 7;
localparam integer ERM_CHK_ADDRES = 8;
localparam integer ERM_CHK_RNDRES = 9;
localparam integer ERM_CHK_CTLPAR = 10;
localparam integer ERM_CHK_FLGPAR = 11;
localparam integer ERM_CHK_LOST = 12;
localparam integer ERM_CHK_FIFOPAR = 13;
localparam integer ERM_CHK_HISTPAR = 14;
localparam integer ERM_CHK_STATEPAR = 15;

// Error log types, which add the drain wait timeout to the record types
localparam integer ERM_LOG_TYPE_W = 5;
localparam integer ERM_CHK_TIMEOUT = 16;

// Error log stage numbers
localparam [3:0] ERM_LOG_STAGE_DRAIN = 4'd8;
localparam [3:0] ERM_LOG_STAGE_CTRL = 4'd9;

// Protocol error bits
localparam integer ERM_PE_ILLEGAL = 0;
localparam integer ERM_PE_A_SHORT = 1;
localparam integer ERM_PE_A_LONG = 2;
localparam integer ERM_PE_A_STRAY = 3;
localparam integer ERM_PE_B_SHORT = 4;
localparam integer ERM_PE_B_LONG = 5;
localparam integer ERM_PE_B_STRAY = 6;
localparam integer ERM_PE_C_SHORT = 7;
localparam integer ERM_PE_C_LONG = 8;
localparam integer ERM_PE_C_STRAY = 9;
localparam integer ERM_PE_W = 10;

// Register map
localparam [11:0] ERM_REG_ID = 12'h000;
localparam [11:0] ERM_REG_VERSION = 12'h004;
localparam [11:0] ERM_REG_CONFIG = 12'h008;
localparam [11:0] ERM_REG_CTRL = 12'h010;
localparam [11:0] ERM_REG_STATUS = 12'h014;
localparam [11:0] ERM_REG_INT_STATUS = 12'h018;
localparam [11:0] ERM_REG_INT_ENABLE = 12'h01C;
localparam [11:0] ERM_REG_PROTO_STATUS = 12'h020;
localparam [11:0] ERM_REG_FLAGS = 12'h024;
localparam [11:0] ERM_REG_ERRLOG0 = 12'h030;
localparam [11:0] ERM_REG_ERRLOG1 = 12'h034;
localparam [11:0] ERM_REG_CNT_CORR = 12'h040;
localparam [11:0] ERM_REG_CNT_UNCORR = 12'h044;
localparam [11:0] ERM_REG_CNT_RETIRED = 12'h048;

// Build configuration register fields
localparam integer ERM_CONFIG_VARIANT_LSB = 0;
localparam integer ERM_CONFIG_LANES_LSB = 8;
localparam integer ERM_CONFIG_STAGES_LSB = 16;
localparam integer ERM_CONFIG_SLOTS_LSB = 24;
localparam integer ERM_CONFIG_SR_BIT = 28;
localparam integer ERM_CONFIG_INT4_BIT = 29;
localparam integer ERM_CONFIG_BT_BIT = 30;
localparam integer ERM_CONFIG_MX_BIT = 31;

localparam [31:0] ERM_ID_VALUE = 32'h4450_4153;
localparam [31:0] ERM_VERSION_VALUE = 32'h0001_0001;

// Interrupt status bits
localparam integer ERM_INT_UNCORR = 0;
localparam integer ERM_INT_PROTO = 1;
localparam integer ERM_INT_CORR = 2;
localparam integer ERM_INT_W = 3;

// Canonical values
localparam [31:0] ERM_FP32_QNAN = 32'h7FC0_0000;
localparam [63:0] ERM_FP64_QNAN = 64'h7FF8_0000_0000_0000;

// Low-precision alignment window
localparam integer ERM_LP_WIN = 48;
localparam integer ERM_LP_SUM_W = 52;

// Stochastic rounding. The random value is r = H(seed, row, stage, lane),
// four rounds of a constant add and x ^ rotl(x, 3) ^ rotl(x, 10) on the seed
// XOR the position {lane, stage, row}.
localparam integer ERM_SR_W = 16;
localparam integer ERM_SR_ROT_A = 3;
localparam integer ERM_SR_ROT_B = 10;
localparam [15:0] ERM_SR_K0 = 16'h9E37;
localparam [15:0] ERM_SR_K1 = 16'h79B9;
localparam [15:0] ERM_SR_K2 = 16'h7F4A;
localparam [15:0] ERM_SR_K3 = 16'h7C15;

// INT4 dot unit, eight products of 4-bit elements in one carry-save pair
localparam integer ERM_INT4_ELEMS = 8;


// Block scales. An E8M0 byte X is 2^(X - 127) and 255 is NaN. A block is four
// stages, so stage s reads group s / 4 of its A and B scales.
localparam integer ERM_SCALE_W = 8;
localparam integer ERM_SCALE_GROUPS = 2;
localparam integer ERM_SCALE_GROUP_STAGES = 4;
localparam integer ERM_SCALE_BIAS = 127;
localparam [7:0] ERM_SCALE_NAN = 8'hFF;

// Field tops of the exact product sum of an E2M1 or MXINT8 stage, before the
// scale sum XA + XB - 254 is added
localparam integer ERM_MX_TOP_E2M1 = 9;
localparam integer ERM_MX_TOP_INT8 = 5;
