// Sequencer step order

module pgw_seq_ctl (
    clk,
    rst_n,
    csr_step_en,
    csr_retry,
    csr_cold_start,
    csr_retrain,
    csr_abort,
    dfi_init_req,
    dfi_init_sp,
    dfi_init_restart,
    seq_init_accept,
    seq_busy,
    seq_step,
    seq_step_sp,
    seq_trained,
    seq_gate_en,
    trk_eng,
    step_done,
    step_ok,
    dly_req_ready,
    seq_state,
    seq_why,
    run_en,
    run_retry_limit,
    run_reacq,
    run_borrow,
    run_clear,
    run_load,
    run_load_step,
    restart_now,
    restart_pre,
    restart_stop,
    end_now,
    wd_init,
    wd_clean,
    wd_copy,
    wd_off,
    en_run,
    stat_init_ok,
    stat_init_fail,
    run_state,
    run_step,
    run_stop,
    run_start,
    run_abort,
    run_why,
    run_kill,
    run_back,
    run_list_end,
    run_borrow_end,
    run_failed,
    run_killed,
    wd_expired,
    cmds_clear,
    dly_pend,
    engines_idle,
    start_sp,
    start_untrained,
    pre_op,
    fail_hold,
    copy_fail,
    copy_soft,
    stat_busy,
    stat_run_fail,
    stat_chg,
    store_write,
    store_stop,
    init_go,
    init_prog,
    init_stop,
    init_busy,
    store_go_write,
    store_go_restore,
    record_we,
    store_busy,
    own_dly_valid,
    own_dly_op,
    keep_we,
    back_enter,
    back_step,
    back_cbt,
    back_skip,
    back_req,
    back_op,
    back_done,
    defaults_fire,
    back_apply_fire,
    restore_hold,
    flag_record,
    keep_sp1_all,
    clk_sp,
    clk_sw_busy,
    clk_go,
    clk_fail,
    clk_chg,
    clk_op_done,
    clk_sw_drop,
    seq_join,
    seq_join_sp,
    seq_join_cold,
    seq_join_borrow,
    seq_sw_op,
    seq_sw_zero,
    seq_sw_wait,
    seq_held,
    seq_warm,
    seq_ref_open,
    seq_ref_pull,
    ref_idle,
    ref_busy,
    ref_pulled
);

  `include "pgw_defs.vh"
  `include "pgw_table.vh"
  `include "pgw_seq_states.vh"

  input wire clk;
  input wire rst_n;

  // Configuration
  input wire [PGW_NUM_STEPS-1:0] csr_step_en;
  input wire [3:0] csr_retry;
  input wire csr_cold_start;
  input wire csr_retrain;
  input wire csr_abort;

  // Initialization handshake and status
  input wire dfi_init_req;
  input wire dfi_init_sp;
  input wire dfi_init_restart;
  output wire seq_init_accept;
  output wire seq_busy;
  output reg [PGW_STEP_W-1:0] seq_step;
  output wire seq_step_sp;
  output wire [1:0] seq_trained;
  output wire seq_gate_en;
  input wire trk_eng;
  input wire step_done;
  input wire step_ok;
  input wire dly_req_ready;

  // Step runner control
  output wire [ST_W-1:0] seq_state;
  output wire [WHY_W-1:0] seq_why;
  output wire [PGW_NUM_STEPS-1:0] run_en;
  output wire [3:0] run_retry_limit;
  output wire run_reacq;
  output wire run_borrow;
  output wire run_clear;
  output wire run_load;
  output wire [PGW_STEP_W-1:0] run_load_step;
  output wire restart_now;
  output wire restart_pre;
  output wire restart_stop;
  output wire end_now;
  output wire wd_init;
  output wire wd_clean;
  output wire wd_copy;
  output wire wd_off;
  output wire [PGW_NUM_STEPS-1:0] en_run;
  output wire stat_init_ok;
  output wire stat_init_fail;

  // Step runner state
  input wire [ST_W-1:0] run_state;
  input wire [PGW_STEP_W-1:0] run_step;
  input wire run_stop;
  input wire run_start;
  input wire run_abort;
  input wire [WHY_W-1:0] run_why;
  input wire run_kill;
  input wire run_back;
  input wire run_list_end;
  input wire run_borrow_end;
  input wire run_failed;
  input wire run_killed;
  input wire wd_expired;
  input wire cmds_clear;
  input wire dly_pend;
  input wire engines_idle;

  // Run status
  output wire start_sp;
  output wire start_untrained;
  output wire pre_op;
  output wire fail_hold;
  output wire copy_fail;
  output wire copy_soft;
  output wire stat_busy;
  output wire stat_run_fail;
  output wire stat_chg;
  output wire store_write;
  output wire store_stop;

  // Command programs and result store
  output wire init_go;
  output wire [PGW_PROG_W-1:0] init_prog;
  output wire init_stop;
  input wire init_busy;
  output wire store_go_write;
  output wire store_go_restore;
  output wire record_we;
  input wire store_busy;

  // Own delay register request
  output wire own_dly_valid;
  output wire [PGW_DLY_OP_W-1:0] own_dly_op;

  // Code keeper
  output wire keep_we;
  output wire back_enter;
  output wire back_step;
  output wire back_cbt;
  output wire back_skip;
  input wire back_req;
  input wire [PGW_DLY_OP_W-1:0] back_op;
  input wire back_done;
  output wire defaults_fire;
  output wire back_apply_fire;
  output wire restore_hold;
  output wire flag_record;
  input wire keep_sp1_all;

  // Set-point coordinator
  input wire clk_sp;
  input wire clk_sw_busy;
  input wire clk_go;
  input wire clk_fail;
  input wire clk_chg;
  input wire clk_op_done;
  input wire clk_sw_drop;
  output wire seq_join;
  output wire seq_join_sp;
  output wire seq_join_cold;
  output wire seq_join_borrow;
  output wire seq_sw_op;
  output wire seq_sw_zero;
  output wire seq_sw_wait;

  // The devices are held in reset until the next cold start
  output wire seq_held;

  // Refresh in a warm run
  output wire seq_warm;
  output wire seq_ref_open;
  output wire seq_ref_pull;
  input wire ref_idle;
  input wire ref_busy;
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
  reg copy_wait_load_q;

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

  // Accept a request once tracking has given the engines back
  wire start_req = (dfi_init_req || req_pend_q) && !trk_eng;
  assign start_sp = dfi_init_req ? dfi_init_sp : req_pend_sp_q;
  assign en_run   = csr_step_en & PGW_STEPS_BUILT;
  // Initialize the devices whatever STEP_EN holds until a device initialization has completed
  // since their last reset
  wire cold_run = need_init_q || (csr_cold_start && en_run[PGW_STEP_DEVINIT]);
  // Hold a restart of a change's run until the operating switch, so that the channel stays at every barrier
  assign restart_now = (restart_q || dfi_init_restart) && !(chg_q && !op_done_q);
  // Before the operating switch a restart stops the training and holds the devices in reset
  assign restart_pre = (restart_q || dfi_init_restart) && chg_q && !op_done_q;
  assign start_untrained = !cold_run && start_sp && !trained_q[1];
  assign pre_op = chg_q && !op_done_q;
  wire want_pre_zero = cold_q && !trained_q[0] && !pre_zero_done_q;
  wire want_borrow = cold_q && en_q[PGW_STEP_CBT] && (!trained_q[1] || retrain_q) && !borrow_done_q;
  assign restart_stop = run_stop || (restart_pre && (state_q == ST_BRANCH) && target_q && !held_q &&
      (want_pre_zero || want_borrow));
  wire prog_idle = !init_busy && cmds_clear;

  // Close refresh at the set point 1 clock from a defaults request on, because
  // no command may go out there with untrained codes
  wire dflt_pend = own_dly_valid_q && (own_dly_op_q == PGW_DLY_DEFAULTS);
  wire ref_codes_ok = !clk_sp || (keep_sp1_all && !dflt_pend);

  // Close refresh once a restore at the set point 1 clock is stopped, and take
  // the defaults only after the refresh unit's last command has gone out, so
  // that none of its commands meets the default codes there
  wire restore_stopped = ((state_q == ST_STORE) || (state_q == ST_STORE_DRAIN)) && !store_write_q &&
      store_stop_q;
  wire stop_ref_wait = restore_stopped && clk_sp && ref_busy;

  // Allow refresh in a warm run outside the operating switch and the reset fallback.
  // The wait for the operating switch keeps CKE high and refreshes, and pulls
  // refresh in once every channel of the change has arrived.
  wire op_program = (state_q == ST_PROG) && (init_prog_q == PGW_PROG_OP_ENTER);
  wire op_arrived = (state_q == ST_OP_ENTER) && !held_q;
  wire ref_shut = op_program || (state_q == ST_OP_CODES) || (state_q == ST_OP_WAIT) ||
      (state_q == ST_FSP_VREF) ||
      (state_q == ST_OP_EXIT) || (state_q == ST_KILL) || (state_q == ST_FALLBACK) ||
      (restore_stopped && clk_sp);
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
  assign fail_hold = (state_q == ST_FAIL) && !restart_now &&
      (pre_op || need_init_q || (clk_sp && !trained_q[sp_q]));
  wire fail_restore = (state_q == ST_FAIL) && !restart_now && !fail_hold && trained_q[sp_q];
  // Stop a restore on an abort or its own bound while CH_STATE shows the restore
  wire restore_stop = ((state_q == ST_STORE) || (state_q == ST_STORE_DRAIN)) && !store_write_q &&
      !store_stop_q && (csr_abort || wd_expired);
  assign restore_hold = (state_q == ST_STORE_DRAIN) && engines_idle && !store_write_q &&
      store_stop_q && clk_sp && !ref_busy;
  assign end_now = restart_now || ref_idle;

  // Stop the FSP copy step on an abort or its own bound
  wire copy_stop = csr_abort || wd_expired;
  wire zero_here = !clk_sp && !clk_sw_busy;
  wire copy_wait_start = (state_q == ST_PROG) && prog_idle && !init_go_q && (after_q == ST_ZERO_WAIT);
  wire copy_wait_end = (state_q == ST_ZERO_WAIT) && zero_here;
  wire copy_wait_fail = copy_wait_end && zero_stop_q;
  wire copy_write_end = (state_q == ST_FSP_VREF) && !store_busy && engines_idle;
  wire copy_write_fail = copy_write_end && store_stop_q;
  assign copy_fail = copy_wait_fail || copy_write_fail;
  assign copy_soft = (why_q == WHY_SOFT);

  // Set up the step runner
  assign run_clear = ((state_q == ST_BRANCH) && !restart_stop) || drain_train || drain_reacq;
  assign run_load = (state_q == ST_COLD) || (branch_go && (branch_zero || branch_borrow || branch_rest ||
      branch_train)) || drain_train || drain_reacq;
  assign run_load_step = (state_q == ST_COLD) ? PGW_STEP_DEVINIT :
      (drain_reacq ? PGW_STEP_REACQ : (branch_rest ? PGW_STEP_CBT + 1'b1 : PGW_STEP_CBT));
  assign wd_init = (state_q == ST_COLD);
  assign wd_clean = (branch_go && branch_restore) || fail_restore;
  assign wd_off = ((state_q == ST_INIT) && !init_busy) || ((state_q == ST_STORE) &&
      ((!store_write_q && wd_expired) || !store_busy)) || ((state_q == ST_END) && end_now) ||
      (((state_q == ST_ZERO_WAIT) || (state_q == ST_FSP_VREF)) && wd_expired) || copy_wait_end ||
      copy_write_end;
  wire init_drain_end = (state_q == ST_INIT_DRAIN) && cmds_clear && (init_prog_q != PGW_PROG_FALLBACK);
  assign stat_init_ok = init_drain_end && !init_stop_q;
  assign stat_init_fail = init_drain_end && init_stop_q && (why_q != WHY_RESTART);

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
      copy_wait_load_q <= 1'b0;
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

      // Delay the load of the wait's bound by a clock
      copy_wait_load_q <= copy_wait_start;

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
          // Its program waits for the defaults, because only the defaults are sure
          // to decode at the set point 0 clock once the devices leave reset.
          ST_COLD: begin
            held_q <= 1'b0;
            need_init_q <= 1'b1;
            init_prog_q <= PGW_PROG_COLD;
            init_stop_q <= csr_abort;
            why_q <= csr_abort ? WHY_SOFT : WHY_NONE;
            seq_step <= PGW_STEP_DEVINIT;
            own_dly_valid_q <= 1'b1;
            own_dly_op_q <= PGW_DLY_DEFAULTS;
            state_q <= ST_INIT_DFLT;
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
          ST_INIT_DFLT, ST_INIT: begin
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

            // Start the program once the defaults are in
            if (state_q == ST_INIT_DFLT) begin
              if (own_dly_valid_q && dly_req_ready) own_dly_valid_q <= 1'b0;
              if (!own_dly_valid_q && !dly_pend) begin
                init_go_q <= 1'b1;
                state_q   <= ST_INIT;
              end
            end else if (!init_busy) begin
              state_q <= ST_INIT_DRAIN;
            end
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
              init_prog_q <= PGW_PROG_FALLBACK;
              init_stop_q <= 1'b0;
              own_dly_valid_q <= 1'b1;
              own_dly_op_q <= PGW_DLY_DEFAULTS;
              state_q <= ST_INIT_DFLT;
            end
          end

          // Write the result set or restore the stored one
          ST_STORE: begin
            if (restore_stop) begin
              store_stop_q <= 1'b1;
              why_q <= csr_abort ? WHY_SOFT : WHY_WDOG;
            end
            if (!store_busy) state_q <= ST_STORE_DRAIN;
          end

          ST_STORE_DRAIN: begin
            if (restore_stop) begin
              store_stop_q <= 1'b1;
              why_q <= csr_abort ? WHY_SOFT : WHY_WDOG;
            end
            if (engines_idle && !reacq_wait && !stop_ref_wait) begin
              seq_step <= PGW_STEP_IDLE;
              if (store_write_q) begin
                trained_q[sp_q] <= 1'b1;
                pre_zero_q <= 1'b0;
                state_q <= pre_zero_q ? ST_BRANCH : ST_END;
              end else if (store_stop_q) begin
                // Hold the devices in reset after the defaults at the set point 1
                // clock, because no command decodes there with the defaults
                run_fail_q <= 1'b1;
                hold_next_q <= 1'b0;
                own_dly_valid_q <= 1'b1;
                own_dly_op_q <= PGW_DLY_DEFAULTS;
                after_q <= clk_sp ? ST_HOLD : ST_END;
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
  assign keep_we = step_done && step_ok && (state_q == ST_STEP_RUN) && borrow_q;
  assign defaults_fire = own_dly_valid_q && dly_req_ready && (own_dly_op_q == PGW_DLY_DEFAULTS);
  assign back_apply_fire = own_dly_valid_q && dly_req_ready && (own_dly_op_q == PGW_DLY_APPLY);

  // Drive the units from the step order
  assign seq_state = state_q;
  assign seq_why = why_q;
  assign run_en = en_q;
  assign run_retry_limit = retry_limit_q;
  assign run_reacq = reacq_q;
  assign run_borrow = borrow_q;
  // Load the bound of the wait in its second clock, the first in which STEP
  // shows the copy step, so that both parts count from their own STEP
  assign wd_copy = copy_wait_load_q || (branch_go && branch_vref);
  assign stat_busy = busy_q;
  assign stat_run_fail = run_fail_q;
  assign stat_chg = chg_q;
  assign store_write = store_write_q;
  assign store_stop = store_stop_q;
  assign init_go = init_go_q;
  assign init_prog = init_prog_q;
  assign init_stop = init_stop_q;
  assign store_go_write = store_go_write_q;
  assign store_go_restore = store_go_restore_q;
  assign record_we = record_we_q;
  assign own_dly_valid = own_dly_valid_q;
  assign own_dly_op = own_dly_op_q;
  assign back_enter = (state_q == ST_OP_ENTER) && !held_q;
  assign back_step = (state_q == ST_OP_CODES);
  assign back_cbt = cbt_trained_q;
  assign back_skip = target_q && !cbt_trained_q && trained_q[1];
  assign flag_record = record_we_q && !borrow_q;

endmodule
