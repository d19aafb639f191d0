// Command bus training mode control

module pgw_cbt_mode (
    clk,
    rst_n,
    seq_step_start,
    seq_step_id,
    seq_step_abort,
    seq_step_kill,
    clk_sp,
    ref_due,
    ref_urgent,
    cfg_borrowed,
    cfg_home_sp,
    cfg_target_sp,
    cfg_fsp_apart,
    cfg_saved_vref,
    cfg_vref_boot,
    cfg_retry_limit,
    issue_cmd_idle,
    issue_dly_idle,
    issue_entered,
    issue_cke_low,
    issue_vref_dirty,
    sweep_busy,
    sweep_done,
    sweep_err,
    sweep_vload_req,
    sweep_vload_code,
    sweep_vload_pick,
    sweep_prime_done,
    sweep_prb_ready,
    sweep_eye_req,
    prb_req_valid,
    eye_done,
    mode_start,
    mode_kill,
    mode_abort,
    mode_stop,
    mode_state,
    mode_act,
    mode_cleanup,
    mode_leave,
    mode_rearm,
    mode_vref_long,
    mode_vref_value,
    mode_load_pick,
    mode_level,
    mode_sweep_start,
    mode_vload_done,
    mode_prime,
    mode_prb_block,
    mode_sw_want,
    mode_retry,
    mode_done,
    mode_ok,
    mode_err
);

  parameter integer NUM_RANK = 2;

  `include "pgw_defs.vh"
  `include "pgw_cbt.vh"

  localparam [0:0] HAS_OTHER_RANK = (NUM_RANK > 1) ? 1'b1 : 1'b0;

  input wire clk;
  input wire rst_n;

  // Step control
  input wire seq_step_start;
  input wire [PGW_STEP_W-1:0] seq_step_id;
  input wire seq_step_abort;
  input wire seq_step_kill;
  input wire clk_sp;
  input wire ref_due;
  input wire ref_urgent;

  // Configuration sampled at the step start
  input wire cfg_borrowed;
  input wire cfg_home_sp;
  input wire cfg_target_sp;
  input wire cfg_fsp_apart;
  input wire [PGW_VCODE_W-1:0] cfg_saved_vref;
  input wire [PGW_VCODE_W-1:0] cfg_vref_boot;
  input wire [3:0] cfg_retry_limit;

  // Port and device state
  input wire issue_cmd_idle;
  input wire issue_dly_idle;
  input wire issue_entered;
  input wire issue_cke_low;
  input wire issue_vref_dirty;

  // Searches and sweep
  input wire sweep_busy;
  input wire sweep_done;
  input wire [PGW_ERR_W-1:0] sweep_err;
  input wire sweep_vload_req;
  input wire [PGW_VCODE_W-1:0] sweep_vload_code;
  input wire sweep_vload_pick;
  input wire sweep_prime_done;
  input wire sweep_prb_ready;
  input wire sweep_eye_req;
  input wire prb_req_valid;
  input wire eye_done;

  // Step state for the commands and the searches
  output wire mode_start;
  output wire mode_kill;
  output wire mode_abort;
  output wire mode_stop;
  output wire [PGW_CBT_STATE_W-1:0] mode_state;
  output wire mode_act;
  output wire mode_cleanup;
  output wire mode_leave;
  output wire mode_rearm;
  output wire mode_vref_long;
  output wire [PGW_VCODE_W-1:0] mode_vref_value;
  output wire mode_load_pick;
  output wire [1:0] mode_level;
  output wire mode_sweep_start;
  output wire mode_vload_done;
  output wire mode_prime;
  output wire mode_prb_block;
  output wire mode_sw_want;
  output wire mode_retry;

  // Completion
  output wire mode_done;
  output wire mode_ok;
  output wire [PGW_ERR_W-1:0] mode_err;

  // Step state
  reg [PGW_CBT_STATE_W-1:0] state_q;
  reg act_q;
  reg cleanup_q;
  reg swept_q;
  reg [PGW_VCODE_W-1:0] vref_value_q;
  reg [PGW_VCODE_W-1:0] strobed_q;
  reg vref_long_q;
  reg [1:0] mode_level_q;
  reg sweep_start_q;
  reg vload_done_q;
  reg [PGW_CBT_STATE_W-1:0] sw_after_q;
  reg sw_want_q;
  reg [3:0] attempt_q;
  reg retry_q;
  reg homing_q;

  // Leave of CBT for refresh
  reg leave_q;
  reg back_q;
  reg vload_pend_q;
  reg probe_left_q;
  reg eye_wait_q;
  reg probe_owed_q;
  reg [PGW_VCODE_W-1:0] leave_code_q;

  // Loads of the chosen row, whose strobe commits it
  reg load_pick_q;
  reg strobed_pick_q;
  reg leave_pick_q;

  // Completion
  reg done_q;
  reg ok_q;
  reg [PGW_ERR_W-1:0] err_q;

  // Start, kill and abort
  wire retry_left;
  wire rearm;
  wire step_start = seq_step_start && (seq_step_id == PGW_STEP_CBT) && (state_q == PGW_CBT_S_IDLE);
  wire kill_now = seq_step_kill && (state_q != PGW_CBT_S_IDLE) && (state_q != PGW_CBT_S_KILL_DRAIN);
  wire abort_now = seq_step_abort && !cleanup_q && (state_q != PGW_CBT_S_IDLE) && (state_q != PGW_CBT_S_FINISH) &&
      (state_q != PGW_CBT_S_KILL_DRAIN);
  wire sweep_stop = kill_now || abort_now;

  // Retry a failed attempt, never an aborted one
  assign retry_left = (err_q != PGW_ERR_ABORTED) && (attempt_q < cfg_retry_limit);
  assign rearm = cleanup_q && cfg_borrowed && retry_left;

  // Leave CBT for refresh before a probe or a load, or while the eye job
  // waits. Take one probe after every way back first, because a way back can
  // outlast a refresh interval and the step would never move on.
  wire leave_row = ref_urgent && !cfg_borrowed && !cleanup_q && !probe_owed_q;
  wire leave_eye = ref_due && eye_wait_q && !cfg_borrowed && !cleanup_q;

  // Hold back the next probe request while CBT is left
  wire leave_probe = leave_row && (state_q == PGW_CBT_S_SWEEP) && prb_req_valid && sweep_prb_ready;
  wire prb_block = leave_probe || leave_q || back_q;
  wire prb_ready = sweep_prb_ready && !prb_block;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      probe_owed_q <= 1'b0;
    end else if (step_start || (prb_ready && prb_req_valid)) begin
      probe_owed_q <= 1'b0;
    end else if ((state_q == PGW_CBT_S_REF_PULSE) && act_q && sweep_prime_done) begin
      probe_owed_q <= 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eye_wait_q <= 1'b0;
    end else if (step_start || seq_step_kill || sweep_stop || eye_done) begin
      eye_wait_q <= 1'b0;
    end else if (sweep_eye_req) begin
      eye_wait_q <= 1'b1;
    end
  end

  // Use the short settle time for a change of at most one code
  wire [PGW_VCODE_W-1:0] vload_up = sweep_vload_code - strobed_q;
  wire [PGW_VCODE_W-1:0] vload_down = strobed_q - sweep_vload_code;
  wire vload_near = (vload_up <= 7'd1) || (vload_down <= 7'd1);

  // Step sequence
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= PGW_CBT_S_IDLE;
      act_q <= 1'b0;
      cleanup_q <= 1'b0;
      swept_q <= 1'b0;
      vref_value_q <= {PGW_VCODE_W{1'b0}};
      strobed_q <= {PGW_VCODE_W{1'b0}};
      vref_long_q <= 1'b1;
      mode_level_q <= PGW_CBT_MODE_OFF;
      sweep_start_q <= 1'b0;
      vload_done_q <= 1'b0;
      sw_after_q <= PGW_CBT_S_IDLE;
      sw_want_q <= 1'b0;
      attempt_q <= 4'd0;
      retry_q <= 1'b0;
      homing_q <= 1'b0;
      leave_q <= 1'b0;
      back_q <= 1'b0;
      vload_pend_q <= 1'b0;
      probe_left_q <= 1'b0;
      leave_code_q <= {PGW_VCODE_W{1'b0}};
      load_pick_q <= 1'b0;
      strobed_pick_q <= 1'b0;
      leave_pick_q <= 1'b0;
      done_q <= 1'b0;
      ok_q <= 1'b0;
      err_q <= PGW_ERR_NONE;
    end else begin
      done_q <= 1'b0;
      sweep_start_q <= 1'b0;
      vload_done_q <= 1'b0;
      retry_q <= 1'b0;

      if (kill_now) begin
        // Start nothing new and let the requests in flight finish
        state_q <= PGW_CBT_S_KILL_DRAIN;
      end else if (abort_now) begin
        // Stop the searches and drain what is in flight
        state_q <= PGW_CBT_S_DRAIN;
        cleanup_q <= 1'b1;
        homing_q <= 1'b0;
        leave_q <= 1'b0;
        back_q <= 1'b0;
        err_q <= PGW_ERR_ABORTED;
      end else begin
        case (state_q)
          PGW_CBT_S_IDLE: begin
            if (step_start) begin
              state_q <= PGW_CBT_S_SNAP;
              act_q <= 1'b0;
              cleanup_q <= 1'b0;
              swept_q <= 1'b0;
              attempt_q <= 4'd0;
              homing_q <= 1'b0;
              leave_q <= 1'b0;
              back_q <= 1'b0;
              vload_pend_q <= 1'b0;
              probe_left_q <= 1'b0;
              load_pick_q <= 1'b0;
              strobed_pick_q <= 1'b0;
              leave_pick_q <= 1'b0;
              mode_level_q <= PGW_CBT_MODE_OFF;
              ok_q <= 1'b0;
              err_q <= PGW_ERR_NONE;
            end
          end

          // Snapshot the codes
          PGW_CBT_S_SNAP: begin
            if (!act_q) begin
              act_q <= 1'b1;
            end else if (issue_dly_idle) begin
              state_q <= cfg_fsp_apart ? PGW_CBT_S_FSP_MRW : PGW_CBT_S_ENTRY_MRW;
              act_q   <= 1'b0;
            end
          end

          // Write FSP-WR on its own when CBT sits in another register
          PGW_CBT_S_FSP_MRW: begin
            if (!act_q) begin
              act_q <= 1'b1;
            end else if (issue_cmd_idle) begin
              state_q <= PGW_CBT_S_ENTRY_MRW;
              act_q   <= 1'b0;
            end
          end

          // Enter CBT mode
          PGW_CBT_S_ENTRY_MRW: begin
            if (!act_q) begin
              act_q <= 1'b1;
            end else if (issue_cmd_idle) begin
              mode_level_q <= PGW_CBT_MODE_HIGH;
              state_q <= PGW_CBT_S_CKE_LO;
              act_q <= 1'b0;
            end
          end

          PGW_CBT_S_CKE_LO: begin
            if (!act_q) begin
              act_q <= 1'b1;
            end else if (issue_cmd_idle) begin
              vref_value_q <= back_q ? leave_code_q : cfg_saved_vref;
              load_pick_q <= back_q && leave_pick_q;
              vref_long_q <= 1'b1;
              act_q <= 1'b0;
              if (!cfg_borrowed) begin
                state_q <= PGW_CBT_S_CAENT;
              end else if (HAS_OTHER_RANK) begin
                state_q <= PGW_CBT_S_PARK_LO;
              end else begin
                sw_want_q <= cfg_target_sp;
                sw_after_q <= PGW_CBT_S_BORROW_DEF;
                state_q <= PGW_CBT_S_SW_WAIT;
              end
            end
          end

          // Park the other rank with CKE low for the switch
          PGW_CBT_S_PARK_LO: begin
            if (!act_q) begin
              act_q <= 1'b1;
            end else if (issue_cmd_idle) begin
              sw_want_q <= cfg_target_sp;
              sw_after_q <= PGW_CBT_S_BORROW_DEF;
              state_q <= PGW_CBT_S_SW_WAIT;
              act_q <= 1'b0;
            end
          end

          // Start the target's training from the default codes and the boot
          // VREF(CA), because the home codes may miss its CA eye
          PGW_CBT_S_BORROW_DEF: begin
            if (!act_q) begin
              act_q <= 1'b1;
            end else if (issue_dly_idle) begin
              vref_value_q <= cfg_vref_boot;
              load_pick_q <= 1'b0;
              vref_long_q <= 1'b1;
              state_q <= PGW_CBT_S_CAENT;
              act_q <= 1'b0;
            end
          end

          // Wait at a barrier until the clock runs at the wanted set point
          PGW_CBT_S_SW_WAIT: begin
            if (clk_sp == sw_want_q) begin
              state_q <= sw_after_q;
            end
          end

          PGW_CBT_S_CAENT: begin
            if (!act_q) begin
              act_q <= 1'b1;
            end else if (issue_cmd_idle) begin
              state_q <= PGW_CBT_S_VL_MARK;
              act_q   <= 1'b0;
            end
          end

          // Load VREF(CA) through the DQ lanes. The zero wait marks the
          // lane change on the command timeline, so the setup wait that
          // follows counts from it.
          PGW_CBT_S_VL_MARK: begin
            if (!act_q) begin
              act_q <= 1'b1;
            end else if (issue_cmd_idle) begin
              state_q <= PGW_CBT_S_VL_DS;
              act_q   <= 1'b0;
            end
          end

          PGW_CBT_S_VL_DS: begin
            if (!act_q) begin
              act_q <= 1'b1;
            end else if (issue_cmd_idle) begin
              strobed_q <= vref_value_q;
              strobed_pick_q <= load_pick_q;
              state_q <= PGW_CBT_S_VL_DH;
              act_q <= 1'b0;
            end
          end

          PGW_CBT_S_VL_DH: begin
            if (!act_q) begin
              act_q <= 1'b1;
            end else if (issue_cmd_idle) begin
              state_q <= PGW_CBT_S_VL_SETTLE;
              act_q   <= 1'b0;
            end
          end

          PGW_CBT_S_VL_SETTLE: begin
            if (!act_q) begin
              act_q <= 1'b1;
            end else if (issue_cmd_idle) begin
              act_q <= 1'b0;
              if (rearm) begin
                // Start the next attempt inside CBT at the borrowed clock
                cleanup_q <= 1'b0;
                err_q <= PGW_ERR_NONE;
                attempt_q <= attempt_q + 1'b1;
                retry_q <= 1'b1;
                sweep_start_q <= 1'b1;
                swept_q <= 1'b1;
                state_q <= PGW_CBT_S_SWEEP;
              end else if ((cleanup_q || homing_q) && cfg_borrowed) begin
                sw_want_q <= cfg_home_sp;
                sw_after_q <= PGW_CBT_S_EXIT_CKE;
                state_q <= PGW_CBT_S_SW_WAIT;
              end else if (cleanup_q || leave_q) begin
                state_q <= PGW_CBT_S_EXIT_CKE;
              end else if (back_q) begin
                state_q <= PGW_CBT_S_REF_CS;
              end else begin
                sweep_start_q <= !swept_q;
                vload_done_q <= swept_q;
                swept_q <= 1'b1;
                state_q <= PGW_CBT_S_SWEEP;
              end
            end
          end

          // Serve the searches until they end
          PGW_CBT_S_SWEEP: begin
            if (sweep_vload_req && !leave_row) begin
              vref_value_q <= sweep_vload_code;
              load_pick_q <= sweep_vload_pick;
              vref_long_q <= !vload_near;
              state_q <= PGW_CBT_S_VL_MARK;
            end else if (sweep_done) begin
              if (sweep_err == PGW_ERR_NONE) begin
                // Put the home codes and VREF(CA) back for the exit at the
                // home clock, whose CA eye the trained codes may miss
                homing_q <= cfg_borrowed;
                state_q  <= cfg_borrowed ? PGW_CBT_S_CL_RESTORE : PGW_CBT_S_EXIT_CKE;
              end else begin
                err_q <= sweep_err;
                cleanup_q <= 1'b1;
                state_q <= PGW_CBT_S_DRAIN;
              end
            end else if (sweep_vload_req) begin
              leave_code_q <= sweep_vload_code;
              leave_pick_q <= sweep_vload_pick;
              vload_pend_q <= 1'b1;
              leave_q <= 1'b1;
              state_q <= PGW_CBT_S_REF_DRAIN;
            end else if (leave_probe) begin
              leave_code_q <= strobed_q;
              leave_pick_q <= strobed_pick_q;
              probe_left_q <= 1'b1;
              leave_q <= 1'b1;
              state_q <= PGW_CBT_S_REF_DRAIN;
            end else if (leave_eye) begin
              leave_code_q <= strobed_q;
              leave_pick_q <= strobed_pick_q;
              leave_q <= 1'b1;
              state_q <= PGW_CBT_S_REF_DRAIN;
            end
          end

          // Leave CBT mode
          PGW_CBT_S_EXIT_CKE: begin
            if (!act_q) begin
              act_q <= 1'b1;
            end else if (issue_cmd_idle) begin
              act_q <= 1'b0;
              if (cfg_borrowed && HAS_OTHER_RANK) begin
                state_q <= PGW_CBT_S_PARK_HI;
              end else begin
                mode_level_q <= PGW_CBT_MODE_LOW;
                state_q <= PGW_CBT_S_EXIT_MRW_CBT;
              end
            end
          end

          // Wake the other rank after the switch back
          PGW_CBT_S_PARK_HI: begin
            if (!act_q) begin
              act_q <= 1'b1;
            end else if (issue_cmd_idle) begin
              mode_level_q <= PGW_CBT_MODE_LOW;
              state_q <= PGW_CBT_S_EXIT_MRW_CBT;
              act_q <= 1'b0;
            end
          end

          PGW_CBT_S_EXIT_MRW_CBT: begin
            if (!act_q) begin
              act_q <= 1'b1;
            end else if (issue_cmd_idle) begin
              state_q <= PGW_CBT_S_EXIT_MRW_VREF;
              act_q   <= 1'b0;
            end
          end

          PGW_CBT_S_EXIT_MRW_VREF: begin
            if (!act_q) begin
              act_q <= 1'b1;
            end else if (issue_cmd_idle) begin
              act_q <= 1'b0;
              if (cleanup_q) begin
                state_q <= PGW_CBT_S_CL_RESTORE_ALL;
              end else if (leave_q) begin
                state_q <= PGW_CBT_S_REF_HOLD;
              end else begin
                state_q <= PGW_CBT_S_FINISH;
              end
            end
          end

          // Let every request in flight finish before the cleanup
          PGW_CBT_S_DRAIN: begin
            if (issue_cmd_idle && issue_dly_idle && !sweep_busy) begin
              act_q <= 1'b0;
              if (issue_cke_low) begin
                state_q <= PGW_CBT_S_CL_RESTORE;
              end else if (issue_entered) begin
                state_q <= PGW_CBT_S_EXIT_CKE;
              end else if (issue_vref_dirty) begin
                state_q <= PGW_CBT_S_CL_VREF_MRW;
              end else begin
                state_q <= PGW_CBT_S_CL_RESTORE_ALL;
              end
            end
          end

          // Restore the codes, then load the saved VREF(CA) while CKE is low.
          // An attempt retried at a borrowed clock takes the defaults instead.
          PGW_CBT_S_CL_RESTORE: begin
            if (!act_q) begin
              act_q <= 1'b1;
            end else if (issue_dly_idle) begin
              state_q <= PGW_CBT_S_CL_WAIT_DH;
              act_q   <= 1'b0;
            end
          end

          // Hold the last strobed value before it changes
          PGW_CBT_S_CL_WAIT_DH: begin
            if (!act_q) begin
              act_q <= 1'b1;
            end else if (issue_cmd_idle) begin
              vref_value_q <= rearm ? cfg_vref_boot : cfg_saved_vref;
              load_pick_q <= 1'b0;
              vref_long_q <= 1'b1;
              state_q <= PGW_CBT_S_CAENT;
              act_q <= 1'b0;
            end
          end

          // Put back the saved VREF(CA) after CBT was left
          PGW_CBT_S_CL_VREF_MRW: begin
            if (!act_q) begin
              act_q <= 1'b1;
            end else if (issue_cmd_idle) begin
              state_q <= PGW_CBT_S_CL_RESTORE_ALL;
              act_q   <= 1'b0;
            end
          end

          PGW_CBT_S_CL_RESTORE_ALL: begin
            if (!act_q) begin
              act_q <= 1'b1;
            end else if (issue_dly_idle) begin
              state_q <= PGW_CBT_S_FINISH;
              act_q   <= 1'b0;
            end
          end

          // Release the lanes after a kill without reporting. The mode lane
          // stays high until the last CBT pulse has gone out and returned.
          PGW_CBT_S_KILL_DRAIN: begin
            if (issue_cmd_idle && issue_dly_idle && !sweep_busy) begin
              mode_level_q <= PGW_CBT_MODE_OFF;
              state_q <= PGW_CBT_S_IDLE;
            end
          end

          // Release the lanes and report
          PGW_CBT_S_FINISH: begin
            mode_level_q <= PGW_CBT_MODE_OFF;
            done_q <= 1'b1;
            ok_q <= !cleanup_q;
            state_q <= PGW_CBT_S_IDLE;
          end

          // Leave CBT for refresh in the cleanup order, so that the exit
          // commands decode at the step-start codes and VREF(CA)
          PGW_CBT_S_REF_DRAIN: begin
            if (issue_cmd_idle && issue_dly_idle) begin
              act_q   <= 1'b0;
              state_q <= PGW_CBT_S_CL_RESTORE;
            end
          end

          // Let the arbiter refresh until nothing is owed and work waits
          PGW_CBT_S_REF_HOLD: begin
            mode_level_q <= PGW_CBT_MODE_OFF;
            if (sweep_vload_req) begin
              leave_code_q <= sweep_vload_code;
              leave_pick_q <= sweep_vload_pick;
              vload_pend_q <= 1'b1;
            end
            if (sweep_done) begin
              err_q <= sweep_err;
              cleanup_q <= 1'b1;
              leave_q <= 1'b0;
              state_q <= PGW_CBT_S_DRAIN;
            end else if ((vload_pend_q || probe_left_q) && !ref_due) begin
              leave_q <= 1'b0;
              back_q  <= 1'b1;
              act_q   <= 1'b0;
              state_q <= PGW_CBT_S_ENTRY_MRW;
            end
          end

          // Write back the last CS and CA codes after the entry
          PGW_CBT_S_REF_CS: begin
            if (!act_q) begin
              act_q <= 1'b1;
            end else if (issue_dly_idle) begin
              state_q <= PGW_CBT_S_REF_CA;
              act_q   <= 1'b0;
            end
          end

          PGW_CBT_S_REF_CA: begin
            if (!act_q) begin
              act_q <= 1'b1;
            end else if (issue_dly_idle) begin
              state_q <= PGW_CBT_S_REF_VREF;
              act_q   <= 1'b0;
            end
          end

          // Write the search's last VREF(CA) code into its slot again,
          // because the leave restored the slots from the snapshot
          PGW_CBT_S_REF_VREF: begin
            if (!act_q) begin
              act_q <= 1'b1;
            end else if (issue_dly_idle) begin
              state_q <= PGW_CBT_S_REF_APPLY;
              act_q   <= 1'b0;
            end
          end

          PGW_CBT_S_REF_APPLY: begin
            if (!act_q) begin
              act_q <= 1'b1;
            end else if (issue_dly_idle) begin
              state_q <= PGW_CBT_S_REF_PULSE;
              act_q   <= 1'b0;
            end
          end

          // Set the feedback lanes and the CS reference with one unscored
          // pulse, then go on where the step stopped
          PGW_CBT_S_REF_PULSE: begin
            if (!act_q) begin
              act_q <= 1'b1;
            end else if (sweep_prime_done) begin
              vload_done_q <= vload_pend_q;
              back_q <= 1'b0;
              vload_pend_q <= 1'b0;
              probe_left_q <= 1'b0;
              state_q <= PGW_CBT_S_SWEEP;
              act_q <= 1'b0;
            end
          end

          default: begin
            state_q <= PGW_CBT_S_IDLE;
            act_q   <= 1'b0;
          end
        endcase
      end
    end
  end

  // Step outputs
  assign mode_start = step_start;
  assign mode_kill = kill_now;
  assign mode_abort = abort_now;
  assign mode_stop = sweep_stop;
  assign mode_state = state_q;
  assign mode_act = act_q;
  assign mode_cleanup = cleanup_q;
  assign mode_leave = leave_q;
  assign mode_rearm = rearm;
  assign mode_vref_long = vref_long_q;
  assign mode_vref_value = vref_value_q;
  assign mode_load_pick = load_pick_q;
  assign mode_level = mode_level_q;
  assign mode_sweep_start = sweep_start_q;
  assign mode_vload_done = vload_done_q;
  assign mode_prime = (state_q == PGW_CBT_S_REF_PULSE) && !act_q;
  assign mode_prb_block = prb_block;
  assign mode_sw_want = sw_want_q;
  assign mode_retry = retry_q;
  assign mode_done = done_q;
  assign mode_ok = ok_q;
  assign mode_err = err_q;

endmodule
