// DQ training assertions

module pgw_dqt_chk #(
    parameter integer OP_W = 4,
    parameter integer GRP_W = 4,
    parameter integer LANES = 18,
    parameter integer CODES_W = 126,
    parameter integer VCODE_W = 7,
    parameter integer PEND_W = 4,
    parameter [OP_W-1:0] OP_WAIT = 0
) (
    input wire clk,
    input wire rst_n,
    input wire seq_step_start,
    input wire seq_step_kill,
    input wire dqt_done,
    input wire dqt_ok,
    input wire dqt_busy,
    input wire dqt_cmd_valid,
    input wire cmd_ready,
    input wire [OP_W-1:0] dqt_cmd_op,
    input wire dqt_cmd_rank,
    input wire [5:0] dqt_cmd_addr,
    input wire [7:0] dqt_cmd_data,
    input wire rsp_valid,
    input wire dqt_dly_req_valid,
    input wire dly_req_ready,
    input wire [2:0] dqt_dly_req_op,
    input wire dqt_dly_req_rank,
    input wire [GRP_W-1:0] dqt_dly_req_group,
    input wire [LANES-1:0] dqt_dly_req_mask,
    input wire [CODES_W-1:0] dqt_dly_req_codes,
    input wire prb_req_valid,
    input wire dqt_prb_req_ready,
    input wire dqt_prb_rsp_valid,
    input wire dqt_probe_valid,
    input wire dqp_ready,
    input wire [1:0] dqt_probe_kind,
    input wire dqt_probe_rank,
    input wire [VCODE_W-1:0] dqt_probe_vcode,
    input wire [LANES-1:0] dqt_probe_mask,
    input wire [CODES_W-1:0] dqt_probe_codes,
    input wire dqt_probe_stop,
    input wire dqp_busy,
    input wire dqp_rsp_valid,
    input wire dqt_eye_req,
    input wire eye_row_lock,
    input wire ref_hold,
    input wire dqt_probe_gap,
    input wire cmd_valid_q,
    input wire dly_valid_q,
    input wire [PEND_W-1:0] pending_q,
    input wire vref_moved_q,
    input wire [VCODE_W-1:0] saved_vref_q,
    input wire own_present
);

  reg  edge_open;
  reg  probe_open;
  reg  vref_back;

  wire edge_hs = prb_req_valid && dqt_prb_req_ready;
  wire probe_hs = dqt_probe_valid && dqp_ready;

  // Track the open probe of the search and the open probe of the probe unit
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      edge_open <= 1'b0;
    end else if (!dqt_busy || seq_step_kill) begin
      edge_open <= 1'b0;
    end else if (edge_hs) begin
      edge_open <= 1'b1;
    end else if (dqt_prb_rsp_valid) begin
      edge_open <= 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      probe_open <= 1'b0;
    end else if (probe_hs) begin
      probe_open <= 1'b1;
    end else if (dqp_rsp_valid || dqt_probe_stop) begin
      probe_open <= 1'b0;
    end
  end

  // Record the load of the saved VREF(DQ) in a cleanup
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vref_back <= 1'b0;
    end else if (seq_step_start) begin
      vref_back <= 1'b0;
    end else if (probe_hs && own_present) begin
      vref_back <= 1'b1;
    end
  end

  // Command port handshake. The probe unit may withdraw a WAIT when stopped.
  a_cmd_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (dqt_cmd_valid && !cmd_ready && (dqt_cmd_op != OP_WAIT)) |=> dqt_cmd_valid)
  else $error("pgw_dqt: command valid dropped before ready");

  a_cmd_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (dqt_cmd_valid && !cmd_ready && (dqt_cmd_op != OP_WAIT)) |=> $stable(
      {dqt_cmd_op, dqt_cmd_rank, dqt_cmd_addr, dqt_cmd_data}
  ))
  else $error("pgw_dqt: command payload changed while waiting for ready");

  a_own_cmd_apart :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_valid_q |-> !dqp_busy)
  else $error("pgw_dqt: own command presented while the probe unit holds the port");

  a_own_dly_apart :
  assert property (@(posedge clk) disable iff (!rst_n) dly_valid_q |-> !dqp_busy)
  else $error("pgw_dqt: own code write presented while the probe unit holds the port");

  a_rsp_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rsp_valid && !dqp_busy) |-> (pending_q != '0))
  else $error("pgw_dqt: response without an own command in flight");

  // Delay register port handshake
  a_dly_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (dqt_dly_req_valid && !dly_req_ready) |=> dqt_dly_req_valid)
  else $error("pgw_dqt: delay request valid dropped before ready");

  a_dly_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (dqt_dly_req_valid && !dly_req_ready) |=> $stable(
      {dqt_dly_req_op, dqt_dly_req_rank, dqt_dly_req_group, dqt_dly_req_mask, dqt_dly_req_codes}
  ))
  else $error("pgw_dqt: delay request payload changed while waiting for ready");

  // Probe unit requests, one at a time and held until taken
  a_probe_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (dqt_probe_valid && !dqp_ready) |=> dqt_probe_valid)
  else $error("pgw_dqt: probe request dropped before ready");

  a_probe_stable :
  assert property (@(posedge clk) disable iff (!rst_n) (dqt_probe_valid && !dqp_ready) |=> $stable(
      {dqt_probe_kind, dqt_probe_rank, dqt_probe_vcode, dqt_probe_mask, dqt_probe_codes}
  ))
  else $error("pgw_dqt: probe request changed while waiting for ready");

  a_probe_one :
  assert property (@(posedge clk) disable iff (!rst_n) dqt_probe_valid |-> !probe_open && !dqp_busy)
  else $error("pgw_dqt: probe asked for while another runs");

  a_probe_ref :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(dqt_probe_valid) |-> !$past(ref_hold))
  else $error("pgw_dqt: probe asked for while refresh holds the port");

  a_cmd_ref :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(cmd_valid_q) |-> !$past(ref_hold))
  else $error("pgw_dqt: command presented while refresh holds the port");

  a_gap_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      dqt_probe_gap |-> !dqt_probe_valid && !dqp_busy && !cmd_valid_q)
  else $error("pgw_dqt: probe gap reported with a probe or command in flight");

  // Probe port of the edge search
  a_edge_one :
  assert property (@(posedge clk) disable iff (!rst_n) edge_hs |-> !edge_open)
  else $error("pgw_dqt: search probe accepted while another is open");

  a_edge_rsp :
  assert property (@(posedge clk) disable iff (!rst_n) dqt_prb_rsp_valid |-> edge_open)
  else $error("pgw_dqt: search probe answered without a probe");

  // Ask for an eye job only with the row store free
  a_eye_unlocked :
  assert property (@(posedge clk) disable iff (!rst_n) dqt_eye_req |-> !eye_row_lock)
  else $error("pgw_dqt: eye job asked for while the row store is locked");

  // End every step quiet, with VREF(DQ) loaded back after a failed sweep
  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) dqt_done |=> !dqt_done)
  else $error("pgw_dqt: done held for more than one clock");

  a_done_clean :
  assert property (@(posedge clk) disable iff (!rst_n)
      dqt_done |-> (pending_q == '0) && !dqp_busy && !probe_open && !dqt_dly_req_valid &&
      !dqt_cmd_valid)
  else $error("pgw_dqt: step done with a request in flight");

  a_done_vref :
  assert property (@(posedge clk) disable iff (!rst_n)
      (dqt_done && !dqt_ok && vref_moved_q) |-> vref_back)
  else $error("pgw_dqt: failed sweep ended without loading VREF(DQ) 0x%0h back", saved_vref_q);

  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      !dqt_busy |-> !dqt_cmd_valid && !dqt_dly_req_valid && !dqt_probe_valid)
  else $error("pgw_dqt: request presented while idle");

  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) seq_step_start |-> !dqt_busy)
  else $error("pgw_dqt: step started while the unit was busy");


  // Cover the DQ steps' ends, kills and refresh leaves
  c_dqt_pass :
  cover property (@(posedge clk) disable iff (!rst_n) dqt_done && dqt_ok);

  c_dqt_fail :
  cover property (@(posedge clk) disable iff (!rst_n) dqt_done && !dqt_ok);

  c_dqt_kill :
  cover property (@(posedge clk) disable iff (!rst_n) seq_step_kill && dqt_busy);

  c_dqt_kill_vref_moved :
  cover property (@(posedge clk) disable iff (!rst_n) seq_step_kill && vref_moved_q);

  c_dqt_ref_hold :
  cover property (@(posedge clk) disable iff (!rst_n) ref_hold && dqt_busy);

