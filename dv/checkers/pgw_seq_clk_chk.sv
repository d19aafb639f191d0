// Set-point coordinator checks

module pgw_seq_clk_chk #(
    parameter integer NUM_CH = 4
) (
    input wire clk,
    input wire rst_n,
    input wire clk_sp_req,
    input wire clk_sp,
    input wire clk_sw_busy,
    input wire clk_chg,
    input wire clk_op_done,
    input wire clk_upd_block,
    input wire [NUM_CH-1:0] clk_go,
    input wire [NUM_CH-1:0] clk_fail,
    input wire [NUM_CH-1:0] chan_join,
    input wire [NUM_CH-1:0] chan_sw_ready,
    input wire [NUM_CH-1:0] part,
    input wire [2:0] phase_q,
    input wire target_q
);

  localparam [2:0] PHASE_IDLE = 3'd0;
  localparam [2:0] PHASE_GATHER = 3'd1;
  localparam [2:0] PHASE_BARRIER = 3'd2;

  wire all_ready = &(chan_sw_ready | ~part);

  // Switch only from a barrier that every gathered channel has reached
  a_req_from_barrier :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(
      clk_sp_req
  ) |-> $past(
      phase_q == PHASE_BARRIER && all_ready && !clk_sw_busy
  ))
  else $error("pgw_seq_clk_chk: switch requested outside a passed barrier");

  a_ready_through_switch :
  assert property (@(posedge clk) disable iff (!rst_n)
      clk_sw_busy && phase_q != PHASE_IDLE |-> all_ready)
  else
    $error(
        "pgw_seq_clk_chk: gathered channels %b left the barrier during a switch",
        part & ~chan_sw_ready
    );

  a_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n) clk_sw_busy |=> $stable(clk_sp_req));

  // Start runs only on request and only at a settled clock
  genvar c;
  generate
    for (c = 0; c < NUM_CH; c = c + 1) begin : g_chan
      a_go_joined :
      assert property (@(posedge clk) disable iff (!rst_n) clk_go[c] |-> $past(chan_join[c]));

      a_go_pulse :
      assert property (@(posedge clk) disable iff (!rst_n) clk_go[c] |=> !clk_go[c]);

      a_go_or_fail :
      assert property (@(posedge clk) disable iff (!rst_n) !(clk_go[c] && clk_fail[c]));
    end
  endgenerate

  a_go_settled :
  assert property (@(posedge clk) disable iff (!rst_n) clk_go != '0 |-> $past(!clk_sw_busy));

  a_go_in_change :
  assert property (@(posedge clk) disable iff (!rst_n) clk_go != '0 && clk_chg |-> $past(
      phase_q == PHASE_GATHER
  ));

  // Keep update windows closed and finish at the target
  a_block_change :
  assert property (@(posedge clk) disable iff (!rst_n) clk_chg |-> clk_upd_block);

  a_op_at_target :
  assert property (@(posedge clk) disable iff (!rst_n) clk_op_done |-> clk_sp == target_q);

  a_phase_legal :
  assert property (@(posedge clk) disable iff (!rst_n) phase_q <= 3'd4);

  a_idle_no_change :
  assert property (@(posedge clk) disable iff (!rst_n) phase_q == PHASE_IDLE |-> !clk_chg);

endmodule

bind pgw_seq_clk pgw_seq_clk_chk #(
    .NUM_CH(NUM_CH)
) u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .clk_sp_req(clk_sp_req),
    .clk_sp(clk_sp),
    .clk_sw_busy(clk_sw_busy),
    .clk_chg(clk_chg),
    .clk_op_done(clk_op_done),
    .clk_upd_block(clk_upd_block),
    .clk_go(clk_go),
    .clk_fail(clk_fail),
    .chan_join(chan_join),
    .chan_sw_ready(chan_sw_ready),
    .part(part),
    .phase_q(phase_q),
    .target_q(target_q)
);
