// Register map

localparam integer PGW_APB_ADDR_W = 16;
localparam integer PGW_APB_DATA_W = 32;

// Global registers
localparam [15:0] PGW_REG_ID = 16'h0000;
localparam [15:0] PGW_REG_BUILD = 16'h0004;
localparam [15:0] PGW_REG_CTRL = 16'h0008;
localparam [15:0] PGW_REG_ABORT = 16'h000C;
localparam [15:0] PGW_REG_IRQ_STATUS = 16'h0010;
localparam [15:0] PGW_REG_IRQ_MASK = 16'h0014;
localparam [15:0] PGW_REG_STEP_EN = 16'h0018;
localparam [15:0] PGW_REG_TRIAL_CFG = 16'h001C;
localparam [15:0] PGW_REG_PAT_CFG = 16'h0020;
localparam [15:0] PGW_REG_RETRY_CFG = 16'h0024;
localparam [15:0] PGW_REG_CBT_CFG = 16'h0028;
localparam [15:0] PGW_REG_VREF_CA_MAP = 16'h002C;
localparam [15:0] PGW_REG_VREF_DQ_MAP = 16'h0030;
localparam [15:0] PGW_REG_HVREF_MAP = 16'h0034;
localparam [15:0] PGW_REG_DEFAULT_CODE = 16'h0038;
localparam [15:0] PGW_REG_BLACKOUT_LIMIT = 16'h003C;
localparam [15:0] PGW_REG_STEP_LIMIT = 16'h0040;
localparam [15:0] PGW_REG_EYE_ROW_LO = 16'h0044;
localparam [15:0] PGW_REG_EYE_ROW_HI = 16'h0048;
localparam [15:0] PGW_REG_EYE_COL_LO = 16'h004C;
localparam [15:0] PGW_REG_EYE_COL_HI = 16'h0050;
localparam [15:0] PGW_REG_EYE_CFG = 16'h0054;
localparam [15:0] PGW_REG_CLK_STATE = 16'h0058;
localparam [15:0] PGW_REG_CLK_COUNT = 16'h005C;
localparam [15:0] PGW_REG_RDQ_CFG = 16'h0060;
localparam [15:0] PGW_REG_RVREF_CFG = 16'h0064;
localparam [15:0] PGW_REG_WVREF_CFG = 16'h0068;
localparam [15:0] PGW_REG_WDOG_BASE = 16'h0080;

// Update window and tracking registers
localparam [15:0] PGW_REG_UPD_CFG = 16'h0070;
localparam [15:0] PGW_REG_TRK_CTRL = 16'h0074;
localparam [15:0] PGW_REG_TRK_PERIOD = 16'h0078;
localparam [15:0] PGW_REG_TRK_GAIN = 16'h007C;
localparam [15:0] PGW_REG_TRK_MR4 = 16'h00C0;

// Per-channel status block
localparam [15:0] PGW_REG_CH_BASE = 16'h0100;
localparam [15:0] PGW_REG_CH_STRIDE = 16'h0020;
localparam [15:0] PGW_REG_CH_STATE = 16'h0000;
localparam [15:0] PGW_REG_CH_STEP_STATUS = 16'h0004;
localparam [15:0] PGW_REG_CH_BLACKOUT = 16'h0008;
localparam [15:0] PGW_REG_CH_TIME = 16'h000C;
localparam [15:0] PGW_REG_CH_EDGE = 16'h0010;
localparam [15:0] PGW_REG_CH_EYE = 16'h0014;
localparam [15:0] PGW_REG_CH_TRK = 16'h0018;
localparam [15:0] PGW_REG_CH_UPD = 16'h001C;

// Windows
localparam [15:0] PGW_REG_TABLE_BASE = 16'h1000;
localparam [15:0] PGW_REG_RESULTS_BASE = 16'h2000;
localparam integer PGW_RES_ADDR_W = 10;
localparam [15:0] PGW_REG_EYE_MAP_BASE = 16'h3000;
localparam [15:0] PGW_REG_EYE_ROWS_BASE = 16'h4000;

// Fixed values
localparam [31:0] PGW_ID_VALUE = 32'h5047_0001;

// CTRL bits
localparam integer PGW_CTRL_TABLE_VALID = 0;
localparam integer PGW_CTRL_COLD_START = 1;
localparam integer PGW_CTRL_RETRAIN = 2;

// IRQ_STATUS bit groups, each NUM_CH wide at these offsets
localparam integer PGW_IRQ_DONE_LSB = 0;
localparam integer PGW_IRQ_FAIL_LSB = 8;
localparam integer PGW_IRQ_RETRAIN_LSB = 16;
localparam integer PGW_IRQ_PROTO_LSB = 24;

// TRIAL_CFG fields
localparam integer PGW_TC_TRIALS_LSB = 0;
localparam integer PGW_TC_THRESH_LSB = 4;
localparam integer PGW_TC_COARSE_LSB = 8;
localparam integer PGW_TC_HYST_LSB = 12;
localparam integer PGW_TC_HYST_W = 3;
localparam integer PGW_TC_BOUND_LSB = 16;
localparam integer PGW_TC_BOUND_W = 8;

// PAT_CFG fields
localparam integer PGW_PC_MODE_LSB = 0;
localparam integer PGW_PC_SEED_LSB = 8;
localparam integer PGW_PC_SEED_W = 23;

