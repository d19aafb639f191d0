// Shared widths, states and encodings

// Data path widths
localparam integer PGW_PHASES = 4;
localparam integer PGW_CA_W = 6;
localparam integer PGW_DQ_W = 16;
localparam integer PGW_BYTES = 2;
localparam integer PGW_LANES = 18;
localparam integer PGW_BEATS = 8;
localparam integer PGW_DATA_W = PGW_BEATS * PGW_DQ_W;
localparam integer PGW_MASK_W = PGW_BEATS * PGW_BYTES;
localparam integer PGW_ADDR_W = PGW_PHASES * PGW_CA_W;

// Codes and counts
localparam integer PGW_TAP_W = 7;
localparam integer PGW_TAP_MAX = 127;
localparam integer PGW_VROW_W = 6;
localparam integer PGW_VCODE_W = 7;
localparam integer PGW_COARSE_W = 4;
localparam integer PGW_CNT_W = 4;
localparam integer PGW_TIME_W = 24;
localparam integer PGW_STAT_W = 4;
localparam integer PGW_LANE_CODES_W = PGW_LANES * PGW_TAP_W;
localparam integer PGW_LANE_CNT_W = PGW_LANES * PGW_CNT_W;
localparam integer PGW_LANE_STAT_W = PGW_LANES * PGW_STAT_W;

// Codes per rank at the PHY
localparam integer PGW_CODES_PER_RANK = 49;

// DFI ownership states
localparam [1:0] PGW_OWN_RESET = 2'd0;
localparam [1:0] PGW_OWN_INIT = 2'd1;
localparam [1:0] PGW_OWN_MC = 2'd2;
localparam [1:0] PGW_OWN_UPD = 2'd3;

// Command port operations
localparam integer PGW_OP_W = 4;
localparam [3:0] PGW_OP_WAIT = 4'd0;
localparam [3:0] PGW_OP_MRW = 4'd1;
localparam [3:0] PGW_OP_MRR = 4'd2;
localparam [3:0] PGW_OP_MPC = 4'd3;
localparam [3:0] PGW_OP_CBT = 4'd4;
localparam [3:0] PGW_OP_CKE_LO = 4'd5;
localparam [3:0] PGW_OP_CKE_HI = 4'd6;
localparam [3:0] PGW_OP_RST_LO = 4'd7;
localparam [3:0] PGW_OP_RST_HI = 4'd8;
localparam [3:0] PGW_OP_REFAB = 4'd9;
localparam [3:0] PGW_OP_MPC_RD = 4'd10;
localparam [3:0] PGW_OP_MPC_WR = 4'd11;
localparam [3:0] PGW_OP_MPC_RD_BURST = 4'd12;

// LPDDR4 command encodings, CA[5:0] at the first and second edge
localparam [5:0] PGW_CA_MRW1_A = 6'b000110;
localparam [5:0] PGW_CA_MRW2_A = 6'b010110;
localparam [5:0] PGW_CA_MRR1_A = 6'b001110;
localparam [5:0] PGW_CA_CAS2_A = 6'b010010;
localparam [5:0] PGW_CA_MPC_A = 6'b000000;
localparam [5:0] PGW_CA_REF_A = 6'b001000;
localparam [5:0] PGW_CA_PRE_A = 6'b010000;
localparam [5:0] PGW_CA_SRE_A = 6'b011000;
localparam [5:0] PGW_CA_SRX_A = 6'b010100;
localparam [5:0] PGW_CA_WR1_A = 6'b000100;
localparam [5:0] PGW_CA_MWR1_A = 6'b001100;
localparam [5:0] PGW_CA_RD1_A = 6'b000010;
localparam [5:0] PGW_CA_ACT1_A = 6'b000001;
localparam [5:0] PGW_CA_ACT2_A = 6'b000011;

