// Command bus training assertions

module pgw_cbt_chk #(
    parameter integer OP_W = 4,
    parameter integer CA_W = 6,
    parameter integer TIDX_W = 5,
    parameter integer GRP_W = 4,
    parameter integer LANES = 18,
    parameter integer CODES_W = 126,
    parameter integer COUNTS_W = 72,
    parameter integer CNT_W = 4,
    parameter integer DQ_W = 16,
    parameter integer BYTES = 2,
    parameter [OP_W-1:0] OP_WAIT = 0,
    parameter [OP_W-1:0] OP_CBT = 4,
    parameter [GRP_W-1:0] GRP_CA = 0,
    parameter [GRP_W-1:0] GRP_CS = 1,
    parameter [2:0] DLY_WRITE = 0,
    parameter [2:0] DLY_APPLY = 1,
    parameter [2:0] DLY_APPLY_LIMIT = 2,
    parameter [2:0] DLY_RESTORE = 4,
    parameter [2:0] DLY_DEFAULTS = 5,
    parameter integer NUM_RANK = 2,
    parameter [OP_W-1:0] OP_MRW = 1,
    parameter [OP_W-1:0] OP_CKE_LO = 5,
    parameter [OP_W-1:0] OP_CKE_HI = 6
) (
    input wire clk,
    input wire rst_n,
    input wire seq_step_kill,
    input wire cbt_done,
    input wire cbt_busy,
    input wire cbt_cmd_valid,
    input wire cmd_ready,
    input wire [OP_W-1:0] cbt_cmd_op,
    input wire cbt_cmd_rank,
    input wire [5:0] cbt_cmd_addr,
    input wire [7:0] cbt_cmd_data,
    input wire [CA_W-1:0] cbt_cmd_ca,
    input wire [TIDX_W-1:0] cbt_cmd_wait_idx,
    input wire rsp_valid,
    input wire cbt_dly_req_valid,
    input wire dly_req_ready,
    input wire dly_rsp_valid,
    input wire [2:0] cbt_dly_req_op,
    input wire cbt_dly_req_rank,
    input wire [GRP_W-1:0] cbt_dly_req_group,
    input wire [LANES-1:0] cbt_dly_req_mask,
    input wire [CODES_W-1:0] cbt_dly_req_codes,
    input wire cbt_edge_abort,
    input wire prb_req_valid,
    input wire cbt_prb_req_ready,
    input wire cbt_prb_rsp_valid,
    input wire [COUNTS_W-1:0] cbt_prb_rsp_count,
    input wire cbt_pat_start,
    input wire cbt_pat_clear,
    input wire res_valid,
    input wire [COUNTS_W-1:0] res_count,
    input wire [CNT_W-1:0] res_all_count,
    input wire [CNT_W-1:0] cbt_pat_trials,
    input wire cbt_eye_row_we,
    input wire cbt_eye_row_clear,
    input wire cbt_eye_req,
    input wire cbt_eye_cancel,
    input wire eye_row_lock,
    input wire eye_done,
    input wire sweep_vload_req,
    input wire vload_done_q,
    input wire sweep_done,
    input wire [DQ_W-1:0] cbt_dq_oe,
    input wire [DQ_W-1:0] cbt_dq,
    input wire [BYTES-1:0] cbt_dqs,
    input wire step_start,
    input wire seq_step_sp,
    input wire clk_sp,
    input wire [3:0] csr_retry,
    input wire cbt_borrowed,
    input wire cbt_retry,
    input wire cbt_sw_ask,
    input wire cbt_sw_sp,
    input wire cbt_ref_hold
);

  localparam integer SLOTS = 8;
  localparam integer TAP_W = CODES_W / LANES;
  localparam integer SLOT_W = 4;

  // Track the commands in flight and which of them are CBT pulses
  reg [SLOTS-1:0] pulse_flags;
  reg [SLOT_W-1:0] in_flight;
  reg dly_open;
  reg kill_drain;
  reg probe_open;
  reg probe_run;
  reg probe_result;
  reg [COUNTS_W-1:0] probe_count;
  reg [CNT_W-1:0] probe_all_count;
  reg eye_open;
  reg vload_open;

  wire cmd_hs = cbt_cmd_valid && cmd_ready;
  wire dly_hs = cbt_dly_req_valid && dly_req_ready;
  wire prb_hs = prb_req_valid && cbt_prb_req_ready;
  wire [SLOT_W-1:0] pulses_in_flight = SLOT_W'($countones(pulse_flags));

  // Count accepted commands only, so a WAIT withdrawn at a kill is never counted
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pulse_flags <= '0;
      in_flight   <= '0;
    end else begin
      case ({
        cmd_hs, rsp_valid && (in_flight != '0)
      })
        2'b10: begin
          pulse_flags[in_flight[2:0]] <= (cbt_cmd_op == OP_CBT);
          in_flight <= in_flight + 1'b1;
        end
        2'b01: begin
          pulse_flags <= pulse_flags >> 1;
          in_flight   <= in_flight - 1'b1;
        end
        2'b11: begin
          pulse_flags <= (pulse_flags >> 1) | (SLOTS'(cbt_cmd_op == OP_CBT) << (in_flight - 1'b1));
        end
        default: begin
        end
      endcase
    end
  end

  // Track the open delay request
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dly_open <= 1'b0;
    end else if (dly_hs) begin
      dly_open <= 1'b1;
    end else if (dly_rsp_valid) begin
      dly_open <= 1'b0;
    end
  end

  // Track the drain after a kill until the unit is idle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kill_drain <= 1'b0;
    end else if (seq_step_kill && cbt_busy) begin
      kill_drain <= 1'b1;
    end else if (!cbt_busy) begin
      kill_drain <= 1'b0;
    end
  end

  // Track the open probe and the pattern run started for it
  // An abort of the search cancels the open probe. Only the counts of a run
  // started after the probe was accepted may answer it, so a result left over
  // from an aborted search or a cleared run never can.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      probe_open <= 1'b0;
      probe_run <= 1'b0;
      probe_result <= 1'b0;
      probe_count <= '0;
      probe_all_count <= '0;
    end else if (seq_step_kill || cbt_edge_abort) begin
      probe_open <= 1'b0;
      probe_run <= 1'b0;
      probe_result <= 1'b0;
    end else if (prb_hs) begin
      probe_open <= 1'b1;
      probe_run <= 1'b0;
      probe_result <= 1'b0;
    end else if (cbt_prb_rsp_valid) begin
      probe_open <= 1'b0;
      probe_run <= 1'b0;
      probe_result <= 1'b0;
    end else if (cbt_pat_clear) begin
      probe_run <= 1'b0;
      probe_result <= 1'b0;
    end else if (cbt_pat_start) begin
      probe_run <= probe_open;
      probe_result <= 1'b0;
    end else if (res_valid && probe_run) begin
      probe_run <= 1'b0;
      probe_result <= 1'b1;
      probe_count <= res_count;
      probe_all_count <= res_all_count;
    end
  end

  // Track a VREF(CA) load asked for by the searches
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vload_open <= 1'b0;
    end else if (seq_step_kill || !cbt_busy) begin
      vload_open <= 1'b0;
    end else if (sweep_vload_req) begin
      vload_open <= 1'b1;
    end else if (vload_done_q) begin
      vload_open <= 1'b0;
    end
  end

  // Track the eye job from its request to its done pulse or cancel
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eye_open <= 1'b0;
    end else if (cbt_eye_req) begin
      eye_open <= 1'b1;
    end else if (eye_done || cbt_eye_cancel) begin
      eye_open <= 1'b0;
    end
  end

  // Command port handshake. A kill withdraws a waiting WAIT at once and
  // holds every other command until it is taken.
  wire kill_start = seq_step_kill && cbt_busy && !kill_drain;
  wire cmd_waiting = cbt_cmd_valid && !cmd_ready;
  wire wait_withdraw = kill_start && (cbt_cmd_op == OP_WAIT);

  a_cmd_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_waiting && !wait_withdraw |=> cbt_cmd_valid)
  else $error("pgw_cbt: command valid dropped before ready");

  a_kill_wait_withdrawn :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_waiting && wait_withdraw |=> !cbt_cmd_valid)
  else $error("pgw_cbt: WAIT still presented after a kill");

  a_cmd_stable :
  assert property (@(posedge clk) disable iff (!rst_n) (cbt_cmd_valid && !cmd_ready) |=> $stable(
      {cbt_cmd_op, cbt_cmd_rank, cbt_cmd_addr, cbt_cmd_data, cbt_cmd_ca, cbt_cmd_wait_idx}
  ))
  else $error("pgw_cbt: command payload changed while waiting for ready");

  a_rsp_expected :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid |-> (in_flight != '0))
  else $error("pgw_cbt: response without a command in flight");

  a_in_flight_bound :
  assert property (@(posedge clk) disable iff (!rst_n) in_flight <= 4)
  else $error("pgw_cbt: %0d commands in flight", in_flight);

  // Delay register port handshake
  a_dly_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cbt_dly_req_valid && !dly_req_ready) |=> cbt_dly_req_valid)
  else $error("pgw_cbt: delay request valid dropped before ready");

  a_dly_one :
  assert property (@(posedge clk) disable iff (!rst_n) dly_hs |-> !dly_open)
  else $error("pgw_cbt: delay request accepted before the previous one answered");

  a_dly_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cbt_dly_req_valid && !dly_req_ready) |=> $stable(
      {cbt_dly_req_op, cbt_dly_req_rank, cbt_dly_req_group, cbt_dly_req_mask, cbt_dly_req_codes}
  ))
  else $error("pgw_cbt: delay request payload changed while waiting for ready");

  // Change no CA code while a CBT pulse is in flight or waiting
  wire ca_change = dly_hs && (
      ((cbt_dly_req_op == DLY_WRITE) && ((cbt_dly_req_group == GRP_CA) ||
      (cbt_dly_req_group == GRP_CS))) || (cbt_dly_req_op == DLY_APPLY) ||
      (cbt_dly_req_op == DLY_APPLY_LIMIT) || (cbt_dly_req_op == DLY_RESTORE) ||
      (cbt_dly_req_op == DLY_DEFAULTS));

  a_no_code_change_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n)
      ca_change |-> ((pulses_in_flight == '0) && !(cbt_cmd_valid && (cbt_cmd_op == OP_CBT))))
  else
    $error("pgw_cbt: CA code written or applied with %0d CBT pulses in flight", pulses_in_flight);

  // Answer each accepted probe once, with the counts of its own run
  a_probe_rsp :
  assert property (@(posedge clk) disable iff (!rst_n) cbt_prb_rsp_valid |-> probe_open)
  else $error("pgw_cbt: probe response without a probe");

  // A probe with a pattern run answers with the lane counts or, for a
  // column, the composite count on lane 0. A CS probe runs no pattern and
  // counts at most the trials on lane 0.
  wire [COUNTS_W-1:0] all_on_lane0 = COUNTS_W'(probe_all_count);
  wire [COUNTS_W-1:0] cs_limit = COUNTS_W'(cbt_pat_trials);

  a_probe_rsp_run :
  assert property (@(posedge clk) disable iff (!rst_n)
      cbt_prb_rsp_valid && probe_result |->
      ((cbt_prb_rsp_count == probe_count) || (cbt_prb_rsp_count == all_on_lane0)))
  else $error("pgw_cbt: probe answered with counts other than its own run's");

  a_probe_rsp_cs :
  assert property (@(posedge clk) disable iff (!rst_n)
      cbt_prb_rsp_valid && !probe_result |-> !probe_run && (cbt_prb_rsp_count <= cs_limit))
  else $error("pgw_cbt: CS probe answered with more passes than trials");

  // VREF(CA) loads between the searches and the step control
  a_vload_one :
  assert property (@(posedge clk) disable iff (!rst_n) sweep_vload_req |-> !vload_open)
  else $error("pgw_cbt: VREF(CA) load asked for while another is open");

  a_vload_done_open :
  assert property (@(posedge clk) disable iff (!rst_n) vload_done_q |-> vload_open)
  else $error("pgw_cbt: VREF(CA) load answered without a request");

  a_sweep_done_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      sweep_done |-> !vload_open && !eye_open && !dly_open && !cbt_dly_req_valid)
  else $error("pgw_cbt: searches ended with a VREF(CA) load, an eye job or a code write open");

  // Eye engine handshakes
  a_eye_req_unlocked :
  assert property (@(posedge clk) disable iff (!rst_n) cbt_eye_req |-> !eye_row_lock && !eye_open)
  else $error("pgw_cbt: eye job asked for while the row store is locked");

  a_eye_row_unlocked :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cbt_eye_row_we || cbt_eye_row_clear) |-> !eye_row_lock && !eye_open)
  else $error("pgw_cbt: row store written while locked");

  a_eye_cancel_open :
  assert property (@(posedge clk) disable iff (!rst_n) cbt_eye_cancel |-> eye_open)
  else $error("pgw_cbt: eye job cancelled with no job open");

  a_eye_kill_cancel :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_step_kill && cbt_busy && !kill_drain && eye_open && !eye_done |=> cbt_eye_cancel)
  else $error("pgw_cbt: kill left the eye job running");

  a_eye_done_closed :
  assert property (@(posedge clk) disable iff (!rst_n) cbt_done |-> !eye_open)
  else $error("pgw_cbt: step done with its eye job open");

  a_eye_idle_closed :
  assert property (@(posedge clk) disable iff (!rst_n) !cbt_busy |-> !eye_open || eye_done)
  else $error("pgw_cbt: idle with its eye job open");

  a_probe_one :
  assert property (@(posedge clk) disable iff (!rst_n) prb_hs |-> !probe_open)
  else $error("pgw_cbt: probe accepted while another is open");

  // Drive the sideband only while busy
  a_dq_busy :
  assert property (@(posedge clk) disable iff (!rst_n) (cbt_dq_oe != '0) |-> cbt_busy)
  else $error("pgw_cbt: DQ lanes driven while idle");

  a_dq_level :
  assert property (@(posedge clk) disable iff (!rst_n) (cbt_dq & ~cbt_dq_oe) == '0)
  else $error("pgw_cbt: DQ level on a lane that is not driven");

  a_dqs_busy :
  assert property (@(posedge clk) disable iff (!rst_n) (cbt_dqs != '0) |-> cbt_busy)
  else $error("pgw_cbt: strobe while idle");

  a_dqs_single :
  assert property (@(posedge clk) disable iff (!rst_n) (cbt_dqs != '0) |=> (cbt_dqs == '0))
  else $error("pgw_cbt: strobe held longer than one clock");

  // Finish with the lanes released and nothing in flight
  a_done_released :
  assert property (@(posedge clk) disable iff (!rst_n)
      cbt_done |-> ((cbt_dq_oe == '0) && (cbt_dqs == '0)))
  else $error("pgw_cbt: step done with DQ lanes still driven");

  a_done_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      cbt_done |-> ((in_flight == '0) && !cbt_cmd_valid && !cbt_dly_req_valid))
  else $error("pgw_cbt: step done with requests in flight");

  a_done_no_probe :
  assert property (@(posedge clk) disable iff (!rst_n) cbt_done |-> !probe_open)
  else $error("pgw_cbt: step done with a probe open");

  a_done_idle :
  assert property (@(posedge clk) disable iff (!rst_n) cbt_done |-> !cbt_busy)
  else $error("pgw_cbt: busy in the clock of done");

  // After a kill, start nothing, report nothing and hold the lanes until drained
  a_kill_cancel :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_step_kill && cbt_busy && !kill_drain |=> cbt_edge_abort && cbt_pat_clear)
  else $error("pgw_cbt: kill did not cancel the search and the pattern run");

  a_kill_no_cmd :
  assert property (@(posedge clk) disable iff (!rst_n) kill_drain && cbt_cmd_valid |-> $past(
      cbt_cmd_valid && !cmd_ready
  ))
  else $error("pgw_cbt: new command after a kill");

  a_kill_no_dly :
  assert property (@(posedge clk) disable iff (!rst_n) kill_drain && cbt_dly_req_valid |-> $past(
      cbt_dly_req_valid && !dly_req_ready
  ))
  else $error("pgw_cbt: new delay request after a kill");

  a_kill_no_probe :
  assert property (@(posedge clk) disable iff (!rst_n)
      (seq_step_kill || kill_drain) |-> !cbt_prb_req_ready && !(kill_drain && cbt_pat_start))
  else $error("pgw_cbt: probe or pattern run started after a kill");

  a_kill_no_done :
  assert property (@(posedge clk) disable iff (!rst_n) (seq_step_kill || kill_drain) |-> !cbt_done)
  else $error("pgw_cbt: step done reported for a kill");

  a_kill_lanes_held :
  assert property (@(posedge clk) disable iff (!rst_n) kill_drain && cbt_busy |-> (($past(
      cbt_dq_oe
  ) & ~cbt_dq_oe) == '0))
  else $error("pgw_cbt: DQ lane released before the drain after a kill ended");

  a_kill_drained :
  assert property (@(posedge clk) disable iff (!rst_n)
      kill_drain && !cbt_busy |-> ((in_flight == '0) && !dly_open && (cbt_dq_oe == '0)))
  else
    $error("pgw_cbt: idle after a kill with %0d commands or a delay request in flight", in_flight);

  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      !cbt_busy |-> (!cbt_cmd_valid && !cbt_dly_req_valid && !cbt_prb_req_ready))
  else $error("pgw_cbt: request while idle");

  // Record the clocks of the step and the CKE levels it commanded
  localparam int RANK_W = (NUM_RANK > 1) ? NUM_RANK : 1;

  logic chk_borrowed;
  logic chk_home;
  logic chk_target;
  logic [RANK_W-1:0] chk_cke_low;
  logic chk_ask_prev;
  logic chk_restored;
  int chk_asks;
  int chk_retries;
  int chk_retry_limit;

  wire [RANK_W-1:0] rank_all = {RANK_W{1'b1}};
  wire [RANK_W-1:0] rank_bit = RANK_W'(1) << ((NUM_RANK > 1) ? cbt_cmd_rank : 1'b0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_borrowed <= 1'b0;
      chk_home <= 1'b0;
      chk_target <= 1'b0;
      chk_cke_low <= '0;
      chk_ask_prev <= 1'b0;
      chk_restored <= 1'b0;
      chk_asks <= 0;
      chk_retries <= 0;
      chk_retry_limit <= 0;
    end else begin
      chk_ask_prev <= cbt_sw_ask;
      if (step_start) begin
        chk_borrowed <= (seq_step_sp != clk_sp);
        chk_home <= clk_sp;
        chk_target <= seq_step_sp;
        chk_cke_low <= '0;
        chk_restored <= 1'b0;
        chk_asks <= 0;
        chk_retries <= 0;
        chk_retry_limit <= int'(csr_retry);
      end else begin
        if (cmd_hs && cbt_cmd_op == OP_CKE_LO) chk_cke_low <= chk_cke_low | rank_bit;
        if (cmd_hs && cbt_cmd_op == OP_CKE_HI) chk_cke_low <= chk_cke_low & ~rank_bit;
        if (cbt_sw_ask && !chk_ask_prev) chk_asks <= chk_asks + 1;
        if (dly_hs && cbt_dly_req_op == DLY_RESTORE) chk_restored <= 1'b1;
        else if (cmd_hs && cbt_cmd_op == OP_CBT) chk_restored <= 1'b0;
        if (cbt_retry) chk_retries <= chk_retries + 1;
      end
    end
  end

  // Flag a borrowed clock exactly when the step's set point is not the clock's
  a_borrowed_flag :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      cbt_busy
  ) && cbt_busy |-> (cbt_borrowed == chk_borrowed))
  else $error("pgw_cbt: borrowed flag differs from the clock at the step start");

  // Send CBT pulses of a borrowed step only at the target's clock
  a_borrowed_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_hs && (cbt_cmd_op == OP_CBT) && chk_borrowed |-> (clk_sp == chk_target))
  else $error("pgw_cbt: CBT pulse of a borrowed step away from the target's clock");

  // Send the mode-register writes of a borrowed step only at the home clock
  a_borrowed_mrw :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_hs && (cbt_cmd_op == OP_MRW) && chk_borrowed |-> (clk_sp == chk_home))
  else $error("pgw_cbt: MRW of a borrowed step away from the home clock");

  // Ask for a switch only in a borrowed step, quiet, with every CKE low
  a_ask_borrowed :
  assert property (@(posedge clk) disable iff (!rst_n) cbt_sw_ask |-> chk_borrowed)
  else $error("pgw_cbt: switch asked for in a step at its own clock");

  a_ask_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      cbt_sw_ask |-> (!cbt_cmd_valid && !cbt_dly_req_valid && (in_flight == '0)))
  else $error("pgw_cbt: switch asked for with a request in flight");

  a_ask_cke :
  assert property (@(posedge clk) disable iff (!rst_n) cbt_sw_ask |-> (chk_cke_low == rank_all))
  else $error("pgw_cbt: switch asked for with CKE of a rank high");

  a_ask_sp :
  assert property (@(posedge clk) disable iff (!rst_n)
      cbt_sw_ask && !chk_ask_prev |-> (cbt_sw_sp == ((chk_asks == 0) ? chk_target : chk_home)))
  else $error("pgw_cbt: barrier %0d asks for set point %0d", chk_asks + 1, cbt_sw_sp);

  // Go back to the home clock only with the codes of the step start
  a_home_restored :
  assert property (@(posedge clk) disable iff (!rst_n)
      cbt_sw_ask && (cbt_sw_sp == chk_home) |-> chk_restored)
  else $error("pgw_cbt: switch back asked for before the codes were restored");

  // Keep one entry and one exit, so at most two barriers per step
  a_two_barriers :
  assert property (@(posedge clk) disable iff (!rst_n) chk_asks <= 2)
  else $error("pgw_cbt: %0d barriers in one step", chk_asks);

  // End a borrowed step at the home clock with CKE back high
  a_borrowed_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      cbt_done && chk_borrowed |-> (clk_sp == chk_home) && (chk_cke_low == '0))
  else $error("pgw_cbt: borrowed step ended away from the home clock or with CKE low");

  // Retry only inside a borrowed step and within the retry limit
  a_retry_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      cbt_retry |-> chk_borrowed && (chk_retries < chk_retry_limit))
  else $error("pgw_cbt: retry %0d of limit %0d", chk_retries + 1, chk_retry_limit);

  // Record the CS and CA codes written since the step start, and the ones
  // owed back after a leave of CBT for refresh
  logic [TAP_W-1:0] chk_code[CA_W+1];
  logic [CA_W:0] chk_written;
  logic [CA_W:0] chk_owed;
  logic chk_apply_owed;
  logic chk_hold_prev;

  wire dly_write_hs = dly_hs && (cbt_dly_req_op == DLY_WRITE);
  wire [CA_W:0] write_lanes = !dly_write_hs ? '0 :
      (cbt_dly_req_group == GRP_CA) ? {1'b0, cbt_dly_req_mask[CA_W-1:0]} :
      (cbt_dly_req_group == GRP_CS) ? {cbt_dly_req_mask[0], {CA_W{1'b0}}} : '0;

  function automatic logic [TAP_W-1:0] write_code(input int lane);
    write_code = (lane == CA_W) ? cbt_dly_req_codes[0+:TAP_W] :
        cbt_dly_req_codes[lane*TAP_W+:TAP_W];
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_written <= '0;
      chk_owed <= '0;
      chk_apply_owed <= 1'b0;
      chk_hold_prev <= 1'b1;
      for (int l = 0; l <= CA_W; l++) chk_code[l] <= '0;
    end else begin
      chk_hold_prev <= cbt_ref_hold;
      if (step_start || seq_step_kill) begin
        chk_written <= '0;
        chk_owed <= '0;
        chk_apply_owed <= 1'b0;
      end else if (!cbt_ref_hold && chk_hold_prev) begin
        chk_owed <= chk_written;
        chk_apply_owed <= 1'b1;
      end else begin
        for (int l = 0; l <= CA_W; l++) begin
          if (write_lanes[l]) begin
            chk_written[l] <= 1'b1;
            chk_code[l] <= write_code(l);
            if (write_code(l) == chk_code[l]) chk_owed[l] <= 1'b0;
          end
        end
        if (dly_hs && (cbt_dly_req_op == DLY_APPLY) && (chk_owed == '0)) begin
          chk_apply_owed <= 1'b0;
        end
      end
    end
  end

  // Stay quiet while the arbiter may refresh, with CKE high and lanes free
  a_leave_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      !cbt_ref_hold |-> !cbt_cmd_valid && !cbt_dly_req_valid && !cbt_prb_req_ready &&
          (in_flight == '0) && (chk_cke_low == '0))
  else $error("pgw_cbt: request or CKE low while refresh is let through");

  a_leave_lanes :
  assert property (@(posedge clk) disable iff (!rst_n)
      !cbt_ref_hold && !chk_hold_prev |-> (cbt_dq_oe == '0))
  else $error("pgw_cbt: DQ lane driven while CBT is left");

  // Leave CBT only in a step at its own clock
  a_leave_home :
  assert property (@(posedge clk) disable iff (!rst_n) !cbt_ref_hold |-> cbt_busy && !chk_borrowed)
  else $error("pgw_cbt: CBT left for refresh in a borrowed step or while idle");

  // Take no probe and end no load before every code is back and applied
  a_leave_codes_back :
  assert property (@(posedge clk) disable iff (!rst_n)
      (prb_hs || vload_done_q) |-> (chk_owed == '0) && !chk_apply_owed)
  else $error("pgw_cbt: search goes on after a leave with codes %b not written back", chk_owed);

  // Take a probe after every way back before the next leave
  logic chk_back_no_probe;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_back_no_probe <= 1'b0;
    end else if (step_start || seq_step_kill || prb_hs) begin
      chk_back_no_probe <= 1'b0;
    end else if (cbt_ref_hold && !chk_hold_prev) begin
      chk_back_no_probe <= 1'b1;
    end
  end

  a_leave_after_probe :
  assert property (@(posedge clk) disable iff (!rst_n)
      !cbt_ref_hold && chk_hold_prev |-> !chk_back_no_probe)
  else $error("pgw_cbt: CBT left for refresh again with no probe since the way back");

  // Cover the step's ends, retries and resets
  c_cbt_sp0 :
  cover property (@(posedge clk) disable iff (!rst_n) step_start && !seq_step_sp);

  c_cbt_sp1 :
  cover property (@(posedge clk) disable iff (!rst_n) step_start && seq_step_sp);

  c_cbt_done :
  cover property (@(posedge clk) disable iff (!rst_n) cbt_done);

  c_cbt_kill :
  cover property (@(posedge clk) disable iff (!rst_n) seq_step_kill && cbt_busy);

  c_cbt_edge_abort :
  cover property (@(posedge clk) disable iff (!rst_n) cbt_edge_abort);

  c_cbt_eye_cancel :
  cover property (@(posedge clk) disable iff (!rst_n) cbt_eye_cancel);

  c_cbt_sweep_done :
  cover property (@(posedge clk) disable iff (!rst_n) sweep_done);

  c_cbt_borrowed_done :
  cover property (@(posedge clk) disable iff (!rst_n) cbt_done && chk_borrowed);

  c_cbt_retry :
  cover property (@(posedge clk) disable iff (!rst_n) cbt_retry);

  // Sample the reset itself, so leave out the disable
  c_cbt_reset :
  cover property (@(posedge clk) cbt_busy ##1 !rst_n);

endmodule

bind pgw_cbt pgw_cbt_chk #(
    .OP_W(PGW_OP_W),
    .CA_W(PGW_CA_W),
    .TIDX_W(PGW_TIDX_W),
    .GRP_W(PGW_GRP_W),
    .LANES(PGW_LANES),
    .CODES_W(PGW_LANE_CODES_W),
    .COUNTS_W(PGW_LANE_CNT_W),
    .CNT_W(PGW_CNT_W),
    .DQ_W(PGW_DQ_W),
    .BYTES(PGW_BYTES),
    .OP_WAIT(PGW_OP_WAIT),
    .OP_CBT(PGW_OP_CBT),
    .GRP_CA(PGW_GRP_CA),
    .GRP_CS(PGW_GRP_CS),
    .DLY_WRITE(PGW_DLY_WRITE),
    .DLY_APPLY(PGW_DLY_APPLY),
    .DLY_APPLY_LIMIT(PGW_DLY_APPLY_LIMIT),
    .DLY_RESTORE(PGW_DLY_RESTORE),
    .DLY_DEFAULTS(PGW_DLY_DEFAULTS),
    .NUM_RANK(NUM_RANK),
    .OP_MRW(PGW_OP_MRW),
    .OP_CKE_LO(PGW_OP_CKE_LO),
    .OP_CKE_HI(PGW_OP_CKE_HI)
) u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .seq_step_kill(seq_step_kill),
    .cbt_done(cbt_done),
    .cbt_busy(cbt_busy),
    .cbt_cmd_valid(cbt_cmd_valid),
    .cmd_ready(cmd_ready),
    .cbt_cmd_op(cbt_cmd_op),
    .cbt_cmd_rank(cbt_cmd_rank),
    .cbt_cmd_addr(cbt_cmd_addr),
    .cbt_cmd_data(cbt_cmd_data),
    .cbt_cmd_ca(cbt_cmd_ca),
    .cbt_cmd_wait_idx(cbt_cmd_wait_idx),
    .rsp_valid(rsp_valid),
    .cbt_dly_req_valid(cbt_dly_req_valid),
    .dly_req_ready(dly_req_ready),
    .dly_rsp_valid(dly_rsp_valid),
    .cbt_dly_req_op(cbt_dly_req_op),
    .cbt_dly_req_rank(cbt_dly_req_rank),
    .cbt_dly_req_group(cbt_dly_req_group),
    .cbt_dly_req_mask(cbt_dly_req_mask),
    .cbt_dly_req_codes(cbt_dly_req_codes),
    .cbt_edge_abort(cbt_edge_abort),
    .prb_req_valid(prb_req_valid),
    .cbt_prb_req_ready(cbt_prb_req_ready),
    .cbt_prb_rsp_valid(cbt_prb_rsp_valid),
    .cbt_prb_rsp_count(cbt_prb_rsp_count),
    .cbt_pat_start(cbt_pat_start),
    .cbt_pat_clear(cbt_pat_clear),
    .res_valid(res_valid),
    .res_count(res_count),
    .res_all_count(res_all_count),
    .cbt_pat_trials(cbt_pat_trials),
    .cbt_eye_row_we(cbt_eye_row_we),
    .cbt_eye_row_clear(cbt_eye_row_clear),
    .cbt_eye_req(cbt_eye_req),
    .cbt_eye_cancel(cbt_eye_cancel),
    .eye_row_lock(eye_row_lock),
    .eye_done(eye_done),
    .sweep_vload_req(sweep_vload_req),
    .vload_done_q(vload_done),
    .sweep_done(sweep_done),
    .cbt_dq_oe(cbt_dq_oe),
    .cbt_dq(cbt_dq),
    .cbt_dqs(cbt_dqs),
    .step_start(step_start),
    .seq_step_sp(seq_step_sp),
    .clk_sp(clk_sp),
    .csr_retry(csr_retry),
    .cbt_borrowed(cbt_borrowed),
    .cbt_retry(cbt_retry),
    .cbt_sw_ask(cbt_sw_ask),
    .cbt_sw_sp(cbt_sw_sp),
    .cbt_ref_hold(cbt_ref_hold)
);

// CS pulses of the probe engine
module pgw_cbt_probe_chk #(
    parameter integer CA_W = 6,
    parameter integer CNT_W = 4
) (
    input wire clk,
    input wire rst_n,
    input wire cs_mode,
    input wire pulse_state,
    input wire cmd_valid,
    input wire cmd_ready,
    input wire [CA_W-1:0] cmd_ca,
    input wire [CA_W-1:0] captured,
    input wire [CA_W-1:0] reference,
    input wire [CNT_W-1:0] sent,
    input wire [CNT_W-1:0] recv
);

  // Mark the first clock of a CS pulse on the port
  logic valid_prev;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_prev <= 1'b0;
    end else begin
      valid_prev <= cmd_valid;
    end
  end

  wire cs_issue = cs_mode && pulse_state && cmd_valid && !valid_prev;

  // Send a CS pulse only with no pulse in flight, with the complement of the captured pattern
  // unless the lanes hold it, and then with alternate bits of it flipped
  a_cs_one_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) cs_issue |-> (sent == recv + 1'b1))
  else $error("pgw_cbt_probe: CS pulse sent with %0d pulses in flight", sent - recv - 1'b1);

  a_cs_pattern_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      cs_issue |-> (cmd_ca == ~captured) ||
      ((~captured == reference) &&
       ((cmd_ca == (~captured ^ 6'h15)) || (cmd_ca == (~captured ^ 6'h2A)))))
  else $error("pgw_cbt_probe: CS pulse %b is not the complement of the captured pattern %b",
               cmd_ca, captured);

  a_cs_pattern_lanes :
  assert property (@(posedge clk) disable iff (!rst_n) cs_issue |-> (cmd_ca != reference))
  else $error("pgw_cbt_probe: CS pulse %b carries the lanes' level", cmd_ca);

  a_cs_pulse_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid && !cmd_ready |=> $stable(cmd_ca) && cmd_valid)
  else $error("pgw_cbt_probe: CBT pulse changed while waiting for ready");

endmodule

bind pgw_cbt_probe pgw_cbt_probe_chk #(
    .CA_W(PGW_CA_W),
    .CNT_W(PGW_CNT_W)
) u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .cs_mode(cs_mode),
    .pulse_state(state_q == P_PULSE),
    .cmd_valid(cmd_valid_q),
    .cmd_ready(cmd_ready),
    .cmd_ca(cmd_ca_q),
    .captured(captured_q),
    .reference(ref_q),
    .sent(sent_q),
    .recv(recv_q)
);