// CBT_CFG fields
localparam integer PGW_CC_ROW_FIRST_LSB = 0;
localparam integer PGW_CC_ROW_LAST_LSB = 8;
localparam integer PGW_CC_SEED_LSB = 16;
localparam integer PGW_CC_CS_PATTERN_LSB = 24;
localparam integer PGW_CC_CS_PATTERN_W = 6;

// RDQ_CFG fields
localparam integer PGW_RC_PAT0_LSB = 0;
localparam integer PGW_RC_PAT1_LSB = 8;
localparam integer PGW_RC_INV0_LSB = 16;
localparam integer PGW_RC_INV1_LSB = 24;

// RVREF_CFG and WVREF_CFG fields
localparam integer PGW_VC_ROW_FIRST_LSB = 0;
localparam integer PGW_VC_ROW_LAST_LSB = 8;
localparam integer PGW_VC_SEED_LSB = 16;
localparam integer PGW_VC_W = 23;

// EYE_CFG fields
localparam integer PGW_EC_VALUE_MARGIN_LSB = 0;
localparam integer PGW_EC_RUN_MARGIN_LSB = 8;
localparam integer PGW_EC_MIN_LSB = 16;

// CLK_STATE fields
localparam integer PGW_CK_CUR_BIT = 0;
localparam integer PGW_CK_REQ_BIT = 1;
localparam integer PGW_CK_CHANGE_BIT = 2;
localparam integer PGW_CK_TARGET_BIT = 3;
localparam integer PGW_CK_PHASE_LSB = 4;
localparam integer PGW_CK_PHASE_W = 3;
localparam integer PGW_CK_ERR_BIT = 8;
localparam integer PGW_CK_GATHERED_LSB = 16;
localparam [2:0] PGW_CK_PHASE_IDLE = 3'd0;
localparam [2:0] PGW_CK_PHASE_GATHER = 3'd1;
localparam [2:0] PGW_CK_PHASE_BARRIER = 3'd2;
localparam [2:0] PGW_CK_PHASE_SWITCH = 3'd3;
localparam [2:0] PGW_CK_PHASE_WORK = 3'd4;

// CH_EYE fields
localparam integer PGW_CE_ROW_LSB = 0;
localparam integer PGW_CE_COL_LSB = 8;
localparam integer PGW_CE_MAX_LSB = 16;
localparam integer PGW_CE_NO_EYE = 24;
localparam integer PGW_CE_VALID = 31;

// VREF map fields
localparam integer PGW_VM_START_LSB = 0;
localparam integer PGW_VM_STEP_LSB = 8;
localparam integer PGW_VM_STEP_W = 2;
localparam integer PGW_VM_BOOT_LSB = 16;

// Reset values
localparam [31:0] PGW_RST_STEP_EN = 32'h0000_01FF;
localparam [31:0] PGW_RST_TRIAL_CFG = 32'h0040_3888;
localparam [31:0] PGW_RST_PAT_CFG = 32'h0000_5A02;
localparam [31:0] PGW_RST_RETRY_CFG = 32'h0000_0002;
localparam [31:0] PGW_RST_CBT_CFG = 32'h2A40_3F00;
localparam [31:0] PGW_RST_EYE_TAPS_LO = 32'h1018_1004;
localparam [31:0] PGW_RST_EYE_TAPS_HI = 32'h0000_0004;
localparam [31:0] PGW_RST_EYE_CFG = 32'h0004_0401;
localparam [31:0] PGW_RST_VREF_MAP = 32'h004D_0100;
localparam [31:0] PGW_RST_DEFAULT_CODE = 32'h0000_0040;
localparam [31:0] PGW_RST_BLACKOUT_LIMIT = 32'h0000_0040;
localparam [31:0] PGW_RST_STEP_LIMIT = 32'h0000_0001;
localparam [31:0] PGW_RST_WDOG = 32'h0010_0000;
localparam [31:0] PGW_RST_UPD_CFG = 32'h0000_0100;
localparam [31:0] PGW_RST_TRK_CTRL = 32'h0008_2021;
localparam [31:0] PGW_RST_TRK_PERIOD = 32'h10A8_0640;
localparam [31:0] PGW_RST_TRK_GAIN = 32'h0000_FFC0;
localparam [31:0] PGW_RST_TRK_MR4 = 32'h0000_0501;
localparam [31:0] PGW_RST_RDQ_CFG = 32'h5555_3C5A;
localparam [31:0] PGW_RST_DQ_VREF_CFG = 32'h0040_3F00;

// UPD_CFG fields
localparam integer PGW_UC_BACKOFF_LSB = 0;

// TRK_CTRL fields
localparam integer PGW_TK_EN_BIT = 0;
localparam integer PGW_TK_BURSTS_LSB = 4;
localparam integer PGW_TK_BOUND_LSB = 8;
localparam integer PGW_TK_DIST_LSB = 16;

// TRK_MR4 fields
localparam integer PGW_TM_LOW_LSB = 0;
localparam integer PGW_TM_HIGH_LSB = 8;

// CH_TRK bits that read back
localparam [31:0] PGW_CH_TRK_MASK = 32'hFFFF_1FFF;