// Command classes seen by the timing counters
localparam integer PGW_CLASS_W = 4;
localparam [3:0] PGW_CLASS_NONE = 4'd0;
localparam [3:0] PGW_CLASS_MRW = 4'd1;
localparam [3:0] PGW_CLASS_MRR = 4'd2;
localparam [3:0] PGW_CLASS_MPC = 4'd3;
localparam [3:0] PGW_CLASS_REF = 4'd4;
localparam [3:0] PGW_CLASS_PRE = 4'd5;
localparam [3:0] PGW_CLASS_ACT = 4'd6;
localparam [3:0] PGW_CLASS_RD = 4'd7;
localparam [3:0] PGW_CLASS_WR = 4'd8;
localparam [3:0] PGW_CLASS_OTHER = 4'd9;

// Code groups in pgw_dly
localparam integer PGW_GRP_W = 4;
localparam [3:0] PGW_GRP_CA = 4'd0;
localparam [3:0] PGW_GRP_CS = 4'd1;
localparam [3:0] PGW_GRP_WDQS = 4'd2;
localparam [3:0] PGW_GRP_GATE = 4'd3;
localparam [3:0] PGW_GRP_GATE_COARSE = 4'd4;
localparam [3:0] PGW_GRP_TRK = 4'd5;
localparam [3:0] PGW_GRP_RDQ = 4'd6;
localparam [3:0] PGW_GRP_WDQ = 4'd7;
localparam [3:0] PGW_GRP_HVREF = 4'd8;
localparam [3:0] PGW_GRP_VREF_CA = 4'd9;
localparam [3:0] PGW_GRP_VREF_DQ = 4'd10;

// Training steps
localparam integer PGW_STEP_W = 4;
localparam integer PGW_NUM_STEPS = 9;
localparam [3:0] PGW_STEP_DEVINIT = 4'd0;
localparam [3:0] PGW_STEP_CBT = 4'd1;
localparam [3:0] PGW_STEP_WLVL = 4'd2;
localparam [3:0] PGW_STEP_GATE = 4'd3;
localparam [3:0] PGW_STEP_RDQ = 4'd4;
localparam [3:0] PGW_STEP_RVREF = 4'd5;
localparam [3:0] PGW_STEP_WDQ = 4'd6;
localparam [3:0] PGW_STEP_WVREF = 4'd7;
localparam [3:0] PGW_STEP_OSC = 4'd8;
localparam [3:0] PGW_STEP_CLEANUP = 4'd9;
localparam [3:0] PGW_STEP_RESTORE = 4'd10;
localparam [3:0] PGW_STEP_REACQ = 4'd11;
localparam [3:0] PGW_STEP_CLK_WAIT = 4'd12;
localparam [3:0] PGW_STEP_COPY = 4'd13;

// Kept CBT codes and their write-back
localparam integer PGW_FINAL_W = (PGW_CA_W + 1) * PGW_TAP_W + PGW_VCODE_W;
localparam integer PGW_BACK_W = 2;
localparam [1:0] PGW_BACK_CA = 2'd0;
localparam [1:0] PGW_BACK_CS = 2'd1;
localparam [1:0] PGW_BACK_VREF = 2'd2;
localparam [1:0] PGW_BACK_APPLY = 2'd3;

// Sequencer command programs
localparam integer PGW_PROG_W = 3;
localparam [2:0] PGW_PROG_COLD = 3'd0;
localparam [2:0] PGW_PROG_FALLBACK = 3'd1;
localparam [2:0] PGW_PROG_HOLD = 3'd2;
localparam [2:0] PGW_PROG_OP_ENTER = 3'd3;
localparam [2:0] PGW_PROG_OP_EXIT = 3'd4;
localparam [3:0] PGW_STEP_IDLE = 4'd15;
localparam integer PGW_NUM_WDOG = 11;
localparam integer PGW_WDOG_COPY = 10;

// Steps built in this release
localparam [8:0] PGW_STEPS_BUILT = 9'b111111111;

