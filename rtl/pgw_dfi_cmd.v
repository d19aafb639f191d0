// DFI command engine

module pgw_dfi_cmd (
    clk,
    rst_n,
    tbl_cur,
    own_state,
    eng_run,
    mc_dfi_init_start,
    mc_cke_last,
    mc_dfi_reset_n,
    phy_dfi_address,
    phy_dfi_cs,
    phy_dfi_rddata,
    phy_dfi_rddata_valid,
    phy_dq_sample,
    ctrl_rd_zero,
    cmd_valid,
    cmd_ready,
    cmd_op,
    cmd_rank,
    cmd_addr,
    cmd_data,
    cmd_ca,
    cmd_wait_idx,
    rsp_valid,
    rsp_data,
    cmd_idle,
    eng_address,
    eng_cs,
    eng_cke,
    eng_reset_n,
    eng_rddata_en,
    blk_rd_busy,
    blk_quiet,
    fit_limit,
    gap_fits,
    phy_rd_en,
    phy_dfi_rddata_dbi,
    cmd_wrdata,
    eng_wrdata_en,
    eng_wrdata,
    eng_wrdata_mask,
    rd_trial_valid,
    rd_trial_data
);

  parameter integer NUM_RANK = 2;

  `include "pgw_defs.vh"
  `include "pgw_table.vh"

  // Local sizes
  localparam integer TIMING_BUS_W = PGW_TIMING_ENTRIES * PGW_TBL_W;
  localparam integer RSP_W = 16;
  localparam integer RSP_DEPTH = 8;
  localparam integer RSP_PTR_W = 3;
  localparam integer RSP_CNT_W = 4;
  localparam integer MRR_BYTE_W = 8;
  localparam integer BEATS_PER_PHASE = PGW_BEATS / PGW_PHASES;
  localparam integer NUM_GAPS = 8;
  localparam integer FIT_W = 9;
  localparam integer WORD_W = PGW_BEATS * PGW_LANES;
  localparam integer BURST_W = 2 * WORD_W;
  localparam integer WR_DEPTH = 2;
  localparam integer WR_CNT_W = 2;

  // First-edge CA fields: CA5 carries a parameter, ACT is told by CA1:CA0
  localparam integer CA_CMD_W = PGW_CA_W - 1;
  localparam integer CA_ACT_W = 2;
  localparam [PGW_CA_W-1:0] CA_REFAB = {1'b1, PGW_CA_REF_A[CA_CMD_W-1:0]};

  // The block's own command is decoded in its issue clock and can be followed
  // by another decision one clock later, so a class gap loads two less.
  localparam [PGW_TBL_W-1:0] GAP_LAG = 2;

  // The gap counter takes its load one clock after the hit, one less again
  localparam [PGW_TBL_W-1:0] GAP_LATE = GAP_LAG + 1;

  // The wait age holds clocks since the previous issue plus the same lag
  localparam [PGW_TBL_W-1:0] AGE_AT_ISSUE = 2;

  // Class gaps and their timing entries
  localparam [NUM_GAPS*PGW_CLASS_W-1:0] GAP_CLASS = {
    PGW_CLASS_WR,
    PGW_CLASS_RD,
    PGW_CLASS_ACT,
    PGW_CLASS_PRE,
    PGW_CLASS_REF,
    PGW_CLASS_MPC,
    PGW_CLASS_MRR,
    PGW_CLASS_MRW
  };
  localparam [NUM_GAPS*PGW_TIDX_W-1:0] GAP_TIDX = {
    PGW_T_WR_GAP,
    PGW_T_RD_GAP,
    PGW_T_ACT_GAP,
    PGW_T_PRE_GAP,
    PGW_T_RFCAB,
    PGW_T_MPC,
    PGW_T_MRR,
    PGW_T_MRD
  };

  input wire clk;
  input wire rst_n;

  // Timing block of the current set point
  input wire [TIMING_BUS_W-1:0] tbl_cur;

  // Ownership
  input wire [1:0] own_state;
  input wire eng_run;
  input wire mc_dfi_init_start;
  input wire [NUM_RANK-1:0] mc_cke_last;
  input wire mc_dfi_reset_n;

  // PHY side
  input wire [PGW_ADDR_W-1:0] phy_dfi_address;
  input wire [PGW_PHASES*NUM_RANK-1:0] phy_dfi_cs;
  input wire [PGW_DATA_W-1:0] phy_dfi_rddata;
  input wire [PGW_PHASES-1:0] phy_dfi_rddata_valid;
  input wire [PGW_DQ_W-1:0] phy_dq_sample;
  input wire ctrl_rd_zero;

  // Command port
  input wire cmd_valid;
  output wire cmd_ready;
  input wire [PGW_OP_W-1:0] cmd_op;
  input wire cmd_rank;
  input wire [5:0] cmd_addr;
  input wire [7:0] cmd_data;
  input wire [PGW_CA_W-1:0] cmd_ca;
  input wire [PGW_TIDX_W-1:0] cmd_wait_idx;
  output wire rsp_valid;
  output wire [RSP_W-1:0] rsp_data;
  output wire cmd_idle;

  // Engine bus for the next clock
  output reg [PGW_ADDR_W-1:0] eng_address;
  output wire [PGW_PHASES*NUM_RANK-1:0] eng_cs;
  output wire [PGW_PHASES*NUM_RANK-1:0] eng_cke;
  output wire eng_reset_n;
  output reg [PGW_PHASES-1:0] eng_rddata_en;
  output wire blk_rd_busy;
  output wire blk_quiet;

  // Window fit check
  input wire [FIT_W-1:0] fit_limit;
  output wire gap_fits;
  input wire [PGW_PHASES-1:0] phy_rd_en;

  // Write and read bursts of DQ training
  input wire [PGW_MASK_W-1:0] phy_dfi_rddata_dbi;
  input wire [BURST_W-1:0] cmd_wrdata;
  output wire [PGW_PHASES-1:0] eng_wrdata_en;
  output wire [PGW_DATA_W-1:0] eng_wrdata;
  output wire [PGW_MASK_W-1:0] eng_wrdata_mask;
  output wire rd_trial_valid;
  output wire [WORD_W-1:0] rd_trial_data;

  integer i;
  integer p;
  genvar g;

  // Decode the first-edge CA of a phase into a command class
  function automatic [PGW_CLASS_W-1:0] ca_class;
    input [CA_CMD_W-1:0] ca;
    begin
      ca_class = PGW_CLASS_NONE;
      if (ca[0]) begin
        if (ca[CA_ACT_W-1:0] == PGW_CA_ACT1_A[CA_ACT_W-1:0]) ca_class = PGW_CLASS_ACT;
      end else begin
        case (ca[CA_CMD_W-1:0])
          PGW_CA_MRW1_A[CA_CMD_W-1:0]: ca_class = PGW_CLASS_MRW;
          PGW_CA_MRR1_A[CA_CMD_W-1:0]: ca_class = PGW_CLASS_MRR;
          PGW_CA_MPC_A[CA_CMD_W-1:0]:  ca_class = PGW_CLASS_MPC;
          PGW_CA_REF_A[CA_CMD_W-1:0]:  ca_class = PGW_CLASS_REF;
          PGW_CA_PRE_A[CA_CMD_W-1:0]:  ca_class = PGW_CLASS_PRE;
          PGW_CA_RD1_A[CA_CMD_W-1:0]:  ca_class = PGW_CLASS_RD;
          PGW_CA_WR1_A[CA_CMD_W-1:0]:  ca_class = PGW_CLASS_WR;
          PGW_CA_MWR1_A[CA_CMD_W-1:0]: ca_class = PGW_CLASS_WR;
          default:                     ca_class = PGW_CLASS_NONE;
        endcase
      end
    end
  endfunction

  // Command register
  reg cmd_seen_q;
  reg [PGW_OP_W-1:0] op_q;
  reg rank_q;
  reg [5:0] addr_q;
  reg [7:0] data_q;
  reg [PGW_CA_W-1:0] ca_q;

  // Timers
  reg [PGW_TBL_W-1:0] issue_age_q;
  reg [PGW_TIDX_W-1:0] wait_idx_q;
  reg wait_zero_q;
  reg [NUM_GAPS-1:0] gap_zero_q;
  reg [NUM_GAPS-1:0] gap_near_q;
  reg [NUM_GAPS-1:0] gap_hit_q;
  wire [NUM_GAPS-1:0] gap_within;
  reg dec_en_q;
  reg rd_cal_q;
  reg rd_second_q;

  // Engine levels
  reg [NUM_RANK-1:0] cke_lvl_q;
  reg rst_lvl_q;
  reg [NUM_RANK-1:0] cke_lvl_next;
  reg rst_lvl_next;

  // Response queue
  reg [RSP_PTR_W-1:0] rsp_head_q;
  reg [RSP_PTR_W-1:0] rsp_tail_q;
  reg [RSP_CNT_W-1:0] rsp_count_q;
  reg rsp_full_q;
  reg rsp_idle_q;
  reg mc_prev_q;
  reg [RSP_DEPTH-1:0] slot_done_q;
  reg [RSP_DEPTH-1:0] slot_cbt_q;
  reg [RSP_DEPTH-1:0] slot_mrr_q;
  reg [RSP_DEPTH-1:0] slot_wr_q;
  reg [RSP_DEPTH-1:0] slot_due_q;
  reg [RSP_DEPTH*RSP_W-1:0] slot_data_q;
  reg [RSP_DEPTH*PGW_TBL_W-1:0] slot_timer_q;

  // Accept a command only when it can issue in the next clock
  wire op_wait = (op_q == PGW_OP_WAIT);
  wire op_mrr = (op_q == PGW_OP_MRR);
  wire op_rd_cal = (op_q == PGW_OP_MPC_RD);
  wire op_rd_burst = (op_q == PGW_OP_MPC_RD_BURST);
  wire op_read = op_mrr | op_rd_cal | op_rd_burst;
  wire op_wr = (op_q == PGW_OP_MPC_WR);
  wire op_cbt = (op_q == PGW_OP_CBT);
  wire gap_clear = &gap_zero_q;
  reg wr_full_q;
  reg wr_empty_q;
  reg wr_turn_zero_q;

  // A read also waits for the data of every write-FIFO burst, so a read-FIFO
  // burst never overtakes the write that fills the entry it reads
  assign cmd_ready = cmd_seen_q & wait_zero_q & (op_wait | gap_clear) &
      (~op_read | (ctrl_rd_zero & wr_empty_q & wr_turn_zero_q)) & (~op_wr | ~wr_full_q) &
      ~rsp_full_q & eng_run & ~mc_dfi_init_start;

  wire cmd_go = cmd_valid & cmd_ready;
  wire cmd_take = cmd_valid & ~cmd_seen_q;

  // Capture the command in its first valid clock
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_seen_q <= 1'b0;
      op_q <= PGW_OP_WAIT;
      rank_q <= 1'b0;
      addr_q <= 6'd0;
      data_q <= 8'd0;
      ca_q <= {PGW_CA_W{1'b0}};
    end else begin
      cmd_seen_q <= cmd_valid & ~cmd_go;
      if (cmd_take) begin
        op_q   <= cmd_op;
        rank_q <= cmd_rank;
        addr_q <= cmd_addr;
        data_q <= cmd_data;
        ca_q   <= cmd_ca;
      end
    end
  end

  // Compare every timing entry with the age of the next clock, one clock
  // ahead. The wait index arrives late from the engine owner, so in the first
  // clock of a command it only selects one of these bits. The entries are
  // those of the previous clock, which equal the current ones whenever the
  // engine can accept, because a change of clk_sp holds the engine for at
  // least one more clock and the table cannot be written while a channel is
  // busy.
  reg [PGW_TBL_W-1:0] age_step_q;
  reg [PGW_TIMING_ENTRIES-1:0] wait_met_step_q;
  reg [PGW_TIMING_ENTRIES-1:0] wait_met_issue_q;
  reg issued_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_met_step_q <= {PGW_TIMING_ENTRIES{1'b1}};
      wait_met_issue_q <= {PGW_TIMING_ENTRIES{1'b0}};
      issued_q <= 1'b0;
    end else begin
      issued_q <= cmd_go;
      for (i = 0; i < PGW_TIMING_ENTRIES; i = i + 1) begin
        wait_met_step_q[i]  <= (tbl_cur[i*PGW_TBL_W+:PGW_TBL_W] <= age_step_q);
        wait_met_issue_q[i] <= (tbl_cur[i*PGW_TBL_W+:PGW_TBL_W] <= AGE_AT_ISSUE);
      end
    end
  end

  // Compare the wait with the age of the previous issue. A WAIT withdrawn
  // before it was taken leaves no wait behind, so the next command starts as
  // if it had never been shown.
  wire [PGW_TIMING_ENTRIES-1:0] wait_met_now = issued_q ? wait_met_issue_q : wait_met_step_q;
  wire wait_none = (cmd_wait_idx == PGW_T_NONE);
  wire wait_new_met = wait_none | wait_met_now[cmd_wait_idx];

  // Keep the index of a held wait and read its entry in the clocks after the
  // take, because the index arrives too late in the take clock for a full
  // table read. The entry therefore follows clk_sp while the command waits.
  wire wait_idx_none = (wait_idx_q == PGW_T_NONE);
  wire [PGW_TBL_W-1:0] wait_entry = tbl_cur[wait_idx_q*PGW_TBL_W+:PGW_TBL_W];
  wire [PGW_TBL_W-1:0] wait_need = wait_idx_none ? {PGW_TBL_W{1'b0}} : wait_entry;
  wire wait_held_met = (wait_need <= issue_age_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_idx_q  <= PGW_T_NONE;
      wait_zero_q <= 1'b1;
    end else if (cmd_take) begin
      wait_idx_q  <= cmd_wait_idx;
      wait_zero_q <= wait_new_met;
    end else begin
      if (cmd_go || !cmd_valid) wait_idx_q <= PGW_T_NONE;
      wait_zero_q <= wait_held_met | ~cmd_valid;
    end
  end

  // Count the age of the previous issue, and beside it the age of the next
  // clock when nothing issues, so that no adder feeds the wait comparisons
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_age_q <= {PGW_TBL_W{1'b1}};
    end else if (cmd_go) begin
      issue_age_q <= AGE_AT_ISSUE;
    end else if (~&issue_age_q) begin
      issue_age_q <= issue_age_q + 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_step_q <= {PGW_TBL_W{1'b1}};
    end else if (cmd_go) begin
      age_step_q <= AGE_AT_ISSUE + 1'b1;
    end else if (~&age_step_q) begin
      age_step_q <= age_step_q + 1'b1;
    end
  end

  // Decode every command on the PHY side except CBT pulses, and time the
  // block's own read MPCs as reads
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_en_q <= 1'b1;
      rd_cal_q <= 1'b0;
      rd_second_q <= 1'b0;
    end else begin
      dec_en_q <= ~(cmd_go & op_cbt);
      rd_cal_q <= cmd_go & (op_rd_cal | op_rd_burst);
      rd_second_q <= cmd_go & op_rd_burst;
    end
  end

  // Hold reads for T_WR_GAP from the issue clock of the last write-FIFO
  // command. Other commands follow it at T_MPC like any MPC, so the bursts
  // of a write round go out close together.
  reg  [PGW_TBL_W-1:0] wr_turn_q;
  wire [PGW_TBL_W-1:0] wr_gap_entry = tbl_cur[PGW_T_WR_GAP*PGW_TBL_W+:PGW_TBL_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_turn_q <= {PGW_TBL_W{1'b0}};
      wr_turn_zero_q <= 1'b1;
    end else if (cmd_go && op_wr) begin
      wr_turn_q <= (|wr_gap_entry) ? wr_gap_entry - 1'b1 : {PGW_TBL_W{1'b0}};
      wr_turn_zero_q <= ~|wr_gap_entry[PGW_TBL_W-1:1];
    end else if (|wr_turn_q) begin
      wr_turn_q <= wr_turn_q - 1'b1;
      wr_turn_zero_q <= ~|wr_turn_q[PGW_TBL_W-1:1];
    end
  end

  reg [NUM_GAPS-1:0] gap_hit;
  reg [PGW_CLASS_W-1:0] phase_class;

  always @* begin
    gap_hit = {NUM_GAPS{1'b0}};
    for (p = 0; p < PGW_PHASES; p = p + 1) begin
      phase_class = ca_class(phy_dfi_address[p*PGW_CA_W+:CA_CMD_W]);
      if (rd_cal_q && phase_class == PGW_CLASS_MPC) phase_class = PGW_CLASS_MRR;
      if (dec_en_q && |phy_dfi_cs[p*NUM_RANK+:NUM_RANK]) begin
        for (i = 0; i < NUM_GAPS; i = i + 1) begin
          if (phase_class == GAP_CLASS[i*PGW_CLASS_W+:PGW_CLASS_W]) gap_hit[i] = 1'b1;
        end
      end
    end
  end

  // Delay the class hits
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap_hit_q <= {NUM_GAPS{1'b0}};
    end else begin
      gap_hit_q <= gap_hit;
    end
  end

  // Run one gap counter per class and keep the largest remainder. A hit loads
  // its counter one clock late from a registered table value, so that the
  // table read has a clock of its own. The zero flag adds the hit of this
  // clock back in and so stays exact.
  generate
    for (g = 0; g < NUM_GAPS; g = g + 1) begin : g_gap
      wire [PGW_TIDX_W-1:0] gap_tidx = GAP_TIDX[g*PGW_TIDX_W+:PGW_TIDX_W];
      wire [PGW_TBL_W-1:0] gap_entry = tbl_cur[gap_tidx*PGW_TBL_W+:PGW_TBL_W];
      wire gap_load_some = (gap_entry > GAP_LAG);
      wire gap_late_some = (gap_entry > GAP_LATE);
      wire [PGW_TBL_W-1:0] gap_late = gap_late_some ? gap_entry - GAP_LATE : {PGW_TBL_W{1'b0}};
      reg [PGW_TBL_W-1:0] gap_late_q;
      reg gap_late_some_q;
      reg [PGW_TBL_W-1:0] gap_q;

      // Take the late load when it is not below the count
      wire gap_take = gap_hit_q[g] & (gap_late_q >= gap_q);
      wire [PGW_TBL_W-1:0] gap_dec = (|gap_q) ? gap_q - 1'b1 : {PGW_TBL_W{1'b0}};
      wire [PGW_TBL_W-1:0] gap_next = gap_take ? gap_late_q : gap_dec;

      // Find the count zero after this clock
      wire gap_low = ~|gap_q[PGW_TBL_W-1:1];
      wire gap_late_pending = gap_hit_q[g] & gap_late_some_q;
      wire gap_hit_pending = gap_hit[g] & gap_load_some;

      // Find the zero flag of the next clock, given no hit in it. The next
      // count is the larger of the late load and the decrement, so both are
      // checked without the compare.
      wire gap_late_low = ~|gap_late_q[PGW_TBL_W-1:1];
      wire gap_dec_low = ~|gap_q[PGW_TBL_W-1:2] & ~&gap_q[1:0];
      wire gap_near = (~gap_hit_q[g] | gap_late_low) & gap_dec_low & ~(gap_hit[g] & gap_late_some);

      // Compare the remainder with the window's fit limit
      assign gap_within[g] = (gap_q <= {{(PGW_TBL_W - FIT_W) {1'b0}}, fit_limit});

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          gap_late_q <= {PGW_TBL_W{1'b0}};
          gap_late_some_q <= 1'b0;
          gap_q <= {PGW_TBL_W{1'b0}};
          gap_zero_q[g] <= 1'b1;
          gap_near_q[g] <= 1'b1;
        end else begin
          gap_late_q <= gap_late;
          gap_late_some_q <= gap_late_some;
          gap_q <= gap_next;
          gap_zero_q[g] <= gap_low & ~gap_late_pending & ~gap_hit_pending;
          gap_near_q[g] <= gap_near;
        end
      end
    end
  endgenerate

  // Keep a CBT pulse's pattern on CA with CS low until the next command
  // other than WAIT, so that the pattern is static over the pulse's T_CACD
  // slot wherever the CS delay places the device's sample
  reg cbt_hold_q;
  reg [PGW_CA_W-1:0] cbt_hold_ca_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cbt_hold_q <= 1'b0;
      cbt_hold_ca_q <= {PGW_CA_W{1'b0}};
    end else if (cmd_go && op_cbt) begin
      cbt_hold_q <= 1'b1;
      cbt_hold_ca_q <= ca_q;
    end else if (cmd_go && !op_wait) begin
      cbt_hold_q <= 1'b0;
    end
  end

  // Encode the command for its issue clock
  wire [  NUM_RANK-1:0] rank_hot;
  reg  [PGW_PHASES-1:0] phase_cs;

  always @* begin
    phase_cs = {PGW_PHASES{1'b0}};
    eng_address = cbt_hold_q ? {PGW_PHASES{cbt_hold_ca_q}} : {PGW_ADDR_W{1'b0}};
    eng_rddata_en = {PGW_PHASES{rd_second_q}};
    if (cmd_go && !op_wait) begin
      eng_address = {PGW_ADDR_W{1'b0}};
    end
    if (cmd_go) begin
      case (op_q)
        PGW_OP_MRW: begin
          phase_cs[0] = 1'b1;
          phase_cs[2] = 1'b1;
          eng_address[0*PGW_CA_W+:PGW_CA_W] = {data_q[7], PGW_CA_MRW1_A[CA_CMD_W-1:0]};
          eng_address[1*PGW_CA_W+:PGW_CA_W] = addr_q;
          eng_address[2*PGW_CA_W+:PGW_CA_W] = {data_q[6], PGW_CA_MRW2_A[CA_CMD_W-1:0]};
          eng_address[3*PGW_CA_W+:PGW_CA_W] = data_q[PGW_CA_W-1:0];
        end
        PGW_OP_MRR: begin
          phase_cs[0] = 1'b1;
          phase_cs[2] = 1'b1;
          eng_address[0*PGW_CA_W+:PGW_CA_W] = PGW_CA_MRR1_A;
          eng_address[1*PGW_CA_W+:PGW_CA_W] = addr_q;
          eng_address[2*PGW_CA_W+:PGW_CA_W] = PGW_CA_CAS2_A;
          eng_rddata_en = {PGW_PHASES{1'b1}};
        end
        PGW_OP_MPC: begin
          phase_cs[0] = 1'b1;
          eng_address[0*PGW_CA_W+:PGW_CA_W] = {data_q[6], PGW_CA_MPC_A[CA_CMD_W-1:0]};
          eng_address[1*PGW_CA_W+:PGW_CA_W] = data_q[PGW_CA_W-1:0];
        end
        PGW_OP_MPC_RD, PGW_OP_MPC_RD_BURST: begin
          phase_cs[0] = 1'b1;
          eng_address[0*PGW_CA_W+:PGW_CA_W] = {data_q[6], PGW_CA_MPC_A[CA_CMD_W-1:0]};
          eng_address[1*PGW_CA_W+:PGW_CA_W] = data_q[PGW_CA_W-1:0];
          eng_rddata_en = {PGW_PHASES{1'b1}};
        end
        PGW_OP_MPC_WR: begin
          phase_cs[0] = 1'b1;
          eng_address[0*PGW_CA_W+:PGW_CA_W] = {data_q[6], PGW_CA_MPC_A[CA_CMD_W-1:0]};
          eng_address[1*PGW_CA_W+:PGW_CA_W] = data_q[PGW_CA_W-1:0];
        end
        PGW_OP_REFAB: begin
          phase_cs[0] = 1'b1;
          eng_address[0*PGW_CA_W+:PGW_CA_W] = CA_REFAB;
        end
        PGW_OP_CBT: begin
          phase_cs[0] = 1'b1;
          eng_address = {PGW_PHASES{ca_q}};
        end
        default: begin
          phase_cs = {PGW_PHASES{1'b0}};
        end
      endcase
    end
  end

  generate
    for (g = 0; g < NUM_RANK; g = g + 1) begin : g_rank
      assign rank_hot[g] = rank_q ? (g == 1) : (g == 0);
    end
    for (g = 0; g < PGW_PHASES; g = g + 1) begin : g_cs
      assign eng_cs[g*NUM_RANK+:NUM_RANK] = phase_cs[g] ? rank_hot : {NUM_RANK{1'b0}};
    end
  endgenerate

  // Follow the controller's levels in MC and the block's commands otherwise
  always @* begin
    cke_lvl_next = cke_lvl_q;
    rst_lvl_next = rst_lvl_q;
    if (own_state == PGW_OWN_MC) begin
      cke_lvl_next = mc_cke_last;
      rst_lvl_next = mc_dfi_reset_n;
    end else if (cmd_go) begin
      case (op_q)
        PGW_OP_CKE_LO: cke_lvl_next = cke_lvl_q & ~rank_hot;
        PGW_OP_CKE_HI: cke_lvl_next = cke_lvl_q | rank_hot;
        PGW_OP_RST_LO: begin
          cke_lvl_next = {NUM_RANK{1'b0}};
          rst_lvl_next = 1'b0;
        end
        PGW_OP_RST_HI: rst_lvl_next = 1'b1;
        default: begin
          cke_lvl_next = cke_lvl_q;
        end
      endcase
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cke_lvl_q <= {NUM_RANK{1'b0}};
      rst_lvl_q <= 1'b0;
    end else begin
      cke_lvl_q <= cke_lvl_next;
      rst_lvl_q <= rst_lvl_next;
    end
  end

  assign eng_cke = {PGW_PHASES{cke_lvl_next}};
  assign eng_reset_n = rst_lvl_next;

  // Registered read return
  reg rd_return_q;
  reg [MRR_BYTE_W-1:0] mrr_byte_q;

  // Queue the slots of issued reads in issue order
  // Read data returns in issue order, so the oldest waiting read is the head of
  // this queue. It replaces a rotating search from the response head, which set
  // the critical path into the slot data.
  reg [RSP_DEPTH*RSP_PTR_W-1:0] mrr_order_q;
  reg [RSP_PTR_W-1:0] mrr_rd_q;
  reg [RSP_PTR_W-1:0] mrr_wr_q;
  reg [RSP_CNT_W-1:0] mrr_count_q;
  reg [RSP_DEPTH-1:0] mrr_burst_q;
  reg mrr_half_q;

  // A burst read takes two return clocks and completes with the second
  wire mrr_waiting = |mrr_count_q;
  wire mrr_push = cmd_go & op_read;
  wire mrr_head_burst = mrr_burst_q[mrr_rd_q];
  wire mrr_first = mrr_waiting & rd_return_q & mrr_head_burst & ~mrr_half_q;
  wire mrr_pop = mrr_waiting & rd_return_q & ~mrr_first;
  wire [RSP_PTR_W-1:0] mrr_slot = mrr_order_q[mrr_rd_q*RSP_PTR_W+:RSP_PTR_W];
  wire [RSP_DEPTH-1:0] mrr_pick = mrr_waiting ? ({{(RSP_DEPTH - 1) {1'b0}}, 1'b1} << mrr_slot) :
      {RSP_DEPTH{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mrr_order_q <= {RSP_DEPTH * RSP_PTR_W{1'b0}};
      mrr_rd_q <= {RSP_PTR_W{1'b0}};
      mrr_wr_q <= {RSP_PTR_W{1'b0}};
      mrr_count_q <= {RSP_CNT_W{1'b0}};
      mrr_burst_q <= {RSP_DEPTH{1'b0}};
      mrr_half_q <= 1'b0;
    end else begin
      if (mrr_push) begin
        mrr_order_q[mrr_wr_q*RSP_PTR_W+:RSP_PTR_W] <= rsp_tail_q;
        mrr_burst_q[mrr_wr_q] <= op_rd_burst;
        mrr_wr_q <= mrr_wr_q + 1'b1;
      end
      if (mrr_first) mrr_half_q <= 1'b1;
      else if (mrr_pop) mrr_half_q <= 1'b0;
      if (mrr_pop) mrr_rd_q <= mrr_rd_q + 1'b1;
      mrr_count_q <= mrr_count_q + {{(RSP_CNT_W - 1) {1'b0}}, mrr_push} -
          {{(RSP_CNT_W - 1) {1'b0}}, mrr_pop};
    end
  end

  // Take beat 0 of the first valid phase
  reg [MRR_BYTE_W-1:0] mrr_byte;

  always @* begin
    mrr_byte = {MRR_BYTE_W{1'b0}};
    for (p = PGW_PHASES - 1; p >= 0; p = p - 1) begin
      if (phy_dfi_rddata_valid[p]) begin
        mrr_byte = phy_dfi_rddata[p*BEATS_PER_PHASE*PGW_DQ_W+:MRR_BYTE_W];
      end
    end
  end

  // Register the read returns. The PHY's valid arrives late in the clock, so
  // the block's own reads complete one clock after their data returns.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_return_q <= 1'b0;
      mrr_byte_q  <= {MRR_BYTE_W{1'b0}};
    end else begin
      rd_return_q <= |phy_dfi_rddata_valid;
      mrr_byte_q  <= mrr_byte;
    end
  end

  // Gather the returned beats into lane order
  reg [WORD_W-1:0] rd_word;
  reg [WORD_W-1:0] rd_word_q;
  integer b;

  always @* begin
    for (b = 0; b < PGW_BEATS; b = b + 1) begin
      rd_word[b*PGW_LANES+:PGW_LANES] = {
        phy_dfi_rddata_dbi[b*PGW_BYTES+:PGW_BYTES], phy_dfi_rddata[b*PGW_DQ_W+:PGW_DQ_W]
      };
    end
  end

  always @(posedge clk) begin
    rd_word_q <= rd_word;
  end

  // Hand both words of a burst read to the pattern unit
  assign rd_trial_valid = mrr_waiting & rd_return_q & mrr_head_burst;
  assign rd_trial_data  = rd_word_q;

  // Queue the data of accepted write-FIFO commands
  // A command goes out at most every second clock, so two entries are never
  // due in adjacent clocks and the second half of one burst cannot collide
  // with the first half of the next.
  localparam [WR_CNT_W-1:0] WR_FULL = WR_DEPTH[WR_CNT_W-1:0];

  reg [BURST_W-1:0] wr_data_q[0:WR_DEPTH-1];
  reg [PGW_TBL_W-1:0] wr_timer_q[0:WR_DEPTH-1];
  reg [RSP_PTR_W-1:0] wr_slot_q[0:WR_DEPTH-1];
  reg [WR_DEPTH-1:0] wr_valid_q;
  reg wr_head_q;
  reg wr_tail_q;
  reg [WR_CNT_W-1:0] wr_count_q;
  reg wr_half_q;
  reg wr_done_q;
  reg [RSP_PTR_W-1:0] wr_done_slot_q;

  wire [PGW_TBL_W-1:0] wrlat_entry = tbl_cur[PGW_T_WRLAT*PGW_TBL_W+:PGW_TBL_W];
  wire [PGW_TBL_W-1:0] wr_timer_load = (|wrlat_entry) ? wrlat_entry - 1'b1 : {PGW_TBL_W{1'b0}};
  wire wr_push = cmd_go & op_wr;
  wire wr_due = wr_valid_q[wr_head_q] & ~|wr_timer_q[wr_head_q];
  wire wr_send = wr_due | wr_half_q;
  wire wr_pop = wr_half_q;
  wire [WR_CNT_W-1:0] wr_count_next = wr_count_q + {{(WR_CNT_W - 1) {1'b0}}, wr_push} -
      {{(WR_CNT_W - 1) {1'b0}}, wr_pop};
  integer w;

  always @(posedge clk) begin
    if (wr_push) wr_data_q[wr_tail_q] <= cmd_wrdata;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_valid_q <= {WR_DEPTH{1'b0}};
      wr_head_q <= 1'b0;
      wr_tail_q <= 1'b0;
      wr_count_q <= {WR_CNT_W{1'b0}};
      wr_full_q <= 1'b0;
      wr_empty_q <= 1'b1;
      wr_half_q <= 1'b0;
      wr_done_q <= 1'b0;
      wr_done_slot_q <= {RSP_PTR_W{1'b0}};
      for (w = 0; w < WR_DEPTH; w = w + 1) begin
        wr_timer_q[w] <= {PGW_TBL_W{1'b0}};
        wr_slot_q[w]  <= {RSP_PTR_W{1'b0}};
      end
    end else begin

      // Load a free entry in every clock, so that the late accept only sets
      // its valid bit, and count every waiting entry down to its first data
      // clock. Nothing reads the timer or slot of a free entry.
      for (w = 0; w < WR_DEPTH; w = w + 1) begin
        if (!wr_valid_q[w]) begin
          wr_timer_q[w] <= wr_timer_load;
          wr_slot_q[w]  <= rsp_tail_q;
        end else if (|wr_timer_q[w]) begin
          wr_timer_q[w] <= wr_timer_q[w] - 1'b1;
        end
      end

      // Open an entry for an accepted command
      if (wr_push) begin
        wr_valid_q[wr_tail_q] <= 1'b1;
        wr_tail_q <= ~wr_tail_q;
      end

      // Send the two halves and retire the entry
      wr_half_q <= wr_due & ~wr_half_q;
      if (wr_pop) begin
        wr_valid_q[wr_head_q] <= 1'b0;
        wr_head_q <= ~wr_head_q;
      end
      wr_done_q <= wr_pop;
      wr_done_slot_q <= wr_slot_q[wr_head_q];
      wr_count_q <= wr_count_next;
      wr_full_q <= (wr_count_next == WR_FULL);
      wr_empty_q <= (wr_count_next == {WR_CNT_W{1'b0}});
    end
  end

  // Drive the burst's beats onto the data and mask lanes
  wire [WORD_W-1:0] wr_word = wr_half_q ? wr_data_q[wr_head_q][WORD_W+:WORD_W] :
      wr_data_q[wr_head_q][0+:WORD_W];
  reg [PGW_DATA_W-1:0] wr_lanes;
  reg [PGW_MASK_W-1:0] wr_dbi;

  always @* begin
    for (b = 0; b < PGW_BEATS; b = b + 1) begin
      wr_lanes[b*PGW_DQ_W+:PGW_DQ_W] = wr_word[b*PGW_LANES+:PGW_DQ_W];
      wr_dbi[b*PGW_BYTES+:PGW_BYTES] = wr_word[b*PGW_LANES+PGW_DQ_W+:PGW_BYTES];
    end
  end

  assign eng_wrdata_en = {PGW_PHASES{wr_send}};
  assign eng_wrdata = wr_send ? wr_lanes : {PGW_DATA_W{1'b0}};
  assign eng_wrdata_mask = wr_send ? wr_dbi : {PGW_MASK_W{1'b0}};

  // Complete responses
  wire [RSP_W-1:0] mrr_word = mrr_head_burst ? {RSP_W{1'b0}} :
      {{(RSP_W - MRR_BYTE_W) {1'b0}}, mrr_byte_q};
  wire [RSP_DEPTH-1:0] mrr_fill = mrr_pop ? mrr_pick : {RSP_DEPTH{1'b0}};
  wire [RSP_DEPTH-1:0] wr_fill = wr_done_q ? ({{(RSP_DEPTH - 1) {1'b0}}, 1'b1} << wr_done_slot_q) :
      {RSP_DEPTH{1'b0}};
  wire [RSP_DEPTH-1:0] cbt_fill = slot_cbt_q & slot_due_q;
  wire [PGW_TBL_W-1:0] adr_entry = tbl_cur[PGW_T_ADR*PGW_TBL_W+:PGW_TBL_W];

  // Deliver the head in order, bypassing data that completes in this clock
  wire head_done = slot_done_q[rsp_head_q];
  wire head_cbt = cbt_fill[rsp_head_q];
  wire head_mrr = mrr_fill[rsp_head_q];
  wire [RSP_W-1:0] head_data = slot_data_q[rsp_head_q*RSP_W+:RSP_W];

  assign rsp_valid = head_done | head_cbt | head_mrr;
  assign rsp_data  = head_done ? head_data : (head_cbt ? phy_dq_sample : mrr_word);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_done_q  <= {RSP_DEPTH{1'b0}};
      slot_cbt_q   <= {RSP_DEPTH{1'b0}};
      slot_mrr_q   <= {RSP_DEPTH{1'b0}};
      slot_wr_q    <= {RSP_DEPTH{1'b0}};
      slot_due_q   <= {RSP_DEPTH{1'b0}};
      slot_data_q  <= {RSP_DEPTH * RSP_W{1'b0}};
      slot_timer_q <= {RSP_DEPTH * PGW_TBL_W{1'b0}};
    end else begin
      for (i = 0; i < RSP_DEPTH; i = i + 1) begin

        // Retire, fill or count down. A retired slot clears its data, so a
        // command that responds with zero data at its issue writes none and
        // the issue stays off the data registers.
        if (rsp_valid && rsp_head_q == i[RSP_PTR_W-1:0]) begin
          slot_done_q[i] <= 1'b0;
          slot_cbt_q[i] <= 1'b0;
          slot_mrr_q[i] <= 1'b0;
          slot_wr_q[i] <= 1'b0;
          slot_due_q[i] <= 1'b0;
          slot_data_q[i*RSP_W+:RSP_W] <= {RSP_W{1'b0}};
        end else if (cbt_fill[i]) begin
          slot_done_q[i] <= 1'b1;
          slot_cbt_q[i] <= 1'b0;
          slot_due_q[i] <= 1'b0;
          slot_data_q[i*RSP_W+:RSP_W] <= phy_dq_sample;
        end else if (mrr_fill[i]) begin
          slot_done_q[i] <= 1'b1;
          slot_mrr_q[i] <= 1'b0;
          slot_data_q[i*RSP_W+:RSP_W] <= mrr_word;
        end else if (wr_fill[i]) begin
          slot_done_q[i] <= 1'b1;
          slot_wr_q[i] <= 1'b0;
          slot_data_q[i*RSP_W+:RSP_W] <= {RSP_W{1'b0}};
        end else if (slot_cbt_q[i]) begin
          slot_due_q[i] <= ~|slot_timer_q[i*PGW_TBL_W+1+:PGW_TBL_W-1];
        end

        // Preload the timer of a free slot and count down a CBT slot
        // Neither waits for the issue, a retire or a fill, which keeps the
        // controller's init start and the read returns off the timer path. The
        // timer is read only while its slot waits for CBT feedback.
        if (!(slot_cbt_q[i] | slot_mrr_q[i] | slot_wr_q[i] | slot_done_q[i])) begin
          slot_timer_q[i*PGW_TBL_W+:PGW_TBL_W] <= adr_entry;
        end else if (slot_cbt_q[i]) begin
          slot_timer_q[i*PGW_TBL_W+:PGW_TBL_W] <= slot_timer_q[i*PGW_TBL_W+:PGW_TBL_W] - 1'b1;
        end

        // Open the slot of an issued command
        if (cmd_go && rsp_tail_q == i[RSP_PTR_W-1:0]) begin
          if (op_cbt) begin
            slot_cbt_q[i] <= 1'b1;
            slot_due_q[i] <= ~|adr_entry;
          end else if (op_read) begin
            slot_mrr_q[i] <= 1'b1;
          end else if (op_wr) begin
            slot_wr_q[i] <= 1'b1;
          end else begin
            slot_done_q[i] <= 1'b1;
          end
        end
      end
    end
  end

  // Track queue pointers and fill
  wire [RSP_CNT_W-1:0] rsp_count_next = rsp_count_q + {{(RSP_CNT_W - 1) {1'b0}}, cmd_go} -
      {{(RSP_CNT_W - 1) {1'b0}}, rsp_valid};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_head_q  <= {RSP_PTR_W{1'b0}};
      rsp_tail_q  <= {RSP_PTR_W{1'b0}};
      rsp_count_q <= {RSP_CNT_W{1'b0}};
      rsp_full_q  <= 1'b0;
      rsp_idle_q  <= 1'b1;
    end else begin
      if (rsp_valid) rsp_head_q <= rsp_head_q + 1'b1;
      if (cmd_go) rsp_tail_q <= rsp_tail_q + 1'b1;
      rsp_count_q <= rsp_count_next;
      rsp_full_q  <= (rsp_count_next == RSP_DEPTH[RSP_CNT_W-1:0]);
      rsp_idle_q  <= (rsp_count_next == {RSP_CNT_W{1'b0}});
    end
  end

  // Note the clocks whose PHY command came from the controller
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mc_prev_q <= 1'b0;
    end else begin
      mc_prev_q <= (own_state == PGW_OWN_MC);
    end
  end

  assign cmd_idle = rsp_idle_q;
  assign blk_rd_busy = |slot_mrr_q;

  // Mark the block quiet when no response is owed and, if nothing is accepted
  // in this clock, a command on the PHY side two clocks later keeps every class
  // gap. An empty queue also means that the PHY command of this clock is not
  // the block's. The write-to-read hold counts too, so that the controller's
  // first read keeps it.
  assign blk_quiet = &gap_near_q & ~mc_prev_q & rsp_idle_q & wr_turn_zero_q;

  // Time the controller's read returns as one more gap for the fit check.
  // The block's first read issues T_RDLAT + 2 clocks after the controller's
  // last read enable, so the count loads that, less the same late offset.
  wire [PGW_TBL_W-1:0] rdlat_entry = tbl_cur[PGW_T_RDLAT*PGW_TBL_W+:PGW_TBL_W];
  wire rd_ret_hit = mc_prev_q & |phy_rd_en;
  reg rd_ret_hit_q;
  reg [PGW_TBL_W-1:0] rd_ret_late_q;
  reg [PGW_TBL_W-1:0] rd_ret_q;

  wire rd_ret_take = rd_ret_hit_q & (rd_ret_late_q >= rd_ret_q);
  wire [PGW_TBL_W-1:0] rd_ret_dec = (|rd_ret_q) ? rd_ret_q - 1'b1 : {PGW_TBL_W{1'b0}};
  wire [PGW_TBL_W-1:0] rd_ret_late = (|rdlat_entry) ? rdlat_entry - 1'b1 : {PGW_TBL_W{1'b0}};
  wire rd_ret_within = (rd_ret_q <= {{(PGW_TBL_W - FIT_W) {1'b0}}, fit_limit});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_ret_hit_q <= 1'b0;
      rd_ret_late_q <= {PGW_TBL_W{1'b0}};
      rd_ret_q <= {PGW_TBL_W{1'b0}};
    end else begin
      rd_ret_hit_q <= rd_ret_hit;
      rd_ret_late_q <= rd_ret_late;
      rd_ret_q <= rd_ret_take ? rd_ret_late_q : rd_ret_dec;
    end
  end

  // From two clocks after its command on, a class-gap count holds one less
  // than the clocks left to the end of the gap, and the caller's limit
  // allows for that offset.
  assign gap_fits = &gap_within & rd_ret_within;

endmodule
