// Drift tracking checks

module pgw_trk_chk #(
    parameter integer NUM_RANK = 2,
    parameter integer TBL_W = 24,
    parameter integer OP_W = 4,
    parameter integer DLY_OP_W = 3,
    parameter [3:0] OP_WAIT = 0,
    parameter [3:0] OP_MRR = 2,
    parameter [3:0] OP_MPC = 3,
    parameter [3:0] OP_MPC_RD = 10,
    parameter [2:0] DLY_APPLY = 1,
    parameter [2:0] DLY_APPLY_LIMIT = 2,
    parameter [2:0] DLY_RESTORE = 4,
    parameter [2:0] DLY_DEFAULTS = 5,
    parameter [2:0] DLY_TRACK = 6,
    parameter [1:0] OWN_INIT = 1,
    parameter [1:0] OWN_MC = 2,
    parameter [1:0] OWN_UPD = 3
) (
    input wire clk,
    input wire rst_n,
    input wire [1:0] dfi_own_state,
    input wire mc_dfi_init_start,
    input wire dfi_upd_go,
    input wire trk_upd_due,
    input wire [7:0] trk_upd_len,
    input wire trk_upd_done,
    input wire trk_done,
    input wire trk_busy,
    input wire trk_eng,
    input wire state_busy,
    input wire step_q,
    input wire window_q,
    input wire full_q,
    input wire trk_cmd_valid,
    input wire cmd_ready,
    input wire [OP_W-1:0] trk_cmd_op,
    input wire trk_cmd_rank,
    input wire [5:0] trk_cmd_addr,
    input wire [7:0] trk_cmd_data,
    input wire [4:0] trk_cmd_wait_idx,
    input wire [5:0] lsb_ma,
    input wire trk_dly_req_valid,
    input wire dly_req_ready,
    input wire [DLY_OP_W-1:0] trk_dly_req_op,
    input wire [17:0] trk_dly_req_mask,
    input wire [125:0] trk_dly_req_codes,
    input wire [TBL_W-1:0] t_mrr,
    input wire [TBL_W-1:0] t_mpc,
    input wire [TBL_W-1:0] t_rdlat,
    input wire [TBL_W-1:0] t_osc_run,
    input wire [1:0] bursts,
    input wire [15:0] calc_count,
    input wire [15:0] count_selected,
    input wire [15:0] calc_base,
    input wire [15:0] base_selected
);

  localparam integer REMAINDER_LEN = 12;
  localparam integer LEN_EDGES = 4;

  wire cmd_fire = trk_cmd_valid && cmd_ready;
  wire dly_fire = trk_dly_req_valid && dly_req_ready;
  wire osc_start = cmd_fire && (trk_cmd_op == OP_MPC);
  wire osc_read = cmd_fire && (trk_cmd_op == OP_MRR) && (trk_cmd_addr == lsb_ma);

  // Work out the length of a full window from the table
  function automatic int full_length(input int mrr, input int mpc, input int rdlat, input int n);
    int g;
    int h;
    int h_last;
    int reads;
    int tail_mpc;
    int tail;
    int len;
    g = (mrr > 2) ? mrr : 2;
    h = (mpc > 2) ? mpc : 2;
    g = (g > 255) ? 255 : g;
    h = (h > 255) ? 255 : h;
    h_last = (h > 4) ? h : 4;
    rdlat = (rdlat > 255) ? 255 : rdlat;
    reads = NUM_RANK * (2 + n);
    tail_mpc = g + (NUM_RANK - 1) * h + h_last;
    tail = ((rdlat + 11) > tail_mpc) ? rdlat + 11 : tail_mpc;
    len = reads * g + tail + 6;
    return (len > 255) ? 255 : len;
  endfunction

  // Measure each window program
  longint now;
  longint go_at;
  longint first_at;
  int first_seen;
  int len_at_go;
  int window_applies;
  int window_limits;
  int run_age[NUM_RANK];
  int run_started[NUM_RANK];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now <= 0;
      go_at <= 0;
      first_at <= 0;
      first_seen <= 0;
      len_at_go <= 0;
      window_applies <= 0;
      window_limits <= 0;
      for (int r = 0; r < NUM_RANK; r++) begin
        run_age[r] <= 0;
        run_started[r] <= 0;
      end
    end else begin
      now <= now + 1;
      if (dfi_upd_go) begin
        go_at <= now;
        first_seen <= 0;
        len_at_go <= trk_upd_len;
        window_applies <= 0;
        window_limits <= 0;
      end else begin
        if (cmd_fire && first_seen == 0) begin
          first_seen <= 1;
          first_at   <= now;
        end
        if (window_q && dly_fire && (trk_dly_req_op == DLY_APPLY_LIMIT)) begin
          window_limits <= window_limits + 1;
        end
        if (window_q && dly_fire && (trk_dly_req_op == DLY_APPLY || trk_dly_req_op == DLY_RESTORE ||
                                     trk_dly_req_op == DLY_DEFAULTS)) begin
          window_applies <= window_applies + 1;
        end
      end
      for (int r = 0; r < NUM_RANK; r++) begin
        if (osc_start && (trk_cmd_rank == r)) begin
          run_age[r] <= 1;
          run_started[r] <= 1;
        end else if (run_age[r] < 32'h7FFF_FFFF) begin
          run_age[r] <= run_age[r] + 1;
        end
      end
    end
  end

  // Count a full program from its first command and a remainder from the grant
  wire [63:0] prog_clocks = full_q ? now - first_at : now - go_at;

  // Keep each program within its worst case
  a_len_formula :
  assert property (@(posedge clk) disable iff (!rst_n) (trk_upd_due && !$past(
      trk_upd_due
  ) && (trk_upd_len != REMAINDER_LEN)) |-> (trk_upd_len == full_length(
      t_mrr, t_mpc, t_rdlat, bursts
  )))
  else
    $error(
        "pgw_trk: window length %0d, formula gives %0d",
        trk_upd_len,
        full_length(
            t_mrr, t_mpc, t_rdlat, bursts
        )
    );

  a_program_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_upd_done |-> (prog_clocks <= len_at_go - LEN_EDGES))
  else
    $error(
        "pgw_trk: window program took %0d clocks against a worst case of %0d",
        prog_clocks,
        len_at_go - LEN_EDGES
    );

  // Apply with the step limit only, once per window
  a_window_limit :
  assert property (@(posedge clk) disable iff (!rst_n) trk_upd_done |-> (window_limits == 1))
  else $error("pgw_trk: %0d limited applies in one window", window_limits);

  a_window_no_apply :
  assert property (@(posedge clk) disable iff (!rst_n) window_q |-> (window_applies == 0))
  else $error("pgw_trk: a window applied codes without the step limit");

  a_window_track_moves :
  assert property (@(posedge clk) disable iff (!rst_n)
      (window_q && trk_dly_req_valid && trk_dly_req_op == DLY_TRACK) |->
      ((trk_dly_req_codes[9:8] != 2'b11) && (trk_dly_req_codes[11:10] != 2'b11)))
  else $error("pgw_trk: track request with an undefined move");

  // Send commands and requests only inside a step or a granted window
  a_cmd_in_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_fire |-> (step_q || window_q) && ((dfi_own_state == OWN_UPD) ||
      (dfi_own_state == OWN_INIT)))
  else $error("pgw_trk: command taken outside a step or a window");

  a_cmd_step_init :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cmd_fire && step_q) |-> (dfi_own_state == OWN_INIT))
  else $error("pgw_trk: step command outside INIT");

  a_dly_in_window :
  assert property (@(posedge clk) disable iff (!rst_n) dly_fire |-> (step_q || window_q))
  else $error("pgw_trk: delay request outside a step or a window");

  a_go_due :
  assert property (@(posedge clk) disable iff (!rst_n) dfi_upd_go |-> trk_upd_due)
  else $error("pgw_trk: window opened with no request");

  a_done_window :
  assert property (@(posedge clk) disable iff (!rst_n) trk_upd_done |-> $past(window_q && trk_eng))
  else $error("pgw_trk: window done outside a window");

  // Keep the window flag only while the unit holds the engines
  a_window_eng :
  assert property (@(posedge clk) disable iff (!rst_n) window_q |-> trk_eng)
  else $error("pgw_trk: window flag set while the engines are released");

  // Keep the registered engine hold equal to a state other than idle
  a_eng_state :
  assert property (@(posedge clk) disable iff (!rst_n) trk_eng == state_busy)
  else $error("pgw_trk: engine hold differs from the state");

  a_step_eng :
  assert property (@(posedge clk) disable iff (!rst_n) step_q |-> trk_eng)
  else $error("pgw_trk: step flag set while the engines are released");

  a_step_done :
  assert property (@(posedge clk) disable iff (!rst_n) trk_done |-> !window_q)
  else $error("pgw_trk: step done inside a window");

  // Hold the request and its length until the window ends or a stop
  a_due_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (trk_upd_due && !mc_dfi_init_start) |=> (trk_upd_due || trk_upd_done))
  else $error("pgw_trk: window request dropped before its window");

  a_len_stable :
  assert property (@(posedge clk) disable iff (!rst_n) (trk_upd_due && $past(
      trk_upd_due
  )) |-> $stable(
      trk_upd_len
  ))
  else $error("pgw_trk: window length changed while requested");

  // Hold commands and requests until taken, except a withdrawn WAIT or a stop
  a_cmd_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (trk_cmd_valid && !cmd_ready && (trk_cmd_op != OP_WAIT) && !mc_dfi_init_start) |=>
      trk_cmd_valid)
  else $error("pgw_trk: command withdrawn before it was taken");

  a_cmd_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (trk_cmd_valid && !cmd_ready) ##1 trk_cmd_valid |->
      $stable(
      {trk_cmd_op, trk_cmd_rank, trk_cmd_addr, trk_cmd_data, trk_cmd_wait_idx}
  ))
  else $error("pgw_trk: command changed while waiting");

  a_dly_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (trk_dly_req_valid && !dly_req_ready) |=> trk_dly_req_valid)
  else $error("pgw_trk: delay request withdrawn before it was taken");

  a_dly_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (trk_dly_req_valid && !dly_req_ready) |=>
      $stable(
      {trk_dly_req_op, trk_dly_req_mask, trk_dly_req_codes}
  ))
  else $error("pgw_trk: delay request changed while waiting");

  // Read no oscillator count before its run has had its time
  genvar r;
  generate
    for (r = 0; r < NUM_RANK; r = r + 1) begin : g_osc
      a_osc_run_time :
      assert property (@(posedge clk) disable iff (!rst_n)
          (osc_read && (trk_cmd_rank == r)) |-> (run_started[r] != 0) &&
          (run_age[r] >= int'(t_osc_run)))
      else $error("pgw_trk: rank %0d count read %0d clocks after its start", r, run_age[r]);
    end
  endgenerate

  // Feed the offset pipeline the counted rank's count and baseline
  a_calc_count :
  assert property (@(posedge clk) disable iff (!rst_n) calc_count == count_selected)
  else $error("pgw_trk: offset count %0h, not %0h", $sampled(calc_count), $sampled(count_selected));

  a_calc_base :
  assert property (@(posedge clk) disable iff (!rst_n) calc_base == base_selected)
  else $error("pgw_trk: offset base %0h, not %0h", $sampled(calc_base), $sampled(base_selected));

  // Cover updates, a late acknowledge and an init start during tracking
  c_upd_go :
  cover property (@(posedge clk) disable iff (!rst_n) dfi_upd_go);

  c_upd_held_off :
  cover property (@(posedge clk) disable iff (!rst_n) (trk_upd_due && !dfi_upd_go) [* 64]);

  c_trk_init_start :
  cover property (@(posedge clk) disable iff (!rst_n) mc_dfi_init_start && trk_busy);

endmodule

bind pgw_trk pgw_trk_chk #(
    .NUM_RANK(NUM_RANK),
    .TBL_W(PGW_TBL_W),
    .OP_W(PGW_OP_W),
    .DLY_OP_W(PGW_DLY_OP_W),
    .OP_WAIT(PGW_OP_WAIT),
    .OP_MRR(PGW_OP_MRR),
    .OP_MPC(PGW_OP_MPC),
    .OP_MPC_RD(PGW_OP_MPC_RD),
    .DLY_APPLY(PGW_DLY_APPLY),
    .DLY_APPLY_LIMIT(PGW_DLY_APPLY_LIMIT),
    .DLY_RESTORE(PGW_DLY_RESTORE),
    .DLY_DEFAULTS(PGW_DLY_DEFAULTS),
    .DLY_TRACK(PGW_DLY_TRACK),
    .OWN_INIT(PGW_OWN_INIT),
    .OWN_MC(PGW_OWN_MC),
    .OWN_UPD(PGW_OWN_UPD)
) u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .dfi_own_state(dfi_own_state),
    .mc_dfi_init_start(mc_dfi_init_start),
    .dfi_upd_go(dfi_upd_go),
    .trk_upd_due(trk_upd_due),
    .trk_upd_len(trk_upd_len),
    .trk_upd_done(trk_upd_done),
    .trk_done(trk_done),
    .trk_busy(trk_busy),
    .trk_eng(trk_eng),
    .state_busy(state_q != ST_IDLE),
    .step_q(step_q),
    .window_q(window_q),
    .full_q(full_q),
    .trk_cmd_valid(trk_cmd_valid),
    .cmd_ready(cmd_ready),
    .trk_cmd_op(trk_cmd_op),
    .trk_cmd_rank(trk_cmd_rank),
    .trk_cmd_addr(trk_cmd_addr),
    .trk_cmd_data(trk_cmd_data),
    .trk_cmd_wait_idx(trk_cmd_wait_idx),
    .lsb_ma(lsb_ma),
    .trk_dly_req_valid(trk_dly_req_valid),
    .dly_req_ready(dly_req_ready),
    .trk_dly_req_op(trk_dly_req_op),
    .trk_dly_req_mask(trk_dly_req_mask),
    .trk_dly_req_codes(trk_dly_req_codes),
    .t_mrr(t_mrr),
    .t_mpc(t_mpc),
    .t_rdlat(t_rdlat),
    .t_osc_run(t_osc_run),
    .bursts(bursts),
    .calc_count(count_value),
    .count_selected(count_q[count_rank*COUNT_W+:COUNT_W]),
    .calc_base(calc_base_q),
    .base_selected(baseline_q[{sp_q, count_rank}*COUNT_W+:COUNT_W])
);
