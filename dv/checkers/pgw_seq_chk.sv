// Sequencer checks

module pgw_seq_chk #(
    parameter integer NUM_RANK = 2
) (
    input wire clk,
    input wire rst_n,
    input wire [11*24-1:0] csr_wdog,
    input wire dfi_init_req,
    input wire seq_init_accept,
    input wire seq_init_done,
    input wire seq_busy,
    input wire dfi_cmd_idle,
    input wire [2:0] seq_owner,
    input wire seq_step_start,
    input wire [3:0] seq_step_id,
    input wire seq_step_rank,
    input wire seq_step_sp,
    input wire seq_step_abort,
    input wire seq_step_kill,
    input wire step_busy,
    input wire step_done,
    input wire step_ok,
    input wire record_we_q,
    input wire seq_cmd_valid,
    input wire cmd_ready,
    input wire [3:0] seq_cmd_op,
    input wire seq_cmd_rank,
    input wire [5:0] seq_cmd_addr,
    input wire [7:0] seq_cmd_data,
    input wire [5:0] seq_cmd_ca,
    input wire [4:0] seq_cmd_wait_idx,
    input wire seq_dly_req_valid,
    input wire dly_req_ready,
    input wire [2:0] seq_dly_req_op,
    input wire seq_dly_req_rank,
    input wire [3:0] seq_dly_req_group,
    input wire [17:0] seq_dly_req_mask,
    input wire [125:0] seq_dly_req_codes,
    input wire dly_pend_q,
    input wire seq_res_valid,
    input wire res_ready,
    input wire seq_res_we,
    input wire [7:0] seq_res_addr,
    input wire [15:0] seq_res_wdata,
    input wire seq_evt_done,
    input wire seq_evt_fail,
    input wire trk_eng,
    input wire cbt_sw_wait,
    input wire cbt_retry,
    input wire seq_join,
    input wire seq_sw_op,
    input wire chg_q,
    input wire op_done_q,
    input wire held_q,
    input wire init_go,
    input wire [2:0] init_prog
);

  localparam [2:0] OWNER_SEQ = 3'd0;
  localparam [2:0] OWNER_CBT = 3'd1;
  localparam [2:0] OWNER_WLVL = 3'd2;
  localparam [2:0] OWNER_DQT = 3'd3;
  localparam [2:0] OWNER_TRK = 3'd4;
  localparam [3:0] STEP_OSC = 4'd8;
  localparam [3:0] STEP_REACQ = 4'd11;
  localparam [3:0] OP_CBT = 4'd4;
  localparam [3:0] STEP_CBT = 4'd1;
  localparam [5:0] SLOT_VALID = 6'd63;
  localparam [15:0] VALID_MARK = 16'hA5C3;
  localparam integer TIME_W = 24;
  localparam integer CLEANUP = 9;
  localparam [2:0] PROG_COLD = 3'd0;
  localparam [2:0] PROG_FALLBACK = 3'd1;
  localparam [2:0] DLY_DEFAULTS = 3'd5;

  // Time the re-acquire with the oscillator baseline's bound
  wire [3:0] wdog_id = (seq_step_id == STEP_REACQ) ? STEP_OSC : seq_step_id;

  // Track the running step and its age
  reg running;
  reg [TIME_W+1:0] age;
  reg [TIME_W+1:0] limit;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= 1'b0;
      age <= '0;
      limit <= '0;
    end else if (seq_step_start) begin
      running <= 1'b1;
      age <= '0;
      limit <= csr_wdog[wdog_id*TIME_W+:TIME_W] + csr_wdog[CLEANUP*TIME_W+:TIME_W];
    end else if (running) begin
      if (step_done || seq_step_kill) running <= 1'b0;
      // Restart the bound at a barrier and at a retry inside a borrowed step
      if (cbt_sw_wait || cbt_retry) age <= '0;
      else age <= age + 1'b1;
    end
  end

  // Engine ownership
  a_owner_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_owner == OWNER_SEQ || seq_owner == OWNER_CBT || seq_owner == OWNER_WLVL ||
      seq_owner == OWNER_TRK || seq_owner == OWNER_DQT);

  a_owner_change_idle :
  assert property (@(posedge clk) disable iff (!rst_n) seq_owner != $past(
      seq_owner
  ) |-> $past(
      dfi_cmd_idle
  ) && !$past(
      dly_pend_q
  ));

  a_owner_step_idle :
  assert property (@(posedge clk) disable iff (!rst_n) seq_owner != $past(
      seq_owner
  ) |-> !$past(
      step_busy
  ));

  a_owner_seq_cmd :
  assert property (@(posedge clk) disable iff (!rst_n) seq_cmd_valid |-> seq_owner == OWNER_SEQ);

  a_owner_seq_dly :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_dly_req_valid |-> seq_owner == OWNER_SEQ);

  a_owner_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_step_start && seq_step_id == 4'd1 |-> seq_owner == OWNER_CBT);

  a_wlvl_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_step_start && (seq_step_id == 4'd2 || seq_step_id == 4'd3) |-> seq_owner == OWNER_WLVL);

  a_owner_step_trk :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_step_start && (seq_step_id == STEP_OSC || seq_step_id == STEP_REACQ)
      |-> seq_owner == OWNER_TRK);

  // Start a run only once tracking has given the engines back
  a_trk_start :
  assert property (@(posedge clk) disable iff (!rst_n) seq_init_accept |-> !trk_eng);

  a_trk_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_eng && seq_owner != OWNER_TRK |-> !seq_busy);

  a_owner_back :
  assert property (@(posedge clk) disable iff (!rst_n) !seq_busy |-> seq_owner == OWNER_SEQ);

  // Step handshake
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) seq_step_start |-> !running && $past(
      dfi_cmd_idle
  ));

  a_start_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) seq_step_start |=> !seq_step_start);

  a_step_stable :
  assert property (@(posedge clk) disable iff (!rst_n) running && !seq_step_start |-> $stable(
      seq_step_id
  ) && $stable(
      seq_step_rank
  ) && $stable(
      seq_step_sp
  ));

  a_step_in_run :
  assert property (@(posedge clk) disable iff (!rst_n) running |-> seq_busy);

  a_abort_running :
  assert property (@(posedge clk) disable iff (!rst_n) seq_step_abort |-> running);

  a_abort_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_step_abort && !step_done && !seq_step_kill |=> seq_step_abort);

  a_kill_running :
  assert property (@(posedge clk) disable iff (!rst_n) seq_step_kill |-> running);

  a_kill_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) seq_step_kill |=> !seq_step_kill);

  // Watchdog and cleanup bound
  a_wdog_bound :
  assert property (@(posedge clk) disable iff (!rst_n) running |-> age <= limit);

  // Initialization handshake
  a_accept_on_req :
  assert property (@(posedge clk) disable iff (!rst_n) seq_init_accept |=> seq_busy);

  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) seq_init_done |=> !seq_init_done);

  a_done_event :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_init_done |-> seq_evt_done ^ seq_evt_fail);

  a_event_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_evt_done || seq_evt_fail |-> seq_init_done);

  a_done_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_init_done |-> !running && seq_owner == OWNER_SEQ);

  // Command port
  a_cmd_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_cmd_valid && !cmd_ready |=> seq_cmd_valid && $stable(
      seq_cmd_op
  ) && $stable(
      seq_cmd_rank
  ) && $stable(
      seq_cmd_addr
  ) && $stable(
      seq_cmd_data
  ) && $stable(
      seq_cmd_wait_idx
  ));

  a_cmd_no_cbt :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_cmd_valid |-> seq_cmd_op != OP_CBT && seq_cmd_ca == 6'd0);

  a_cmd_rank :
  assert property (@(posedge clk) disable iff (!rst_n) seq_cmd_valid |-> seq_cmd_rank < NUM_RANK);

  // Delay register port
  a_dly_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_dly_req_valid && !dly_req_ready |=> seq_dly_req_valid && $stable(
      seq_dly_req_op
  ) && $stable(
      seq_dly_req_rank
  ) && $stable(
      seq_dly_req_group
  ) && $stable(
      seq_dly_req_mask
  ) && $stable(
      seq_dly_req_codes
  ));

  a_dly_one :
  assert property (@(posedge clk) disable iff (!rst_n) seq_dly_req_valid |-> !dly_pend_q);

  // Results store port
  a_res_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_res_valid && !res_ready |=> seq_res_valid && $stable(
      seq_res_we
  ) && $stable(
      seq_res_addr
  ) && $stable(
      seq_res_wdata
  ));

  a_res_mark :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_res_valid && seq_res_we && seq_res_addr[5:0] == SLOT_VALID
      |-> seq_res_wdata == VALID_MARK);

  // Replace a rank's training record only after a successful CBT step
  a_record_ok :
  assert property (@(posedge clk) disable iff (!rst_n) record_we_q |-> $past(
      step_done && step_ok && (seq_step_id == STEP_CBT)
  ))
  else $error("pgw_seq: training record replaced without a successful CBT step");

  // Set-point clock
  a_join_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_join |-> !seq_cmd_valid && !running && seq_owner == OWNER_SEQ);

  a_op_wait_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_sw_op |-> !seq_cmd_valid && !running && seq_owner == OWNER_SEQ);

  a_done_after_op :
  assert property (@(posedge clk) disable iff (!rst_n) seq_init_done && chg_q |-> op_done_q)
  else $error("pgw_seq: a run of a change completed before the operating switch");

  a_held_no_step :
  assert property (@(posedge clk) disable iff (!rst_n) seq_step_start |-> !held_q);

  a_res_rank :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_res_valid |-> seq_res_addr[7] < NUM_RANK);

  // Note whether the last delay request was the defaults, with no command since
  reg dflt_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dflt_last <= 1'b0;
    end else begin
      if (seq_cmd_valid && cmd_ready) dflt_last <= 1'b0;
      if (seq_dly_req_valid && dly_req_ready) dflt_last <= (seq_dly_req_op == DLY_DEFAULTS);
    end
  end

  // Start every device initialization with the defaults in place
  a_init_defaults :
  assert property (@(posedge clk) disable iff (!rst_n)
      init_go && (init_prog == PROG_COLD || init_prog == PROG_FALLBACK) |-> dflt_last && !dly_pend_q)
  else $error("pgw_seq: a device initialization started without the defaults");


  // Keep the id of the running step for the cover points
  reg [3:0] cover_step;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) cover_step <= 4'd15;
    else if (seq_step_start) cover_step <= seq_step_id;
  end

  // Cover initialization results and retries
  c_init_pass :
  cover property (@(posedge clk) disable iff (!rst_n) seq_init_done && seq_evt_done);

  c_init_fail :
  cover property (@(posedge clk) disable iff (!rst_n) seq_init_done && seq_evt_fail);

  c_step_fail :
  cover property (@(posedge clk) disable iff (!rst_n) step_done && !step_ok);

  c_cbt_retry :
  cover property (@(posedge clk) disable iff (!rst_n) cbt_retry);

  // Cover an abort of each training step
  c_abort_cbt :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(seq_step_abort) && cover_step == 4'd1);

  c_abort_wlvl :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(seq_step_abort) && cover_step == 4'd2);

  c_abort_gate :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(seq_step_abort) && cover_step == 4'd3);

  c_abort_rdq :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(seq_step_abort) && cover_step == 4'd4);

  c_abort_rvref :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(seq_step_abort) && cover_step == 4'd5);

  c_abort_wdq :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(seq_step_abort) && cover_step == 4'd6);

  c_abort_wvref :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(seq_step_abort) && cover_step == 4'd7);

  // Cover a kill after the cleanup bound in each training step
  c_kill_cbt :
  cover property (@(posedge clk) disable iff (!rst_n) seq_step_kill && cover_step == 4'd1);

  c_kill_wlvl :
  cover property (@(posedge clk) disable iff (!rst_n) seq_step_kill && cover_step == 4'd2);

  c_kill_gate :
  cover property (@(posedge clk) disable iff (!rst_n) seq_step_kill && cover_step == 4'd3);

  c_kill_rdq :
  cover property (@(posedge clk) disable iff (!rst_n) seq_step_kill && cover_step == 4'd4);

  c_kill_rvref :
  cover property (@(posedge clk) disable iff (!rst_n) seq_step_kill && cover_step == 4'd5);

  c_kill_wdq :
  cover property (@(posedge clk) disable iff (!rst_n) seq_step_kill && cover_step == 4'd6);

  c_kill_wvref :
  cover property (@(posedge clk) disable iff (!rst_n) seq_step_kill && cover_step == 4'd7);

endmodule

bind pgw_seq pgw_seq_chk #(
    .NUM_RANK(NUM_RANK)
) u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .csr_wdog(csr_wdog),
    .dfi_init_req(dfi_init_req),
    .seq_init_accept(seq_init_accept),
    .seq_init_done(seq_init_done),
    .seq_busy(seq_busy),
    .dfi_cmd_idle(dfi_cmd_idle),
    .seq_owner(seq_owner),
    .seq_step_start(seq_step_start),
    .seq_step_id(seq_step_id),
    .seq_step_rank(seq_step_rank),
    .seq_step_sp(seq_step_sp),
    .seq_step_abort(seq_step_abort),
    .seq_step_kill(seq_step_kill),
    .step_busy(step_busy),
    .step_done(step_done),
    .step_ok(step_ok),
    .record_we_q(u_ctl.record_we_q),
    .seq_cmd_valid(seq_cmd_valid),
    .cmd_ready(cmd_ready),
    .seq_cmd_op(seq_cmd_op),
    .seq_cmd_rank(seq_cmd_rank),
    .seq_cmd_addr(seq_cmd_addr),
    .seq_cmd_data(seq_cmd_data),
    .seq_cmd_ca(seq_cmd_ca),
    .seq_cmd_wait_idx(seq_cmd_wait_idx),
    .seq_dly_req_valid(seq_dly_req_valid),
    .dly_req_ready(dly_req_ready),
    .seq_dly_req_op(seq_dly_req_op),
    .seq_dly_req_rank(seq_dly_req_rank),
    .seq_dly_req_group(seq_dly_req_group),
    .seq_dly_req_mask(seq_dly_req_mask),
    .seq_dly_req_codes(seq_dly_req_codes),
    .dly_pend_q(dly_pend),
    .seq_res_valid(seq_res_valid),
    .res_ready(res_ready),
    .seq_res_we(seq_res_we),
    .seq_res_addr(seq_res_addr),
    .seq_res_wdata(seq_res_wdata),
    .seq_evt_done(seq_evt_done),
    .seq_evt_fail(seq_evt_fail),
    .trk_eng(trk_eng),
    .cbt_sw_wait(cbt_sw_wait),
    .cbt_retry(cbt_retry),
    .seq_join(seq_join),
    .seq_sw_op(seq_sw_op),
    .chg_q(u_ctl.chg_q),
    .op_done_q(u_ctl.op_done_q),
    .held_q(u_ctl.held_q),
    .init_go(init_go),
    .init_prog(init_prog)
);