endmodule

bind pgw_dqt pgw_dqt_chk #(
    .OP_W(PGW_OP_W),
    .GRP_W(PGW_GRP_W),
    .LANES(PGW_LANES),
    .CODES_W(PGW_LANE_CODES_W),
    .VCODE_W(PGW_VCODE_W),
    .PEND_W(PEND_W),
    .OP_WAIT(PGW_OP_WAIT)
) u_dqt_chk (
    .clk(clk),
    .rst_n(rst_n),
    .seq_step_start(seq_step_start),
    .seq_step_kill(seq_step_kill),
    .dqt_done(dqt_done),
    .dqt_ok(dqt_ok),
    .dqt_busy(dqt_busy),
    .dqt_cmd_valid(dqt_cmd_valid),
    .cmd_ready(cmd_ready),
    .dqt_cmd_op(dqt_cmd_op),
    .dqt_cmd_rank(dqt_cmd_rank),
    .dqt_cmd_addr(dqt_cmd_addr),
    .dqt_cmd_data(dqt_cmd_data),
    .rsp_valid(rsp_valid),
    .dqt_dly_req_valid(dqt_dly_req_valid),
    .dly_req_ready(dly_req_ready),
    .dqt_dly_req_op(dqt_dly_req_op),
    .dqt_dly_req_rank(dqt_dly_req_rank),
    .dqt_dly_req_group(dqt_dly_req_group),
    .dqt_dly_req_mask(dqt_dly_req_mask),
    .dqt_dly_req_codes(dqt_dly_req_codes),
    .prb_req_valid(prb_req_valid),
    .dqt_prb_req_ready(dqt_prb_req_ready),
    .dqt_prb_rsp_valid(dqt_prb_rsp_valid),
    .dqt_probe_valid(dqt_probe_valid),
    .dqp_ready(dqp_ready),
    .dqt_probe_kind(dqt_probe_kind),
    .dqt_probe_rank(dqt_probe_rank),
    .dqt_probe_vcode(dqt_probe_vcode),
    .dqt_probe_mask(dqt_probe_mask),
    .dqt_probe_codes(dqt_probe_codes),
    .dqt_probe_stop(dqt_probe_stop),
    .dqp_busy(dqp_busy),
    .dqp_rsp_valid(dqp_rsp_valid),
    .dqt_eye_req(dqt_eye_req),
    .eye_row_lock(eye_row_lock),
    .ref_hold(ref_hold),
    .dqt_probe_gap(dqt_probe_gap),
    .cmd_valid_q(cmd_valid_q),
    .dly_valid_q(dly_valid_q),
    .pending_q(pending_q),
    .vref_moved_q(vref_moved_q),
    .saved_vref_q(saved_vref_q),
    .own_present(own_present)
);
