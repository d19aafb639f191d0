// Per-channel step sequencer

module pgw_seq (
    clk,
    rst_n,
    csr_table,
    csr_step_en,
    csr_retry,
    csr_wdog,
    csr_cold_start,
    csr_retrain,
    csr_abort,
    dfi_init_req,
    dfi_init_sp,
    dfi_init_restart,
    seq_init_done,
    seq_init_accept,
    dfi_own_state,
    dfi_cmd_idle,
    seq_owner,
    seq_step_start,
    seq_step_id,
    seq_step_rank,
    seq_step_sp,
    seq_step_abort,
    seq_step_kill,
    step_busy,
    step_done,
    step_ok,
    step_err,
    cbt_record,
    seq_cmd_valid,
    cmd_ready,
    seq_cmd_op,
    seq_cmd_rank,
    seq_cmd_addr,
    seq_cmd_data,
    seq_cmd_ca,
    seq_cmd_wait_idx,
    rsp_valid,
    rsp_data,
    seq_dly_req_valid,
    dly_req_ready,
    seq_dly_req_op,
    seq_dly_req_rank,
    seq_dly_req_group,
    seq_dly_req_mask,
    seq_dly_req_codes,
    seq_commit_ca,
    seq_commit_dq,
    seq_commit_rank,
    seq_commit_code,
    dly_rsp_valid,
    seq_dly_rd_rank,
    seq_dly_rd_slot,
    dly_rd_data,
    seq_res_valid,
    res_ready,
    seq_res_we,
    seq_res_addr,
    seq_res_wdata,
    res_rvalid,
    res_rdata,
    seq_busy,
    seq_step,
    seq_done,
    seq_failed,
    seq_aborted,
    seq_retries,
    seq_err,
    seq_fail_step,
    seq_trained,
    seq_sp,
    seq_step_status,
    seq_time,
    seq_evt_done,
    seq_evt_fail,
    seq_gate_en,
    trk_eng,
    trk_reacq_far,
    clk_sp,
    clk_sw_busy,
    clk_go,
    clk_fail,
    clk_chg,
    clk_op_done,
    seq_join,
    seq_join_sp,
    seq_join_cold,
    seq_join_borrow,
    seq_sw_op,
    seq_sw_zero,
    seq_sw_wait,
    clk_sw_drop,
    cbt_retry,
    cbt_sw_wait,
    seq_ca_trained,
    cbt_final_codes,
    seq_held,
    seq_warm,
    seq_ref_open,
    seq_ref_pull,
    ref_idle,
    ref_pulled
);

  parameter integer NUM_RANK = 2;

  `include "pgw_defs.vh"
  `include "pgw_table.vh"
  `include "pgw_seq_states.vh"

  input wire clk;
  input wire rst_n;

  // Configuration
  input wire [PGW_TBL_BUS_W-1:0] csr_table;
  input wire [PGW_NUM_STEPS-1:0] csr_step_en;
  input wire [3:0] csr_retry;
  input wire [PGW_NUM_WDOG*PGW_TIME_W-1:0] csr_wdog;
  input wire csr_cold_start;
  input wire csr_retrain;
  input wire csr_abort;

  // Initialization handshake
  input wire dfi_init_req;
  input wire dfi_init_sp;
  input wire dfi_init_restart;
  output wire seq_init_done;
  output wire seq_init_accept;
  /* verilator lint_off UNUSEDSIGNAL */
  // The initialization handshake already tells the sequencer when the channel is in INIT
  input wire [1:0] dfi_own_state;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire dfi_cmd_idle;

  // Engine ownership and step control
  output wire [PGW_OWNER_W-1:0] seq_owner;
  output wire seq_step_start;
  output wire [PGW_STEP_W-1:0] seq_step_id;
  output wire seq_step_rank;
  output wire seq_step_sp;
  output wire seq_step_abort;
  output wire seq_step_kill;
  input wire step_busy;
  input wire step_done;
  input wire step_ok;
  input wire [PGW_ERR_W-1:0] step_err;
  input wire [9*16-1:0] cbt_record;

  // Command port while the sequencer owns the engines
  output wire seq_cmd_valid;
  input wire cmd_ready;
  output wire [PGW_OP_W-1:0] seq_cmd_op;
  output wire seq_cmd_rank;
  output wire [5:0] seq_cmd_addr;
  output wire [7:0] seq_cmd_data;
  output wire [PGW_CA_W-1:0] seq_cmd_ca;
  output wire [PGW_TIDX_W-1:0] seq_cmd_wait_idx;
  input wire rsp_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  // No sequencer command returns data that it uses
  input wire [15:0] rsp_data;
  /* verilator lint_on UNUSEDSIGNAL */

  // Delay register port while the sequencer owns the engines
  output wire seq_dly_req_valid;
  input wire dly_req_ready;
  output wire [2:0] seq_dly_req_op;
  output wire seq_dly_req_rank;
  output wire [PGW_GRP_W-1:0] seq_dly_req_group;
  output wire [PGW_LANES-1:0] seq_dly_req_mask;
  output wire [PGW_LANE_CODES_W-1:0] seq_dly_req_codes;
  input wire dly_rsp_valid;
  output wire seq_commit_ca;
  output wire seq_commit_dq;
  output wire seq_commit_rank;
  output wire [PGW_VCODE_W-1:0] seq_commit_code;
  output wire seq_dly_rd_rank;
  output wire [PGW_SLOT_W-1:0] seq_dly_rd_slot;
  input wire [PGW_TAP_W-1:0] dly_rd_data;

  // Results store port
  output wire seq_res_valid;
  input wire res_ready;
  output wire seq_res_we;
  output wire [7:0] seq_res_addr;
  output wire [15:0] seq_res_wdata;
  input wire res_rvalid;
  input wire [15:0] res_rdata;

  // Status
  output wire seq_busy;
  output reg [PGW_STEP_W-1:0] seq_step;
  output wire seq_done;
  output wire seq_failed;
  output wire seq_aborted;
  output wire [3:0] seq_retries;
  output wire [PGW_ERR_W-1:0] seq_err;
  output wire [PGW_STEP_W-1:0] seq_fail_step;
  output wire [1:0] seq_trained;
  output wire seq_sp;
  output wire [2*PGW_NUM_STEPS-1:0] seq_step_status;
  output wire [31:0] seq_time;
  output wire seq_evt_done;
  output wire seq_evt_fail;

  // Tracking holds the engines inside an update window
  input wire trk_eng;

  // Read gate retrain after a re-acquire that found the edge too far
  output wire seq_gate_en;
  input wire [NUM_RANK-1:0] trk_reacq_far;

  // Set-point coordinator
  input wire clk_sp;
  input wire clk_sw_busy;
  input wire clk_go;
  input wire clk_fail;
  input wire clk_chg;
  input wire clk_op_done;
  output wire seq_join;
  output wire seq_join_sp;
  output wire seq_join_cold;
  output wire seq_join_borrow;
  output wire seq_sw_op;
  output wire seq_sw_zero;
  output wire seq_sw_wait;
  input wire clk_sw_drop;

  // Command bus training at a borrowed clock
  input wire cbt_retry;
  input wire cbt_sw_wait;

  // Codes of each rank trained for a set point, bit rank*2+sp
  output wire [NUM_RANK*2-1:0] seq_ca_trained;

  // CA and CS codes of a successful CBT step at a borrowed clock
  input wire [PGW_FINAL_W-1:0] cbt_final_codes;

  // The devices are held in reset until the next cold start
  output wire seq_held;

  // Refresh in a warm run
  output wire seq_warm;
  output wire seq_ref_open;
  output wire seq_ref_pull;
  input wire ref_idle;
  input wire ref_pulled;


  reg [ST_W-1:0] state_q;
  reg [ST_W-1:0] after_q;

  // Run configuration
  reg sp_q;
  reg retrain_q;
  reg [PGW_NUM_STEPS-1:0] en_q;
  reg [3:0] retry_limit_q;
  reg need_init_q;
  reg [1:0] trained_q;
  reg busy_q;
  reg run_fail_q;
  reg req_pend_q;
  reg req_pend_sp_q;
  reg restart_q;
  reg reacq_q;

  // Set-point change progress
  reg target_q;
  reg cold_q;
  reg chg_q;
  reg pre_zero_q;
  reg pre_zero_done_q;
  reg borrow_q;
  reg borrow_done_q;
  reg cbt_trained_q;
  reg held_q;
  reg fsp1_boot_q;
  reg op_done_q;
  reg train_after_q;
  reg hold_next_q;
  reg zero_stop_q;

  // Step progress
  reg [WHY_W-1:0] why_q;
  reg record_we_q;

  // Own delay register request
  reg own_dly_valid_q;
  reg [PGW_DLY_OP_W-1:0] own_dly_op_q;

  // Submodule control
  reg init_go_q;
  reg [PGW_PROG_W-1:0] init_prog_q;
  reg init_stop_q;
  reg store_go_write_q;
  reg store_go_restore_q;
  reg store_write_q;
  reg store_stop_q;

  wire init_busy;
  wire init_cmd_valid;
  wire [PGW_OP_W-1:0] init_cmd_op;
  wire init_cmd_rank;
  wire [5:0] init_cmd_addr;
  wire [7:0] init_cmd_data;
  wire [PGW_TIDX_W-1:0] init_cmd_wait_idx;

  wire store_busy;
  wire store_cmd_valid;
  wire [PGW_OP_W-1:0] store_cmd_op;
  wire store_cmd_rank;
  wire [5:0] store_cmd_addr;
  wire [7:0] store_cmd_data;
  wire store_dly_valid;
  wire [PGW_DLY_OP_W-1:0] store_dly_op;
  wire store_dly_rank;
  wire [PGW_GRP_W-1:0] store_dly_group;
  wire [PGW_LANES-1:0] store_dly_mask;
  wire [PGW_LANE_CODES_W-1:0] store_dly_codes;

  // Merge the command sources
  assign seq_cmd_valid = init_cmd_valid || store_cmd_valid;
  assign seq_cmd_op = store_cmd_valid ? store_cmd_op : init_cmd_op;
  assign seq_cmd_rank = store_cmd_valid ? store_cmd_rank : init_cmd_rank;
  assign seq_cmd_addr = store_cmd_valid ? store_cmd_addr : init_cmd_addr;
  assign seq_cmd_data = store_cmd_valid ? store_cmd_data : init_cmd_data;
  assign seq_cmd_ca = {PGW_CA_W{1'b0}};
  assign seq_cmd_wait_idx = store_cmd_valid ? PGW_T_NONE : init_cmd_wait_idx;

  wire back_req;
  wire [PGW_DLY_OP_W-1:0] back_op;
  wire back_done;
  wire back_rank;
  wire [PGW_LANE_CODES_W-1:0] back_codes;
  wire [PGW_LANES-1:0] back_mask;
  wire [PGW_GRP_W-1:0] back_group;
  wire keep_sp1_all;

  wire own_write = (own_dly_op_q == PGW_DLY_WRITE);

  // Merge the delay register sources
  assign seq_dly_req_valid = own_dly_valid_q || store_dly_valid;
  assign seq_dly_req_op = store_dly_valid ? store_dly_op : own_dly_op_q;
  assign seq_dly_req_rank = store_dly_valid ? store_dly_rank : (own_write && back_rank);
  assign seq_dly_req_group = store_dly_valid ? store_dly_group :
      (own_write ? back_group : PGW_GRP_CA);
  assign seq_dly_req_mask = store_dly_valid ? store_dly_mask :
      (own_write ? back_mask : {PGW_LANES{1'b0}});
  assign seq_dly_req_codes = store_dly_valid ? store_dly_codes :
      (own_write ? back_codes : {PGW_LANE_CODES_W{1'b0}});

  // Step runner
  wire [ST_W-1:0] run_state;
  wire [PGW_STEP_W-1:0] run_step;
  wire [PGW_STEP_W-1:0] run_stat_step;
  wire run_rank;
  wire run_stop;
  wire run_start;
  wire run_abort;
  wire [WHY_W-1:0] run_why;
  wire run_kill;
  wire run_back;
  wire run_list_end;
  wire run_borrow_end;
  wire run_failed;
  wire run_killed;
  wire run_soft;
  wire [PGW_ERR_W-1:0] run_err;
  wire wd_expired;
  wire cmds_clear;
  wire dly_pend;
  wire engines_idle;

  // Accept a request once tracking has given the engines back
  wire start_req = (dfi_init_req || req_pend_q) && !trk_eng;
  wire start_sp = dfi_init_req ? dfi_init_sp : req_pend_sp_q;
  wire [PGW_NUM_STEPS-1:0] en_run = csr_step_en & PGW_STEPS_BUILT;
  // Initialize the devices whatever STEP_EN holds until a device initialization has completed
  // since their last reset
  wire cold_run = need_init_q || (csr_cold_start && en_run[PGW_STEP_DEVINIT]);
  // Hold a restart of a change's run until the operating switch, so that the channel stays at every barrier
  wire restart_now = (restart_q || dfi_init_restart) && !(chg_q && !op_done_q);
  // Before the operating switch a restart stops the training and holds the devices in reset
  wire restart_pre = (restart_q || dfi_init_restart) && chg_q && !op_done_q;
  wire start_untrained = !cold_run && start_sp && !trained_q[1];
  wire pre_op = chg_q && !op_done_q;
  wire want_pre_zero = cold_q && !trained_q[0] && !pre_zero_done_q;
  wire want_borrow = cold_q && en_q[PGW_STEP_CBT] && (!trained_q[1] || retrain_q) && !borrow_done_q;
  wire restart_stop = run_stop || (restart_pre && (state_q == ST_BRANCH) && target_q && !held_q &&
      (want_pre_zero || want_borrow));
  wire prog_idle = !init_busy && cmds_clear;

  // Close refresh at the set point 1 clock from a defaults request on, because
  // no command may go out there with untrained codes
  wire dflt_pend = own_dly_valid_q && (own_dly_op_q == PGW_DLY_DEFAULTS);
  wire restoring = ((state_q == ST_STORE) || (state_q == ST_STORE_DRAIN)) && !store_write_q;
  wire ref_codes_ok = !clk_sp || (keep_sp1_all && !dflt_pend && !restoring);

  // Allow refresh in a warm run outside the operating switch and the reset fallback.
  // The wait for the operating switch keeps CKE high and refreshes, and pulls
  // refresh in once every channel of the change has arrived.
  wire op_program = (state_q == ST_PROG) && (init_prog_q == PGW_PROG_OP_ENTER);
  wire op_arrived = (state_q == ST_OP_ENTER) && !held_q;
  wire ref_shut = op_program || (state_q == ST_OP_CODES) || (state_q == ST_OP_WAIT) ||
      (state_q == ST_FSP_VREF) ||
      (state_q == ST_OP_EXIT) || (state_q == ST_KILL) || (state_q == ST_FALLBACK);
  assign seq_warm = busy_q && !cold_q;
  assign seq_ref_open = seq_warm && !held_q && !ref_shut && ref_codes_ok;
  assign seq_ref_pull = op_arrived && clk_sw_drop;
  assign seq_sw_wait = op_arrived;

  // Choose the next part of the run
  wire branch_go = (state_q == ST_BRANCH) && !restart_stop && !restart_now;
  // Write the stored VREF fields of set point 1 into its FSP copy before any
  // switch into it, when a device init has left that copy at its boot values
  wire branch_vref = pre_op && target_q && !held_q && trained_q[1] && fsp1_boot_q;
  wire branch_zero = pre_op && target_q && !held_q && !branch_vref && want_pre_zero;
  wire branch_borrow = pre_op && target_q && !held_q && !branch_vref && !want_pre_zero &&
      want_borrow;
  wire branch_rest = !pre_op && !held_q && cbt_trained_q;
  // Restore before a retrain when the codes at hand do not fit the set point 1 clock
  wire branch_restore = !pre_op && !held_q && !cbt_trained_q && trained_q[target_q] &&
      (!retrain_q || chg_q || (clk_sp && !keep_sp1_all));
  wire branch_train = !pre_op && !held_q && !cbt_trained_q && !branch_restore;
  wire drain_go = (state_q == ST_STORE_DRAIN) && engines_idle && !store_write_q && !store_stop_q &&
      !run_fail_q;
  wire drain_train = drain_go && train_after_q;
  // Wait out refresh credit before the re-acquire, so that it measures the
  // devices as the controller gets them
  wire reacq_wait = drain_go && !train_after_q && en_q[PGW_STEP_OSC] && !ref_idle;
  wire drain_reacq = drain_go && !train_after_q && en_q[PGW_STEP_OSC] && ref_idle;
  // Hold the devices in reset after a failure that leaves them without codes that decode: before
  // the operating switch, before their device initialization has completed, or at the set point 1
  // clock with no stored set, where the defaults do not decode
  wire fail_hold = (state_q == ST_FAIL) && !restart_now &&
      (pre_op || need_init_q || (clk_sp && !trained_q[sp_q]));
  wire fail_restore = (state_q == ST_FAIL) && !restart_now && !fail_hold && trained_q[sp_q];
  wire end_now = restart_now || ref_idle;

  // Stop the FSP copy step on an abort or its own bound
  wire copy_stop = csr_abort || wd_expired;
  wire zero_here = !clk_sp && !clk_sw_busy;
  wire copy_wait_start = (state_q == ST_PROG) && prog_idle && !init_go_q && (after_q == ST_ZERO_WAIT);
  wire copy_wait_end = (state_q == ST_ZERO_WAIT) && zero_here;
  wire copy_wait_fail = copy_wait_end && zero_stop_q;
  wire copy_write_end = (state_q == ST_FSP_VREF) && !store_busy && engines_idle;
  wire copy_write_fail = copy_write_end && store_stop_q;
  wire copy_fail = copy_wait_fail || copy_write_fail;
  wire copy_soft = (why_q == WHY_SOFT);

  // Set up the step runner
  wire run_clear = ((state_q == ST_BRANCH) && !restart_stop) || drain_train || drain_reacq;
  wire run_load = (state_q == ST_COLD) || (branch_go && (branch_zero || branch_borrow || branch_rest ||
      branch_train)) || drain_train || drain_reacq;
  wire [PGW_STEP_W-1:0] run_load_step = (state_q == ST_COLD) ? PGW_STEP_DEVINIT :
      (drain_reacq ? PGW_STEP_REACQ : (branch_rest ? PGW_STEP_CBT + 1'b1 : PGW_STEP_CBT));
  wire wd_init = (state_q == ST_COLD);
  wire wd_clean = (branch_go && branch_restore) || fail_restore;
  wire wd_off = ((state_q == ST_INIT) && !init_busy) || ((state_q == ST_STORE) &&
      ((!store_write_q && wd_expired) || !store_busy)) || ((state_q == ST_END) && end_now) ||
      (((state_q == ST_ZERO_WAIT) || (state_q == ST_FSP_VREF)) && wd_expired) || copy_wait_end ||
      copy_write_end;
  wire init_drain_end = (state_q == ST_INIT_DRAIN) && cmds_clear && (init_prog_q != PGW_PROG_FALLBACK);
  wire stat_init_ok = init_drain_end && !init_stop_q;
  wire stat_init_fail = init_drain_end && init_stop_q && (why_q != WHY_RESTART);

  assign seq_gate_en = en_q[PGW_STEP_GATE];
  assign seq_init_accept = (state_q == ST_IDLE) && start_req;
  assign seq_busy = busy_q || seq_init_accept;
  assign seq_step_sp = sp_q;
  assign seq_trained = trained_q;
  assign seq_join = (state_q == ST_JOIN);
  assign seq_join_sp = target_q;
  assign seq_join_cold = cold_q;
  assign seq_join_borrow = seq_join && target_q && want_borrow;
  assign seq_sw_op = (state_q == ST_OP_WAIT);
  assign seq_sw_zero = (state_q == ST_ZERO_WAIT) && clk_sp;


  assign seq_held = held_q;

  // Main sequence
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
      after_q <= ST_IDLE;
      sp_q <= 1'b0;
      retrain_q <= 1'b0;
      en_q <= {PGW_NUM_STEPS{1'b0}};
      retry_limit_q <= 4'd0;
      need_init_q <= 1'b1;
      trained_q <= 2'b00;
      busy_q <= 1'b0;
      run_fail_q <= 1'b0;
      req_pend_q <= 1'b0;
      req_pend_sp_q <= 1'b0;
      restart_q <= 1'b0;
      reacq_q <= 1'b0;
      target_q <= 1'b0;
      cold_q <= 1'b0;
      chg_q <= 1'b0;
      pre_zero_q <= 1'b0;
      pre_zero_done_q <= 1'b0;
      borrow_q <= 1'b0;
      borrow_done_q <= 1'b0;
      cbt_trained_q <= 1'b0;
      held_q <= 1'b0;
      fsp1_boot_q <= 1'b1;
      op_done_q <= 1'b0;
      train_after_q <= 1'b0;
      hold_next_q <= 1'b0;
      zero_stop_q <= 1'b0;
      why_q <= WHY_NONE;
      record_we_q <= 1'b0;
      own_dly_valid_q <= 1'b0;
      own_dly_op_q <= PGW_DLY_DEFAULTS;
      init_go_q <= 1'b0;
      init_prog_q <= PGW_PROG_COLD;
      init_stop_q <= 1'b0;
      store_go_write_q <= 1'b0;
      store_go_restore_q <= 1'b0;
      store_write_q <= 1'b0;
      store_stop_q <= 1'b0;
      seq_step <= PGW_STEP_IDLE;
    end else begin
      // Clear the one-clock pulses
      init_go_q <= 1'b0;
      store_go_write_q <= 1'b0;
      store_go_restore_q <= 1'b0;

      // Remember requests that arrive while busy or while tracking drains
      if (state_q != ST_IDLE || trk_eng) begin
        if (dfi_init_req) begin
          req_pend_q <= 1'b1;
          req_pend_sp_q <= dfi_init_sp;
        end
        // A rise after the queued request's fall brings a request of its own
        if (dfi_init_restart) begin
          restart_q  <= 1'b1;
          req_pend_q <= 1'b0;
        end
      end

      // Stop the training when a restart comes before the operating switch
      if (restart_stop) begin
        state_q <= ST_FAIL;
      end else begin
        case (state_q)
          ST_IDLE: begin
            if (start_req) begin
              req_pend_q <= 1'b0;
              restart_q <= 1'b0;
              reacq_q <= 1'b0;
              busy_q <= 1'b1;
              sp_q <= start_sp;
              retrain_q <= csr_retrain;
              en_q <= en_run;
              retry_limit_q <= csr_retry;
              run_fail_q <= 1'b0;
              target_q <= start_sp;
              cold_q <= cold_run;
              chg_q <= 1'b0;
              pre_zero_q <= 1'b0;
              pre_zero_done_q <= 1'b0;
              borrow_q <= 1'b0;
              borrow_done_q <= 1'b0;
              cbt_trained_q <= 1'b0;
              op_done_q <= 1'b0;
              train_after_q <= 1'b0;
              if (start_untrained) begin
                run_fail_q <= 1'b1;
                state_q <= ST_END;
              end else begin
                seq_step <= PGW_STEP_CLK_WAIT;
                state_q  <= ST_JOIN;
              end
            end
          end

          // Wait for the coordinator to start the run
          ST_JOIN: begin
            if (restart_now) begin
              state_q <= ST_END;
            end else if (clk_fail) begin
              run_fail_q <= 1'b1;
              state_q <= ST_END;
            end else if (clk_go) begin
              chg_q <= clk_chg;
              seq_step <= PGW_STEP_IDLE;
              if (clk_chg && cold_q && target_q && clk_sp) begin
                state_q <= ST_ZERO;
              end else if (clk_chg && !target_q && !held_q && !keep_sp1_all) begin
                // Hold the devices in reset instead of writing FSP-OP, because after a
                // stopped restore no command decodes at the set point 1 clock
                hold_next_q <= 1'b1;
                state_q <= ST_HOLD;
              end else if (clk_chg && !target_q) begin
                state_q <= ST_OP_ENTER;
              end else if (cold_q) begin
                state_q <= ST_COLD;
              end else begin
                state_q <= ST_BRANCH;
              end
            end
          end

          // Hold the devices in reset and move the clock to set point 0 for the device init
          ST_ZERO: begin
            zero_stop_q <= 1'b0;
            need_init_q <= 1'b1;
            init_go_q <= 1'b1;
            init_prog_q <= PGW_PROG_HOLD;
            init_stop_q <= 1'b0;
            after_q <= ST_ZERO_WAIT;
            state_q <= ST_PROG;
          end

          // Wait for the set point 0 clock as the first part of the FSP copy step
          // A stop takes effect only once the clock is there, because the channel
          // must stay ready at the barrier through the switch that it asked for.
          ST_ZERO_WAIT: begin
            seq_step <= PGW_STEP_COPY;
            if (zero_here) begin
              seq_step <= PGW_STEP_IDLE;
              if (zero_stop_q) begin
                run_fail_q <= 1'b1;
                state_q <= ST_FAIL;
              end else begin
                state_q <= ST_COLD;
              end
            end else if (!zero_stop_q && copy_stop) begin
              zero_stop_q <= 1'b1;
              why_q <= csr_abort ? WHY_SOFT : WHY_WDOG;
            end
          end

          // Start the device initialization, already stopped by an abort of this clock
          ST_COLD: begin
            held_q <= 1'b0;
            need_init_q <= 1'b1;
            init_go_q <= 1'b1;
            init_prog_q <= PGW_PROG_COLD;
            init_stop_q <= csr_abort;
            why_q <= csr_abort ? WHY_SOFT : WHY_NONE;
            seq_step <= PGW_STEP_DEVINIT;
            state_q <= ST_INIT;
          end

          // Run a short command program, then continue
          // The hold starts once its RST_LO has gone out, which waits while the
          // controller holds the initialization start
          ST_PROG: begin
            if (prog_idle && !init_go_q) begin
              if (init_prog_q == PGW_PROG_HOLD) held_q <= 1'b1;
              state_q <= after_q;
            end
          end

          // Write FSP-OP and FSP-WR and drop CKE for the operating switch, once
          // every channel has arrived and refresh is pulled in
          ST_OP_ENTER: begin
            if (held_q) begin
              state_q <= ST_OP_WAIT;
            end else if (clk_sw_drop && ref_pulled) begin
              init_go_q <= 1'b1;
              init_prog_q <= PGW_PROG_OP_ENTER;
              init_stop_q <= 1'b0;
              after_q <= ST_OP_CODES;
              state_q <= ST_PROG;
            end
          end

          // Write the stored VREF fields into FSP copy 1, stopping at a rank boundary
          ST_FSP_VREF: begin
            if (copy_write_end) begin
              seq_step <= PGW_STEP_IDLE;
              if (store_stop_q) begin
                run_fail_q <= 1'b1;
                state_q <= ST_FAIL;
              end else begin
                fsp1_boot_q <= 1'b0;
                state_q <= ST_BRANCH;
              end
            end else if (!store_stop_q && copy_stop) begin
              store_stop_q <= 1'b1;
              why_q <= csr_abort ? WHY_SOFT : WHY_WDOG;
            end
          end

          // Put the codes of the target back while CKE is low
          ST_OP_CODES: begin
            if (back_done) begin
              state_q <= ST_OP_WAIT;
            end else if (back_req) begin
              own_dly_valid_q <= 1'b1;
              own_dly_op_q <= back_op;
              after_q <= ST_OP_CODES;
              state_q <= ST_DLY;
            end
          end

          ST_OP_WAIT: begin
            seq_step <= PGW_STEP_CLK_WAIT;
            if (clk_op_done && !clk_sw_busy) begin
              seq_step <= PGW_STEP_IDLE;
              state_q  <= ST_OP_EXIT;
            end
          end

          // Raise CKE at the new clock
          ST_OP_EXIT: begin
            op_done_q <= 1'b1;
            if (target_q) fsp1_boot_q <= 1'b0;
            sp_q <= target_q;
            after_q <= (cold_q && !target_q) ? ST_COLD : ST_BRANCH;
            if (held_q) begin
              state_q <= (cold_q && !target_q) ? ST_COLD : ST_BRANCH;
            end else begin
              init_go_q <= 1'b1;
              init_prog_q <= PGW_PROG_OP_EXIT;
              init_stop_q <= 1'b0;
              state_q <= ST_PROG;
            end
          end

          // Drive the devices into reset and keep them there
          ST_HOLD: begin
            need_init_q <= 1'b1;
            init_go_q <= 1'b1;
            init_prog_q <= PGW_PROG_HOLD;
            init_stop_q <= 1'b0;
            after_q <= hold_next_q ? ST_BRANCH : ST_END;
            state_q <= ST_PROG;
          end

          // Device initialization, or the reset fallback without a watchdog
          ST_INIT: begin
            if (init_prog_q == PGW_PROG_COLD && !init_stop_q) begin
              if (restart_now) begin
                init_stop_q <= 1'b1;
                why_q <= WHY_RESTART;
              end else if (csr_abort) begin
                init_stop_q <= 1'b1;
                why_q <= WHY_SOFT;
              end else if (wd_expired) begin
                init_stop_q <= 1'b1;
                why_q <= WHY_WDOG;
              end
            end
            if (!init_busy) state_q <= ST_INIT_DRAIN;
          end

          ST_INIT_DRAIN: begin
            if (cmds_clear) begin
              if (init_prog_q == PGW_PROG_FALLBACK) begin
                trained_q <= 2'b00;
                need_init_q <= 1'b0;
                held_q <= 1'b0;
                fsp1_boot_q <= 1'b1;
                own_dly_valid_q <= 1'b1;
                own_dly_op_q <= PGW_DLY_DEFAULTS;
                after_q <= ST_END;
                state_q <= ST_DLY;
              end else if (!init_stop_q) begin
                need_init_q <= 1'b0;
                held_q <= 1'b0;
                fsp1_boot_q <= 1'b1;
                seq_step <= PGW_STEP_IDLE;
                own_dly_valid_q <= 1'b1;
                own_dly_op_q <= PGW_DLY_DEFAULTS;
                after_q <= ST_BRANCH;
                state_q <= ST_DLY;
              end else if (why_q == WHY_RESTART) begin
                seq_step <= PGW_STEP_IDLE;
                state_q  <= ST_END;
              end else begin
                seq_step <= PGW_STEP_IDLE;
                run_fail_q <= 1'b1;
                state_q <= ST_FAIL;
              end
            end
          end

          // One request to the delay registers, then continue
          ST_DLY: begin
            if (own_dly_valid_q && dly_req_ready) own_dly_valid_q <= 1'b0;
            if (!own_dly_valid_q && !dly_pend) state_q <= after_q;
          end

          // Choose the next part of the run
          ST_BRANCH: begin
            if (restart_now) begin
              state_q <= ST_END;
            end else if (branch_vref) begin
              sp_q <= 1'b1;
              seq_step <= PGW_STEP_COPY;
              why_q <= WHY_NONE;
              store_go_write_q <= 1'b1;
              store_go_restore_q <= 1'b1;
              store_stop_q <= 1'b0;
              state_q <= ST_FSP_VREF;
            end else if (pre_op && target_q && !held_q && want_pre_zero) begin
              // Train set point 0 first in a cold start that names set point 1
              sp_q <= 1'b0;
              pre_zero_q <= 1'b1;
              pre_zero_done_q <= 1'b1;
              state_q <= ST_STEP_NEXT;
            end else if (pre_op && target_q && !held_q && want_borrow) begin
              sp_q <= 1'b1;
              borrow_q <= 1'b1;
              borrow_done_q <= 1'b1;
              state_q <= ST_STEP_OWN;
            end else if (pre_op) begin
              state_q <= ST_OP_ENTER;
            end else if (held_q) begin
              run_fail_q <= 1'b1;
              state_q <= ST_END;
            end else if (cbt_trained_q) begin
              sp_q <= target_q;
              state_q <= ST_STEP_NEXT;
            end else if (branch_restore) begin
              // A change, or a retrain at the set point 1 clock whose codes are not
              // all trained there, restores the codes before it retrains
              sp_q <= target_q;
              train_after_q <= retrain_q;
              store_go_restore_q <= 1'b1;
              store_write_q <= 1'b0;
              store_stop_q <= 1'b0;
              seq_step <= PGW_STEP_RESTORE;
              state_q <= ST_STORE;
            end else begin
              sp_q <= target_q;
              state_q <= ST_STEP_NEXT;
            end
          end

          // Follow the step runner
          ST_STEP_NEXT, ST_STEP_OWN, ST_STEP_RUN, ST_STEP_CLEAN, ST_STEP_RET, ST_KILL: begin
            state_q <= run_state;
            if (run_start) begin
              seq_step <= run_step;
              why_q <= WHY_NONE;
            end
            if (run_abort) begin
              seq_step <= PGW_STEP_CLEANUP;
              why_q <= run_why;
            end
            if (run_back) seq_step <= PGW_STEP_IDLE;
            if (run_borrow_end) begin
              borrow_q <= 1'b0;
              cbt_trained_q <= 1'b1;
            end

            // Write the result set after the last step
            if (run_list_end) begin
              store_go_write_q <= 1'b1;
              store_write_q <= 1'b1;
              store_stop_q <= 1'b0;
            end

            // Fail the run on a failed or killed step
            if (run_failed || run_kill) run_fail_q <= 1'b1;
            if (run_failed) borrow_q <= 1'b0;

            // Restore the snapshot once the killed step unit has drained
            if (run_killed) begin
              own_dly_valid_q <= 1'b1;
              own_dly_op_q <= PGW_DLY_RESTORE;
              after_q <= ST_FALLBACK;
            end
          end

          // Initialize the devices again only at set point 0 outside a change
          ST_FALLBACK: begin
            borrow_q <= 1'b0;
            if (chg_q || clk_sp) begin
              trained_q <= 2'b00;
              hold_next_q <= pre_op;
              state_q <= ST_HOLD;
              // Take the defaults before the operating switch, as any failure there does
              if (pre_op) begin
                own_dly_valid_q <= 1'b1;
                own_dly_op_q <= PGW_DLY_DEFAULTS;
                after_q <= ST_HOLD;
                state_q <= ST_DLY;
              end
            end else begin
              held_q <= 1'b0;
              need_init_q <= 1'b1;
              init_go_q <= 1'b1;
              init_prog_q <= PGW_PROG_FALLBACK;
              init_stop_q <= 1'b0;
              state_q <= ST_INIT;
            end
          end

          // Write the result set or restore the stored one
          ST_STORE: begin
            if (!store_write_q && wd_expired) store_stop_q <= 1'b1;
            if (!store_busy) state_q <= ST_STORE_DRAIN;
          end

          ST_STORE_DRAIN: begin
            if (engines_idle && !reacq_wait) begin
              seq_step <= PGW_STEP_IDLE;
              if (store_write_q) begin
                trained_q[sp_q] <= 1'b1;
                pre_zero_q <= 1'b0;
                state_q <= pre_zero_q ? ST_BRANCH : ST_END;
              end else if (store_stop_q) begin
                run_fail_q <= 1'b1;
                own_dly_valid_q <= 1'b1;
                own_dly_op_q <= PGW_DLY_DEFAULTS;
                after_q <= ST_END;
                state_q <= ST_DLY;
              end else if (drain_train) begin
                train_after_q <= 1'b0;
                state_q <= ST_STEP_NEXT;
              end else if (drain_reacq) begin
                reacq_q <= 1'b1;
                state_q <= ST_STEP_OWN;
              end else begin
                state_q <= ST_END;
              end
            end
          end

          // Fall back to the stored set or to the defaults
          ST_FAIL: begin
            if (restart_now) begin
              state_q <= ST_END;
            end else if (fail_hold) begin
              // Keep the devices in reset, and meet the operating switch when it is still ahead
              pre_zero_q <= 1'b0;
              hold_next_q <= pre_op;
              own_dly_valid_q <= 1'b1;
              own_dly_op_q <= PGW_DLY_DEFAULTS;
              after_q <= ST_HOLD;
              state_q <= ST_DLY;
            end else if (trained_q[sp_q]) begin
              store_go_restore_q <= 1'b1;
              store_write_q <= 1'b0;
              store_stop_q <= 1'b0;
              seq_step <= PGW_STEP_RESTORE;
              state_q <= ST_STORE;
            end else begin
              own_dly_valid_q <= 1'b1;
              own_dly_op_q <= PGW_DLY_DEFAULTS;
              after_q <= ST_END;
              state_q <= ST_DLY;
            end
          end

          // Complete the run once every rank is back at zero, or wait for the restarted request
          ST_END:
          if (end_now) begin
            busy_q   <= 1'b0;
            seq_step <= PGW_STEP_IDLE;
            state_q  <= ST_IDLE;
            if (restart_now) restart_q <= 1'b0;
          end

          default: state_q <= ST_IDLE;
        endcase
      end

      // Keep the record of each rank's last successful training
      record_we_q <= step_done && step_ok && (state_q == ST_STEP_RUN) && (run_step == PGW_STEP_CBT);
    end
  end

  // Keep the codes of a borrowed step and track the trained-code flags
  wire keep_we = step_done && step_ok && (state_q == ST_STEP_RUN) && borrow_q;
  wire defaults_fire = own_dly_valid_q && dly_req_ready && (own_dly_op_q == PGW_DLY_DEFAULTS);
  wire back_apply_fire = own_dly_valid_q && dly_req_ready && (own_dly_op_q == PGW_DLY_APPLY);

  pgw_seq_run #(
      .NUM_RANK(NUM_RANK)
  ) u_run (
      .clk(clk),
      .rst_n(rst_n),
      .seq_state(state_q),
      .seq_why(why_q),
      .run_clear(run_clear),
      .run_load(run_load),
      .run_load_step(run_load_step),
      .run_en(en_q),
      .run_retry_limit(retry_limit_q),
      .run_reacq(reacq_q),
      .run_far(trk_reacq_far),
      .run_borrow(borrow_q),
      .restart_now(restart_now),
      .restart_pre(restart_pre),
      .csr_abort(csr_abort),
      .csr_wdog(csr_wdog),
      .wd_init(wd_init),
      .wd_clean(wd_clean),
      .wd_copy(copy_wait_start || (branch_go && branch_vref)),
      .wd_off(wd_off),
      .stat_clear(seq_init_accept),
      .stat_en(en_run),
      .stat_init_ok(stat_init_ok),
      .stat_init_fail(stat_init_fail),
      .seq_cmd_valid(seq_cmd_valid),
      .cmd_ready(cmd_ready),
      .rsp_valid(rsp_valid),
      .seq_dly_req_valid(seq_dly_req_valid),
      .dly_req_ready(dly_req_ready),
      .dly_rsp_valid(dly_rsp_valid),
      .dfi_cmd_idle(dfi_cmd_idle),
      .seq_owner(seq_owner),
      .seq_step_start(seq_step_start),
      .seq_step_id(seq_step_id),
      .seq_step_rank(seq_step_rank),
      .seq_step_abort(seq_step_abort),
      .seq_step_kill(seq_step_kill),
      .step_busy(step_busy),
      .step_done(step_done),
      .step_ok(step_ok),
      .step_err(step_err),
      .cbt_retry(cbt_retry),
      .cbt_sw_wait(cbt_sw_wait),
      .seq_retries(seq_retries),
      .seq_step_status(seq_step_status),
      .run_state(run_state),
      .run_step(run_step),
      .run_stat_step(run_stat_step),
      .run_rank(run_rank),
      .run_stop(run_stop),
      .run_start(run_start),
      .run_abort(run_abort),
      .run_why(run_why),
      .run_kill(run_kill),
      .run_back(run_back),
      .run_list_end(run_list_end),
      .run_borrow_end(run_borrow_end),
      .run_failed(run_failed),
      .run_killed(run_killed),
      .run_soft(run_soft),
      .run_err(run_err),
      .wd_expired(wd_expired),
      .cmds_clear(cmds_clear),
      .dly_pend(dly_pend),
      .engines_idle(engines_idle)
  );

  pgw_seq_keep #(
      .NUM_RANK(NUM_RANK)
  ) u_keep (
      .clk(clk),
      .rst_n(rst_n),
      .keep_we(keep_we),
      .keep_rank(run_rank),
      .cbt_final_codes(cbt_final_codes),
      .back_enter((state_q == ST_OP_ENTER) && !held_q),
      .back_step(state_q == ST_OP_CODES),
      .back_target(target_q),
      .back_cbt(cbt_trained_q),
      .back_skip(target_q && !cbt_trained_q && trained_q[1]),
      .back_req(back_req),
      .back_op(back_op),
      .back_done(back_done),
      .back_rank(back_rank),
      .back_codes(back_codes),
      .back_mask(back_mask),
      .back_group(back_group),
      .flag_defaults(defaults_fire),
      .flag_restore(store_go_restore_q && !store_go_write_q),
      .flag_record(record_we_q && !borrow_q),
      .flag_apply(back_apply_fire),
      .flag_rank(run_rank),
      .flag_sp(sp_q),
      .seq_ca_trained(seq_ca_trained),
      .keep_sp1_all(keep_sp1_all)
  );

  pgw_seq_stat u_stat (
      .clk(clk),
      .rst_n(rst_n),
      .seq_state(state_q),
      .seq_why(why_q),
      .stat_busy(busy_q),
      .stat_start(seq_init_accept),
      .stat_start_sp(start_sp),
      .stat_untrained(start_untrained),
      .stat_init_fail(stat_init_fail),
      .stat_run_fail(run_fail_q),
      .stat_pre_op(pre_op),
      .stat_hold(fail_hold),
      .stat_held(held_q),
      .stat_chg(chg_q),
      .stat_store_write(store_write_q),
      .stat_store_stop(store_stop_q),
      .stat_copy_fail(copy_fail),
      .stat_copy_soft(copy_soft),
      .restart_stop(restart_stop),
      .restart_now(restart_now),
      .end_now(end_now),
      .engines_idle(engines_idle),
      .run_failed(run_failed),
      .run_kill(run_kill),
      .run_soft(run_soft),
      .run_err(run_err),
      .run_stat_step(run_stat_step),
      .clk_sp(clk_sp),
      .clk_fail(clk_fail),
      .seq_init_done(seq_init_done),
      .seq_done(seq_done),
      .seq_failed(seq_failed),
      .seq_aborted(seq_aborted),
      .seq_err(seq_err),
      .seq_fail_step(seq_fail_step),
      .seq_sp(seq_sp),
      .seq_time(seq_time),
      .seq_evt_done(seq_evt_done),
      .seq_evt_fail(seq_evt_fail)
  );

  pgw_seq_init #(
      .NUM_RANK(NUM_RANK)
  ) u_init (
      .clk(clk),
      .rst_n(rst_n),
      .csr_table(csr_table),
      .init_go(init_go_q),
      .init_prog(init_prog_q),
      .init_sp(target_q),
      .init_clk_sp(clk_sp),
      .init_stop(init_stop_q),
      .init_busy(init_busy),
      .init_cmd_valid(init_cmd_valid),
      .cmd_ready(cmd_ready),
      .init_cmd_op(init_cmd_op),
      .init_cmd_rank(init_cmd_rank),
      .init_cmd_addr(init_cmd_addr),
      .init_cmd_data(init_cmd_data),
      .init_cmd_wait_idx(init_cmd_wait_idx)
  );

  pgw_seq_res #(
      .NUM_RANK(NUM_RANK)
  ) u_res (
      .clk(clk),
      .rst_n(rst_n),
      .csr_table(csr_table),
      .store_go_write(store_go_write_q),
      .store_go_restore(store_go_restore_q),
      .store_sp(sp_q),
      .store_stop(store_stop_q),
      .record_we(record_we_q),
      .record_rank(run_rank),
      .record_data(cbt_record),
      .store_busy(store_busy),
      .store_cmd_valid(store_cmd_valid),
      .cmd_ready(cmd_ready),
      .store_cmd_op(store_cmd_op),
      .store_cmd_rank(store_cmd_rank),
      .store_cmd_addr(store_cmd_addr),
      .store_cmd_data(store_cmd_data),
      .store_commit_ca(seq_commit_ca),
      .store_commit_dq(seq_commit_dq),
      .store_commit_rank(seq_commit_rank),
      .store_commit_code(seq_commit_code),
      .store_dly_valid(store_dly_valid),
      .dly_req_ready(dly_req_ready),
      .store_dly_op(store_dly_op),
      .store_dly_rank(store_dly_rank),
      .store_dly_group(store_dly_group),
      .store_dly_mask(store_dly_mask),
      .store_dly_codes(store_dly_codes),
      .dly_rsp_valid(dly_rsp_valid),
      .seq_dly_rd_rank(seq_dly_rd_rank),
      .seq_dly_rd_slot(seq_dly_rd_slot),
      .dly_rd_data(dly_rd_data),
      .seq_res_valid(seq_res_valid),
      .res_ready(res_ready),
      .seq_res_we(seq_res_we),
      .seq_res_addr(seq_res_addr),
      .seq_res_wdata(seq_res_wdata),
      .res_rvalid(res_rvalid),
      .res_rdata(res_rdata)
  );

endmodule
