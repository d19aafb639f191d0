// Result set write and restore

module pgw_seq_res (
    clk,
    rst_n,
    csr_table,
    store_go_write,
    store_go_restore,
    store_sp,
    store_stop,
    store_lead_done,
    record_we,
    record_rank,
    record_data,
    store_busy,
    store_cmd_valid,
    cmd_ready,
    store_cmd_op,
    store_cmd_rank,
    store_cmd_addr,
    store_cmd_data,
    store_commit_ca,
    store_commit_dq,
    store_commit_rank,
    store_commit_code,
    store_dly_valid,
    dly_req_ready,
    store_dly_op,
    store_dly_rank,
    store_dly_group,
    store_dly_mask,
    store_dly_codes,
    dly_rsp_valid,
    seq_dly_rd_rank,
    seq_dly_rd_slot,
    dly_rd_data,
    seq_res_valid,
    res_ready,
    seq_res_we,
    seq_res_addr,
    seq_res_wdata,
    res_rvalid,
    res_rdata
);

  parameter integer NUM_RANK = 2;

  `include "pgw_defs.vh"
  `include "pgw_table.vh"

  localparam integer RECORD_SLOTS = 9;
  localparam integer RECORD_W = RECORD_SLOTS * 16;

  input wire clk;
  input wire rst_n;

  // Configuration
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the VREF field entries of the table are read here
  input wire [PGW_TBL_BUS_W-1:0] csr_table;
  /* verilator lint_on UNUSEDSIGNAL */

  // Control
  input wire store_go_write;
  input wire store_go_restore;
  input wire store_sp;
  input wire store_stop;
  output wire store_lead_done;

  // Training record of slots 54 to 62, for the set point of store_sp
  input wire record_we;
  input wire record_rank;
  input wire [RECORD_W-1:0] record_data;
  output wire store_busy;

  // Command port
  output reg store_cmd_valid;
  input wire cmd_ready;
  output wire [PGW_OP_W-1:0] store_cmd_op;
  output wire store_cmd_rank;
  output reg [5:0] store_cmd_addr;
  output reg [7:0] store_cmd_data;

  // VREF field writes, in their issue clock
  output reg store_commit_ca;
  output reg store_commit_dq;
  output reg store_commit_rank;
  output reg [PGW_VCODE_W-1:0] store_commit_code;

  // Delay register port
  output reg store_dly_valid;
  input wire dly_req_ready;
  output reg [PGW_DLY_OP_W-1:0] store_dly_op;
  output wire store_dly_rank;
  output wire [PGW_GRP_W-1:0] store_dly_group;
  output wire [PGW_LANES-1:0] store_dly_mask;
  output wire [PGW_LANE_CODES_W-1:0] store_dly_codes;
  input wire dly_rsp_valid;
  output wire seq_dly_rd_rank;
  output wire [PGW_SLOT_W-1:0] seq_dly_rd_slot;
  input wire [PGW_TAP_W-1:0] dly_rd_data;

  // Results store port
  output reg seq_res_valid;
  input wire res_ready;
  output reg seq_res_we;
  output wire [7:0] seq_res_addr;
  output reg [15:0] seq_res_wdata;
  input wire res_rvalid;
  input wire [15:0] res_rdata;

  // Store states
  localparam integer ST_W = 5;
  localparam [ST_W-1:0] ST_IDLE = 5'd0;
  localparam [ST_W-1:0] ST_W_READ = 5'd1;
  localparam [ST_W-1:0] ST_W_LOAD = 5'd2;
  localparam [ST_W-1:0] ST_W_SEND = 5'd3;
  localparam [ST_W-1:0] ST_R_NEXT = 5'd4;
  localparam [ST_W-1:0] ST_R_READ = 5'd5;
  localparam [ST_W-1:0] ST_R_RDATA = 5'd6;
  localparam [ST_W-1:0] ST_R_WRITE = 5'd7;
  localparam [ST_W-1:0] ST_R_WRSP = 5'd8;
  localparam [ST_W-1:0] ST_R_APPLY = 5'd9;
  localparam [ST_W-1:0] ST_R_ARSP = 5'd10;
  localparam [ST_W-1:0] ST_R_MRW_CA = 5'd11;
  localparam [ST_W-1:0] ST_R_MRW_DQ = 5'd12;
  localparam [ST_W-1:0] ST_V_NEXT = 5'd13;
  localparam [ST_W-1:0] ST_V_READ = 5'd14;
  localparam [ST_W-1:0] ST_V_RDATA = 5'd15;
  localparam [ST_W-1:0] ST_V_MRW_FSP = 5'd16;
  localparam [ST_W-1:0] ST_V_MRW_CA = 5'd17;
  localparam [ST_W-1:0] ST_V_MRW_DQ = 5'd18;
  localparam [ST_W-1:0] ST_V_MRW_BACK = 5'd19;
  localparam [ST_W-1:0] ST_V_GAP = 5'd20;
  localparam [ST_W-1:0] ST_V_WRITE = 5'd21;
  localparam [ST_W-1:0] ST_V_WRSP = 5'd22;
  localparam [ST_W-1:0] ST_V_APPLY = 5'd23;
  localparam [ST_W-1:0] ST_V_ARSP = 5'd24;

  localparam integer LAST_CODE_I = PGW_NUM_DLY_SLOTS - 1;
  localparam integer LAST_RANK_I = NUM_RANK - 1;
  localparam [PGW_SLOT_W-1:0] SLOT_LAST_CODE = LAST_CODE_I[PGW_SLOT_W-1:0];
  localparam [0:0] LAST_RANK = LAST_RANK_I[0:0];

  // Slot numbers at slot width
  localparam [PGW_SLOT_W-1:0] SLOT_CA = PGW_SLOT_CA[PGW_SLOT_W-1:0];
  localparam [PGW_SLOT_W-1:0] SLOT_CS = PGW_SLOT_CS[PGW_SLOT_W-1:0];
  localparam [PGW_SLOT_W-1:0] SLOT_WDQS = PGW_SLOT_WDQS[PGW_SLOT_W-1:0];
  localparam [PGW_SLOT_W-1:0] SLOT_GATE = PGW_SLOT_GATE[PGW_SLOT_W-1:0];
  localparam [PGW_SLOT_W-1:0] SLOT_GATE_COARSE = PGW_SLOT_GATE_COARSE[PGW_SLOT_W-1:0];
  localparam [PGW_SLOT_W-1:0] SLOT_TRK = PGW_SLOT_TRK[PGW_SLOT_W-1:0];
  localparam [PGW_SLOT_W-1:0] SLOT_RDQ = PGW_SLOT_RDQ[PGW_SLOT_W-1:0];
  localparam [PGW_SLOT_W-1:0] SLOT_WDQ = PGW_SLOT_WDQ[PGW_SLOT_W-1:0];
  localparam [PGW_SLOT_W-1:0] SLOT_VREF_CA = PGW_SLOT_VREF_CA[PGW_SLOT_W-1:0];
  localparam [PGW_SLOT_W-1:0] SLOT_VREF_DQ = PGW_SLOT_VREF_DQ[PGW_SLOT_W-1:0];
  localparam [PGW_SLOT_W-1:0] SLOT_HVREF = PGW_SLOT_HVREF[PGW_SLOT_W-1:0];
  localparam [PGW_SLOT_W-1:0] SLOT_RECORD = PGW_SLOT_CBT_RECORD[PGW_SLOT_W-1:0];
  localparam [PGW_SLOT_W-1:0] SLOT_RECORD_LAST = PGW_SLOT_CBT_LAST[PGW_SLOT_W-1:0];
  localparam [PGW_SLOT_W-1:0] SLOT_LAST = PGW_SLOT_VALID[PGW_SLOT_W-1:0];
  localparam integer LANE_W = PGW_SLOT_W;

  reg [ST_W-1:0] state_q;
  reg lead_q;
  reg sp_q;
  reg rank_q;
  reg [PGW_SLOT_W-1:0] slot_q;
  reg [PGW_TAP_W-1:0] code_q;
  reg [PGW_VCODE_W-1:0] vref_ca_q;
  reg [PGW_VCODE_W-1:0] vref_dq_q;
  reg [PGW_GRP_W-1:0] group_q;
  reg [LANE_W-1:0] lane_q;

  wire last_rank = (rank_q == LAST_RANK);

  // Map the slot to its code group and lane
  reg [PGW_GRP_W-1:0] slot_group;
  reg [PGW_SLOT_W-1:0] slot_base;

  always @* begin
    if (slot_q < SLOT_CS) begin
      slot_group = PGW_GRP_CA;
      slot_base  = SLOT_CA;
    end else if (slot_q < SLOT_WDQS) begin
      slot_group = PGW_GRP_CS;
      slot_base  = SLOT_CS;
    end else if (slot_q < SLOT_GATE) begin
      slot_group = PGW_GRP_WDQS;
      slot_base  = SLOT_WDQS;
    end else if (slot_q < SLOT_GATE_COARSE) begin
      slot_group = PGW_GRP_GATE;
      slot_base  = SLOT_GATE;
    end else if (slot_q < SLOT_TRK) begin
      slot_group = PGW_GRP_GATE_COARSE;
      slot_base  = SLOT_GATE_COARSE;
    end else if (slot_q < SLOT_RDQ) begin
      slot_group = PGW_GRP_TRK;
      slot_base  = SLOT_TRK;
    end else if (slot_q < SLOT_WDQ) begin
      slot_group = PGW_GRP_RDQ;
      slot_base  = SLOT_RDQ;
    end else if (slot_q < SLOT_VREF_CA) begin
      slot_group = PGW_GRP_WDQ;
      slot_base  = SLOT_WDQ;
    end else if (slot_q == SLOT_VREF_CA) begin
      slot_group = PGW_GRP_VREF_CA;
      slot_base  = SLOT_VREF_CA;
    end else if (slot_q == SLOT_VREF_DQ) begin
      slot_group = PGW_GRP_VREF_DQ;
      slot_base  = SLOT_VREF_DQ;
    end else begin
      slot_group = PGW_GRP_HVREF;
      slot_base  = SLOT_HVREF;
    end
  end

  wire [LANE_W-1:0] slot_lane = slot_q - slot_base;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_q <= PGW_GRP_CA;
      lane_q  <= {LANE_W{1'b0}};
    end else begin
      group_q <= slot_group;
      lane_q  <= slot_lane;
    end
  end

  // Compute a field write from the table
  function [7:0] field_data;
    input [PGW_FD_OFS_W-1:0] lowest;
    input [PGW_FD_WID_W-1:0] width_m1;
    input [7:0] base;
    input [PGW_VCODE_W-1:0] value;
    reg [7:0] mask;
    begin
      mask = ~(8'hFE << width_m1) << lowest;
      field_data = (base & ~mask) | (({1'b0, value} << lowest) & mask);
    end
  endfunction

  localparam integer FIELD_CA = {28'd0, PGW_F_VREF_CA};
  localparam integer FIELD_DQ = {28'd0, PGW_F_VREF_DQ};
  localparam integer DESC_CA = PGW_TBL_FIELD + FIELD_CA;
  localparam integer DESC_DQ = PGW_TBL_FIELD + FIELD_DQ;
  localparam integer BASE_CA_SP0 = PGW_TBL_FIELD_BASE_SP0 + FIELD_CA;
  localparam integer BASE_CA_SP1 = PGW_TBL_FIELD_BASE_SP1 + FIELD_CA;
  localparam integer BASE_DQ_SP0 = PGW_TBL_FIELD_BASE_SP0 + FIELD_DQ;
  localparam integer BASE_DQ_SP1 = PGW_TBL_FIELD_BASE_SP1 + FIELD_DQ;

  wire [PGW_FD_MA_W-1:0] ma_ca = csr_table[DESC_CA*PGW_TBL_W+PGW_FD_MA_LSB+:PGW_FD_MA_W];
  wire [PGW_FD_OFS_W-1:0] lowest_ca = csr_table[DESC_CA*PGW_TBL_W+PGW_FD_OFS_LSB+:PGW_FD_OFS_W];
  wire [PGW_FD_WID_W-1:0] width_ca = csr_table[DESC_CA*PGW_TBL_W+PGW_FD_WID_LSB+:PGW_FD_WID_W];
  wire [PGW_FD_MA_W-1:0] ma_dq = csr_table[DESC_DQ*PGW_TBL_W+PGW_FD_MA_LSB+:PGW_FD_MA_W];
  wire [PGW_FD_OFS_W-1:0] lowest_dq = csr_table[DESC_DQ*PGW_TBL_W+PGW_FD_OFS_LSB+:PGW_FD_OFS_W];
  wire [PGW_FD_WID_W-1:0] width_dq = csr_table[DESC_DQ*PGW_TBL_W+PGW_FD_WID_LSB+:PGW_FD_WID_W];
  wire [7:0] base_ca_sp0 = csr_table[BASE_CA_SP0*PGW_TBL_W+:8];
  wire [7:0] base_ca_sp1 = csr_table[BASE_CA_SP1*PGW_TBL_W+:8];
  wire [7:0] base_dq_sp0 = csr_table[BASE_DQ_SP0*PGW_TBL_W+:8];
  wire [7:0] base_dq_sp1 = csr_table[BASE_DQ_SP1*PGW_TBL_W+:8];
  wire [7:0] base_ca = sp_q ? base_ca_sp1 : base_ca_sp0;
  wire [7:0] base_dq = sp_q ? base_dq_sp1 : base_dq_sp0;
  // FSP-WR field, written with the base of set point 0, whose clock runs then
  localparam integer FIELD_FSP = {28'd0, PGW_F_FSP_WR};
  localparam integer DESC_FSP = PGW_TBL_FIELD + FIELD_FSP;
  localparam integer BASE_FSP_SP0 = PGW_TBL_FIELD_BASE_SP0 + FIELD_FSP;

  wire [PGW_FD_MA_W-1:0] ma_fsp = csr_table[DESC_FSP*PGW_TBL_W+PGW_FD_MA_LSB+:PGW_FD_MA_W];
  wire [PGW_FD_OFS_W-1:0] lowest_fsp = csr_table[DESC_FSP*PGW_TBL_W+PGW_FD_OFS_LSB+:PGW_FD_OFS_W];
  wire [PGW_FD_WID_W-1:0] width_fsp = csr_table[DESC_FSP*PGW_TBL_W+PGW_FD_WID_LSB+:PGW_FD_WID_W];
  wire [7:0] base_fsp = csr_table[BASE_FSP_SP0*PGW_TBL_W+:8];
  wire [PGW_VCODE_W-1:0] fsp_target = {{(PGW_VCODE_W - 1) {1'b0}}, sp_q};
  wire [7:0] fsp_to_target = field_data(lowest_fsp, width_fsp, base_fsp, fsp_target);
  wire [7:0] fsp_to_zero = field_data(lowest_fsp, width_fsp, base_fsp, {PGW_VCODE_W{1'b0}});

  wire [7:0] vref_ca_data = field_data(lowest_ca, width_ca, base_ca, vref_ca_q);
  wire [7:0] vref_dq_data = field_data(lowest_dq, width_dq, base_dq, vref_dq_q);

  // Keep each rank's training record per set point
  localparam integer RECORDS = 2 * NUM_RANK;

  reg [RECORD_W-1:0] record_q[0:RECORDS-1];
  wire [PGW_SLOT_W-1:0] record_index = slot_q - SLOT_RECORD;
  wire record_rank_ok = (NUM_RANK > 1) || !record_rank;
  wire store_rank_ok = (NUM_RANK > 1) || !rank_q;
  wire record_restore = (state_q == ST_R_RDATA) && res_rvalid && (slot_q > SLOT_LAST_CODE);
  integer r;
  integer w;

  // Select the record of a rank and set point
  function automatic integer record_at;
    input rank;
    input sp;
    begin
      record_at = (NUM_RANK > 1) ? {30'd0, rank, sp} : {31'd0, sp};
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (r = 0; r < RECORDS; r = r + 1) begin
        record_q[r] <= {RECORD_W{1'b0}};
      end
    end else if (record_we && record_rank_ok) begin
      record_q[record_at(record_rank, store_sp)] <= record_data;
    end else if (record_restore && store_rank_ok) begin
      for (w = 0; w < RECORD_SLOTS; w = w + 1) begin
        if (record_index == w[PGW_SLOT_W-1:0]) begin
          record_q[record_at(rank_q, sp_q)][w*16+:16] <= res_rdata;
        end
      end
    end
  end

  // Select the result word of the slot
  wire [RECORD_W-1:0] record_now = record_q[record_at(rank_q, sp_q)];
  reg [15:0] record_word;
  always @* begin
    record_word = 16'h0000;
    for (w = 0; w < RECORD_SLOTS; w = w + 1) begin
      if (record_index == w[PGW_SLOT_W-1:0]) begin
        record_word = record_now[w*16+:16];
      end
    end
  end

  reg [15:0] slot_word;

  always @* begin
    if (slot_q <= SLOT_LAST_CODE) begin
      slot_word = {{(16 - PGW_TAP_W) {1'b0}}, dly_rd_data};
    end else if (slot_q <= SLOT_RECORD_LAST) begin
      slot_word = record_word;
    end else if (slot_q == SLOT_LAST) begin
      slot_word = PGW_SLOT_VALID_MARK;
    end else begin
      slot_word = 16'h0000;
    end
  end

  // Write and restore sequence
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
      lead_q <= 1'b0;
      sp_q <= 1'b0;
      rank_q <= 1'b0;
      slot_q <= {PGW_SLOT_W{1'b0}};
      code_q <= {PGW_TAP_W{1'b0}};
      vref_ca_q <= {PGW_VCODE_W{1'b0}};
      vref_dq_q <= {PGW_VCODE_W{1'b0}};
      seq_res_valid <= 1'b0;
      seq_res_we <= 1'b0;
      seq_res_wdata <= 16'h0000;
      store_dly_valid <= 1'b0;
      store_dly_op <= PGW_DLY_WRITE;
      store_cmd_valid <= 1'b0;
      store_cmd_addr <= 6'd0;
      store_cmd_data <= 8'd0;
    end else begin
      case (state_q)
        ST_IDLE: begin
          lead_q <= 1'b0;
          rank_q <= 1'b0;
          slot_q <= {PGW_SLOT_W{1'b0}};
          sp_q   <= store_sp;
          // Both requests together ask for the VREF write into the copy of store_sp
          if (store_go_write && store_go_restore) begin
            slot_q  <= SLOT_VREF_CA;
            state_q <= ST_V_NEXT;
          end else if (store_go_write) begin
            state_q <= ST_W_READ;
          end else if (store_go_restore) begin
            lead_q  <= 1'b1;
            state_q <= ST_R_NEXT;
          end
        end

        // Write one slot per pass, the valid mark last
        ST_W_READ: state_q <= ST_W_LOAD;
        ST_W_LOAD: begin
          seq_res_valid <= 1'b1;
          seq_res_we <= 1'b1;
          seq_res_wdata <= slot_word;
          state_q <= ST_W_SEND;
        end
        ST_W_SEND: begin
          if (res_ready) begin
            seq_res_valid <= 1'b0;
            slot_q <= slot_q + 1'b1;
            state_q <= ST_W_READ;
            if (slot_q == SLOT_LAST) begin
              rank_q <= rank_q + 1'b1;
              if (last_rank) state_q <= ST_IDLE;
            end
          end
        end

        // Read one slot back into the shadow codes. A restore first takes the
        // CA and CS slots of every rank and applies them, so that commands
        // decode at the clock of the set point early, then the other slots
        // rank by rank.
        ST_R_NEXT: begin
          if (store_stop) begin
            state_q <= ST_IDLE;
          end else begin
            seq_res_valid <= 1'b1;
            seq_res_we <= 1'b0;
            state_q <= ST_R_READ;
          end
        end
        ST_R_READ: begin
          if (res_ready) begin
            seq_res_valid <= 1'b0;
            state_q <= ST_R_RDATA;
          end
        end
        // Stop before every delay request and field write of a restore
        ST_R_RDATA: begin
          if (res_rvalid && store_stop) begin
            state_q <= ST_IDLE;
          end else if (res_rvalid && (slot_q > SLOT_LAST_CODE)) begin
            if (slot_q == SLOT_RECORD_LAST) begin
              store_dly_valid <= 1'b1;
              store_dly_op <= PGW_DLY_APPLY;
              state_q <= ST_R_APPLY;
            end else begin
              slot_q  <= slot_q + 1'b1;
              state_q <= ST_R_NEXT;
            end
          end else if (res_rvalid) begin
            code_q <= res_rdata[PGW_TAP_W-1:0];
            if (slot_q == SLOT_VREF_CA) vref_ca_q <= res_rdata[PGW_VCODE_W-1:0];
            if (slot_q == SLOT_VREF_DQ) vref_dq_q <= res_rdata[PGW_VCODE_W-1:0];
            store_dly_valid <= 1'b1;
            store_dly_op <= PGW_DLY_WRITE;
            state_q <= ST_R_WRITE;
          end
        end
        ST_R_WRITE: begin
          if (dly_req_ready) begin
            store_dly_valid <= 1'b0;
            state_q <= ST_R_WRSP;
          end
        end
        ST_R_WRSP: begin
          if (dly_rsp_valid && lead_q && (slot_q == SLOT_CS)) begin
            slot_q  <= {PGW_SLOT_W{1'b0}};
            rank_q  <= last_rank ? 1'b0 : rank_q + 1'b1;
            state_q <= ST_R_NEXT;
            if (last_rank && store_stop) begin
              state_q <= ST_IDLE;
            end else if (last_rank) begin
              store_dly_valid <= 1'b1;
              store_dly_op <= PGW_DLY_APPLY;
              state_q <= ST_R_APPLY;
            end
          end else if (dly_rsp_valid) begin
            slot_q  <= slot_q + 1'b1;
            state_q <= ST_R_NEXT;
          end
        end

        // Apply the rank and write its VREF fields
        ST_R_APPLY: begin
          if (dly_req_ready) begin
            store_dly_valid <= 1'b0;
            state_q <= ST_R_ARSP;
          end
        end
        ST_R_ARSP: begin
          if (dly_rsp_valid && store_stop) begin
            state_q <= ST_IDLE;
          end else if (dly_rsp_valid && lead_q) begin
            lead_q  <= 1'b0;
            slot_q  <= SLOT_WDQS;
            state_q <= ST_R_NEXT;
          end else if (dly_rsp_valid) begin
            store_cmd_valid <= 1'b1;
            store_cmd_addr <= ma_ca;
            store_cmd_data <= vref_ca_data;
            state_q <= ST_R_MRW_CA;
          end
        end
        ST_R_MRW_CA: begin
          if (cmd_ready && store_stop) begin
            store_cmd_valid <= 1'b0;
            state_q <= ST_IDLE;
          end else if (cmd_ready) begin
            store_cmd_addr <= ma_dq;
            store_cmd_data <= vref_dq_data;
            state_q <= ST_R_MRW_DQ;
          end
        end
        ST_R_MRW_DQ: begin
          if (cmd_ready) begin
            store_cmd_valid <= 1'b0;
            slot_q <= SLOT_WDQS;
            rank_q <= rank_q + 1'b1;
            state_q <= last_rank ? ST_IDLE : ST_R_NEXT;
          end
        end

        // Read the stored VREF(CA) and VREF(DQ) slots of the rank
        ST_V_NEXT: begin
          if (store_stop) begin
            state_q <= ST_IDLE;
          end else begin
            seq_res_valid <= 1'b1;
            seq_res_we <= 1'b0;
            state_q <= ST_V_READ;
          end
        end
        ST_V_READ: begin
          if (res_ready) begin
            seq_res_valid <= 1'b0;
            state_q <= ST_V_RDATA;
          end
        end
        ST_V_RDATA: begin
          if (res_rvalid) begin
            if (slot_q == SLOT_VREF_CA) begin
              vref_ca_q <= res_rdata[PGW_VCODE_W-1:0];
              slot_q <= SLOT_VREF_DQ;
              state_q <= ST_V_NEXT;
            end else begin
              vref_dq_q <= res_rdata[PGW_VCODE_W-1:0];
              store_cmd_valid <= 1'b1;
              store_cmd_addr <= ma_fsp;
              store_cmd_data <= fsp_to_target;
              state_q <= ST_V_MRW_FSP;
            end
          end
        end

        // Write both fields into the copy, then name copy 0 again
        ST_V_MRW_FSP: begin
          if (cmd_ready) begin
            store_cmd_addr <= ma_ca;
            store_cmd_data <= vref_ca_data;
            state_q <= ST_V_MRW_CA;
          end
        end
        ST_V_MRW_CA: begin
          if (cmd_ready) begin
            store_cmd_addr <= ma_dq;
            store_cmd_data <= vref_dq_data;
            state_q <= ST_V_MRW_DQ;
          end
        end
        ST_V_MRW_DQ: begin
          if (cmd_ready) begin
            store_cmd_addr <= ma_fsp;
            store_cmd_data <= fsp_to_zero;
            state_q <= ST_V_MRW_BACK;
          end
        end
        ST_V_MRW_BACK: begin
          if (cmd_ready) begin
            store_cmd_valid <= 1'b0;
            slot_q <= SLOT_VREF_CA;
            code_q <= vref_ca_q;
            state_q <= ST_V_GAP;
          end
        end

        // Commit both values to the mirror of the copy, one write each and an apply
        ST_V_GAP: begin
          store_dly_valid <= 1'b1;
          store_dly_op <= PGW_DLY_WRITE;
          state_q <= ST_V_WRITE;
        end
        ST_V_WRITE: begin
          if (dly_req_ready) begin
            store_dly_valid <= 1'b0;
            state_q <= ST_V_WRSP;
          end
        end
        ST_V_WRSP: begin
          if (dly_rsp_valid) begin
            if (slot_q == SLOT_VREF_CA) begin
              slot_q  <= SLOT_VREF_DQ;
              code_q  <= vref_dq_q;
              state_q <= ST_V_GAP;
            end else begin
              store_dly_valid <= 1'b1;
              store_dly_op <= PGW_DLY_APPLY;
              state_q <= ST_V_APPLY;
            end
          end
        end
        ST_V_APPLY: begin
          if (dly_req_ready) begin
            store_dly_valid <= 1'b0;
            state_q <= ST_V_ARSP;
          end
        end
        ST_V_ARSP: begin
          if (dly_rsp_valid) begin
            slot_q  <= SLOT_VREF_CA;
            rank_q  <= rank_q + 1'b1;
            state_q <= last_rank ? ST_IDLE : ST_V_NEXT;
          end
        end

        default: state_q <= ST_IDLE;
      endcase
    end
  end

  // Commit each VREF field write in the clock after it is taken, which is its
  // issue clock
  wire mrw_taken = store_cmd_valid && cmd_ready;
  wire taken_ca = mrw_taken && ((state_q == ST_R_MRW_CA) || (state_q == ST_V_MRW_CA));
  wire taken_dq = mrw_taken && ((state_q == ST_R_MRW_DQ) || (state_q == ST_V_MRW_DQ));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      store_commit_ca <= 1'b0;
      store_commit_dq <= 1'b0;
      store_commit_rank <= 1'b0;
      store_commit_code <= {PGW_VCODE_W{1'b0}};
    end else begin
      store_commit_ca <= taken_ca;
      store_commit_dq <= taken_dq;
      store_commit_rank <= rank_q;
      store_commit_code <= taken_ca ? vref_ca_q : vref_dq_q;
    end
  end

  // Mark the CA and CS codes of every rank applied
  assign store_lead_done = (state_q == ST_R_ARSP) && dly_rsp_valid && lead_q;

  assign store_busy = store_go_write || store_go_restore || (state_q != ST_IDLE);

  assign store_cmd_op = PGW_OP_MRW;
  assign store_cmd_rank = rank_q;

  assign store_dly_rank = rank_q;
  assign store_dly_group = group_q;
  assign store_dly_mask = {{(PGW_LANES - 1) {1'b0}}, 1'b1} << lane_q;
  assign store_dly_codes = {PGW_LANES{code_q}};

  assign seq_dly_rd_rank = rank_q;
  assign seq_dly_rd_slot = slot_q;
  assign seq_res_addr = {rank_q, sp_q, slot_q};

endmodule
