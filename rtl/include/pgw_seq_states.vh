// Sequencer states

localparam integer ST_W = 5;
localparam [ST_W-1:0] ST_IDLE = 5'd0;
localparam [ST_W-1:0] ST_INIT = 5'd1;
localparam [ST_W-1:0] ST_INIT_DRAIN = 5'd2;
localparam [ST_W-1:0] ST_DLY = 5'd3;
localparam [ST_W-1:0] ST_BRANCH = 5'd4;
localparam [ST_W-1:0] ST_STEP_NEXT = 5'd5;
localparam [ST_W-1:0] ST_STEP_OWN = 5'd6;
localparam [ST_W-1:0] ST_STEP_RUN = 5'd7;
localparam [ST_W-1:0] ST_STEP_CLEAN = 5'd8;
localparam [ST_W-1:0] ST_STEP_RET = 5'd9;
localparam [ST_W-1:0] ST_KILL = 5'd10;
localparam [ST_W-1:0] ST_FALLBACK = 5'd11;
localparam [ST_W-1:0] ST_STORE = 5'd12;
localparam [ST_W-1:0] ST_STORE_DRAIN = 5'd13;
localparam [ST_W-1:0] ST_FAIL = 5'd14;
localparam [ST_W-1:0] ST_END = 5'd15;
localparam [ST_W-1:0] ST_JOIN = 5'd16;
localparam [ST_W-1:0] ST_OP_ENTER = 5'd17;
localparam [ST_W-1:0] ST_OP_WAIT = 5'd18;
localparam [ST_W-1:0] ST_OP_EXIT = 5'd19;
localparam [ST_W-1:0] ST_HOLD = 5'd20;
localparam [ST_W-1:0] ST_COLD = 5'd21;
localparam [ST_W-1:0] ST_PROG = 5'd22;
localparam [ST_W-1:0] ST_OP_CODES = 5'd23;
localparam [ST_W-1:0] ST_ZERO = 5'd24;
localparam [ST_W-1:0] ST_ZERO_WAIT = 5'd25;
localparam [ST_W-1:0] ST_FSP_VREF = 5'd26;
localparam [ST_W-1:0] ST_INIT_DFLT = 5'd27;

// Causes of an abort
localparam integer WHY_W = 2;
localparam [WHY_W-1:0] WHY_NONE = 2'd0;
localparam [WHY_W-1:0] WHY_WDOG = 2'd1;
localparam [WHY_W-1:0] WHY_SOFT = 2'd2;
localparam [WHY_W-1:0] WHY_RESTART = 2'd3;
