// Device initialization commands

module pgw_seq_init (
    clk,
    rst_n,
    csr_table,
    init_go,
    init_prog,
    init_sp,
    init_clk_sp,
    init_stop,
    init_busy,
    init_cmd_valid,
    cmd_ready,
    init_cmd_op,
    init_cmd_rank,
    init_cmd_addr,
    init_cmd_data,
    init_cmd_wait_idx
);

  parameter integer NUM_RANK = 2;

  `include "pgw_defs.vh"
  `include "pgw_table.vh"

  input wire clk;
  input wire rst_n;

  // Configuration
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the initial lists, the FSP fields and the ZQ operands are read here
  input wire [PGW_TBL_BUS_W-1:0] csr_table;
  /* verilator lint_on UNUSEDSIGNAL */

  // Control
  input wire init_go;
  input wire [PGW_PROG_W-1:0] init_prog;
  input wire init_sp;
  input wire init_clk_sp;
  input wire init_stop;
  output wire init_busy;

  // Command port
  output reg init_cmd_valid;
  input wire cmd_ready;
  output reg [PGW_OP_W-1:0] init_cmd_op;
  output reg init_cmd_rank;
  output reg [5:0] init_cmd_addr;
  output reg [7:0] init_cmd_data;
  output reg [PGW_TIDX_W-1:0] init_cmd_wait_idx;

  // Program phases
  localparam integer PH_W = 5;
  localparam [PH_W-1:0] PH_IDLE = 5'd0;
  localparam [PH_W-1:0] PH_PRE_RST_LO = 5'd1;
  localparam [PH_W-1:0] PH_PRE_WAIT = 5'd2;
  localparam [PH_W-1:0] PH_PRE_RST_HI = 5'd3;
  localparam [PH_W-1:0] PH_RST_LO = 5'd4;
  localparam [PH_W-1:0] PH_WAIT_INIT1 = 5'd5;
  localparam [PH_W-1:0] PH_RST_HI = 5'd6;
  localparam [PH_W-1:0] PH_WAIT_INIT3 = 5'd7;
  localparam [PH_W-1:0] PH_CKE_HI = 5'd8;
  localparam [PH_W-1:0] PH_WAIT_INIT5 = 5'd9;
  localparam [PH_W-1:0] PH_MRW = 5'd10;
  localparam [PH_W-1:0] PH_ZQ_START = 5'd11;
  localparam [PH_W-1:0] PH_WAIT_ZQCAL = 5'd12;
  localparam [PH_W-1:0] PH_ZQ_LATCH = 5'd13;
  localparam [PH_W-1:0] PH_WAIT_ZQLAT = 5'd14;
  localparam [PH_W-1:0] PH_FSP_WR = 5'd15;
  localparam [PH_W-1:0] PH_HOLD = 5'd16;
  localparam [PH_W-1:0] PH_OP_MRW = 5'd17;
  localparam [PH_W-1:0] PH_OP_CKE_LO = 5'd18;
  localparam [PH_W-1:0] PH_OP_CKE_HI = 5'd19;
  localparam [PH_W-1:0] PH_OP_WAIT_XP = 5'd20;

  localparam integer LIST_W = PGW_INIT_ENTRIES * PGW_TBL_W;
  localparam integer LAST_ENTRY_I = PGW_INIT_ENTRIES - 1;
  localparam integer LAST_RANK_I = NUM_RANK - 1;
  localparam [PGW_FIELD_IDX_W-1:0] LAST_ENTRY = LAST_ENTRY_I[PGW_FIELD_IDX_W-1:0];
  localparam [0:0] LAST_RANK = LAST_RANK_I[0:0];

  reg [PH_W-1:0] phase_q;
  reg sp_q;
  reg rank_q;
  reg list_q;
  reg [PGW_FIELD_IDX_W-1:0] entry_q;

  // Compute a field write from the table
  function [7:0] field_data;
    input [PGW_FD_OFS_W-1:0] lowest;
    input [PGW_FD_WID_W-1:0] width_m1;
    input [7:0] base;
    input value;
    reg [7:0] mask;
    begin
      mask = ~(8'hFE << width_m1) << lowest;
      field_data = (base & ~mask) | (({7'd0, value} << lowest) & mask);
    end
  endfunction

  localparam integer FIELD_WR = {28'd0, PGW_F_FSP_WR};
  localparam integer FIELD_OP = {28'd0, PGW_F_FSP_OP};
  localparam integer DESC_WR = PGW_TBL_FIELD + FIELD_WR;
  localparam integer DESC_OP = PGW_TBL_FIELD + FIELD_OP;
  localparam integer BASE_WR_SP0 = PGW_TBL_FIELD_BASE_SP0 + FIELD_WR;
  localparam integer BASE_WR_SP1 = PGW_TBL_FIELD_BASE_SP1 + FIELD_WR;
  localparam integer BASE_OP_SP0 = PGW_TBL_FIELD_BASE_SP0 + FIELD_OP;
  localparam integer BASE_OP_SP1 = PGW_TBL_FIELD_BASE_SP1 + FIELD_OP;

  // Build the FSP writes from the base of the clock's set point
  wire [PGW_FD_MA_W-1:0] ma_wr = csr_table[DESC_WR*PGW_TBL_W+PGW_FD_MA_LSB+:PGW_FD_MA_W];
  wire [PGW_FD_OFS_W-1:0] lowest_wr = csr_table[DESC_WR*PGW_TBL_W+PGW_FD_OFS_LSB+:PGW_FD_OFS_W];
  wire [PGW_FD_WID_W-1:0] width_wr = csr_table[DESC_WR*PGW_TBL_W+PGW_FD_WID_LSB+:PGW_FD_WID_W];
  wire [PGW_FD_MA_W-1:0] ma_op = csr_table[DESC_OP*PGW_TBL_W+PGW_FD_MA_LSB+:PGW_FD_MA_W];
  wire [PGW_FD_OFS_W-1:0] lowest_op = csr_table[DESC_OP*PGW_TBL_W+PGW_FD_OFS_LSB+:PGW_FD_OFS_W];
  wire [PGW_FD_WID_W-1:0] width_op = csr_table[DESC_OP*PGW_TBL_W+PGW_FD_WID_LSB+:PGW_FD_WID_W];
  wire [7:0] base_wr = init_clk_sp ? csr_table[BASE_WR_SP1*PGW_TBL_W+:8] :
      csr_table[BASE_WR_SP0*PGW_TBL_W+:8];
  wire [7:0] base_op = init_clk_sp ? csr_table[BASE_OP_SP1*PGW_TBL_W+:8] :
      csr_table[BASE_OP_SP0*PGW_TBL_W+:8];
  wire [7:0] fsp_wr_data = field_data(lowest_wr, width_wr, base_wr, list_q);
  wire [7:0] op_only_data = field_data(lowest_op, width_op, base_op, sp_q);
  wire [7:0] op_data = field_data(lowest_wr, width_wr, op_only_data, sp_q);

  // Select the initial list being written
  wire [LIST_W-1:0] init_list = list_q ? csr_table[PGW_TBL_INIT_SP1*PGW_TBL_W+:LIST_W] :
      csr_table[PGW_TBL_INIT_SP0*PGW_TBL_W+:LIST_W];
  wire [PGW_TBL_W-1:0] entry = init_list[entry_q*PGW_TBL_W+:PGW_TBL_W];
  wire entry_valid = entry[PGW_IE_VALID_BIT];
  wire [6:0] zq_start_op = csr_table[PGW_TBL_MPC_ZQ_START*PGW_TBL_W+:7];
  wire [6:0] zq_latch_op = csr_table[PGW_TBL_MPC_ZQ_LATCH*PGW_TBL_W+:7];
  wire last_rank = (rank_q == LAST_RANK);

  // Build the next command of the program
  reg next_valid;
  reg [PGW_OP_W-1:0] next_op;
  reg [5:0] next_addr;
  reg [7:0] next_data;
  reg [PGW_TIDX_W-1:0] next_wait;

  always @* begin
    next_valid = 1'b1;
    next_op = PGW_OP_WAIT;
    next_addr = 6'd0;
    next_data = 8'd0;
    next_wait = PGW_T_NONE;
    case (phase_q)
      PH_PRE_RST_LO, PH_RST_LO, PH_HOLD: next_op = PGW_OP_RST_LO;
      PH_PRE_WAIT, PH_WAIT_INIT1: next_wait = PGW_T_INIT1;
      PH_PRE_RST_HI, PH_RST_HI: next_op = PGW_OP_RST_HI;
      PH_WAIT_INIT3: next_wait = PGW_T_INIT3;
      PH_CKE_HI: next_op = PGW_OP_CKE_HI;
      PH_WAIT_INIT5: next_wait = PGW_T_INIT5;
      PH_MRW: begin
        next_valid = entry_valid;
        next_op = PGW_OP_MRW;
        next_addr = entry[PGW_IE_MA_LSB+:6];
        next_data = entry[PGW_IE_VAL_LSB+:8];
      end
      // The operand goes on both fields, the low six bits as the address
      PH_ZQ_START: begin
        next_op   = PGW_OP_MPC;
        next_addr = zq_start_op[5:0];
        next_data = {1'b0, zq_start_op};
      end
      PH_WAIT_ZQCAL: next_wait = PGW_T_ZQCAL;
      PH_ZQ_LATCH: begin
        next_op   = PGW_OP_MPC;
        next_addr = zq_latch_op[5:0];
        next_data = {1'b0, zq_latch_op};
      end
      PH_WAIT_ZQLAT: next_wait = PGW_T_ZQLAT;
      PH_FSP_WR: begin
        next_op   = PGW_OP_MRW;
        next_addr = ma_wr;
        next_data = fsp_wr_data;
      end
      PH_OP_MRW: begin
        next_op   = PGW_OP_MRW;
        next_addr = ma_op;
        next_data = op_data;
      end
      PH_OP_CKE_LO: next_op = PGW_OP_CKE_LO;
      PH_OP_CKE_HI: next_op = PGW_OP_CKE_HI;
      PH_OP_WAIT_XP: next_wait = PGW_T_XP;
      default: next_valid = 1'b0;
    endcase
  end

  wire slot_free = !init_cmd_valid || cmd_ready;
  wire stop_now = init_stop && (phase_q != PH_IDLE);

  // Step through the program
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= PH_IDLE;
      sp_q <= 1'b0;
      rank_q <= 1'b0;
      list_q <= 1'b1;
      entry_q <= {PGW_FIELD_IDX_W{1'b0}};
    end else if (init_go) begin
      case (init_prog)
        PGW_PROG_FALLBACK: phase_q <= PH_PRE_RST_LO;
        PGW_PROG_HOLD: phase_q <= PH_HOLD;
        PGW_PROG_OP_ENTER: phase_q <= PH_OP_MRW;
        PGW_PROG_OP_EXIT: phase_q <= PH_OP_CKE_HI;
        default: phase_q <= PH_RST_LO;
      endcase
      sp_q <= init_sp;
      rank_q <= 1'b0;
      list_q <= 1'b1;
      entry_q <= {PGW_FIELD_IDX_W{1'b0}};
    end else if (slot_free) begin
      if (stop_now) begin
        phase_q <= PH_IDLE;
      end else begin
        case (phase_q)
          PH_PRE_RST_LO: phase_q <= PH_PRE_WAIT;
          PH_PRE_WAIT: phase_q <= PH_PRE_RST_HI;
          PH_PRE_RST_HI: phase_q <= PH_RST_LO;
          PH_RST_LO: phase_q <= PH_WAIT_INIT1;
          PH_WAIT_INIT1: phase_q <= PH_RST_HI;
          PH_RST_HI: phase_q <= PH_WAIT_INIT3;
          PH_WAIT_INIT3: phase_q <= PH_CKE_HI;
          PH_CKE_HI: begin
            if (last_rank) begin
              rank_q  <= 1'b0;
              phase_q <= PH_WAIT_INIT5;
            end else begin
              rank_q <= rank_q + 1'b1;
            end
          end
          PH_WAIT_INIT5: begin
            entry_q <= {PGW_FIELD_IDX_W{1'b0}};
            list_q  <= 1'b1;
            phase_q <= PH_FSP_WR;
          end
          PH_FSP_WR: phase_q <= PH_MRW;
          // Write the list of set point 1 first, so FSP-WR ends at 0
          PH_MRW: begin
            entry_q <= entry_q + 1'b1;
            if (entry_q == LAST_ENTRY) begin
              list_q  <= 1'b0;
              phase_q <= list_q ? PH_FSP_WR : PH_ZQ_START;
            end
          end
          PH_ZQ_START: phase_q <= PH_WAIT_ZQCAL;
          PH_WAIT_ZQCAL: phase_q <= PH_ZQ_LATCH;
          PH_ZQ_LATCH: phase_q <= PH_WAIT_ZQLAT;
          PH_WAIT_ZQLAT: begin
            entry_q <= {PGW_FIELD_IDX_W{1'b0}};
            list_q  <= 1'b1;
            if (last_rank) begin
              phase_q <= PH_IDLE;
            end else begin
              rank_q  <= rank_q + 1'b1;
              phase_q <= PH_FSP_WR;
            end
          end
          PH_HOLD: phase_q <= PH_IDLE;
          PH_OP_MRW: begin
            if (last_rank) begin
              rank_q  <= 1'b0;
              phase_q <= PH_OP_CKE_LO;
            end else begin
              rank_q <= rank_q + 1'b1;
            end
          end
          PH_OP_CKE_LO: begin
            if (last_rank) phase_q <= PH_IDLE;
            else rank_q <= rank_q + 1'b1;
          end
          PH_OP_CKE_HI: begin
            if (last_rank) phase_q <= PH_OP_WAIT_XP;
            else rank_q <= rank_q + 1'b1;
          end
          PH_OP_WAIT_XP: phase_q <= PH_IDLE;
          default: phase_q <= PH_IDLE;
        endcase
      end
    end
  end

  // Hold each command until the engine takes it
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_cmd_valid <= 1'b0;
      init_cmd_op <= PGW_OP_WAIT;
      init_cmd_rank <= 1'b0;
      init_cmd_addr <= 6'd0;
      init_cmd_data <= 8'd0;
      init_cmd_wait_idx <= PGW_T_NONE;
    end else if (slot_free && !init_go) begin
      init_cmd_valid <= next_valid && !stop_now;
      init_cmd_op <= next_op;
      init_cmd_rank <= rank_q;
      init_cmd_addr <= next_addr;
      init_cmd_data <= next_data;
      init_cmd_wait_idx <= next_wait;
    end
  end

  assign init_busy = init_go || (phase_q != PH_IDLE) || init_cmd_valid;

endmodule
