// DFI owner and command engine checker

module pgw_dfi_chk (
    clk,
    rst_n,
    csr_table_valid,
    csr_table,
    csr_blackout_limit,
    mc_dfi_address,
    mc_dfi_cs,
    mc_dfi_cke,
    mc_dfi_reset_n,
    mc_dfi_wrdata,
    mc_dfi_wrdata_mask,
    mc_dfi_wrdata_en,
    mc_dfi_rddata_en,
    mc_dfi_rddata,
    mc_dfi_rddata_dbi,
    mc_dfi_rddata_valid,
    mc_dfi_init_start,
    mc_dfi_init_complete,
    mc_dfi_phyupd_req,
    mc_dfi_phyupd_type,
    mc_dfi_phyupd_ack,
    mc_dfi_ctrlupd_ack,
    phy_dfi_address,
    phy_dfi_cs,
    phy_dfi_cke,
    phy_dfi_reset_n,
    phy_dfi_wrdata,
    phy_dfi_wrdata_mask,
    phy_dfi_wrdata_en,
    phy_dfi_rddata_en,
    phy_dfi_rddata,
    phy_dfi_rddata_dbi,
    phy_dfi_rddata_valid,
    dfi_init_req,
    dfi_init_sp,
    dfi_init_restart,
    seq_init_done,
    dfi_own_state,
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
    dfi_cmd_idle,
    dfi_upd_open,
    dfi_blk_max,
    dfi_blk_over,
    dfi_blk_count,
    mc_dfi_ctrlupd_req,
    upd_req,
    upd_grant,
    upd_len,
    dfi_upd_req,
    dfi_upd_go,
    dfi_proto_err,
    csr_backoff,
    clk_sp,
    clk_sw_busy,
    dfi_sw_safe,
    seq_held,
    cmd_wrdata,
    dfi_rd_trial_valid,
    dfi_rd_trial_data,
    cmd_issue_age,
    cmd_age_step,
    cmd_slot_busy,
    cmd_slot_data
);

  parameter integer NUM_RANK = 2;

  `include "pgw_defs.vh"
  `include "pgw_table.vh"

  // Response queue of the command engine
  localparam integer RSP_SLOTS = 8;
  localparam integer RSP_W = 16;

  input wire clk;
  input wire rst_n;
  input wire csr_table_valid;
  input wire [PGW_TBL_BUS_W-1:0] csr_table;
  input wire [7:0] csr_blackout_limit;
  input wire [PGW_ADDR_W-1:0] mc_dfi_address;
  input wire [PGW_PHASES*NUM_RANK-1:0] mc_dfi_cs;
  input wire [PGW_PHASES*NUM_RANK-1:0] mc_dfi_cke;
  input wire mc_dfi_reset_n;
  input wire [PGW_DATA_W-1:0] mc_dfi_wrdata;
  input wire [PGW_MASK_W-1:0] mc_dfi_wrdata_mask;
  input wire [PGW_PHASES-1:0] mc_dfi_wrdata_en;
  input wire [PGW_PHASES-1:0] mc_dfi_rddata_en;
  input wire [PGW_DATA_W-1:0] mc_dfi_rddata;
  input wire [PGW_MASK_W-1:0] mc_dfi_rddata_dbi;
  input wire [PGW_PHASES-1:0] mc_dfi_rddata_valid;
  input wire mc_dfi_init_start;
  input wire mc_dfi_init_complete;
  input wire mc_dfi_phyupd_req;
  input wire [1:0] mc_dfi_phyupd_type;
  input wire mc_dfi_phyupd_ack;
  input wire mc_dfi_ctrlupd_ack;
  input wire [PGW_ADDR_W-1:0] phy_dfi_address;
  input wire [PGW_PHASES*NUM_RANK-1:0] phy_dfi_cs;
  input wire [PGW_PHASES*NUM_RANK-1:0] phy_dfi_cke;
  input wire phy_dfi_reset_n;
  input wire [PGW_DATA_W-1:0] phy_dfi_wrdata;
  input wire [PGW_MASK_W-1:0] phy_dfi_wrdata_mask;
  input wire [PGW_PHASES-1:0] phy_dfi_wrdata_en;
  input wire [PGW_PHASES-1:0] phy_dfi_rddata_en;
  input wire [PGW_DATA_W-1:0] phy_dfi_rddata;
  input wire [PGW_MASK_W-1:0] phy_dfi_rddata_dbi;
  input wire [PGW_PHASES-1:0] phy_dfi_rddata_valid;
  input wire dfi_init_req;
  input wire dfi_init_sp;
  input wire dfi_init_restart;
  input wire seq_init_done;
  input wire [1:0] dfi_own_state;
  input wire cmd_valid;
  input wire cmd_ready;
  input wire [PGW_OP_W-1:0] cmd_op;
  input wire cmd_rank;
  input wire [5:0] cmd_addr;
  input wire [7:0] cmd_data;
  input wire [PGW_CA_W-1:0] cmd_ca;
  input wire [PGW_TIDX_W-1:0] cmd_wait_idx;
  input wire rsp_valid;
  input wire [15:0] rsp_data;
  input wire dfi_cmd_idle;
  input wire dfi_upd_open;
  input wire [7:0] dfi_blk_max;
  input wire dfi_blk_over;
  input wire [15:0] dfi_blk_count;
  input wire mc_dfi_ctrlupd_req;
  input wire upd_req;
  input wire upd_grant;
  input wire [7:0] upd_len;
  input wire dfi_upd_req;
  input wire dfi_upd_go;
  input wire dfi_proto_err;
  input wire [15:0] csr_backoff;
  input wire clk_sp;
  input wire clk_sw_busy;
  input wire dfi_sw_safe;
  input wire seq_held;
  input wire [2*PGW_BEATS*PGW_LANES-1:0] cmd_wrdata;
  input wire dfi_rd_trial_valid;
  input wire [PGW_BEATS*PGW_LANES-1:0] dfi_rd_trial_data;
  input wire [PGW_TBL_W-1:0] cmd_issue_age;
  input wire [PGW_TBL_W-1:0] cmd_age_step;
  input wire [RSP_SLOTS-1:0] cmd_slot_busy;
  input wire [RSP_SLOTS*RSP_W-1:0] cmd_slot_data;

  localparam integer MAX_PENDING = 8;
  localparam integer FIT_FLOOR = 3;
  localparam integer RD_RET_LAG = 2;

  wire own_reset = (dfi_own_state == PGW_OWN_RESET);
  wire own_init = (dfi_own_state == PGW_OWN_INIT);
  wire own_mc = (dfi_own_state == PGW_OWN_MC);
  wire own_upd = (dfi_own_state == PGW_OWN_UPD);
  wire accept = cmd_valid && cmd_ready;

  // Count responses owed
  integer pending;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) pending <= 0;
    else pending <= pending + (accept ? 1 : 0) - (rsp_valid ? 1 : 0);
  end

  // Count read phases in flight by owner, seen at the PHY side
  logic [1:0] own_prev;
  integer ctrl_reads;
  integer blk_reads;
  integer ctrl_issued;
  integer blk_issued;
  integer ctrl_returned;
  integer blk_returned;

  // Give returns to the block first, whose reads are always the older
  always_comb begin
    ctrl_issued  = (own_prev == PGW_OWN_MC) ? $countones(phy_dfi_rddata_en) : 0;
    blk_issued   = (own_prev == PGW_OWN_MC) ? 0 : $countones(phy_dfi_rddata_en);
    blk_returned = (blk_reads == 0) ? 0 : $countones(phy_dfi_rddata_valid);
    if (blk_returned > blk_reads) blk_returned = blk_reads;
    ctrl_returned = (blk_reads == 0) ? $countones(phy_dfi_rddata_valid) : 0;
    if (ctrl_returned > ctrl_reads) ctrl_returned = ctrl_reads;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own_prev   <= PGW_OWN_RESET;
      ctrl_reads <= 0;
      blk_reads  <= 0;
    end else begin
      own_prev   <= dfi_own_state;
      ctrl_reads <= ctrl_reads + ctrl_issued - ctrl_returned;
      blk_reads  <= blk_reads + blk_issued - blk_returned;
    end
  end

  wire blk_issue_rd = (own_prev != PGW_OWN_MC) && (phy_dfi_rddata_en != 4'b0000);

  // Name the gap entry of a command's first-edge CA, or -1 for no class
  function automatic int gap_index(input logic [PGW_CA_W-1:0] ca);
    if (ca[1:0] == PGW_CA_ACT1_A[1:0]) return PGW_T_ACT_GAP;
    if (ca[0]) return -1;
    case (ca[4:0])
      PGW_CA_MRW1_A[4:0]: return PGW_T_MRD;
      PGW_CA_MRR1_A[4:0]: return PGW_T_MRR;
      PGW_CA_MPC_A[4:0]: return PGW_T_MPC;
      PGW_CA_REF_A[4:0]: return PGW_T_RFCAB;
      PGW_CA_PRE_A[4:0]: return PGW_T_PRE_GAP;
      PGW_CA_RD1_A[4:0]: return PGW_T_RD_GAP;
      PGW_CA_WR1_A[4:0], PGW_CA_MWR1_A[4:0]: return PGW_T_WR_GAP;
      default: return -1;
    endcase
  endfunction

  function automatic int timing(input int idx);
    int base;
    base = clk_sp ? PGW_TBL_TIMING_SP1 : PGW_TBL_TIMING_SP0;
    return int'(csr_table[(base+idx)*PGW_TBL_W+:PGW_TBL_W]);
  endfunction

  // Model the class gaps of the block's own commands, except CBT pulses. Each
  // remainder counts the clocks from now to the first legal command.
  logic cbt_issue;
  logic rdcal_issue;
  int gap_rem_q[PGW_TIMING_ENTRIES];
  int gap_rem[PGW_TIMING_ENTRIES];
  int gap_worst;

  always_comb begin
    for (int t = 0; t < PGW_TIMING_ENTRIES; t++) begin
      gap_rem[t] = (gap_rem_q[t] > 0) ? gap_rem_q[t] - 1 : 0;
    end
    if (own_prev != PGW_OWN_MC && !cbt_issue) begin
      for (int p = 0; p < PGW_PHASES; p++) begin
        if (phy_dfi_cs[p*NUM_RANK+:NUM_RANK] != '0) begin
          int t;
          t = gap_index(phy_dfi_address[p*PGW_CA_W+:PGW_CA_W]);
          if (rdcal_issue && t == PGW_T_MPC) t = PGW_T_MRR;
          if (t >= 0 && timing(t) > gap_rem[t]) gap_rem[t] = timing(t);
        end
      end
    end
    gap_worst = 0;
    for (int t = 0; t < PGW_TIMING_ENTRIES; t++) begin
      if (gap_rem[t] > gap_worst) gap_worst = gap_rem[t];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cbt_issue   <= 1'b0;
      rdcal_issue <= 1'b0;
      for (int t = 0; t < PGW_TIMING_ENTRIES; t++) gap_rem_q[t] <= 0;
    end else begin
      cbt_issue   <= accept && (cmd_op == PGW_OP_CBT);
      rdcal_issue <= accept && ((cmd_op == PGW_OP_MPC_RD) || (cmd_op == PGW_OP_MPC_RD_BURST));
      for (int t = 0; t < PGW_TIMING_ENTRIES; t++) gap_rem_q[t] <= gap_rem[t];
    end
  end

  // Model the class gaps of every command on the PHY side, the controller's
  // included, for the fit check of the update windows
  int all_rem_q[PGW_TIMING_ENTRIES];
  int all_rem[PGW_TIMING_ENTRIES];
  int all_worst;
  int rd_ret_rem_q;
  int rd_ret_rem;

  always_comb begin
    for (int t = 0; t < PGW_TIMING_ENTRIES; t++) begin
      all_rem[t] = (all_rem_q[t] > 0) ? all_rem_q[t] - 1 : 0;
    end
    if (!cbt_issue) begin
      for (int p = 0; p < PGW_PHASES; p++) begin
        if (phy_dfi_cs[p*NUM_RANK+:NUM_RANK] != '0) begin
          int t;
          t = gap_index(phy_dfi_address[p*PGW_CA_W+:PGW_CA_W]);
          if (rdcal_issue && t == PGW_T_MPC) t = PGW_T_MRR;
          if (t >= 0 && timing(t) > all_rem[t]) all_rem[t] = timing(t);
        end
      end
    end
    rd_ret_rem = (rd_ret_rem_q > 0) ? rd_ret_rem_q - 1 : 0;
    if (own_prev == PGW_OWN_MC && phy_dfi_rddata_en != '0) begin
      if (timing(PGW_T_RDLAT) + RD_RET_LAG > rd_ret_rem)
        rd_ret_rem = timing(PGW_T_RDLAT) + RD_RET_LAG;
    end
    all_worst = rd_ret_rem;
    for (int t = 0; t < PGW_TIMING_ENTRIES; t++) begin
      if (all_rem[t] > all_worst) all_worst = all_rem[t];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int t = 0; t < PGW_TIMING_ENTRIES; t++) all_rem_q[t] <= 0;
      rd_ret_rem_q <= 0;
    end else begin
      for (int t = 0; t < PGW_TIMING_ENTRIES; t++) all_rem_q[t] <= all_rem[t];
      rd_ret_rem_q <= rd_ret_rem;
    end
  end

  // The program fits when max(G, 3) + W is within the limit, with G taken in
  // the window's first clock
  int   fit_need;
  logic fit_now;

  always_comb begin
    fit_need = ((all_worst > FIT_FLOOR) ? all_worst : FIT_FLOOR) + int'(upd_len);
    fit_now  = fit_need <= int'(csr_blackout_limit);
  end

  // Keep the fit and bound of the open window and its length
  logic win_fit;
  logic win_went;
  int   win_bound;
  int   win_len;
  wire  win_first = own_upd && (own_prev != PGW_OWN_UPD);
  wire  fit_cur = win_first ? fit_now : win_fit;

  // Count the window's clocks so that the count equals them in each clock
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_fit   <= 1'b0;
      win_went  <= 1'b0;
      win_bound <= 0;
      win_len   <= 0;
    end else if (win_first) begin
      win_fit   <= fit_now;
      win_went  <= dfi_upd_go;
      win_bound <= fit_need;
      win_len   <= 2;
    end else if (own_upd) begin
      if (dfi_upd_go) win_went <= 1'b1;
      win_len <= win_len + 1;
    end
  end

  // Age the phyupd request and run the back-off
  int   req_age;
  int   resp_limit;
  int   backoff_left;
  logic req_prev;
  wire  req_withdrawn = req_prev && !mc_dfi_phyupd_req && own_mc && (own_prev == PGW_OWN_MC);

  always_comb begin
    resp_limit = (timing(PGW_T_PHYUPD_RESP) == 0) ? 1 : timing(PGW_T_PHYUPD_RESP);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_age <= 0;
      backoff_left <= 0;
      req_prev <= 1'b0;
    end else begin
      req_prev <= mc_dfi_phyupd_req;
      if (mc_dfi_phyupd_req && own_mc && !mc_dfi_phyupd_ack) req_age <= req_age + 1;
      else req_age <= 0;
      if (own_init) backoff_left <= 0;
      else if (req_withdrawn) backoff_left <= int'(csr_backoff) - 1;
      else if (backoff_left > 0) backoff_left <= backoff_left - 1;
    end
  end

  // Pair each read response with its return. A read answers with DQ[7:0] of
  // the first beat of the first valid phase of its return, no earlier than the
  // clock after that return.
  localparam integer BEATS_PER_PHASE = PGW_BEATS / PGW_PHASES;

  logic [PGW_OP_W-1:0] op_fifo[$];
  logic [7:0] rd_byte_fifo[$];
  logic [7:0] rd_byte_now;
  logic rd_early_q;
  logic rd_bad_q;
  logic [7:0] rd_seen_q;
  logic [7:0] rd_expected_q;

  always_comb begin
    rd_byte_now = 8'h00;
    for (int p = PGW_PHASES - 1; p >= 0; p--) begin
      if (phy_dfi_rddata_valid[p]) rd_byte_now = phy_dfi_rddata[p*BEATS_PER_PHASE*PGW_DQ_W+:8];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_fifo.delete();
      rd_byte_fifo.delete();
      rd_early_q <= 1'b0;
      rd_bad_q <= 1'b0;
      rd_seen_q <= 8'h00;
      rd_expected_q <= 8'h00;
    end else begin
      rd_early_q <= 1'b0;
      rd_bad_q   <= 1'b0;
      if (rsp_valid && op_fifo.size() > 0) begin
        logic [PGW_OP_W-1:0] op;
        op = op_fifo.pop_front();
        if (op == PGW_OP_MPC_RD_BURST) begin
          if (rd_byte_fifo.size() < 2) begin
            rd_early_q <= 1'b1;
          end else begin
            void'(rd_byte_fifo.pop_front());
            void'(rd_byte_fifo.pop_front());
            rd_bad_q <= (rsp_data != 16'h0000);
            rd_seen_q <= rsp_data[7:0];
            rd_expected_q <= 8'h00;
          end
        end
        if (op == PGW_OP_MRR || op == PGW_OP_MPC_RD) begin
          if (rd_byte_fifo.size() == 0) begin
            rd_early_q <= 1'b1;
          end else begin
            logic [7:0] expected;
            expected = rd_byte_fifo.pop_front();
            rd_bad_q <= (rsp_data != {8'h00, expected});
            rd_seen_q <= rsp_data[7:0];
            rd_expected_q <= expected;
          end
        end
      end
      if (accept) op_fifo.push_back(cmd_op);
      if (blk_reads != 0 && phy_dfi_rddata_valid != '0) rd_byte_fifo.push_back(rd_byte_now);
    end
  end

  a_rd_rsp_early :
  assert property (@(posedge clk) disable iff (!rst_n) !rd_early_q)
  else $error("pgw_dfi_chk: read response before the clock after its return");

  a_rd_rsp_data :
  assert property (@(posedge clk) disable iff (!rst_n) !rd_bad_q)
  else
    $error(
        "pgw_dfi_chk: read response data 0x%02h differs from its return 0x%02h",
        rd_seen_q,
        rd_expected_q
    );

  // Remember the sequencer's done until the run leaves INIT
  logic seq_done_seen;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) seq_done_seen <= 1'b0;
    else if (!own_init) seq_done_seen <= 1'b0;
    else if (seq_init_done) seq_done_seen <= 1'b1;
  end

  wire mc_first = own_mc && (own_prev != PGW_OWN_MC);
  wire immediate_op = (cmd_op != PGW_OP_MRR) && (cmd_op != PGW_OP_CBT) && (cmd_op != PGW_OP_MPC_RD) &&
      (cmd_op != PGW_OP_MPC_RD_BURST) && (cmd_op != PGW_OP_MPC_WR);

  // Pass controller traffic through one register stage
  a_mc_command :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      own_mc
  ) |-> (phy_dfi_address == $past(
      mc_dfi_address
  )) && (phy_dfi_cs == $past(
      mc_dfi_cs
  )))
  else $error("pgw_dfi_chk: command bus differs from the controller's previous clock");

  a_mc_levels :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      own_mc && !seq_held
  ) |-> (phy_dfi_cke == $past(
      mc_dfi_cke
  )) && (phy_dfi_reset_n == $past(
      mc_dfi_reset_n
  )))
  else $error("pgw_dfi_chk: CKE or reset differs from the controller's previous clock");

  a_mc_data :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      own_mc
  ) |-> (phy_dfi_wrdata == $past(
      mc_dfi_wrdata
  )) && (phy_dfi_wrdata_mask == $past(
      mc_dfi_wrdata_mask
  )) && (phy_dfi_wrdata_en == $past(
      mc_dfi_wrdata_en
  )) && (phy_dfi_rddata_en == $past(
      mc_dfi_rddata_en
  )))
  else $error("pgw_dfi_chk: data enables differ from the controller's previous clock");

  a_rd_data :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> (mc_dfi_rddata == $past(
      phy_dfi_rddata
  )) && (mc_dfi_rddata_dbi == $past(
      phy_dfi_rddata_dbi
  )))
  else $error("pgw_dfi_chk: read data is not the PHY's previous clock");

  a_rd_valid_mc :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      own_mc && blk_reads == 0
  ) |-> (mc_dfi_rddata_valid == $past(
      phy_dfi_rddata_valid
  )))
  else $error("pgw_dfi_chk: controller read valid lost in MC");

  a_rd_valid_blk :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      blk_reads != 0
  ) |-> (mc_dfi_rddata_valid == 4'b0000))
  else $error("pgw_dfi_chk: a block read returned to the controller");

  a_rd_valid_idle :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      !own_mc && ctrl_reads == 0
  ) |-> (mc_dfi_rddata_valid == 4'b0000))
  else $error("pgw_dfi_chk: read valid to the controller outside MC with no read in flight");

  // Keep the reset levels until the first initialization
  a_reset_bus :
  assert property (@(posedge clk) disable iff (!rst_n) own_reset && $past(
      own_reset
  ) |-> !phy_dfi_reset_n && (phy_dfi_cke == '0) && (phy_dfi_cs == '0) && (phy_dfi_rddata_en == '0))
  else $error("pgw_dfi_chk: bus not idle in reset with the devices in reset");

  // Issue nothing while the controller holds the initialization start
  a_hold_accept :
  assert property (@(posedge clk) disable iff (!rst_n)
    (own_init || own_upd) && mc_dfi_init_start |-> !accept)
  else $error("pgw_dfi_chk: command accepted while init start is high");

  // A read burst issued in the clock of the rise keeps its second enable clock
  a_hold_bus :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      own_init && mc_dfi_init_start
  ) |-> (phy_dfi_cs == '0) && ((phy_dfi_rddata_en == '0) ||
      (!$past(mc_dfi_init_start, 2) && ($past(phy_dfi_rddata_en) != '0))))
  else $error("pgw_dfi_chk: block command on the bus while init start is high");

  a_hold_levels :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      own_init && mc_dfi_init_start
  ) && $past(
      own_init, 2
  ) |-> $stable(
      phy_dfi_cke
  ) && $stable(
      phy_dfi_reset_n
  ))
  else $error("pgw_dfi_chk: CKE or reset changed while init start is high");

  // Accept commands only while the block owns the bus
  a_ready_owner :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_ready |-> own_init || own_upd)
  else $error("pgw_dfi_chk: command ready while the block does not own the bus");

  // Hold a command until it is taken. A WAIT puts nothing on the bus, so its
  // owner may withdraw it instead, but never change it. The owner reacts to a
  // clock with the start high in the next clock, so any command may drop then.
  a_cmd_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_valid && !cmd_ready && (cmd_op != PGW_OP_WAIT) && !mc_dfi_init_start |=>
        mc_dfi_init_start || cmd_valid &&
        $stable(
      {cmd_op, cmd_rank, cmd_addr, cmd_data, cmd_ca, cmd_wait_idx}
  ))
  else $error("pgw_dfi_chk: command withdrawn or changed before it was taken");

  a_cmd_wait_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_valid && !cmd_ready && (cmd_op == PGW_OP_WAIT) |=> !cmd_valid ||
        $stable(
      {cmd_op, cmd_rank, cmd_addr, cmd_data, cmd_ca, cmd_wait_idx}
  ))
  else $error("pgw_dfi_chk: WAIT changed before it was taken");

  // Owe at most eight responses and never answer unasked
  a_pending_max :
  assert property (@(posedge clk) disable iff (!rst_n) pending <= MAX_PENDING)
  else $error("pgw_dfi_chk: %0d responses pending", pending);

  a_rsp_owed :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid |-> pending > 0)
  else $error("pgw_dfi_chk: response without a command");

  a_idle :
  assert property (@(posedge clk) disable iff (!rst_n) dfi_cmd_idle == (pending == 0))
  else $error("pgw_dfi_chk: idle is %b with %0d responses pending", dfi_cmd_idle, pending);

  a_rsp_immediate :
  assert property (@(posedge clk) disable iff (!rst_n)
    accept && (pending == 0) && immediate_op |=> rsp_valid && (rsp_data == 16'h0000))
  else $error("pgw_dfi_chk: immediate response missing in the issue clock");

  // Read nothing of the block's own while controller reads are in flight
  a_mrr_reads :
  assert property (@(posedge clk) disable iff (!rst_n) blk_issue_rd |-> ctrl_reads == 0)
  else $error("pgw_dfi_chk: block read issued with %0d controller phases in flight", ctrl_reads);

  // Keep the ownership states and their outputs consistent
  a_complete_init :
  assert property (@(posedge clk) disable iff (!rst_n) own_init |-> !mc_dfi_init_complete)
  else $error("pgw_dfi_chk: init complete high in INIT");

  a_complete_mc :
  assert property (@(posedge clk) disable iff (!rst_n) own_mc |-> mc_dfi_init_complete)
  else $error("pgw_dfi_chk: init complete low in MC");

  a_enter_reset :
  assert property (@(posedge clk) disable iff (!rst_n) own_reset |-> $past(own_reset))
  else $error("pgw_dfi_chk: RESET entered without a reset");

  a_enter_mc :
  assert property (@(posedge clk) disable iff (!rst_n) own_mc && !$past(
      own_mc
  ) |-> $past(
      own_init && (seq_init_done || seq_done_seen)
  ) || $past(
      own_upd
  ))
  else $error("pgw_dfi_chk: MC entered from %0d", $past(dfi_own_state));

  // Leave the controller's first command free of the block's gaps and reads
  a_enter_mc_gaps :
  assert property (@(posedge clk) disable iff (!rst_n) mc_first |-> gap_worst <= 1)
  else $error("pgw_dfi_chk: MC entered with a class gap of %0d clocks running", gap_worst);

  a_enter_mc_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    mc_first |-> dfi_cmd_idle && (blk_reads == 0))
  else
    $error(
        "pgw_dfi_chk: MC entered with %0d responses and %0d read phases owed", pending, blk_reads
    );

  a_enter_upd :
  assert property (@(posedge clk) disable iff (!rst_n) own_upd && !$past(
      own_upd
  ) |-> $past(
      own_mc && mc_dfi_phyupd_req && mc_dfi_phyupd_ack
  ) || $past(
      own_mc && mc_dfi_ctrlupd_req && mc_dfi_ctrlupd_ack
  ))
  else $error("pgw_dfi_chk: UPD entered without a granted request");

  // Keep a start seen inside a window until INIT, because the block accepts
  // it once the window's commands have returned, even after it has fallen
  reg start_kept;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) start_kept <= 1'b0;
    else if (own_init) start_kept <= 1'b0;
    else if (own_upd && mc_dfi_init_start) start_kept <= 1'b1;
  end

  a_enter_init :
  assert property (@(posedge clk) disable iff (!rst_n) own_init && !$past(
      own_init
  ) |-> $past(
      (mc_dfi_init_start || start_kept) && csr_table_valid
  ))
  else $error("pgw_dfi_chk: INIT entered without an accepted start");

  a_accept_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
    (own_mc || (own_upd && dfi_cmd_idle)) && (mc_dfi_init_start || start_kept) &&
        csr_table_valid |=> own_init)
  else $error("pgw_dfi_chk: initialization start not accepted");

  a_enter_init_upd :
  assert property (@(posedge clk) disable iff (!rst_n) own_init && $past(
      own_upd
  ) |-> $past(
      dfi_cmd_idle
  ))
  else $error("pgw_dfi_chk: window left for INIT with responses pending");

  a_init_req :
  assert property (@(posedge clk) disable iff (!rst_n) dfi_init_req |-> own_init)
  else $error("pgw_dfi_chk: init request outside INIT");

  a_init_req_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) dfi_init_req |=> !dfi_init_req)
  else $error("pgw_dfi_chk: init request longer than one clock");

  a_init_restart :
  assert property (@(posedge clk) disable iff (!rst_n) dfi_init_restart |-> own_init && $past(
      own_init && mc_dfi_init_start
  ))
  else $error("pgw_dfi_chk: restart without a new start in INIT");

  // Keep the update handshake inside its states
  a_upd_open :
  assert property (@(posedge clk) disable iff (!rst_n) dfi_upd_open |-> own_upd)
  else $error("pgw_dfi_chk: update window open outside UPD");

  a_upd_req :
  assert property (@(posedge clk) disable iff (!rst_n)
    own_upd |-> mc_dfi_phyupd_req ^ mc_dfi_ctrlupd_ack)
  else $error("pgw_dfi_chk: UPD without exactly one held handshake");

  a_upd_req_owner :
  assert property (@(posedge clk) disable iff (!rst_n) own_reset || own_init |-> !mc_dfi_phyupd_req)
  else $error("pgw_dfi_chk: update request outside MC and UPD");

  a_upd_type :
  assert property (@(posedge clk) disable iff (!rst_n) mc_dfi_phyupd_type == 2'b00)
  else $error("pgw_dfi_chk: update type is not the DRAM-access type");

  a_ctrlupd_ack_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
    mc_dfi_ctrlupd_ack |-> own_upd || (own_mc && !$past(
      mc_dfi_ctrlupd_ack
  )))
  else $error("pgw_dfi_chk: ctrlupd acknowledge outside UPD after its first clock");

  // Acknowledge a ctrlupd only when an update is due, the grant is held, no
  // phyupd request is up and the request stayed high
  a_ctrlupd_allowed :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      mc_dfi_ctrlupd_ack
  ) |-> $past(
      upd_req && upd_grant && !mc_dfi_phyupd_req && mc_dfi_ctrlupd_req && own_mc, 3
  ) && $past(
      mc_dfi_ctrlupd_req, 2
  ) && $past(
      mc_dfi_ctrlupd_req, 1
  ))
  else $error("pgw_dfi_chk: ctrlupd acknowledged when not allowed");

  // Open the window in the next clock only if the request is still up
  a_ctrlupd_enter :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      mc_dfi_ctrlupd_ack
  ) && mc_dfi_ctrlupd_req && !mc_dfi_init_start |=> own_upd || own_init)
  else $error("pgw_dfi_chk: acknowledged ctrlupd window not opened");

  a_ctrlupd_drop :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      mc_dfi_ctrlupd_ack
  ) && !mc_dfi_ctrlupd_req |=> !mc_dfi_ctrlupd_ack && !own_upd)
  else $error("pgw_dfi_chk: acknowledge kept after the request fell");

  // Follow the controller's ctrlupd offer from its rise to the fall of the
  // acknowledge, the span in which the controller sends no command
  logic ctl_req_prev;
  logic ctl_ack_prev;
  logic ctl_offer_q;
  wire  ctl_offer_rise = mc_dfi_ctrlupd_req && !ctl_req_prev;
  wire  ctl_ack_fall = ctl_ack_prev && !mc_dfi_ctrlupd_ack;
  wire  ctl_offer = mc_dfi_ctrlupd_req && (ctl_offer_rise || ctl_offer_q) && !ctl_ack_fall;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_req_prev <= 1'b0;
      ctl_ack_prev <= 1'b0;
      ctl_offer_q  <= 1'b0;
    end else begin
      ctl_req_prev <= mc_dfi_ctrlupd_req;
      ctl_ack_prev <= mc_dfi_ctrlupd_ack;
      ctl_offer_q  <= ctl_offer;
    end
  end

  a_ctrlupd_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctl_offer && (own_mc || own_upd) |-> mc_dfi_cs == '0)
  else $error("pgw_dfi_chk: controller command while its ctrlupd request is up");

  // Take a ctrlupd window only when the program fits
  a_ctrlupd_fit :
  assert property (@(posedge clk) disable iff (!rst_n)
    win_first && mc_dfi_ctrlupd_ack |-> fit_now && dfi_upd_go)
  else $error("pgw_dfi_chk: ctrlupd window taken although it does not fit");

  // Hold the grant from the request through the window
  a_grant_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    mc_dfi_phyupd_req || mc_dfi_ctrlupd_ack || own_upd |-> upd_grant && dfi_upd_req)
  else $error("pgw_dfi_chk: update handshake or window without the stagger grant");

  // Hold the phyupd request until the acknowledge or the timeout
  a_req_timeout :
  assert property (@(posedge clk) disable iff (!rst_n)
    mc_dfi_phyupd_req && own_mc |-> req_age < resp_limit)
  else $error("pgw_dfi_chk: phyupd request held %0d clocks without acknowledge", req_age + 1);

  a_req_held :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      mc_dfi_phyupd_req
  ) && own_mc && $past(
      own_mc
  ) |-> $past(
      req_age
  ) == resp_limit - 1)
  else $error("pgw_dfi_chk: phyupd request withdrawn after %0d clocks", $past(req_age) + 1);

  a_req_withdraw_flag :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      mc_dfi_phyupd_req
  ) && own_mc && $past(
      own_mc
  ) |-> dfi_proto_err)
  else $error("pgw_dfi_chk: phyupd withdrawal not flagged");

  a_late_ack :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      mc_dfi_phyupd_ack
  ) && !mc_dfi_phyupd_req |=> dfi_proto_err && !own_upd)
  else $error("pgw_dfi_chk: late acknowledge not ignored and flagged");

  a_backoff :
  assert property (@(posedge clk) disable iff (!rst_n) backoff_left > 0 && own_mc |-> !dfi_upd_req)
  else $error("pgw_dfi_chk: grant asked for %0d clocks before the back-off ends", backoff_left);

  // Check the fit of every window against the independent gap model
  a_fit_phy_go :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      own_upd
  ) && !mc_dfi_ctrlupd_ack && fit_now && upd_req |-> ##3 (dfi_upd_go || !own_upd))
  else $error("pgw_dfi_chk: fitting phyupd window not handed over");

  a_fit_phy_release :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      own_upd
  ) && !mc_dfi_ctrlupd_ack && !fit_now |-> ##3 !dfi_upd_go ##1 !own_upd)
  else $error("pgw_dfi_chk: phyupd window that does not fit not released in its fourth clock");

  a_fit_go :
  assert property (@(posedge clk) disable iff (!rst_n) dfi_upd_go |-> own_upd && fit_cur)
  else $error("pgw_dfi_chk: window handed over although it does not fit");

  a_fit_len :
  assert property (@(posedge clk) disable iff (!rst_n)
    own_upd && (own_prev == PGW_OWN_UPD) && win_went |-> win_len <= win_bound)
  else $error("pgw_dfi_chk: window of %0d clocks over its bound %0d", win_len, win_bound);

  // Let the blackout meter only grow
  a_blk_grow :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> (dfi_blk_max >= $past(
      dfi_blk_max
  )) && (dfi_blk_count >= $past(
      dfi_blk_count
  )) && (dfi_blk_over || !$past(
      dfi_blk_over
  )))
  else $error("pgw_dfi_chk: blackout meter went back");

  a_blk_limit :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && (dfi_blk_max != $past(
      dfi_blk_max
  )) && (dfi_blk_max > $past(
      csr_blackout_limit
  )) |-> dfi_blk_over)
  else $error("pgw_dfi_chk: window over the limit not flagged");

  // Count running clocks since the last switch and since every CKE fell
  localparam int COUNT_CAP = 1 << 30;

  int   since_switch;
  int   cke_low_len;
  logic sp_seen;
  int   sw_ckel;
  int   sw_ckeh;
  int   sw_ckeh_taken;

  assign sw_ckel = int'(csr_table[PGW_TBL_T_SW_CKEL*PGW_TBL_W+:PGW_TBL_W]);
  assign sw_ckeh = int'(csr_table[PGW_TBL_T_SW_CKEH*PGW_TBL_W+:PGW_TBL_W]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_switch <= COUNT_CAP;
      sw_ckeh_taken <= 0;
      cke_low_len <= 0;
      sp_seen <= 1'b0;
    end else begin
      sp_seen <= clk_sp;
      // Keep the wait that the table held in the last clock of the switch, since
      // the table may be written after the switch and before TABLE_VALID is set
      if (clk_sw_busy || clk_sp != sp_seen) begin
        since_switch  <= 0;
        sw_ckeh_taken <= sw_ckeh;
      end else if (since_switch < COUNT_CAP) begin
        since_switch <= since_switch + 1;
      end
      if (|phy_dfi_cke) cke_low_len <= 0;
      else if (cke_low_len < COUNT_CAP) cke_low_len <= cke_low_len + 1;
    end
  end

  // Take no command while a switch is in flight
  a_sw_busy_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) (cmd_valid && cmd_ready) |-> !clk_sw_busy)
  else $error("pgw_dfi_chk: command taken during a clock switch");

  // Take no command, WAIT included, within T_SW_CKEH of a switch
  a_sw_ckeh :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cmd_valid && cmd_ready) |-> (since_switch >= sw_ckeh_taken))
  else
    $error(
        "pgw_dfi_chk: command %0d clocks after a switch, T_SW_CKEH at the switch is %0d",
        $sampled(
            since_switch
        ),
        $sampled(
            sw_ckeh_taken
        )
    );

  // Report a safe switch only in RESET or INIT
  a_sw_safe_own :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && dfi_sw_safe |-> ($past(
      dfi_own_state
  ) == PGW_OWN_RESET) || ($past(
      dfi_own_state
  ) == PGW_OWN_INIT))
  else $error("pgw_dfi_chk: switch reported safe while the controller owns the channel");

  // Report a safe switch in INIT only with reset low or CKE low long enough
  a_sw_safe_cke :
  assert property (@(posedge clk) disable iff (!rst_n) dfi_sw_safe && ($past(
      dfi_own_state
  ) == PGW_OWN_INIT) |-> !$past(
      phy_dfi_reset_n
  ) || ($past(
      cke_low_len
  ) >= sw_ckel))
  else
    $error(
        "pgw_dfi_chk: switch reported safe with CKE low for %0d clocks, T_SW_CKEL is %0d",
        cke_low_len,
        sw_ckel
    );

  // Report a safe switch only with no response owed
  a_sw_safe_idle :
  assert property (@(posedge clk) disable iff (!rst_n) dfi_sw_safe && ($past(
      dfi_own_state
  ) == PGW_OWN_INIT) |-> $past(
      dfi_cmd_idle
  ))
  else $error("pgw_dfi_chk: switch reported safe with a response owed");

  // Keep held devices in reset with CKE low whoever owns the channel
  a_held_reset :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $past(
      seq_held
  ) |-> !phy_dfi_reset_n && (phy_dfi_cke == '0))
  else $error("pgw_dfi_chk: held devices see reset high or CKE high");

  // Model the data of the block's write-FIFO bursts. Burst data is due in
  // clocks t + W and t + W + 1 after the issue clock t, which is the clock
  // after the accept.
  localparam integer WORD_W = PGW_BEATS * PGW_LANES;
  localparam integer WR_QUEUE_MAX = 2;

  typedef struct {
    longint due;
    logic [2*WORD_W-1:0] data;
  } wr_burst_t;

  longint cyc;
  wr_burst_t wr_queue[$];
  longint wr_last_q[$];
  logic wr_bad_q;
  logic wr_over_q;
  logic wr_rsp_early_q;
  logic [PGW_PHASES-1:0] wr_seen_en_q;

  function automatic int wrlat();
    int w;
    w = timing(PGW_T_WRLAT);
    return (w < 1) ? 1 : w;
  endfunction

  // Lay one word out on the DFI data and mask lanes
  function automatic logic [PGW_DATA_W+PGW_MASK_W-1:0] word_lanes(input logic [WORD_W-1:0] word);
    logic [PGW_DATA_W-1:0] lanes;
    logic [PGW_MASK_W-1:0] dbi;
    for (int b = 0; b < PGW_BEATS; b++) begin
      for (int d = 0; d < PGW_DQ_W; d++) lanes[b*PGW_DQ_W+d] = word[b*PGW_LANES+d];
      for (int y = 0; y < PGW_BYTES; y++) dbi[b*PGW_BYTES+y] = word[b*PGW_LANES+PGW_DQ_W+y];
    end
    return {dbi, lanes};
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cyc <= 0;
      wr_queue.delete();
      wr_last_q.delete();
      wr_bad_q <= 1'b0;
      wr_over_q <= 1'b0;
      wr_rsp_early_q <= 1'b0;
      wr_seen_en_q <= '0;
    end else begin
      logic [PGW_PHASES-1:0] want_en;
      logic [PGW_DATA_W+PGW_MASK_W-1:0] want_lanes;
      cyc <= cyc + 1;
      want_en = '0;
      want_lanes = '0;
      wr_bad_q <= 1'b0;
      wr_over_q <= 1'b0;
      wr_rsp_early_q <= 1'b0;

      // Compare this clock's PHY write data with the oldest due burst
      if (wr_queue.size() > 0) begin
        if (wr_queue[0].due == cyc) begin
          want_en = '1;
          want_lanes = word_lanes(wr_queue[0].data[0+:WORD_W]);
        end else if (wr_queue[0].due + 1 == cyc) begin
          want_en = '1;
          want_lanes = word_lanes(wr_queue[0].data[WORD_W+:WORD_W]);
          void'(wr_queue.pop_front());
        end
      end
      if (own_prev != PGW_OWN_MC) begin
        wr_seen_en_q <= phy_dfi_wrdata_en;
        if (phy_dfi_wrdata_en != want_en ||
            {phy_dfi_wrdata_mask, phy_dfi_wrdata} != want_lanes) begin
          wr_bad_q <= 1'b1;
        end
      end

      // Queue an accepted write-FIFO burst
      if (accept && cmd_op == PGW_OP_MPC_WR) begin
        wr_burst_t burst;
        burst.due  = cyc + 1 + wrlat();
        burst.data = cmd_wrdata;
        wr_queue.push_back(burst);
        wr_last_q.push_back(burst.due + 1);
        if (wr_queue.size() > WR_QUEUE_MAX) wr_over_q <= 1'b1;
      end
    end
  end

  // Keep the write responses after their data, in issue order
  logic [PGW_OP_W-1:0] wr_op_fifo[$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_op_fifo.delete();
    end else begin
      if (rsp_valid && wr_op_fifo.size() > 0) begin
        logic [PGW_OP_W-1:0] op;
        op = wr_op_fifo.pop_front();
        if (op == PGW_OP_MPC_WR && wr_last_q.size() > 0) begin
          if (cyc <= wr_last_q[0]) wr_rsp_early_q <= 1'b1;
          void'(wr_last_q.pop_front());
        end
      end
      if (accept) wr_op_fifo.push_back(cmd_op);
    end
  end

  a_wr_data :
  assert property (@(posedge clk) disable iff (!rst_n) !wr_bad_q)
  else
    $error(
        "pgw_dfi_chk: block write data or enable %b differs from the burst due in the clock before",
        wr_seen_en_q
    );

  a_wr_queue :
  assert property (@(posedge clk) disable iff (!rst_n) !wr_over_q)
  else $error("pgw_dfi_chk: more than two write-FIFO bursts wait for their data");

  a_wr_rsp :
  assert property (@(posedge clk) disable iff (!rst_n) !wr_rsp_early_q)
  else $error("pgw_dfi_chk: write-FIFO response before the clock after its last data clock");

  // Pass both returned clocks of every burst read to the pattern unit, in the
  // clock after each returns, and no other read
  logic [PGW_OP_W-1:0] rd_op_fifo[$];
  int rd_half;
  logic trial_due_q;
  logic [WORD_W-1:0] trial_want_q;
  logic trial_bad_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_op_fifo.delete();
      rd_half <= 0;
      trial_due_q <= 1'b0;
      trial_want_q <= '0;
      trial_bad_q <= 1'b0;
    end else begin
      logic due;
      logic [WORD_W-1:0] want;
      due  = 1'b0;
      want = '0;
      trial_bad_q <= (dfi_rd_trial_valid != trial_due_q) ||
          (trial_due_q && dfi_rd_trial_data != trial_want_q);
      if (blk_reads != 0 && phy_dfi_rddata_valid != '0 && rd_op_fifo.size() > 0) begin
        if (rd_op_fifo[0] == PGW_OP_MPC_RD_BURST) begin
          due = 1'b1;
          for (int b = 0; b < PGW_BEATS; b++) begin
            want[b*PGW_LANES+:PGW_LANES] = {
              phy_dfi_rddata_dbi[b*PGW_BYTES+:PGW_BYTES], phy_dfi_rddata[b*PGW_DQ_W+:PGW_DQ_W]
            };
          end
          if (rd_half == 1) begin
            void'(rd_op_fifo.pop_front());
            rd_half <= 0;
          end else begin
            rd_half <= 1;
          end
        end else begin
          void'(rd_op_fifo.pop_front());
        end
      end
      trial_due_q  <= due;
      trial_want_q <= want;
      if (accept && (cmd_op == PGW_OP_MRR || cmd_op == PGW_OP_MPC_RD ||
                     cmd_op == PGW_OP_MPC_RD_BURST)) begin
        rd_op_fifo.push_back(cmd_op);
      end
    end
  end

  // Hold every read of the block for T_WR_GAP after a write-FIFO issue
  longint wr_issue_cyc;
  int wr_turn_need;
  logic wr_turn_bad_q;
  wire blk_read_op = (cmd_op == PGW_OP_MRR) || (cmd_op == PGW_OP_MPC_RD) ||
      (cmd_op == PGW_OP_MPC_RD_BURST);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_issue_cyc <= -1000000;
      wr_turn_need <= 0;
      wr_turn_bad_q <= 1'b0;
    end else begin
      wr_turn_bad_q <= accept && blk_read_op && (cyc - wr_issue_cyc < longint'(wr_turn_need));
      if (accept && cmd_op == PGW_OP_MPC_WR) begin
        wr_issue_cyc <= cyc;
        wr_turn_need <= timing(PGW_T_WR_GAP);
      end
    end
  end

  a_wr_turn :
  assert property (@(posedge clk) disable iff (!rst_n) !wr_turn_bad_q)
  else $error("pgw_dfi_chk: block read less than T_WR_GAP after a write-FIFO command");

  a_rd_trial :
  assert property (@(posedge clk) disable iff (!rst_n) !trial_bad_q)
  else $error("pgw_dfi_chk: burst read word to the pattern unit missing, early or wrong");

  // Keep the engine's next-clock age one above its issue age, held at the top
  a_age_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_age_step == ((&cmd_issue_age) ? cmd_issue_age : cmd_issue_age + 1'b1))
  else $error("pgw_dfi_chk: next-clock age %0d beside issue age %0d", cmd_age_step, cmd_issue_age);

  // Keep the data of every free response slot at zero
  genvar slot;
  generate
    for (slot = 0; slot < RSP_SLOTS; slot = slot + 1) begin : g_slot
      a_free_slot_zero :
      assert property (@(posedge clk) disable iff (!rst_n)
          !cmd_slot_busy[slot] |-> (cmd_slot_data[slot*RSP_W+:RSP_W] == {RSP_W{1'b0}}))
      else $error("pgw_dfi_chk: free response slot %0d holds data", slot);
    end
  endgenerate

endmodule

bind pgw_dfi pgw_dfi_chk #(
    .NUM_RANK(NUM_RANK)
) u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .csr_table_valid(csr_table_valid),
    .csr_table(csr_table),
    .csr_blackout_limit(csr_blackout_limit),
    .mc_dfi_address(mc_dfi_address),
    .mc_dfi_cs(mc_dfi_cs),
    .mc_dfi_cke(mc_dfi_cke),
    .mc_dfi_reset_n(mc_dfi_reset_n),
    .mc_dfi_wrdata(mc_dfi_wrdata),
    .mc_dfi_wrdata_mask(mc_dfi_wrdata_mask),
    .mc_dfi_wrdata_en(mc_dfi_wrdata_en),
    .mc_dfi_rddata_en(mc_dfi_rddata_en),
    .mc_dfi_rddata(mc_dfi_rddata),
    .mc_dfi_rddata_dbi(mc_dfi_rddata_dbi),
    .mc_dfi_rddata_valid(mc_dfi_rddata_valid),
    .mc_dfi_init_start(mc_dfi_init_start),
    .mc_dfi_init_complete(mc_dfi_init_complete),
    .mc_dfi_phyupd_req(mc_dfi_phyupd_req),
    .mc_dfi_phyupd_type(mc_dfi_phyupd_type),
    .mc_dfi_phyupd_ack(mc_dfi_phyupd_ack),
    .mc_dfi_ctrlupd_ack(mc_dfi_ctrlupd_ack),
    .phy_dfi_address(phy_dfi_address),
    .phy_dfi_cs(phy_dfi_cs),
    .phy_dfi_cke(phy_dfi_cke),
    .phy_dfi_reset_n(phy_dfi_reset_n),
    .phy_dfi_wrdata(phy_dfi_wrdata),
    .phy_dfi_wrdata_mask(phy_dfi_wrdata_mask),
    .phy_dfi_wrdata_en(phy_dfi_wrdata_en),
    .phy_dfi_rddata_en(phy_dfi_rddata_en),
    .phy_dfi_rddata(phy_dfi_rddata),
    .phy_dfi_rddata_dbi(phy_dfi_rddata_dbi),
    .phy_dfi_rddata_valid(phy_dfi_rddata_valid),
    .dfi_init_req(dfi_init_req),
    .dfi_init_sp(dfi_init_sp),
    .dfi_init_restart(dfi_init_restart),
    .seq_init_done(seq_init_done),
    .dfi_own_state(dfi_own_state),
    .cmd_valid(cmd_valid),
    .cmd_ready(cmd_ready),
    .cmd_op(cmd_op),
    .cmd_rank(cmd_rank),
    .cmd_addr(cmd_addr),
    .cmd_data(cmd_data),
    .cmd_ca(cmd_ca),
    .cmd_wait_idx(cmd_wait_idx),
    .rsp_valid(rsp_valid),
    .rsp_data(rsp_data),
    .dfi_cmd_idle(dfi_cmd_idle),
    .dfi_upd_open(dfi_upd_open),
    .dfi_blk_max(dfi_blk_max),
    .dfi_blk_over(dfi_blk_over),
    .dfi_blk_count(dfi_blk_count),
    .mc_dfi_ctrlupd_req(mc_dfi_ctrlupd_req),
    .upd_req(upd_req),
    .upd_grant(upd_grant),
    .upd_len(upd_len),
    .dfi_upd_req(dfi_upd_req),
    .dfi_upd_go(dfi_upd_go),
    .dfi_proto_err(dfi_proto_err),
    .csr_backoff(csr_backoff),
    .clk_sp(clk_sp),
    .clk_sw_busy(clk_sw_busy),
    .dfi_sw_safe(dfi_sw_safe),
    .seq_held(seq_held),
    .cmd_wrdata(cmd_wrdata),
    .dfi_rd_trial_valid(dfi_rd_trial_valid),
    .dfi_rd_trial_data(dfi_rd_trial_data),
    .cmd_issue_age(u_cmd.issue_age_q),
    .cmd_age_step(u_cmd.age_step_q),
    .cmd_slot_busy(u_cmd.slot_done_q | u_cmd.slot_cbt_q | u_cmd.slot_mrr_q | u_cmd.slot_wr_q),
    .cmd_slot_data(u_cmd.slot_data_q)
);
