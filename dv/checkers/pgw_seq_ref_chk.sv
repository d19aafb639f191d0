// Warm-start refresh arbiter assertions

module pgw_seq_ref_chk #(
    parameter integer NUM_RANK = 2,
    parameter integer PHASES = 4,
    parameter integer OP_W = 4,
    parameter [OP_W-1:0] OP_MRR = 2,
    parameter [OP_W-1:0] OP_REFAB = 9,
    parameter [OP_W-1:0] OP_MRW = 1,
    parameter integer TBL_BUS_W = 192 * 24,
    parameter integer TBL_W = 24,
    parameter integer CBT_DESC = 'h40,
    parameter integer WRLEV_DESC = 'h44
) (
    input wire clk,
    input wire rst_n,
    input wire [TBL_BUS_W-1:0] csr_table,
    input wire seq_warm,
    input wire seq_ref_open,
    input wire own_ref_hold,
    input wire own_cmd_valid,
    input wire [OP_W-1:0] own_cmd_op,
    input wire [5:0] own_cmd_addr,
    input wire [7:0] own_cmd_data,
    input wire own_cmd_ready,
    input wire ref_cmd_valid,
    input wire [OP_W-1:0] ref_cmd_op,
    input wire ref_cmd_rank,
    input wire [5:0] ref_cmd_addr,
    input wire eng_cmd_ready,
    input wire eng_rsp_valid,
    input wire own_rsp_valid,
    input wire dfi_cmd_idle,
    input wire edge_prb_req_valid,
    input wire own_prb_req_ready,
    input wire ref_prb_req_valid,
    input wire ref_prb_req_ready,
    input wire [PHASES*NUM_RANK-1:0] phy_dfi_cke,
    input wire phy_dfi_reset_n,
    input wire ref_busy
);

  reg  busy_d;
  reg  ref_rsp_owed;

  wire ref_take = ref_busy && !busy_d;
  wire ref_hs = ref_busy && ref_cmd_valid && eng_cmd_ready;
  wire rank_cke = phy_dfi_cke[ref_cmd_rank];

  // Decode an owner's write that turns CBT or write-leveling mode on, from the field descriptors
  wire [TBL_W-1:0] cbt_desc = csr_table[CBT_DESC*TBL_W+:TBL_W];
  wire [TBL_W-1:0] wrlev_desc = csr_table[WRLEV_DESC*TBL_W+:TBL_W];
  wire cbt_on = (own_cmd_addr == cbt_desc[5:0]) && own_cmd_data[cbt_desc[10:8]];
  wire wrlev_on = (own_cmd_addr == wrlev_desc[5:0]) && own_cmd_data[wrlev_desc[10:8]];
  wire own_entry = own_cmd_valid && (own_cmd_op == OP_MRW) && (cbt_on || wrlev_on);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_d <= 1'b0;
    end else begin
      busy_d <= ref_busy;
    end
  end

  // Count the arbiter's own response, which the owner must never see
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_rsp_owed <= 1'b0;
    end else if (ref_hs) begin
      ref_rsp_owed <= 1'b1;
    end else if (eng_rsp_valid) begin
      ref_rsp_owed <= 1'b0;
    end
  end

  // Take the port only between commands and probes of a warm run, or ahead of a mode entry
  a_take_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) ref_take |-> $past(
      seq_warm && seq_ref_open && dfi_cmd_idle && ((!own_cmd_valid && !own_ref_hold) || own_entry) &&
      phy_dfi_reset_n
  ))
  else $error("pgw_seq_ref: port taken while the owner or the engine was busy");

  // Never pass a mode entry on while the arbiter holds the port
  a_entry_held :
  assert property (@(posedge clk) disable iff (!rst_n) (ref_busy && own_entry) |-> !own_cmd_ready)
  else $error("pgw_seq_ref: mode entry passed while a refresh command was in flight");

  // Send only REFab and the MR4 read, to a rank with CKE high
  a_ops :
  assert property (@(posedge clk) disable iff (!rst_n)
      ref_hs |-> (ref_cmd_op == OP_REFAB) || (ref_cmd_op == OP_MRR))
  else $error("pgw_seq_ref: command %0d of its own", ref_cmd_op);

  a_cke :
  assert property (@(posedge clk) disable iff (!rst_n) ref_hs |-> rank_cke && phy_dfi_reset_n)
  else $error("pgw_seq_ref: command to rank %0d with CKE low or in reset", ref_cmd_rank);

  // Hold the command until the engine takes it
  a_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ref_busy && ref_cmd_valid && !eng_cmd_ready && !ref_rsp_owed) |=> ref_cmd_valid && $stable(
      {ref_cmd_op, ref_cmd_rank, ref_cmd_addr}
  ))
  else $error("pgw_seq_ref: own command dropped or changed before ready");

  // Keep the owner and the probe requests off while the port is taken
  a_owner_off :
  assert property (@(posedge clk) disable iff (!rst_n) ref_busy |-> !own_cmd_ready)
  else $error("pgw_seq_ref: owner command taken while the arbiter holds the port");

  a_probe_off :
  assert property (@(posedge clk) disable iff (!rst_n)
      ref_busy |-> !ref_prb_req_valid && !ref_prb_req_ready)
  else $error("pgw_seq_ref: probe request passed while the arbiter holds the port");

  // A request hidden while the port is free is hidden for the take
  a_probe_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!ref_busy && ((ref_prb_req_valid != edge_prb_req_valid) ||
      (ref_prb_req_ready != own_prb_req_ready))) |=> ref_busy)
  else $error("pgw_seq_ref: probe request hidden without a take");

  a_rsp_hidden :
  assert property (@(posedge clk) disable iff (!rst_n) (ref_rsp_owed && eng_rsp_valid) |-> !own_rsp_valid)
  else $error("pgw_seq_ref: the owner saw the response of a refresh command");

  a_rsp_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!ref_rsp_owed && !ref_busy) |-> (own_rsp_valid == eng_rsp_valid))
  else $error("pgw_seq_ref: owner response lost while the port is free");


  // Cover refreshes in warm retrains
  c_refab_warm :
  cover property (@(posedge clk) disable iff (!rst_n)
      ref_cmd_valid && (ref_cmd_op == OP_REFAB) && seq_warm);

  c_ref_hold :
  cover property (@(posedge clk) disable iff (!rst_n) own_ref_hold);

  c_entry_pull :
  cover property (@(posedge clk) disable iff (!rst_n) ref_take && own_entry);

