// Write leveling and read gate assertions

module pgw_wlvl_chk #(
    parameter integer OP_W = 4,
    parameter integer GRP_W = 4,
    parameter integer LANES = 18,
    parameter integer CODES_W = 126,
    parameter integer BYTES = 2,
    parameter integer PEND_W = 4,
    parameter [OP_W-1:0] OP_MRW = 1,
    parameter [OP_W-1:0] OP_MPC_RD = 10
) (
    input wire clk,
    input wire rst_n,
    input wire seq_step_start,
    input wire seq_step_kill,
    input wire wlvl_done,
    input wire wlvl_busy,
    input wire wlvl_cmd_valid,
    input wire cmd_ready,
    input wire [OP_W-1:0] wlvl_cmd_op,
    input wire wlvl_cmd_rank,
    input wire [5:0] wlvl_cmd_addr,
    input wire [7:0] wlvl_cmd_data,
    input wire rsp_valid,
    input wire wlvl_dly_req_valid,
    input wire dly_req_ready,
    input wire dly_rsp_valid,
    input wire [2:0] wlvl_dly_req_op,
    input wire wlvl_dly_req_rank,
    input wire [GRP_W-1:0] wlvl_dly_req_group,
    input wire [LANES-1:0] wlvl_dly_req_mask,
    input wire [CODES_W-1:0] wlvl_dly_req_codes,
    input wire prb_req_valid,
    input wire wlvl_prb_req_ready,
    input wire wlvl_prb_rsp_valid,
    input wire [BYTES-1:0] wlvl_dqs,
    input wire gate_q,
    input wire leveling_q,
    input wire [PEND_W-1:0] pending_q
);

  reg dly_open;
  reg probe_open;

  wire dly_hs = wlvl_dly_req_valid && dly_req_ready;
  wire prb_hs = prb_req_valid && wlvl_prb_req_ready;

  // Track the open delay request and the open probe of the search
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dly_open <= 1'b0;
    end else if (dly_hs) begin
      dly_open <= 1'b1;
    end else if (dly_rsp_valid) begin
      dly_open <= 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      probe_open <= 1'b0;
    end else if (!wlvl_busy || seq_step_kill) begin
      probe_open <= 1'b0;
    end else if (prb_hs) begin
      probe_open <= 1'b1;
    end else if (wlvl_prb_rsp_valid) begin
      probe_open <= 1'b0;
    end
  end

  // Command port handshake, the unit never withdraws a command
  a_cmd_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (wlvl_cmd_valid && !cmd_ready) |=> wlvl_cmd_valid)
  else $error("pgw_wlvl: command valid dropped before ready");

  a_cmd_stable :
  assert property (@(posedge clk) disable iff (!rst_n) (wlvl_cmd_valid && !cmd_ready) |=> $stable(
      {wlvl_cmd_op, wlvl_cmd_rank, wlvl_cmd_addr, wlvl_cmd_data}
  ))
  else $error("pgw_wlvl: command payload changed while waiting for ready");

  a_cmd_ops :
  assert property (@(posedge clk) disable iff (!rst_n)
      wlvl_cmd_valid |-> (wlvl_cmd_op == OP_MRW) || ((wlvl_cmd_op == OP_MPC_RD) && gate_q))
  else $error("pgw_wlvl: command %0d outside its step", wlvl_cmd_op);

  a_rsp_expected :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid |-> (pending_q != '0))
  else $error("pgw_wlvl: response without a command in flight");

  a_pending_bound :
  assert property (@(posedge clk) disable iff (!rst_n) pending_q <= 8)
  else $error("pgw_wlvl: %0d commands in flight", pending_q);

  // Delay register port handshake
  a_dly_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (wlvl_dly_req_valid && !dly_req_ready) |=> wlvl_dly_req_valid)
  else $error("pgw_wlvl: delay request valid dropped before ready");

  a_dly_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (wlvl_dly_req_valid && !dly_req_ready) |=> $stable(
      {wlvl_dly_req_op, wlvl_dly_req_rank, wlvl_dly_req_group, wlvl_dly_req_mask, wlvl_dly_req_codes}
  ))
  else $error("pgw_wlvl: delay request payload changed while waiting for ready");

  a_dly_one :
  assert property (@(posedge clk) disable iff (!rst_n) dly_hs |-> !dly_open)
  else $error("pgw_wlvl: delay request accepted before the previous one answered");

  // Probe port of the edge search
  a_probe_one :
  assert property (@(posedge clk) disable iff (!rst_n) prb_hs |-> !probe_open)
  else $error("pgw_wlvl: probe accepted while another is open");

  a_probe_rsp :
  assert property (@(posedge clk) disable iff (!rst_n) wlvl_prb_rsp_valid |-> probe_open)
  else $error("pgw_wlvl: probe response without a probe");

  // Pulse DQS only in write leveling
  a_dqs_leveling :
  assert property (@(posedge clk) disable iff (!rst_n)
      (wlvl_dqs != '0) |-> wlvl_busy && !gate_q && leveling_q)
  else $error("pgw_wlvl: DQS pulse outside write leveling");

  // End every step with the leveling field cleared and nothing in flight
  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) wlvl_done |=> !wlvl_done)
  else $error("pgw_wlvl: done held for more than one clock");

  a_done_clean :
  assert property (@(posedge clk) disable iff (!rst_n)
      wlvl_done |-> !leveling_q && (pending_q == '0) && !dly_open && !wlvl_cmd_valid)
  else $error("pgw_wlvl: step done in write leveling or with a request in flight");

  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      !wlvl_busy |-> !wlvl_cmd_valid && !wlvl_dly_req_valid && (wlvl_dqs == '0))
  else $error("pgw_wlvl: request presented while idle");

  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) seq_step_start |-> !wlvl_busy)
  else $error("pgw_wlvl: step started while the unit was busy");


  // Cover both steps' ends and kills
  c_wlvl_done :
  cover property (@(posedge clk) disable iff (!rst_n) wlvl_done && !gate_q);

  c_gate_done :
  cover property (@(posedge clk) disable iff (!rst_n) wlvl_done && gate_q);

  c_wlvl_kill :
  cover property (@(posedge clk) disable iff (!rst_n) seq_step_kill && wlvl_busy && !gate_q);

  c_gate_kill :
  cover property (@(posedge clk) disable iff (!rst_n) seq_step_kill && wlvl_busy && gate_q);

endmodule

bind pgw_wlvl pgw_wlvl_chk #(
    .OP_W(PGW_OP_W),
    .GRP_W(PGW_GRP_W),
    .LANES(PGW_LANES),
    .CODES_W(PGW_LANE_CODES_W),
    .BYTES(PGW_BYTES),
    .PEND_W(PEND_W),
    .OP_MRW(PGW_OP_MRW),
    .OP_MPC_RD(PGW_OP_MPC_RD)
) u_wlvl_chk (
    .clk(clk),
    .rst_n(rst_n),
    .seq_step_start(seq_step_start),
    .seq_step_kill(seq_step_kill),
    .wlvl_done(wlvl_done),
    .wlvl_busy(wlvl_busy),
    .wlvl_cmd_valid(wlvl_cmd_valid),
    .cmd_ready(cmd_ready),
    .wlvl_cmd_op(wlvl_cmd_op),
    .wlvl_cmd_rank(wlvl_cmd_rank),
    .wlvl_cmd_addr(wlvl_cmd_addr),
    .wlvl_cmd_data(wlvl_cmd_data),
    .rsp_valid(rsp_valid),
    .wlvl_dly_req_valid(wlvl_dly_req_valid),
    .dly_req_ready(dly_req_ready),
    .dly_rsp_valid(dly_rsp_valid),
    .wlvl_dly_req_op(wlvl_dly_req_op),
    .wlvl_dly_req_rank(wlvl_dly_req_rank),
    .wlvl_dly_req_group(wlvl_dly_req_group),
    .wlvl_dly_req_mask(wlvl_dly_req_mask),
    .wlvl_dly_req_codes(wlvl_dly_req_codes),
    .prb_req_valid(prb_req_valid),
    .wlvl_prb_req_ready(wlvl_prb_req_ready),
    .wlvl_prb_rsp_valid(wlvl_prb_rsp_valid),
    .wlvl_dqs(wlvl_dqs),
    .gate_q(gate_q),
    .leveling_q(leveling_q),
    .pending_q(pending_q)
);
