// DQ training probe assertions

module pgw_dqt_probe_chk #(
    parameter integer OP_W = 4,
    parameter integer CNT_W = 4,
    parameter integer BURST_W = 288,
    parameter integer DLY_W = 160
) (
    input wire clk,
    input wire rst_n,
    input wire [CNT_W-1:0] csr_trials,
    input wire dqt_probe_valid,
    input wire dqp_ready,
    input wire [1:0] dqt_probe_kind,
    input wire dqt_probe_stop,
    input wire dqp_busy,
    input wire dqp_rsp_valid,
    input wire dqp_cmd_valid,
    input wire [OP_W-1:0] dqp_cmd_op,
    input wire dqp_cmd_rank,
    input wire [5:0] dqp_cmd_addr,
    input wire [7:0] dqp_cmd_data,
    input wire [4:0] dqp_cmd_wait_idx,
    input wire [BURST_W-1:0] dqp_cmd_wrdata,
    input wire dqt_probe_cmd_ready,
    input wire dqt_probe_rsp_valid,
    input wire dqp_dly_req_valid,
    input wire [DLY_W-1:0] dly_req_fields,
    input wire dqt_probe_dly_ready,
    input wire dqt_probe_dly_rsp,
    input wire dqp_gen_ready
);

  `include "pgw_defs.vh"

  localparam int KIND_READ = 0;
  localparam int KIND_WRITE = 1;

  wire take = dqt_probe_valid && dqp_ready;
  wire cmd_hs = dqp_cmd_valid && dqt_probe_cmd_ready;
  wire dly_hs = dqp_dly_req_valid && dqt_probe_dly_ready;
  wire burst_op = (dqp_cmd_op == PGW_OP_MPC_RD_BURST) || (dqp_cmd_op == PGW_OP_MPC_WR);

  // Follow the probe's commands, bursts and requests independently of the unit
  int pending;
  int bursts_owed;
  logic [OP_W-1:0] op_queue[$];
  logic dly_owed;
  logic stopped;
  int kind;
  int reads_sent;
  int writes_sent;
  int trials;
  logic count_bad_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending <= 0;
      bursts_owed <= 0;
      op_queue.delete();
      dly_owed <= 1'b0;
      stopped <= 1'b0;
      kind <= 0;
      reads_sent <= 0;
      writes_sent <= 0;
      trials <= 0;
      count_bad_q <= 1'b0;
    end else begin
      int burst_done;
      burst_done = 0;
      count_bad_q <= 1'b0;
      if (dqt_probe_rsp_valid && op_queue.size() > 0) begin
        logic [OP_W-1:0] op;
        op = op_queue.pop_front();
        if (op == PGW_OP_MPC_RD_BURST || op == PGW_OP_MPC_WR) burst_done = 1;
      end
      if (cmd_hs) op_queue.push_back(dqp_cmd_op);
      pending <= pending + int'(cmd_hs) - int'(dqt_probe_rsp_valid);
      bursts_owed <= bursts_owed + int'(cmd_hs && burst_op) - burst_done;
      if (dly_hs) dly_owed <= 1'b1;
      else if (dqt_probe_dly_rsp) dly_owed <= 1'b0;

      // Count the bursts of each probe and compare them at the answer
      if (take) begin
        kind <= int'(dqt_probe_kind);
        reads_sent <= 0;
        writes_sent <= 0;
        trials <= int'(csr_trials);
        stopped <= 1'b0;
      end else begin
        if (cmd_hs && dqp_cmd_op == PGW_OP_MPC_RD_BURST) reads_sent <= reads_sent + 1;
        if (cmd_hs && dqp_cmd_op == PGW_OP_MPC_WR) writes_sent <= writes_sent + 1;
        if (dqt_probe_stop && dqp_busy && !dqp_rsp_valid) stopped <= 1'b1;
      end
      if (dqp_rsp_valid) begin
        if (kind == KIND_READ) count_bad_q <= (reads_sent != trials) || (writes_sent != 0);
        else if (kind == KIND_WRITE)
          count_bad_q <= (reads_sent != trials) || (writes_sent != trials);
        else count_bad_q <= (reads_sent != 0) || (writes_sent != 0);
      end
    end
  end

  // Take a probe only while idle, and stay busy until it has ended
  a_ready_idle :
  assert property (@(posedge clk) disable iff (!rst_n) dqp_ready == !dqp_busy)
  else $error("pgw_dqt_probe: ready %b with busy %b", dqp_ready, dqp_busy);

  a_take_busy :
  assert property (@(posedge clk) disable iff (!rst_n) take |=> dqp_busy)
  else $error("pgw_dqt_probe: not busy in the clock after a take");

  // Answer once, while busy, and fall idle in the next clock
  a_rsp_busy :
  assert property (@(posedge clk) disable iff (!rst_n) dqp_rsp_valid |-> dqp_busy)
  else $error("pgw_dqt_probe: answer while not busy");

  a_rsp_ends :
  assert property (@(posedge clk) disable iff (!rst_n) dqp_rsp_valid |=> !dqp_busy)
  else $error("pgw_dqt_probe: still busy after the answer");

  a_rsp_settled :
  assert property (@(posedge clk) disable iff (!rst_n)
      dqp_rsp_valid |-> (pending == 0) && !dqp_cmd_valid && !dly_owed && !dqp_dly_req_valid)
  else $error("pgw_dqt_probe: answer with %0d responses owed", pending);

  a_no_rsp_after_stop :
  assert property (@(posedge clk) disable iff (!rst_n) stopped |-> !dqp_rsp_valid)
  else $error("pgw_dqt_probe: answer after a stop");

  a_burst_count :
  assert property (@(posedge clk) disable iff (!rst_n) !count_bad_q)
  else $error("pgw_dqt_probe: burst count of the probe differs from its kind and trials");

  // Take a command response only while one is owed, because the count above skips it otherwise
  a_rsp_owed :
  assert property (@(posedge clk) disable iff (!rst_n) dqt_probe_rsp_valid |-> pending > 0)
  else $error("pgw_dqt_probe: command response with none owed");

  // Go idle only with nothing owed
  a_idle_settled :
  assert property (@(posedge clk) disable iff (!rst_n)
      !dqp_busy |-> (pending == 0) && !dqp_cmd_valid && !dqp_dly_req_valid && !dly_owed)
  else $error("pgw_dqt_probe: idle with %0d responses owed", pending);

  a_ports_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      dqp_cmd_valid || dqp_dly_req_valid || dqp_gen_ready |-> dqp_busy)
  else $error("pgw_dqt_probe: port driven while not busy");

  // Hold a presented command or request until it is taken
  a_cmd_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      dqp_cmd_valid && !dqt_probe_cmd_ready && (dqp_cmd_op != PGW_OP_WAIT) |=> dqp_cmd_valid &&
      $stable(
      {dqp_cmd_op, dqp_cmd_rank, dqp_cmd_addr, dqp_cmd_data, dqp_cmd_wait_idx, dqp_cmd_wrdata}
  ))
  else $error("pgw_dqt_probe: command withdrawn or changed before it was taken");

  a_dly_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      dqp_dly_req_valid && !dqt_probe_dly_ready |=> dqp_dly_req_valid && $stable(
      dly_req_fields
  ))
  else $error("pgw_dqt_probe: delay request withdrawn or changed before it was taken");

  // One delay request at a time, and never while a burst is in flight
  a_dly_one :
  assert property (@(posedge clk) disable iff (!rst_n) dqp_dly_req_valid |-> !dly_owed)
  else $error("pgw_dqt_probe: delay request while the previous one is unanswered");

  a_dly_no_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
      dqp_dly_req_valid |-> (bursts_owed == 0) && !(dqp_cmd_valid && burst_op))
  else $error("pgw_dqt_probe: delay request with %0d bursts in flight", bursts_owed);

endmodule

bind pgw_dqt_probe pgw_dqt_probe_chk #(
    .OP_W(PGW_OP_W),
    .CNT_W(PGW_CNT_W),
    .BURST_W(BURST_W),
    .DLY_W(PGW_DLY_OP_W + 1 + PGW_GRP_W + PGW_LANES + PGW_LANE_CODES_W)
) u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .csr_trials(csr_trials),
    .dqt_probe_valid(dqt_probe_valid),
    .dqp_ready(dqp_ready),
    .dqt_probe_kind(dqt_probe_kind),
    .dqt_probe_stop(dqt_probe_stop),
    .dqp_busy(dqp_busy),
    .dqp_rsp_valid(dqp_rsp_valid),
    .dqp_cmd_valid(dqp_cmd_valid),
    .dqp_cmd_op(dqp_cmd_op),
    .dqp_cmd_rank(dqp_cmd_rank),
    .dqp_cmd_addr(dqp_cmd_addr),
    .dqp_cmd_data(dqp_cmd_data),
    .dqp_cmd_wait_idx(dqp_cmd_wait_idx),
    .dqp_cmd_wrdata(dqp_cmd_wrdata),
    .dqt_probe_cmd_ready(dqt_probe_cmd_ready),
    .dqt_probe_rsp_valid(dqt_probe_rsp_valid),
    .dqp_dly_req_valid(dqp_dly_req_valid),
    .dly_req_fields({
      dqp_dly_req_op, dqp_dly_req_rank, dqp_dly_req_group, dqp_dly_req_mask, dqp_dly_req_codes
    }),
    .dqt_probe_dly_ready(dqt_probe_dly_ready),
    .dqt_probe_dly_rsp(dqt_probe_dly_rsp),
    .dqp_gen_ready(dqp_gen_ready)
);
