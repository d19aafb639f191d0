// Table entry indices

localparam integer PGW_TBL_ENTRIES = 192;
localparam integer PGW_TBL_IDX_W = 8;
localparam integer PGW_TBL_W = 24;
localparam integer PGW_TBL_BUS_W = PGW_TBL_ENTRIES * PGW_TBL_W;

// Timing block per set point
localparam integer PGW_TBL_TIMING_SP0 = 'h00;
localparam integer PGW_TBL_TIMING_SP1 = 'h20;
localparam integer PGW_TIMING_ENTRIES = 32;
localparam integer PGW_TIDX_W = 5;

// Timing entries within a set point block
localparam [4:0] PGW_T_INIT1 = 5'd0;
localparam [4:0] PGW_T_INIT3 = 5'd1;
localparam [4:0] PGW_T_INIT5 = 5'd2;
localparam [4:0] PGW_T_ZQCAL = 5'd3;
localparam [4:0] PGW_T_ZQLAT = 5'd4;
localparam [4:0] PGW_T_MRW = 5'd5;
localparam [4:0] PGW_T_MRD = 5'd6;
localparam [4:0] PGW_T_MRR = 5'd7;
localparam [4:0] PGW_T_RDLAT = 5'd8;
localparam [4:0] PGW_T_CACKEL = 5'd9;
localparam [4:0] PGW_T_CAENT = 5'd10;
localparam [4:0] PGW_T_DSTRAIN = 5'd11;
localparam [4:0] PGW_T_DHTRAIN = 5'd12;
localparam [4:0] PGW_T_VREFCA_LONG = 5'd13;
localparam [4:0] PGW_T_VREFCA_SHORT = 5'd14;
localparam [4:0] PGW_T_CACD = 5'd15;
localparam [4:0] PGW_T_ADR = 5'd16;
localparam [4:0] PGW_T_XCBT = 5'd17;
localparam [4:0] PGW_T_CAEXT = 5'd18;
localparam [4:0] PGW_T_CKE = 5'd19;
localparam [4:0] PGW_T_XP = 5'd20;
localparam [4:0] PGW_T_RFCAB = 5'd21;
localparam [4:0] PGW_T_REFI = 5'd22;
localparam [4:0] PGW_T_RD_GAP = 5'd23;
localparam [4:0] PGW_T_WR_GAP = 5'd24;
localparam [4:0] PGW_T_ACT_GAP = 5'd25;
localparam [4:0] PGW_T_PRE_GAP = 5'd26;
localparam [4:0] PGW_T_MPC = 5'd27;
localparam [4:0] PGW_T_PHYUPD_RESP = 5'd28;
localparam [4:0] PGW_T_TAPS_PER_CK = 5'd29;
localparam [4:0] PGW_T_OSC_RUN = 5'd30;
localparam [4:0] PGW_T_WRLAT = 5'd31;
localparam [4:0] PGW_T_NONE = 5'd31;

// Mode-register field descriptors
localparam integer PGW_TBL_FIELD = 'h40;
localparam integer PGW_TBL_FIELD_BASE_SP0 = 'h50;
localparam integer PGW_TBL_FIELD_BASE_SP1 = 'h60;
localparam integer PGW_FIELD_ENTRIES = 16;
localparam integer PGW_FIELD_IDX_W = 4;
localparam [3:0] PGW_F_CBT = 4'd0;
localparam [3:0] PGW_F_FSP_WR = 4'd1;
localparam [3:0] PGW_F_FSP_OP = 4'd2;
localparam [3:0] PGW_F_VRCG = 4'd3;
localparam [3:0] PGW_F_WRLEV = 4'd4;
localparam [3:0] PGW_F_VREF_CA = 4'd5;
localparam [3:0] PGW_F_VREF_DQ = 4'd6;
localparam [3:0] PGW_F_OSC_LSB = 4'd7;
localparam [3:0] PGW_F_OSC_MSB = 4'd8;
localparam [3:0] PGW_F_REF_RATE = 4'd9;
localparam [3:0] PGW_F_RDQ_PAT0 = 4'd10;
localparam [3:0] PGW_F_RDQ_PAT1 = 4'd11;
localparam [3:0] PGW_F_RDQ_INV0 = 4'd12;
localparam [3:0] PGW_F_RDQ_INV1 = 4'd13;
localparam [3:0] PGW_F_OSC_RUNTIME = 4'd14;

// Field descriptor bits
localparam integer PGW_FD_MA_LSB = 0;
localparam integer PGW_FD_MA_W = 6;
localparam integer PGW_FD_OFS_LSB = 8;
localparam integer PGW_FD_OFS_W = 3;
localparam integer PGW_FD_WID_LSB = 12;
localparam integer PGW_FD_WID_W = 3;

// Initial mode-register lists per set point
localparam integer PGW_TBL_INIT_SP0 = 'h70;
localparam integer PGW_TBL_INIT_SP1 = 'h80;
localparam integer PGW_INIT_ENTRIES = 16;
localparam integer PGW_IE_VAL_LSB = 0;
localparam integer PGW_IE_MA_LSB = 8;
localparam integer PGW_IE_VALID_BIT = 16;

// Lane maps
localparam integer PGW_TBL_LANE_CAFB = 'h90;
localparam integer PGW_TBL_LANE_VREF = 'h96;
localparam integer PGW_TBL_LANE_CBT_MODE = 'h9D;
localparam integer PGW_TBL_LANE_VREF_STROBE = 'h9E;
localparam integer PGW_TBL_LANE_WLFB0 = 'h9F;
localparam integer PGW_TBL_LANE_WLFB1 = 'hA0;
localparam integer PGW_LANE_IDX_W = 4;

// Set-point clock entries, block-wide
localparam integer PGW_TBL_T_SW_MAX = 'hA1;
localparam integer PGW_TBL_T_SKEW = 'hA2;
localparam integer PGW_TBL_T_SW_CKEL = 'hA3;
localparam integer PGW_TBL_T_SW_CKEH = 'hA5;

// Tracking entries
localparam integer PGW_TBL_F_TEMP = 'hA4;

// Write leveling and read gate entries
localparam integer PGW_TBL_WLMRD = 'hA6;
localparam integer PGW_TBL_WLO = 'hA7;
localparam integer PGW_TBL_GATE_OFFSET = 'hAF;

// MPC operands
localparam integer PGW_TBL_MPC_ZQ_START = 'hA8;
localparam integer PGW_TBL_MPC_ZQ_LATCH = 'hA9;
localparam integer PGW_TBL_MPC_OSC_START = 'hAA;
localparam integer PGW_TBL_MPC_OSC_STOP = 'hAB;
localparam integer PGW_TBL_MPC_RD_FIFO = 'hAC;
localparam integer PGW_TBL_MPC_WR_FIFO = 'hAD;
localparam integer PGW_TBL_MPC_RD_DQCAL = 'hAE;

// Refresh postponement limit
localparam integer PGW_TBL_REF_POSTPONE = 'hB0;

// DQ training entries
localparam integer PGW_TBL_WR_FIFO_BURSTS = 'hB1;
localparam integer PGW_TBL_T_HVREF = 'hB2;

// Refresh pull-in limit and way-back lengths
localparam integer PGW_TBL_REF_PULLIN = 'hB3;
localparam integer PGW_TBL_REF_BACK_CBT = 'hB4;
localparam integer PGW_TBL_REF_BACK_WL = 'hB5;