endmodule

bind pgw_seq_ref pgw_seq_ref_chk #(
    .NUM_RANK(NUM_RANK),
    .PHASES(PGW_PHASES),
    .OP_W(PGW_OP_W),
    .OP_MRR(PGW_OP_MRR),
    .OP_REFAB(PGW_OP_REFAB),
    .OP_MRW(PGW_OP_MRW),
    .TBL_BUS_W(PGW_TBL_BUS_W),
    .TBL_W(PGW_TBL_W),
    .CBT_DESC(PGW_TBL_FIELD + PGW_F_CBT),
    .WRLEV_DESC(PGW_TBL_FIELD + PGW_F_WRLEV)
) u_seq_ref_chk (
    .clk(clk),
    .rst_n(rst_n),
    .csr_table(csr_table),
    .seq_warm(seq_warm),
    .seq_ref_open(seq_ref_open),
    .own_ref_hold(own_ref_hold),
    .own_cmd_valid(own_cmd_valid),
    .own_cmd_op(own_cmd_op),
    .own_cmd_addr(own_cmd_addr),
    .own_cmd_data(own_cmd_data),
    .own_cmd_ready(own_cmd_ready),
    .ref_cmd_valid(ref_cmd_valid),
    .ref_cmd_op(ref_cmd_op),
    .ref_cmd_rank(ref_cmd_rank),
    .ref_cmd_addr(ref_cmd_addr),
    .eng_cmd_ready(eng_cmd_ready),
    .eng_rsp_valid(eng_rsp_valid),
    .own_rsp_valid(own_rsp_valid),
    .dfi_cmd_idle(dfi_cmd_idle),
    .edge_prb_req_valid(edge_prb_req_valid),
    .own_prb_req_ready(own_prb_req_ready),
    .ref_prb_req_valid(ref_prb_req_valid),
    .ref_prb_req_ready(ref_prb_req_ready),
    .phy_dfi_cke(phy_dfi_cke),
    .phy_dfi_reset_n(phy_dfi_reset_n),
    .ref_busy(ref_busy)
);
