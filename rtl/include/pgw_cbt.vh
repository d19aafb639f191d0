// Command bus training step states and codes

// Step states
localparam integer PGW_CBT_STATE_W = 5;
localparam [4:0] PGW_CBT_S_IDLE = 5'd0;
localparam [4:0] PGW_CBT_S_SNAP = 5'd1;
localparam [4:0] PGW_CBT_S_ENTRY_MRW = 5'd2;
localparam [4:0] PGW_CBT_S_CKE_LO = 5'd3;
localparam [4:0] PGW_CBT_S_CAENT = 5'd4;
localparam [4:0] PGW_CBT_S_VL_MARK = 5'd5;
localparam [4:0] PGW_CBT_S_VL_DS = 5'd6;
localparam [4:0] PGW_CBT_S_VL_DH = 5'd7;
localparam [4:0] PGW_CBT_S_VL_SETTLE = 5'd8;
localparam [4:0] PGW_CBT_S_SWEEP = 5'd9;
localparam [4:0] PGW_CBT_S_EXIT_CKE = 5'd10;
localparam [4:0] PGW_CBT_S_EXIT_MRW_CBT = 5'd11;
localparam [4:0] PGW_CBT_S_EXIT_MRW_VREF = 5'd12;
localparam [4:0] PGW_CBT_S_DRAIN = 5'd13;
localparam [4:0] PGW_CBT_S_CL_RESTORE = 5'd14;
localparam [4:0] PGW_CBT_S_CL_WAIT_DH = 5'd15;
localparam [4:0] PGW_CBT_S_CL_VREF_MRW = 5'd16;
localparam [4:0] PGW_CBT_S_CL_RESTORE_ALL = 5'd17;
localparam [4:0] PGW_CBT_S_FINISH = 5'd18;
localparam [4:0] PGW_CBT_S_KILL_DRAIN = 5'd19;
localparam [4:0] PGW_CBT_S_FSP_MRW = 5'd20;
localparam [4:0] PGW_CBT_S_PARK_LO = 5'd21;
localparam [4:0] PGW_CBT_S_SW_WAIT = 5'd22;
localparam [4:0] PGW_CBT_S_PARK_HI = 5'd23;
localparam [4:0] PGW_CBT_S_BORROW_DEF = 5'd24;
localparam [4:0] PGW_CBT_S_REF_DRAIN = 5'd25;
localparam [4:0] PGW_CBT_S_REF_HOLD = 5'd26;
localparam [4:0] PGW_CBT_S_REF_CS = 5'd27;
localparam [4:0] PGW_CBT_S_REF_CA = 5'd28;
localparam [4:0] PGW_CBT_S_REF_APPLY = 5'd29;
localparam [4:0] PGW_CBT_S_REF_PULSE = 5'd30;
localparam [4:0] PGW_CBT_S_REF_VREF = 5'd31;

// Mode lane levels
localparam [1:0] PGW_CBT_MODE_OFF = 2'd0;
localparam [1:0] PGW_CBT_MODE_HIGH = 2'd1;
localparam [1:0] PGW_CBT_MODE_LOW = 2'd2;
