// Command bus training step commands and lanes

module pgw_cbt_issue (
    clk,
    rst_n,
    step_start,
    seq_step_kill,
    step_kill,
    step_abort,
    step_state,
    step_act,
    step_cleanup,
    step_leave,
    step_rearm,
    step_vref_long,
    step_vref_value,
    step_load_pick,
    step_mode_level,
    cfg_rank,
    cfg_cbt_ma,
    cfg_vref_ma,
    cfg_fsp_ma,
    cfg_fsp_data,
    cfg_cbt_on_data,
    cfg_cbt_off_data,
    cfg_exit_vref_data,
    cfg_saved_vref_data,
    cfg_mode_lane,
    cfg_vref_lanes,
    cfg_strobe_byte,
    sweep_busy,
    sweep_cmd_valid,
    sweep_dly_valid,
    sweep_dly_op,
    sweep_dly_group,
    sweep_dly_mask,
    sweep_dly_codes,
    issue_sweep_cmd_ready,
    issue_sweep_dly_ready,
    issue_cmd_idle,
    issue_dly_idle,
    issue_entered,
    issue_cke_low,
    issue_vref_dirty,
    issue_cmd_valid,
    cmd_ready,
    issue_cmd_op,
    issue_cmd_rank,
    issue_cmd_addr,
    issue_cmd_data,
    issue_cmd_wait_idx,
    rsp_valid,
    issue_dly_req_valid,
    dly_req_ready,
    issue_dly_req_op,
    issue_dly_req_rank,
    issue_dly_req_group,
    issue_dly_req_mask,
    issue_dly_req_codes,
    dly_rsp_valid,
    issue_dq_oe,
    issue_dq,
    issue_dqs,
    issue_commit
);

  `include "pgw_defs.vh"
  `include "pgw_table.vh"
  `include "pgw_cbt.vh"

  localparam integer FIELD_W = 8;
  localparam integer PEND_W = 3;
  localparam integer VREF_BITS = PGW_VCODE_W;
  localparam integer VREF_LANES_W = VREF_BITS * PGW_LANE_IDX_W;
  localparam integer FINAL_CA_W = PGW_CA_W * PGW_TAP_W;

  // Command tags for the mode flags
  localparam [1:0] TAG_NONE = 2'd0;
  localparam [1:0] TAG_ENTRY = 2'd1;
  localparam [1:0] TAG_EXIT = 2'd2;
  localparam [1:0] TAG_VREF_SAVED = 2'd3;

  input wire clk;
  input wire rst_n;

  // Step control
  input wire step_start;
  input wire seq_step_kill;
  input wire step_kill;
  input wire step_abort;
  input wire [PGW_CBT_STATE_W-1:0] step_state;
  input wire step_act;
  input wire step_cleanup;
  input wire step_leave;
  input wire step_rearm;
  input wire step_vref_long;
  input wire [PGW_VCODE_W-1:0] step_vref_value;
  input wire step_load_pick;
  input wire [1:0] step_mode_level;

  // Configuration sampled at the step start
  input wire cfg_rank;
  input wire [PGW_FD_MA_W-1:0] cfg_cbt_ma;
  input wire [PGW_FD_MA_W-1:0] cfg_vref_ma;
  input wire [PGW_FD_MA_W-1:0] cfg_fsp_ma;
  input wire [FIELD_W-1:0] cfg_fsp_data;
  input wire [FIELD_W-1:0] cfg_cbt_on_data;
  input wire [FIELD_W-1:0] cfg_cbt_off_data;
  input wire [FIELD_W-1:0] cfg_exit_vref_data;
  input wire [FIELD_W-1:0] cfg_saved_vref_data;
  input wire [PGW_LANE_IDX_W-1:0] cfg_mode_lane;
  input wire [VREF_LANES_W-1:0] cfg_vref_lanes;
  input wire cfg_strobe_byte;

  // Requests of the searches
  input wire sweep_busy;
  input wire sweep_cmd_valid;
  input wire sweep_dly_valid;
  input wire [2:0] sweep_dly_op;
  input wire [PGW_GRP_W-1:0] sweep_dly_group;
  input wire [PGW_LANES-1:0] sweep_dly_mask;
  input wire [PGW_LANE_CODES_W-1:0] sweep_dly_codes;
  output wire issue_sweep_cmd_ready;
  output wire issue_sweep_dly_ready;

  // Port and device state for the step control
  output wire issue_cmd_idle;
  output wire issue_dly_idle;
  output wire issue_entered;
  output wire issue_cke_low;
  output wire issue_vref_dirty;

  // Command port
  output wire issue_cmd_valid;
  input wire cmd_ready;
  output wire [PGW_OP_W-1:0] issue_cmd_op;
  output wire issue_cmd_rank;
  output wire [5:0] issue_cmd_addr;
  output wire [7:0] issue_cmd_data;
  output wire [PGW_TIDX_W-1:0] issue_cmd_wait_idx;
  input wire rsp_valid;

  // Delay register port
  output wire issue_dly_req_valid;
  input wire dly_req_ready;
  output wire [2:0] issue_dly_req_op;
  output wire issue_dly_req_rank;
  output wire [PGW_GRP_W-1:0] issue_dly_req_group;
  output wire [PGW_LANES-1:0] issue_dly_req_mask;
  output wire [PGW_LANE_CODES_W-1:0] issue_dly_req_codes;
  input wire dly_rsp_valid;

  // Training sideband
  output wire [PGW_DQ_W-1:0] issue_dq_oe;
  output wire [PGW_DQ_W-1:0] issue_dq;
  output wire [PGW_BYTES-1:0] issue_dqs;

  // Chosen VREF(CA) row set in the devices, in the issue clock
  output reg issue_commit;

  integer i;

  // Command port
  reg cmd_valid_q;
  reg [PGW_OP_W-1:0] cmd_op_q;
  reg [5:0] cmd_addr_q;
  reg [7:0] cmd_data_q;
  reg [PGW_TIDX_W-1:0] cmd_wait_q;
  reg [1:0] cmd_tag_q;
  reg cmd_other_q;
  reg [PEND_W-1:0] pending_q;

  // Device mode as the commands were accepted
  reg entered_q;
  reg cke_low_q;
  reg vref_dirty_q;

  // Delay register port
  reg dly_valid_q;
  reg dly_wait_q;
  reg [2:0] dly_op_q;
  reg dly_own_q;
  reg [PGW_GRP_W-1:0] dly_group_q;
  reg [PGW_LANES-1:0] dly_mask_q;
  reg [PGW_LANE_CODES_W-1:0] dly_codes_q;

  // Last CS, CA and VREF(CA) codes that the searches wrote
  reg [PGW_TAP_W-1:0] last_cs_q;
  reg cs_written_q;
  reg [FINAL_CA_W-1:0] last_ca_q;
  reg [PGW_CA_W-1:0] ca_written_q;
  reg [PGW_TAP_W-1:0] last_vref_q;
  reg vref_written_q;

  // Sideband
  reg [PGW_DQ_W-1:0] dq_oe_q;
  reg [PGW_DQ_W-1:0] dq_q;
  reg [PGW_BYTES-1:0] dqs_q;

  wire port_cmd_valid = cmd_valid_q || sweep_cmd_valid;
  wire port_dly_valid = dly_valid_q || sweep_dly_valid;
  wire cmd_hs = port_cmd_valid && cmd_ready;
  wire ctl_cmd_hs = cmd_valid_q && cmd_ready;
  wire dly_hs = port_dly_valid && dly_req_ready;
  wire cmd_idle = !port_cmd_valid && (pending_q == {PEND_W{1'b0}});
  wire dly_idle = !port_dly_valid && !dly_wait_q;
  wire issue_now = !step_act;

  // Count responses in flight
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= {PEND_W{1'b0}};
    end else if (cmd_hs && !rsp_valid) begin
      pending_q <= pending_q + 1'b1;
    end else if (!cmd_hs && rsp_valid && (pending_q != {PEND_W{1'b0}})) begin
      pending_q <= pending_q - 1'b1;
    end
  end

  // Track the device mode as commands are accepted
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entered_q <= 1'b0;
      cke_low_q <= 1'b0;
      vref_dirty_q <= 1'b0;
    end else if (seq_step_kill || step_start) begin
      entered_q <= 1'b0;
      cke_low_q <= 1'b0;
      vref_dirty_q <= 1'b0;
    end else if (ctl_cmd_hs) begin
      if (cmd_op_q == PGW_OP_CKE_LO) begin
        cke_low_q <= 1'b1;
      end
      if (cmd_op_q == PGW_OP_CKE_HI) begin
        cke_low_q <= 1'b0;
      end
      if (cmd_tag_q == TAG_ENTRY) begin
        entered_q <= 1'b1;
        vref_dirty_q <= 1'b1;
      end
      if (cmd_tag_q == TAG_EXIT) begin
        entered_q <= 1'b0;
      end
      if (cmd_tag_q == TAG_VREF_SAVED) begin
        vref_dirty_q <= 1'b0;
      end
    end
  end

  // Wait for the delay unit's response
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dly_wait_q <= 1'b0;
    end else begin
      dly_wait_q <= (dly_wait_q || dly_hs) && !dly_rsp_valid;
    end
  end

  // Keep the last CS and CA codes that the searches wrote
  wire sweep_dly_hs = sweep_dly_valid && !dly_valid_q && dly_req_ready;
  wire sweep_dly_write = sweep_dly_hs && (sweep_dly_op == PGW_DLY_WRITE);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_cs_q <= {PGW_TAP_W{1'b0}};
      cs_written_q <= 1'b0;
      last_ca_q <= {FINAL_CA_W{1'b0}};
      ca_written_q <= {PGW_CA_W{1'b0}};
      last_vref_q <= {PGW_TAP_W{1'b0}};
      vref_written_q <= 1'b0;
    end else if (step_start) begin
      cs_written_q <= 1'b0;
      ca_written_q <= {PGW_CA_W{1'b0}};
      vref_written_q <= 1'b0;
    end else if (sweep_dly_write) begin
      if ((sweep_dly_group == PGW_GRP_VREF_CA) && sweep_dly_mask[0]) begin
        last_vref_q <= sweep_dly_codes[0+:PGW_TAP_W];
        vref_written_q <= 1'b1;
      end
      if ((sweep_dly_group == PGW_GRP_CS) && sweep_dly_mask[0]) begin
        last_cs_q <= sweep_dly_codes[0+:PGW_TAP_W];
        cs_written_q <= 1'b1;
      end
      if (sweep_dly_group == PGW_GRP_CA) begin
        for (i = 0; i < PGW_CA_W; i = i + 1) begin
          if (sweep_dly_mask[i]) begin
            last_ca_q[i*PGW_TAP_W+:PGW_TAP_W] <= sweep_dly_codes[i*PGW_TAP_W+:PGW_TAP_W];
            ca_written_q[i] <= 1'b1;
          end
        end
      end
    end
  end

  // Present the command, code request or lane change of each step state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_other_q <= 1'b0;
      cmd_valid_q <= 1'b0;
      cmd_op_q <= PGW_OP_WAIT;
      cmd_addr_q <= 6'd0;
      cmd_data_q <= 8'd0;
      cmd_wait_q <= PGW_T_NONE;
      cmd_tag_q <= TAG_NONE;
      dly_valid_q <= 1'b0;
      dly_op_q <= PGW_DLY_SNAPSHOT;
      dly_own_q <= 1'b0;
      dly_group_q <= PGW_GRP_CA;
      dly_mask_q <= {PGW_LANES{1'b0}};
      dly_codes_q <= {PGW_LANE_CODES_W{1'b0}};
      dq_oe_q <= {PGW_DQ_W{1'b0}};
      dq_q <= {PGW_DQ_W{1'b0}};
      dqs_q <= {PGW_BYTES{1'b0}};
      issue_commit <= 1'b0;
    end else begin
      dqs_q <= {PGW_BYTES{1'b0}};
      issue_commit <= 1'b0;
      if (ctl_cmd_hs) begin
        cmd_valid_q <= 1'b0;
        cmd_other_q <= 1'b0;
      end

      // Commit the chosen row again with the exit's field write
      if (ctl_cmd_hs && (step_state == PGW_CBT_S_EXIT_MRW_VREF) && (cmd_tag_q == TAG_NONE)) begin
        issue_commit <= 1'b1;
      end

      if (dly_valid_q && dly_req_ready) begin
        dly_valid_q <= 1'b0;
        dly_own_q   <= 1'b0;
      end

      // Drive the CBT mode lane
      if (step_mode_level != PGW_CBT_MODE_OFF) begin
        dq_oe_q[cfg_mode_lane] <= 1'b1;
        dq_q[cfg_mode_lane] <= (step_mode_level == PGW_CBT_MODE_HIGH);
      end

      if (step_kill) begin
        // Withdraw a waiting WAIT, because it puts nothing on the bus and
        // can hold the drain for its whole wait
        if (cmd_op_q == PGW_OP_WAIT) begin
          cmd_valid_q <= 1'b0;
        end
      end else if (!step_abort) begin
        case (step_state)
          PGW_CBT_S_SNAP: begin
            if (issue_now) begin
              dly_valid_q <= 1'b1;
              dly_op_q <= PGW_DLY_SNAPSHOT;
            end
          end

          PGW_CBT_S_FSP_MRW: begin
            if (issue_now) begin
              cmd_valid_q <= 1'b1;
              cmd_op_q <= PGW_OP_MRW;
              cmd_addr_q <= cfg_fsp_ma;
              cmd_data_q <= cfg_fsp_data;
              cmd_wait_q <= PGW_T_NONE;
              cmd_tag_q <= TAG_NONE;
            end
          end

          PGW_CBT_S_ENTRY_MRW: begin
            if (issue_now) begin
              cmd_valid_q <= 1'b1;
              cmd_op_q <= PGW_OP_MRW;
              cmd_addr_q <= cfg_cbt_ma;
              cmd_data_q <= cfg_cbt_on_data;
              cmd_wait_q <= PGW_T_NONE;
              cmd_tag_q <= TAG_ENTRY;
            end
          end

          PGW_CBT_S_CKE_LO: begin
            if (issue_now) begin
              cmd_valid_q <= 1'b1;
              cmd_op_q <= PGW_OP_CKE_LO;
              cmd_wait_q <= PGW_T_CACKEL;
              cmd_tag_q <= TAG_NONE;
            end
          end

          PGW_CBT_S_PARK_LO: begin
            if (issue_now) begin
              cmd_valid_q <= 1'b1;
              cmd_op_q <= PGW_OP_CKE_LO;
              cmd_wait_q <= PGW_T_NONE;
              cmd_tag_q <= TAG_NONE;
              cmd_other_q <= 1'b1;
            end
          end

          PGW_CBT_S_BORROW_DEF: begin
            if (issue_now) begin
              dly_valid_q <= 1'b1;
              dly_op_q <= PGW_DLY_DEFAULTS;
            end
          end

          PGW_CBT_S_CAENT: begin
            if (issue_now) begin
              cmd_valid_q <= 1'b1;
              cmd_op_q <= PGW_OP_WAIT;
              cmd_wait_q <= PGW_T_CAENT;
              cmd_tag_q <= TAG_NONE;
            end
          end

          // Change the VREF(CA) lanes once the marking WAIT has issued
          PGW_CBT_S_VL_MARK: begin
            if (issue_now) begin
              cmd_valid_q <= 1'b1;
              cmd_op_q <= PGW_OP_WAIT;
              cmd_wait_q <= PGW_T_NONE;
              cmd_tag_q <= TAG_NONE;
            end else if (cmd_idle) begin
              for (i = 0; i < VREF_BITS; i = i + 1) begin
                dq_oe_q[cfg_vref_lanes[i*PGW_LANE_IDX_W+:PGW_LANE_IDX_W]] <= 1'b1;
                dq_q[cfg_vref_lanes[i*PGW_LANE_IDX_W+:PGW_LANE_IDX_W]] <= step_vref_value[i];
              end
            end
          end

          PGW_CBT_S_VL_DS: begin
            if (issue_now) begin
              cmd_valid_q <= 1'b1;
              cmd_op_q <= PGW_OP_WAIT;
              cmd_wait_q <= PGW_T_DSTRAIN;
            end else if (cmd_idle) begin
              dqs_q[cfg_strobe_byte] <= 1'b1;
              issue_commit <= step_load_pick;
            end
          end

          PGW_CBT_S_VL_DH: begin
            if (issue_now) begin
              cmd_valid_q <= 1'b1;
              cmd_op_q <= PGW_OP_WAIT;
              cmd_wait_q <= PGW_T_DHTRAIN;
            end
          end

          PGW_CBT_S_VL_SETTLE: begin
            if (issue_now) begin
              cmd_valid_q <= 1'b1;
              cmd_op_q <= PGW_OP_WAIT;
              cmd_wait_q <= step_vref_long ? PGW_T_VREFCA_LONG : PGW_T_VREFCA_SHORT;
            end
          end

          PGW_CBT_S_EXIT_CKE: begin
            if (issue_now) begin
              cmd_valid_q <= 1'b1;
              cmd_op_q <= PGW_OP_CKE_HI;
              cmd_wait_q <= PGW_T_CKE;
              cmd_tag_q <= TAG_NONE;
            end
          end

          PGW_CBT_S_PARK_HI: begin
            if (issue_now) begin
              cmd_valid_q <= 1'b1;
              cmd_op_q <= PGW_OP_CKE_HI;
              cmd_wait_q <= PGW_T_NONE;
              cmd_tag_q <= TAG_NONE;
              cmd_other_q <= 1'b1;
            end
          end

          PGW_CBT_S_EXIT_MRW_CBT: begin
            if (issue_now) begin
              cmd_valid_q <= 1'b1;
              cmd_op_q <= PGW_OP_MRW;
              cmd_addr_q <= cfg_cbt_ma;
              cmd_data_q <= cfg_cbt_off_data;
              cmd_wait_q <= PGW_T_XCBT;
              cmd_tag_q <= TAG_EXIT;
            end
          end

          PGW_CBT_S_EXIT_MRW_VREF: begin
            if (issue_now) begin
              cmd_valid_q <= 1'b1;
              cmd_op_q <= PGW_OP_MRW;
              cmd_addr_q <= cfg_vref_ma;
              cmd_data_q <= cfg_exit_vref_data;
              cmd_wait_q <= PGW_T_CAEXT;
              cmd_tag_q <= (step_cleanup || step_leave) ? TAG_VREF_SAVED : TAG_NONE;
            end
          end

          // Restore the codes, or take the defaults for an attempt retried
          // at a borrowed clock
          PGW_CBT_S_CL_RESTORE: begin
            if (issue_now) begin
              dly_valid_q <= 1'b1;
              dly_op_q <= step_rearm ? PGW_DLY_DEFAULTS : PGW_DLY_RESTORE;
            end
          end

          PGW_CBT_S_CL_WAIT_DH: begin
            if (issue_now) begin
              cmd_valid_q <= 1'b1;
              cmd_op_q <= PGW_OP_WAIT;
              cmd_wait_q <= PGW_T_DHTRAIN;
              cmd_tag_q <= TAG_NONE;
            end
          end

          PGW_CBT_S_CL_VREF_MRW: begin
            if (issue_now) begin
              cmd_valid_q <= 1'b1;
              cmd_op_q <= PGW_OP_MRW;
              cmd_addr_q <= cfg_vref_ma;
              cmd_data_q <= cfg_saved_vref_data;
              cmd_wait_q <= PGW_T_CAEXT;
              cmd_tag_q <= TAG_VREF_SAVED;
            end
          end

          PGW_CBT_S_CL_RESTORE_ALL: begin
            if (issue_now) begin
              dly_valid_q <= 1'b1;
              dly_op_q <= PGW_DLY_RESTORE;
            end
          end

          // Release the lanes after a kill once the drain has ended
          PGW_CBT_S_KILL_DRAIN: begin
            if (cmd_idle && dly_idle && !sweep_busy) begin
              dq_oe_q <= {PGW_DQ_W{1'b0}};
              dq_q <= {PGW_DQ_W{1'b0}};
            end
          end

          PGW_CBT_S_FINISH, PGW_CBT_S_REF_HOLD: begin
            dq_oe_q <= {PGW_DQ_W{1'b0}};
            dq_q <= {PGW_DQ_W{1'b0}};
          end

          // Write back the last CS and CA codes after the way back
          PGW_CBT_S_REF_CS: begin
            if (issue_now) begin
              dly_valid_q <= 1'b1;
              dly_op_q <= PGW_DLY_WRITE;
              dly_own_q <= 1'b1;
              dly_group_q <= PGW_GRP_CS;
              dly_mask_q <= {{(PGW_LANES - 1) {1'b0}}, cs_written_q};
              dly_codes_q <= {PGW_LANES{last_cs_q}};
            end
          end

          PGW_CBT_S_REF_CA: begin
            if (issue_now) begin
              dly_valid_q <= 1'b1;
              dly_op_q <= PGW_DLY_WRITE;
              dly_own_q <= 1'b1;
              dly_group_q <= PGW_GRP_CA;
              dly_mask_q <= {{(PGW_LANES - PGW_CA_W) {1'b0}}, ca_written_q};
              dly_codes_q <= {{(PGW_LANE_CODES_W - FINAL_CA_W) {1'b0}}, last_ca_q};
            end
          end

          PGW_CBT_S_REF_VREF: begin
            if (issue_now) begin
              dly_valid_q <= 1'b1;
              dly_op_q <= PGW_DLY_WRITE;
              dly_own_q <= 1'b1;
              dly_group_q <= PGW_GRP_VREF_CA;
              dly_mask_q <= {{(PGW_LANES - 1) {1'b0}}, vref_written_q};
              dly_codes_q <= {PGW_LANES{last_vref_q}};
            end
          end

          PGW_CBT_S_REF_APPLY: begin
            if (issue_now) begin
              dly_valid_q <= 1'b1;
              dly_op_q <= PGW_DLY_APPLY;
            end
          end

          default: begin
          end
        endcase
      end
    end
  end

  // Step control outputs
  assign issue_cmd_idle = cmd_idle;
  assign issue_dly_idle = dly_idle;
  assign issue_entered = entered_q;
  assign issue_cke_low = cke_low_q;
  assign issue_vref_dirty = vref_dirty_q;
  assign issue_sweep_cmd_ready = cmd_ready && !cmd_valid_q;
  assign issue_sweep_dly_ready = dly_req_ready && !dly_valid_q;

  // Command port, CBT pulses from the searches
  assign issue_cmd_valid = port_cmd_valid;
  assign issue_cmd_op = sweep_cmd_valid ? PGW_OP_CBT : cmd_op_q;
  assign issue_cmd_rank = cfg_rank ^ cmd_other_q;
  assign issue_cmd_addr = cmd_addr_q;
  assign issue_cmd_data = cmd_data_q;
  assign issue_cmd_wait_idx = sweep_cmd_valid ? PGW_T_CACD : cmd_wait_q;

  // Delay register port, own requests ahead of the searches'
  assign issue_dly_req_valid = port_dly_valid;
  assign issue_dly_req_op = dly_valid_q ? dly_op_q : sweep_dly_op;
  assign issue_dly_req_rank = cfg_rank;
  assign issue_dly_req_group = dly_own_q ? dly_group_q : sweep_dly_group;
  assign issue_dly_req_mask = dly_own_q ? dly_mask_q : sweep_dly_mask;
  assign issue_dly_req_codes = dly_own_q ? dly_codes_q : sweep_dly_codes;

  // Training sideband
  assign issue_dq_oe = dq_oe_q;
  assign issue_dq = dq_q;
  assign issue_dqs = dqs_q;

endmodule