// Step status in CH_STEP_STATUS
localparam [1:0] PGW_SST_NOT_RUN = 2'd0;
localparam [1:0] PGW_SST_OK = 2'd1;
localparam [1:0] PGW_SST_FAILED = 2'd2;
localparam [1:0] PGW_SST_DISABLED = 2'd3;

// Engine owners inside a channel
localparam integer PGW_OWNER_W = 3;
localparam [2:0] PGW_OWNER_SEQ = 3'd0;
localparam [2:0] PGW_OWNER_CBT = 3'd1;
localparam [2:0] PGW_OWNER_WLVL = 3'd2;
localparam [2:0] PGW_OWNER_DQT = 3'd3;
localparam [2:0] PGW_OWNER_TRK = 3'd4;

// Error codes
localparam integer PGW_ERR_W = 4;
localparam [3:0] PGW_ERR_NONE = 4'd0;
localparam [3:0] PGW_ERR_WATCHDOG = 4'd1;
localparam [3:0] PGW_ERR_NO_PASS = 4'd2;
localparam [3:0] PGW_ERR_NO_EYE = 4'd3;
localparam [3:0] PGW_ERR_ABORTED = 4'd4;
localparam [3:0] PGW_ERR_CLEANUP_TIMEOUT = 4'd5;
localparam [3:0] PGW_ERR_BOUND = 4'd6;
localparam [3:0] PGW_ERR_CLOCK = 4'd7;
localparam [3:0] PGW_ERR_UNTRAINED = 4'd8;
localparam [3:0] PGW_ERR_RESET_HELD = 4'd9;

// Edge search status flags
localparam integer PGW_EST_NO_PASS = 0;
localparam integer PGW_EST_CLIP_LO = 1;
localparam integer PGW_EST_CLIP_HI = 2;
localparam integer PGW_EST_BOUND = 3;

// Pattern modes
localparam [1:0] PGW_PAT_PRBS7 = 2'd0;
localparam [1:0] PGW_PAT_PRBS15 = 2'd1;
localparam [1:0] PGW_PAT_PRBS23 = 2'd2;
localparam [1:0] PGW_PAT_WALK1 = 2'd3;

// Results store slots per channel, rank and set point
localparam integer PGW_SLOT_W = 6;
localparam integer PGW_SLOT_CA = 0;
localparam integer PGW_SLOT_CS = 6;
localparam integer PGW_SLOT_WDQS = 7;
localparam integer PGW_SLOT_GATE = 9;
localparam integer PGW_SLOT_GATE_COARSE = 11;
localparam integer PGW_SLOT_TRK = 13;
localparam integer PGW_SLOT_RDQ = 15;
localparam integer PGW_SLOT_WDQ = 33;
localparam integer PGW_SLOT_VREF_CA = 51;
localparam integer PGW_SLOT_VREF_DQ = 52;
localparam integer PGW_SLOT_HVREF = 53;
localparam integer PGW_SLOT_CBT_RECORD = 54;
localparam integer PGW_SLOT_CBT_LAST = 62;
localparam integer PGW_SLOT_VALID = 63;
localparam [15:0] PGW_SLOT_VALID_MARK = 16'hA5C3;
localparam integer PGW_NUM_DLY_SLOTS = 54;

// Delay register requests
localparam integer PGW_DLY_OP_W = 3;
localparam [2:0] PGW_DLY_WRITE = 3'd0;
localparam [2:0] PGW_DLY_APPLY = 3'd1;
localparam [2:0] PGW_DLY_APPLY_LIMIT = 3'd2;
localparam [2:0] PGW_DLY_SNAPSHOT = 3'd3;
localparam [2:0] PGW_DLY_RESTORE = 3'd4;
localparam [2:0] PGW_DLY_DEFAULTS = 3'd5;
localparam [2:0] PGW_DLY_TRACK = 3'd6;
localparam [2:0] PGW_DLY_MARK = 3'd7;
