// Tracking command lists and returns

module pgw_trk_cmd (
    clk,
    rst_n,
    cfg_bursts,
    cfg_lsb_ma,
    cfg_lsb_lowest,
    cfg_lsb_width,
    cfg_msb_ma,
    cfg_msb_lowest,
    cfg_msb_width,
    cfg_temp_ma,
    cfg_temp_lowest,
    cfg_temp_width,
    cfg_osc_start,
    cfg_rd_cal,
    list_start,
    list_kind,
    list_rank,
    list_temp_rank,
    list_cancel,
    cmd_withdraw,
    samples_clear,
    trk_cmd_valid,
    cmd_ready,
    trk_cmd_op,
    trk_cmd_rank,
    trk_cmd_addr,
    trk_cmd_data,
    trk_cmd_wait_idx,
    rsp_valid,
    rsp_byte,
    phy_trk_valid,
    trk_dqs,
    cmd_idle,
    cmd_run_start,
    count_valid,
    count_rank,
    count_rank_next,
    count_value,
    count_all,
    temp_valid,
    temp_value,
    rank_moves,
    bursts_seen
);

  parameter integer NUM_RANK = 2;

  `include "pgw_defs.vh"
  `include "pgw_table.vh"

  // Local sizes
  localparam integer RANK_SLOTS = 2;
  localparam integer COUNT_W = 16;
  localparam integer FIELD_W = 8;
  localparam integer MOVE_W = 2;
  localparam integer SEEN_W = 2;
  localparam integer FIFO_DEPTH = 8;
  localparam integer FIFO_PTR_W = 3;
  localparam integer FIFO_CNT_W = 4;
  localparam integer LAST_RANK_I = NUM_RANK - 1;
  localparam [0:0] LAST_RANK = LAST_RANK_I[0:0];

  // Byte moves toward the edge
  localparam [MOVE_W-1:0] MOVE_NONE = 2'b00;
  localparam [MOVE_W-1:0] MOVE_LATER = 2'b01;
  localparam [MOVE_W-1:0] MOVE_EARLIER = 2'b10;

  // Commands in the response order
  localparam integer KIND_W = 3;
  localparam [KIND_W-1:0] KIND_OTHER = 3'd0;
  localparam [KIND_W-1:0] KIND_LSB = 3'd1;
  localparam [KIND_W-1:0] KIND_MSB = 3'd2;
  localparam [KIND_W-1:0] KIND_TEMP = 3'd3;
  localparam [KIND_W-1:0] KIND_BURST = 3'd4;
  localparam integer ENTRY_W = KIND_W + 1;

  // Command lists, and kind 3 starts one oscillator run
  localparam integer LIST_W = 2;
  localparam [LIST_W-1:0] LIST_WINDOW = 2'd0;
  localparam [LIST_W-1:0] LIST_OSC = 2'd1;
  localparam [LIST_W-1:0] LIST_PROBE = 2'd2;

  // Positions within a list
  localparam integer POS_W = 3;
  localparam [POS_W-1:0] POS_LSB = 3'd0;
  localparam [POS_W-1:0] POS_MSB = 3'd1;
  localparam [POS_W-1:0] POS_TEMP = 3'd2;
  localparam [POS_W-1:0] POS_BURST = 3'd3;
  localparam [POS_W-1:0] POS_START = 3'd4;
  localparam [POS_W-1:0] POS_WAIT = 3'd5;
  localparam [POS_W-1:0] POS_END = 3'd6;

  input wire clk;
  input wire rst_n;

  // Table fields and operands
  input wire [1:0] cfg_bursts;
  input wire [PGW_FD_MA_W-1:0] cfg_lsb_ma;
  input wire [PGW_FD_OFS_W-1:0] cfg_lsb_lowest;
  input wire [PGW_FD_WID_W-1:0] cfg_lsb_width;
  input wire [PGW_FD_MA_W-1:0] cfg_msb_ma;
  input wire [PGW_FD_OFS_W-1:0] cfg_msb_lowest;
  input wire [PGW_FD_WID_W-1:0] cfg_msb_width;
  input wire [PGW_FD_MA_W-1:0] cfg_temp_ma;
  input wire [PGW_FD_OFS_W-1:0] cfg_temp_lowest;
  input wire [PGW_FD_WID_W-1:0] cfg_temp_width;
  input wire [6:0] cfg_osc_start;
  input wire [6:0] cfg_rd_cal;

  // List control
  input wire list_start;
  input wire [LIST_W-1:0] list_kind;
  input wire list_rank;
  input wire list_temp_rank;
  input wire list_cancel;
  input wire cmd_withdraw;
  input wire samples_clear;

  // Command port
  output reg trk_cmd_valid;
  input wire cmd_ready;
  output reg [PGW_OP_W-1:0] trk_cmd_op;
  output reg trk_cmd_rank;
  output reg [5:0] trk_cmd_addr;
  output reg [7:0] trk_cmd_data;
  output reg [PGW_TIDX_W-1:0] trk_cmd_wait_idx;

  // Returns
  input wire rsp_valid;
  input wire [7:0] rsp_byte;
  input wire phy_trk_valid;
  input wire [RANK_SLOTS*PGW_BYTES-1:0] trk_dqs;

  // Results
  output wire cmd_idle;
  output wire cmd_run_start;
  output reg count_valid;
  output reg count_rank;
  output wire count_rank_next;
  output reg [COUNT_W-1:0] count_value;
  output reg [RANK_SLOTS*COUNT_W-1:0] count_all;
  output reg temp_valid;
  output reg [FIELD_W-1:0] temp_value;
  output wire [RANK_SLOTS*PGW_BYTES*MOVE_W-1:0] rank_moves;
  output reg [RANK_SLOTS*SEEN_W-1:0] bursts_seen;

  integer i;
  genvar g;

  // Take a field from MRR data with its descriptor
  function automatic [FIELD_W-1:0] field_value;
    input [7:0] data;
    input [PGW_FD_OFS_W-1:0] lowest;
    input [PGW_FD_WID_W-1:0] width;
    reg [FIELD_W-1:0] mask;
    begin
      mask = ~({FIELD_W{1'b1}} << ({1'b0, width} + 4'd1));
      field_value = (data >> lowest) & mask;
    end
  endfunction

  // List position and the command on offer
  reg list_on_q;
  reg [LIST_W-1:0] list_q;
  reg [POS_W-1:0] pos_q;
  reg pos_rank_q;
  reg [1:0] pos_sub_q;
  reg temp_rank_q;
  reg [KIND_W-1:0] cmd_kind_q;

  // Response and read order
  reg [ENTRY_W-1:0] rsp_fifo_q[0:FIFO_DEPTH-1];
  reg [FIFO_PTR_W-1:0] rsp_head_q;
  reg [FIFO_PTR_W-1:0] rsp_tail_q;
  reg [FIFO_CNT_W-1:0] rsp_count_q;
  reg [ENTRY_W-1:0] rd_fifo_q[0:FIFO_DEPTH-1];
  reg [FIFO_PTR_W-1:0] rd_head_q;
  reg [FIFO_PTR_W-1:0] rd_tail_q;
  reg [FIFO_CNT_W-1:0] rd_count_q;

  // Counts and samples
  reg [RANK_SLOTS*FIELD_W-1:0] lsb_q;
  reg [RANK_SLOTS*PGW_BYTES-1:0] all_high_q;
  reg [RANK_SLOTS*PGW_BYTES-1:0] all_low_q;

  wire cmd_fire = trk_cmd_valid && cmd_ready;
  wire rsp_take = rsp_valid && (rsp_count_q != 0);
  wire rd_take = phy_trk_valid && (rd_count_q != 0);
  wire [ENTRY_W-1:0] rsp_entry = rsp_fifo_q[rsp_head_q];
  wire [ENTRY_W-1:0] rd_entry = rd_fifo_q[rd_head_q];
  wire [KIND_W-1:0] rsp_kind = rsp_entry[KIND_W:1];
  wire rsp_rank = (NUM_RANK > 1) && rsp_entry[0];
  wire [KIND_W-1:0] rd_kind = rd_entry[KIND_W:1];
  wire rd_rank = (NUM_RANK > 1) && rd_entry[0];

  // Find the next command of the list
  reg [POS_W-1:0] next_pos;
  reg next_rank;
  reg [1:0] next_sub;

  always @* begin
    next_pos  = POS_END;
    next_rank = pos_rank_q;
    next_sub  = 2'd0;
    case (pos_q)
      POS_START: begin
        if (list_q == LIST_OSC) begin
          next_pos = POS_WAIT;
        end else if (list_q == LIST_WINDOW && pos_rank_q != LAST_RANK) begin
          next_pos  = POS_START;
          next_rank = 1'b1;
        end
      end
      POS_WAIT: next_pos = POS_LSB;
      POS_LSB:  next_pos = POS_MSB;
      POS_MSB: begin
        if (list_q == LIST_WINDOW) begin
          if (pos_rank_q != LAST_RANK) begin
            next_pos  = POS_LSB;
            next_rank = 1'b1;
          end else begin
            next_pos = POS_TEMP;
          end
        end
      end
      POS_TEMP: begin
        next_pos  = POS_BURST;
        next_rank = 1'b0;
      end
      POS_BURST: begin
        if (pos_sub_q + 2'd1 < cfg_bursts) begin
          next_pos = POS_BURST;
          next_sub = pos_sub_q + 2'd1;
        end else if (list_q == LIST_WINDOW) begin
          if (pos_rank_q != LAST_RANK) begin
            next_pos  = POS_BURST;
            next_rank = 1'b1;
          end else begin
            next_pos  = POS_START;
            next_rank = 1'b0;
          end
        end
      end
      default:  next_pos = POS_END;
    endcase
  end

  // Find the first command of a new list
  wire [POS_W-1:0] first_pos = (list_kind == LIST_WINDOW) ? POS_LSB :
      ((list_kind == LIST_PROBE) ? POS_BURST : POS_START);
  wire [POS_W-1:0] show_pos = list_start ? first_pos : next_pos;
  wire show_rank = list_start ? list_rank : next_rank;
  wire show_temp_rank = list_start ? list_temp_rank : temp_rank_q;
  wire list_next = cmd_fire && list_on_q && !list_cancel && !cmd_withdraw;

  // Present the command of a list position
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_on_q <= 1'b0;
      list_q <= LIST_WINDOW;
      pos_q <= POS_END;
      pos_rank_q <= 1'b0;
      pos_sub_q <= 2'd0;
      temp_rank_q <= 1'b0;
      cmd_kind_q <= KIND_OTHER;
      trk_cmd_valid <= 1'b0;
      trk_cmd_op <= PGW_OP_WAIT;
      trk_cmd_rank <= 1'b0;
      trk_cmd_addr <= 6'd0;
      trk_cmd_data <= 8'd0;
      trk_cmd_wait_idx <= PGW_T_NONE;
    end else if (list_start || list_next) begin
      if (list_start) begin
        list_q <= list_kind;
        temp_rank_q <= list_temp_rank;
      end
      list_on_q <= (show_pos != POS_END);
      pos_q <= show_pos;
      pos_rank_q <= show_rank;
      pos_sub_q <= list_start ? 2'd0 : next_sub;
      trk_cmd_valid <= (show_pos != POS_END);
      trk_cmd_rank <= (NUM_RANK > 1) && show_rank;
      trk_cmd_addr <= 6'd0;
      trk_cmd_data <= 8'd0;
      trk_cmd_wait_idx <= PGW_T_NONE;
      cmd_kind_q <= KIND_OTHER;
      case (show_pos)
        POS_LSB: begin
          trk_cmd_op   <= PGW_OP_MRR;
          trk_cmd_addr <= cfg_lsb_ma;
          cmd_kind_q   <= KIND_LSB;
        end
        POS_MSB: begin
          trk_cmd_op   <= PGW_OP_MRR;
          trk_cmd_addr <= cfg_msb_ma;
          cmd_kind_q   <= KIND_MSB;
        end
        POS_TEMP: begin
          trk_cmd_op   <= PGW_OP_MRR;
          trk_cmd_rank <= (NUM_RANK > 1) && show_temp_rank;
          trk_cmd_addr <= cfg_temp_ma;
          cmd_kind_q   <= KIND_TEMP;
        end
        POS_BURST: begin
          trk_cmd_op   <= PGW_OP_MPC_RD;
          trk_cmd_data <= {1'b0, cfg_rd_cal};
          cmd_kind_q   <= KIND_BURST;
        end
        POS_START: begin
          trk_cmd_op   <= PGW_OP_MPC;
          trk_cmd_data <= {1'b0, cfg_osc_start};
        end
        default: begin
          trk_cmd_op <= PGW_OP_WAIT;
          trk_cmd_wait_idx <= PGW_T_OSC_RUN;
        end
      endcase
    end else begin
      // Withdraw a WAIT on a cancel, and hold any other command until taken
      if (list_cancel || cmd_withdraw) list_on_q <= 1'b0;
      if (cmd_withdraw || cmd_fire || (list_cancel && trk_cmd_op == PGW_OP_WAIT)) begin
        trk_cmd_valid <= 1'b0;
      end
    end
  end

  // Keep the response and read order
  wire [ENTRY_W-1:0] cmd_entry = {cmd_kind_q, trk_cmd_rank};
  wire cmd_read = (cmd_kind_q != KIND_OTHER);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_head_q  <= {FIFO_PTR_W{1'b0}};
      rsp_tail_q  <= {FIFO_PTR_W{1'b0}};
      rsp_count_q <= {FIFO_CNT_W{1'b0}};
      rd_head_q   <= {FIFO_PTR_W{1'b0}};
      rd_tail_q   <= {FIFO_PTR_W{1'b0}};
      rd_count_q  <= {FIFO_CNT_W{1'b0}};
      for (i = 0; i < FIFO_DEPTH; i = i + 1) begin
        rsp_fifo_q[i] <= {ENTRY_W{1'b0}};
        rd_fifo_q[i]  <= {ENTRY_W{1'b0}};
      end
    end else begin
      if (cmd_fire) begin
        rsp_fifo_q[rsp_tail_q] <= cmd_entry;
        rsp_tail_q <= rsp_tail_q + 1'b1;
      end
      if (rsp_take) rsp_head_q <= rsp_head_q + 1'b1;
      rsp_count_q <= rsp_count_q + {{(FIFO_CNT_W - 1) {1'b0}}, cmd_fire} -
          {{(FIFO_CNT_W - 1) {1'b0}}, rsp_take};
      if (cmd_fire && cmd_read) begin
        rd_fifo_q[rd_tail_q] <= cmd_entry;
        rd_tail_q <= rd_tail_q + 1'b1;
      end
      if (rd_take) rd_head_q <= rd_head_q + 1'b1;
      rd_count_q <= rd_count_q + {{(FIFO_CNT_W - 1) {1'b0}}, cmd_fire && cmd_read} -
          {{(FIFO_CNT_W - 1) {1'b0}}, rd_take};
    end
  end

  // Take the count fields and the MR4 field as they return
  wire [FIELD_W-1:0] lsb_field = field_value(rsp_byte, cfg_lsb_lowest, cfg_lsb_width);
  wire [FIELD_W-1:0] msb_field = field_value(rsp_byte, cfg_msb_lowest, cfg_msb_width);
  wire [FIELD_W-1:0] temp_field = field_value(rsp_byte, cfg_temp_lowest, cfg_temp_width);
  wire count_take = rsp_take && (rsp_kind == KIND_MSB);
  wire [COUNT_W-1:0] count_new = {msb_field, lsb_q[rsp_rank*FIELD_W+:FIELD_W]};

  // Give the counted rank of the next clock, for a register that selects by it
  assign count_rank_next = count_take ? rsp_rank : count_rank;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lsb_q <= {RANK_SLOTS * FIELD_W{1'b0}};
      count_all <= {RANK_SLOTS * COUNT_W{1'b0}};
      count_value <= {COUNT_W{1'b0}};
      count_valid <= 1'b0;
      count_rank <= 1'b0;
      temp_valid <= 1'b0;
      temp_value <= {FIELD_W{1'b0}};
    end else begin
      count_valid <= count_take;
      temp_valid  <= rsp_take && (rsp_kind == KIND_TEMP);
      if (rsp_take && rsp_kind == KIND_LSB) begin
        lsb_q[rsp_rank*FIELD_W+:FIELD_W] <= lsb_field;
      end

      // Keep the newest count apart from the per-rank copies, so that the
      // offset pipeline reads it without a rank select
      if (count_take) begin
        count_all[rsp_rank*COUNT_W+:COUNT_W] <= count_new;
        count_value <= count_new;
        count_rank <= rsp_rank;
      end
      if (rsp_take && rsp_kind == KIND_TEMP) temp_value <= temp_field;
    end
  end

  // Narrow the samples of each rank's bursts
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      all_high_q  <= {RANK_SLOTS * PGW_BYTES{1'b1}};
      all_low_q   <= {RANK_SLOTS * PGW_BYTES{1'b1}};
      bursts_seen <= {RANK_SLOTS * SEEN_W{1'b0}};
    end else if (samples_clear) begin
      all_high_q  <= {RANK_SLOTS * PGW_BYTES{1'b1}};
      all_low_q   <= {RANK_SLOTS * PGW_BYTES{1'b1}};
      bursts_seen <= {RANK_SLOTS * SEEN_W{1'b0}};
    end else if (rd_take && rd_kind == KIND_BURST) begin
      for (i = 0; i < PGW_BYTES; i = i + 1) begin
        all_high_q[rd_rank*PGW_BYTES+i] <= all_high_q[rd_rank*PGW_BYTES+i] &
            trk_dqs[rd_rank*PGW_BYTES+i];
        all_low_q[rd_rank*PGW_BYTES+i] <= all_low_q[rd_rank*PGW_BYTES+i] &
            !trk_dqs[rd_rank*PGW_BYTES+i];
      end
      bursts_seen[rd_rank*SEEN_W+:SEEN_W] <= bursts_seen[rd_rank*SEEN_W+:SEEN_W] + 1'b1;
    end
  end

  // Move a byte earlier when all samples are high and later when all are low
  generate
    for (g = 0; g < RANK_SLOTS * PGW_BYTES; g = g + 1) begin : g_moves
      assign rank_moves[g*MOVE_W+:MOVE_W] = all_high_q[g] ? MOVE_EARLIER :
          (all_low_q[g] ? MOVE_LATER : MOVE_NONE);
    end
  endgenerate

  assign cmd_idle = !list_on_q && !trk_cmd_valid && (rsp_count_q == 0);
  assign cmd_run_start = cmd_fire && (trk_cmd_op == PGW_OP_MPC);

endmodule
