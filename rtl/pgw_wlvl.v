// Write leveling and read gate training

module pgw_wlvl (
    clk,
    rst_n,
    csr_table,
    csr_trials,
    csr_coarse,
    csr_hyst,
    csr_bound,
    seq_step_start,
    seq_step_id,
    seq_step_rank,
    seq_step_sp,
    seq_step_abort,
    seq_step_kill,
    wlvl_done,
    wlvl_ok,
    wlvl_err,
    wlvl_busy,
    wlvl_cmd_valid,
    cmd_ready,
    wlvl_cmd_op,
    wlvl_cmd_rank,
    wlvl_cmd_addr,
    wlvl_cmd_data,
    wlvl_cmd_ca,
    wlvl_cmd_wait_idx,
    rsp_valid,
    wlvl_dly_req_valid,
    dly_req_ready,
    wlvl_dly_req_op,
    wlvl_dly_req_rank,
    wlvl_dly_req_group,
    wlvl_dly_req_mask,
    wlvl_dly_req_codes,
    dly_rsp_valid,
    wlvl_edge_start,
    wlvl_edge_abort,
    wlvl_edge_lane_en,
    wlvl_edge_seed,
    wlvl_edge_coarse,
    wlvl_edge_hyst,
    wlvl_edge_thresh,
    wlvl_edge_bound,
    edge_busy,
    prb_req_valid,
    wlvl_prb_req_ready,
    prb_req_mask,
    prb_req_codes,
    wlvl_prb_rsp_valid,
    wlvl_prb_rsp_count,
    edge_done,
    edge_left,
    edge_right,
    edge_status,
    wlvl_dqs,
    phy_dq_sample,
    phy_gate_dqs,
    phy_trk_valid,
    ref_due,
    ref_urgent,
    wlvl_ref_hold
);

  parameter integer NUM_RANK = 2;

  `include "pgw_defs.vh"
  `include "pgw_table.vh"

  localparam integer FIELD_W = 8;
  localparam integer PEND_W = 4;
  localparam integer WAIT_W = 8;
  localparam integer FB_LANES_W = PGW_BYTES * PGW_LANE_IDX_W;
  localparam integer BYTE_CNT_W = PGW_BYTES * PGW_CNT_W;
  localparam integer BYTE_COARSE_W = PGW_BYTES * PGW_COARSE_W;
  localparam integer BYTE_CODES_W = PGW_BYTES * PGW_TAP_W;
  localparam integer FIELD_TOP_INT = FIELD_W - 1;
  localparam [PGW_FD_WID_W-1:0] FIELD_TOP = FIELD_TOP_INT[PGW_FD_WID_W-1:0];
  localparam integer IDX_WRLEV_DESC = PGW_TBL_FIELD + {28'd0, PGW_F_WRLEV};
  localparam integer WRLEV_DESC_LSB = IDX_WRLEV_DESC * PGW_TBL_W;
  localparam integer IDX_WRLEV_BASE0 = PGW_TBL_FIELD_BASE_SP0 + {28'd0, PGW_F_WRLEV};
  localparam integer IDX_WRLEV_BASE1 = PGW_TBL_FIELD_BASE_SP1 + {28'd0, PGW_F_WRLEV};
  localparam [PGW_LANES-1:0] BYTE_LANES = {{(PGW_LANES - PGW_BYTES) {1'b0}}, {PGW_BYTES{1'b1}}};

  input wire clk;
  input wire rst_n;

  // Configuration, sampled at step start. The unit reads only its own entries.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [PGW_TBL_BUS_W-1:0] csr_table;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [PGW_CNT_W-1:0] csr_trials;
  input wire [3:0] csr_coarse;
  input wire [2:0] csr_hyst;
  input wire [7:0] csr_bound;

  // Step control
  input wire seq_step_start;
  input wire [PGW_STEP_W-1:0] seq_step_id;
  input wire seq_step_rank;
  input wire seq_step_sp;
  input wire seq_step_abort;
  input wire seq_step_kill;
  output wire wlvl_done;
  output wire wlvl_ok;
  output wire [PGW_ERR_W-1:0] wlvl_err;
  output wire wlvl_busy;

  // Command port
  output wire wlvl_cmd_valid;
  input wire cmd_ready;
  output wire [PGW_OP_W-1:0] wlvl_cmd_op;
  output wire wlvl_cmd_rank;
  output wire [5:0] wlvl_cmd_addr;
  output wire [7:0] wlvl_cmd_data;
  output wire [PGW_CA_W-1:0] wlvl_cmd_ca;
  output wire [PGW_TIDX_W-1:0] wlvl_cmd_wait_idx;
  input wire rsp_valid;

  // Delay register port
  output wire wlvl_dly_req_valid;
  input wire dly_req_ready;
  output wire [2:0] wlvl_dly_req_op;
  output wire wlvl_dly_req_rank;
  output wire [PGW_GRP_W-1:0] wlvl_dly_req_group;
  output wire [PGW_LANES-1:0] wlvl_dly_req_mask;
  output wire [PGW_LANE_CODES_W-1:0] wlvl_dly_req_codes;
  input wire dly_rsp_valid;

  // Edge search
  output wire wlvl_edge_start;
  output wire wlvl_edge_abort;
  output wire [PGW_LANES-1:0] wlvl_edge_lane_en;
  output wire [PGW_LANE_CODES_W-1:0] wlvl_edge_seed;
  output wire [3:0] wlvl_edge_coarse;
  output wire [2:0] wlvl_edge_hyst;
  output wire [PGW_CNT_W-1:0] wlvl_edge_thresh;
  output wire [7:0] wlvl_edge_bound;
  input wire edge_busy;
  input wire prb_req_valid;
  output wire wlvl_prb_req_ready;
  // A search uses only lanes 0 and 1
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [PGW_LANES-1:0] prb_req_mask;
  input wire [PGW_LANE_CODES_W-1:0] prb_req_codes;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire wlvl_prb_rsp_valid;
  output wire [PGW_LANE_CNT_W-1:0] wlvl_prb_rsp_count;
  input wire edge_done;
  input wire [PGW_LANE_CODES_W-1:0] edge_left;
  input wire [PGW_LANE_CODES_W-1:0] edge_right;
  input wire [PGW_LANE_STAT_W-1:0] edge_status;

  // Training sideband
  output wire [PGW_BYTES-1:0] wlvl_dqs;
  input wire [PGW_DQ_W-1:0] phy_dq_sample;
  input wire [PGW_BYTES-1:0] phy_gate_dqs;
  input wire phy_trk_valid;
  input wire ref_due;
  input wire ref_urgent;
  output wire wlvl_ref_hold;

  // Step states
  localparam integer STATE_W = 5;
  localparam [4:0] S_IDLE = 5'd0;
  localparam [4:0] S_SNAP = 5'd1;
  localparam [4:0] S_LEVEL_ON = 5'd2;
  localparam [4:0] S_LEVEL_WAIT = 5'd3;
  localparam [4:0] S_SEARCH = 5'd4;
  localparam [4:0] S_CHECK = 5'd5;
  localparam [4:0] S_WDQS_WRITE = 5'd6;
  localparam [4:0] S_FINAL_APPLY = 5'd7;
  localparam [4:0] S_LEVEL_OFF = 5'd8;
  localparam [4:0] S_SCAN = 5'd9;
  localparam [4:0] S_SCAN_END = 5'd10;
  localparam [4:0] S_COARSE_WRITE = 5'd11;
  localparam [4:0] S_COARSE_APPLY = 5'd12;
  localparam [4:0] S_PLACE = 5'd13;
  localparam [4:0] S_GATE_COARSE = 5'd14;
  localparam [4:0] S_GATE_FINE = 5'd15;
  localparam [4:0] S_SAMPLER = 5'd16;
  localparam [4:0] S_DRAIN = 5'd17;
  localparam [4:0] S_CLEAN_OFF = 5'd18;
  localparam [4:0] S_CLEAN_RESTORE = 5'd19;
  localparam [4:0] S_FINISH = 5'd20;
  localparam [4:0] S_KILL_DRAIN = 5'd21;
  localparam [4:0] S_REF_OFF = 5'd22;
  localparam [4:0] S_REF_WAIT = 5'd23;

  function automatic [FIELD_W-1:0] field_data;
    input [PGW_FD_OFS_W-1:0] lowest;
    input [PGW_FD_WID_W-1:0] width_m1;
    input [FIELD_W-1:0] base;
    input [FIELD_W-1:0] value;
    reg [FIELD_W-1:0] mask;
    begin
      mask = ({FIELD_W{1'b1}} >> (FIELD_TOP - width_m1)) << lowest;
      field_data = (base & ~mask) | ((value << lowest) & mask);
    end
  endfunction

  // Sampled configuration
  reg rank_q;
  reg gate_q;
  reg [PGW_CNT_W-1:0] trials_q;
  reg [3:0] coarse_q;
  reg [2:0] hyst_q;
  reg [7:0] bound_q;
  reg [WAIT_W-1:0] wlmrd_q;
  reg [WAIT_W-1:0] wlo_q;
  reg [6:0] rd_operand_q;
  reg [FB_LANES_W-1:0] fb_lanes_q;
  reg [PGW_FD_MA_W-1:0] wrlev_ma_q;
  reg [PGW_FD_OFS_W-1:0] wrlev_lowest_q;
  reg [PGW_FD_WID_W-1:0] wrlev_width_q;
  reg [FIELD_W-1:0] wrlev_base_q;

  // Step state
  reg [STATE_W-1:0] state_q;
  reg act_q;
  reg cleanup_q;
  reg leveling_q;
  reg resume_q;
  reg [WAIT_W-1:0] wait_q;
  reg edge_start_q;
  reg edge_abort_q;
  reg done_q;
  reg ok_q;
  reg [PGW_ERR_W-1:0] err_q;

  // Command port
  reg cmd_valid_q;
  reg cmd_level_q;
  reg [5:0] cmd_addr_q;
  reg [7:0] cmd_data_q;
  reg [PEND_W-1:0] pending_q;

  // Delay register port
  reg dly_valid_q;
  reg dly_wait_q;
  reg [2:0] dly_op_q;
  reg [PGW_GRP_W-1:0] dly_group_q;
  reg [PGW_LANE_CODES_W-1:0] dly_codes_q;

  // Coarse scan request
  reg scan_req_q;

  // Searched lanes and seeds per byte
  reg [PGW_BYTES-1:0] lanes_q;
  reg [BYTE_CODES_W-1:0] seeds_q;
  reg again_q;

  // Scan, search judgement and final codes
  wire [PGW_BYTES-1:0] scan_mask;
  wire [BYTE_COARSE_W-1:0] scan_coarse;
  wire [BYTE_CODES_W-1:0] scan_codes;
  wire scan_end;
  wire scan_fail;
  wire search_no_pass;
  wire search_bound;
  wire [PGW_BYTES-1:0] search_low;
  wire [BYTE_CODES_W-1:0] next_seed;
  wire placed_all;
  wire [PGW_LANE_CODES_W-1:0] wdqs_lanes;
  wire [PGW_LANE_CODES_W-1:0] base_coarse_lanes;
  wire [PGW_LANE_CODES_W-1:0] coarse_lanes;
  wire [PGW_LANE_CODES_W-1:0] gate_lanes;
  wire [PGW_LANE_CODES_W-1:0] sampler_lanes;

  // Probe engine
  wire probe_busy;
  wire probe_reads_idle;
  wire probe_req_ready;
  wire probe_rsp_valid;
  wire [BYTE_CNT_W-1:0] probe_rsp_high;
  wire probe_cmd_valid;
  wire [7:0] probe_cmd_data;
  wire probe_dly_valid;
  wire [2:0] probe_dly_op;
  wire [PGW_GRP_W-1:0] probe_dly_group;
  wire [PGW_LANES-1:0] probe_dly_mask;
  wire [PGW_LANE_CODES_W-1:0] probe_dly_codes;
  wire [PGW_BYTES-1:0] probe_dqs;

  wire step_start = seq_step_start && (state_q == S_IDLE) &&
      ((seq_step_id == PGW_STEP_WLVL) || (seq_step_id == PGW_STEP_GATE));
  wire kill_now = seq_step_kill && (state_q != S_IDLE) && (state_q != S_KILL_DRAIN);
  wire abort_now = seq_step_abort && !cleanup_q && (state_q != S_IDLE) && (state_q != S_FINISH) &&
      (state_q != S_KILL_DRAIN);
  wire probe_stop = kill_now || abort_now || (state_q == S_DRAIN) || (state_q == S_KILL_DRAIN);
  wire port_cmd_valid = cmd_valid_q || probe_cmd_valid;
  wire port_dly_valid = dly_valid_q || probe_dly_valid;
  wire cmd_hs = port_cmd_valid && cmd_ready;
  wire ctl_cmd_hs = cmd_valid_q && cmd_ready;
  wire dly_hs = port_dly_valid && dly_req_ready;
  wire cmd_idle = !port_cmd_valid && (pending_q == {PEND_W{1'b0}});
  wire dly_idle = !port_dly_valid && !dly_wait_q;
  wire drained = cmd_idle && dly_idle && !probe_busy && probe_reads_idle && !edge_busy;
  wire in_search = (state_q == S_SEARCH);

  // Leave write leveling for refresh before the next probe is taken
  wire ref_leave = in_search && leveling_q && ref_urgent && prb_req_valid && probe_req_ready;
  wire search_take = in_search && !ref_leave;
  wire in_scan = (state_q == S_SCAN);

  // Sample the configuration and the table at the start
  wire [PGW_FD_MA_W-1:0] wrlev_ma = csr_table[WRLEV_DESC_LSB+PGW_FD_MA_LSB+:PGW_FD_MA_W];
  wire [PGW_FD_OFS_W-1:0] wrlev_lowest = csr_table[WRLEV_DESC_LSB+PGW_FD_OFS_LSB+:PGW_FD_OFS_W];
  wire [PGW_FD_WID_W-1:0] wrlev_width = csr_table[WRLEV_DESC_LSB+PGW_FD_WID_LSB+:PGW_FD_WID_W];
  wire [FIELD_W-1:0] wrlev_base_sp0 = csr_table[IDX_WRLEV_BASE0*PGW_TBL_W+:FIELD_W];
  wire [FIELD_W-1:0] wrlev_base_sp1 = csr_table[IDX_WRLEV_BASE1*PGW_TBL_W+:FIELD_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rank_q <= 1'b0;
      gate_q <= 1'b0;
      trials_q <= {PGW_CNT_W{1'b0}};
      coarse_q <= 4'd0;
      hyst_q <= 3'd0;
      bound_q <= 8'd0;
      wlmrd_q <= {WAIT_W{1'b0}};
      wlo_q <= {WAIT_W{1'b0}};
      rd_operand_q <= 7'd0;
      fb_lanes_q <= {FB_LANES_W{1'b0}};
      wrlev_ma_q <= {PGW_FD_MA_W{1'b0}};
      wrlev_lowest_q <= {PGW_FD_OFS_W{1'b0}};
      wrlev_width_q <= {PGW_FD_WID_W{1'b0}};
      wrlev_base_q <= {FIELD_W{1'b0}};
    end else if (step_start) begin
      rank_q <= (NUM_RANK > 1) ? seq_step_rank : 1'b0;
      gate_q <= (seq_step_id == PGW_STEP_GATE);
      trials_q <= csr_trials;
      coarse_q <= csr_coarse;
      hyst_q <= csr_hyst;
      bound_q <= csr_bound;
      wlmrd_q <= csr_table[PGW_TBL_WLMRD*PGW_TBL_W+:WAIT_W];
      wlo_q <= csr_table[PGW_TBL_WLO*PGW_TBL_W+:WAIT_W];
      rd_operand_q <= csr_table[PGW_TBL_MPC_RD_DQCAL*PGW_TBL_W+:7];
      fb_lanes_q <= {
        csr_table[PGW_TBL_LANE_WLFB1*PGW_TBL_W+:PGW_LANE_IDX_W],
        csr_table[PGW_TBL_LANE_WLFB0*PGW_TBL_W+:PGW_LANE_IDX_W]
      };
      wrlev_ma_q <= wrlev_ma;
      wrlev_lowest_q <= wrlev_lowest;
      wrlev_width_q <= wrlev_width;
      wrlev_base_q <= seq_step_sp ? wrlev_base_sp1 : wrlev_base_sp0;
    end
  end

  // Field write data
  wire [FIELD_W-1:0] level_on_data = field_data(
      wrlev_lowest_q, wrlev_width_q, wrlev_base_q, {{(FIELD_W - 1) {1'b0}}, 1'b1}
  );
  wire [FIELD_W-1:0] level_off_data = field_data(
      wrlev_lowest_q, wrlev_width_q, wrlev_base_q, {FIELD_W{1'b0}}
  );

  // Pass a byte when at least half of its samples read high
  wire [PGW_CNT_W-1:0] half_high = {1'b0, trials_q[PGW_CNT_W-1:1]} +
      {{(PGW_CNT_W - 1) {1'b0}}, trials_q[0]};

  // Update the scan and the placement in their states. Kill and abort are
  // left out to keep them off the placement adders. A value taken in their
  // clock is never read, because every step clears the scan and loads the
  // placement again before it uses them.
  wire scan_clear = (state_q == S_SNAP) && act_q && dly_idle;
  wire scan_take = in_scan && act_q && probe_rsp_valid;
  wire scan_base_load = (state_q == S_SCAN_END);
  wire place_load = (state_q == S_CHECK);
  wire place_step = (state_q == S_PLACE);

  pgw_wlvl_codes u_codes (
      .clk(clk),
      .rst_n(rst_n),
      .csr_table(csr_table),
      .step_start(step_start),
      .step_sp(seq_step_sp),
      .cfg_gate(gate_q),
      .cfg_half(half_high),
      .lanes(lanes_q),
      .again(again_q),
      .scan_clear(scan_clear),
      .scan_take(scan_take),
      .scan_base_load(scan_base_load),
      .place_load(place_load),
      .place_step(place_step),
      .probe_rsp_high(probe_rsp_high),
      .scan_mask(scan_mask),
      .scan_coarse(scan_coarse),
      .scan_codes(scan_codes),
      .scan_end(scan_end),
      .scan_fail(scan_fail),
      .edge_left(edge_left),
      .edge_right(edge_right),
      .edge_status(edge_status),
      .search_no_pass(search_no_pass),
      .search_bound(search_bound),
      .search_low(search_low),
      .next_seed(next_seed),
      .placed_all(placed_all),
      .wdqs_lanes(wdqs_lanes),
      .base_coarse_lanes(base_coarse_lanes),
      .coarse_lanes(coarse_lanes),
      .gate_lanes(gate_lanes),
      .sampler_lanes(sampler_lanes)
  );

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

  // Wait for the delay unit's response
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dly_wait_q <= 1'b0;
    end else begin
      dly_wait_q <= (dly_wait_q || dly_hs) && !dly_rsp_valid;
    end
  end

  // Follow the mode from each field write the command engine takes. The
  // write's own value decides, not the state, because an abort can leave
  // the state while the entry MRW is still presented.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      leveling_q <= 1'b0;
    end else if (step_start || seq_step_kill) begin
      leveling_q <= 1'b0;
    end else if (ctl_cmd_hs) begin
      leveling_q <= cmd_level_q && (state_q != S_KILL_DRAIN);
    end
  end

  // Step sequence
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= S_IDLE;
      act_q <= 1'b0;
      cleanup_q <= 1'b0;
      resume_q <= 1'b0;
      wait_q <= {WAIT_W{1'b0}};
      edge_start_q <= 1'b0;
      edge_abort_q <= 1'b0;
      done_q <= 1'b0;
      ok_q <= 1'b0;
      err_q <= PGW_ERR_NONE;
      cmd_valid_q <= 1'b0;
      cmd_level_q <= 1'b0;
      cmd_addr_q <= 6'd0;
      cmd_data_q <= 8'd0;
      dly_valid_q <= 1'b0;
      dly_op_q <= PGW_DLY_SNAPSHOT;
      dly_group_q <= PGW_GRP_WDQS;
      dly_codes_q <= {PGW_LANE_CODES_W{1'b0}};
      scan_req_q <= 1'b0;
      lanes_q <= {PGW_BYTES{1'b0}};
      seeds_q <= {BYTE_CODES_W{1'b0}};
      again_q <= 1'b0;
    end else begin
      done_q <= 1'b0;
      edge_start_q <= 1'b0;
      edge_abort_q <= 1'b0;
      if (ctl_cmd_hs) begin
        cmd_valid_q <= 1'b0;
      end
      if (dly_valid_q && dly_req_ready) begin
        dly_valid_q <= 1'b0;
      end
      if (scan_req_q && probe_req_ready) begin
        scan_req_q <= 1'b0;
      end

      if (kill_now) begin
        // Start nothing new and let the requests in flight finish
        edge_abort_q <= 1'b1;
        scan_req_q <= 1'b0;
        state_q <= S_KILL_DRAIN;
      end else if (abort_now) begin
        edge_abort_q <= 1'b1;
        scan_req_q <= 1'b0;
        cleanup_q <= 1'b1;
        err_q <= PGW_ERR_ABORTED;
        state_q <= S_DRAIN;
      end else begin
        case (state_q)
          S_IDLE: begin
            if (step_start) begin
              state_q <= S_SNAP;
              act_q <= 1'b0;
              cleanup_q <= 1'b0;
              resume_q <= 1'b0;
              ok_q <= 1'b0;
              err_q <= PGW_ERR_NONE;
            end
          end

          // Snapshot the codes
          S_SNAP: begin
            if (!act_q) begin
              dly_valid_q <= 1'b1;
              dly_op_q <= PGW_DLY_SNAPSHOT;
              act_q <= 1'b1;
            end else if (dly_idle) begin
              act_q   <= 1'b0;
              lanes_q <= {PGW_BYTES{1'b1}};
              seeds_q <= {BYTE_CODES_W{1'b0}};
              again_q <= 1'b0;
              state_q <= gate_q ? S_SCAN : S_LEVEL_ON;
            end
          end

          // Enter write leveling and let the devices settle
          S_LEVEL_ON: begin
            if (!act_q) begin
              cmd_valid_q <= 1'b1;
              cmd_addr_q <= wrlev_ma_q;
              cmd_data_q <= level_on_data;
              cmd_level_q <= 1'b1;
              act_q <= 1'b1;
            end else if (cmd_idle) begin
              wait_q  <= wlmrd_q;
              act_q   <= 1'b0;
              state_q <= S_LEVEL_WAIT;
            end
          end

          S_LEVEL_WAIT: begin
            if (wait_q == {WAIT_W{1'b0}}) begin
              edge_start_q <= !resume_q;
              resume_q <= 1'b0;
              state_q <= S_SEARCH;
            end else begin
              wait_q <= wait_q - 1'b1;
            end
          end

          // Serve the rising-edge search until it ends
          S_SEARCH: begin
            if (edge_done) begin
              state_q <= S_CHECK;
            end else if (ref_leave) begin
              state_q <= S_REF_OFF;
            end
          end

          // Leave write leveling, wait for the refreshes owed and enter again
          S_REF_OFF: begin
            if (!act_q) begin
              cmd_valid_q <= 1'b1;
              cmd_addr_q <= wrlev_ma_q;
              cmd_data_q <= level_off_data;
              cmd_level_q <= 1'b0;
              act_q <= 1'b1;
            end else if (cmd_idle) begin
              act_q   <= 1'b0;
              state_q <= S_REF_WAIT;
            end
          end

          S_REF_WAIT: begin
            if (!ref_due) begin
              resume_q <= 1'b1;
              state_q  <= S_LEVEL_ON;
            end
          end

          // Keep the edges and judge them
          S_CHECK: begin
            if (search_no_pass || search_bound) begin
              err_q <= search_no_pass ? PGW_ERR_NO_PASS : PGW_ERR_BOUND;
              cleanup_q <= 1'b1;
              state_q <= S_DRAIN;
            end else if (search_low != {PGW_BYTES{1'b0}}) begin
              lanes_q <= search_low;
              seeds_q <= next_seed;
              again_q <= 1'b1;
              edge_start_q <= 1'b1;
              state_q <= S_SEARCH;
            end else begin
              state_q <= gate_q ? S_PLACE : S_WDQS_WRITE;
            end
          end

          // Set the write DQS codes at the rising edges
          S_WDQS_WRITE: begin
            if (!act_q) begin
              dly_valid_q <= 1'b1;
              dly_op_q <= PGW_DLY_WRITE;
              dly_group_q <= PGW_GRP_WDQS;
              dly_codes_q <= wdqs_lanes;
              act_q <= 1'b1;
            end else if (dly_idle) begin
              act_q   <= 1'b0;
              state_q <= S_FINAL_APPLY;
            end
          end

          S_FINAL_APPLY: begin
            if (!act_q) begin
              dly_valid_q <= 1'b1;
              dly_op_q <= PGW_DLY_APPLY;
              act_q <= 1'b1;
            end else if (dly_idle) begin
              act_q   <= 1'b0;
              state_q <= gate_q ? S_FINISH : S_LEVEL_OFF;
            end
          end

          // Leave write leveling
          S_LEVEL_OFF: begin
            if (!act_q) begin
              cmd_valid_q <= 1'b1;
              cmd_addr_q <= wrlev_ma_q;
              cmd_data_q <= level_off_data;
              cmd_level_q <= 1'b0;
              act_q <= 1'b1;
            end else if (cmd_idle) begin
              act_q   <= 1'b0;
              state_q <= S_FINISH;
            end
          end

          // Scan the gate a quarter CK at a time until each byte reads high
          S_SCAN: begin
            if (!act_q) begin
              scan_req_q <= 1'b1;
              act_q <= 1'b1;
            end else if (probe_rsp_valid) begin
              act_q <= 1'b0;
              if (scan_end) begin
                state_q <= S_SCAN_END;
              end
            end
          end

          // Fail a byte that never read high or read high at position 0
          S_SCAN_END: begin
            if (scan_fail) begin
              err_q <= PGW_ERR_NO_PASS;
              cleanup_q <= 1'b1;
              state_q <= S_DRAIN;
            end else begin
              state_q <= S_COARSE_WRITE;
            end
          end

          // Hold the coarse fields below the edges for the fine search
          S_COARSE_WRITE: begin
            if (!act_q) begin
              dly_valid_q <= 1'b1;
              dly_op_q <= PGW_DLY_WRITE;
              dly_group_q <= PGW_GRP_GATE_COARSE;
              dly_codes_q <= base_coarse_lanes;
              act_q <= 1'b1;
            end else if (dly_idle) begin
              act_q   <= 1'b0;
              state_q <= S_COARSE_APPLY;
            end
          end

          S_COARSE_APPLY: begin
            if (!act_q) begin
              dly_valid_q <= 1'b1;
              dly_op_q <= PGW_DLY_APPLY;
              act_q <= 1'b1;
            end else if (dly_idle) begin
              act_q <= 1'b0;
              edge_start_q <= 1'b1;
              state_q <= S_SEARCH;
            end
          end

          // Split the gate position into its coarse and fine fields
          S_PLACE: begin
            if (placed_all) begin
              state_q <= S_GATE_COARSE;
            end
          end

          S_GATE_COARSE: begin
            if (!act_q) begin
              dly_valid_q <= 1'b1;
              dly_op_q <= PGW_DLY_WRITE;
              dly_group_q <= PGW_GRP_GATE_COARSE;
              dly_codes_q <= coarse_lanes;
              act_q <= 1'b1;
            end else if (dly_idle) begin
              act_q   <= 1'b0;
              state_q <= S_GATE_FINE;
            end
          end

          S_GATE_FINE: begin
            if (!act_q) begin
              dly_valid_q <= 1'b1;
              dly_op_q <= PGW_DLY_WRITE;
              dly_group_q <= PGW_GRP_GATE;
              dly_codes_q <= gate_lanes;
              act_q <= 1'b1;
            end else if (dly_idle) begin
              act_q   <= 1'b0;
              state_q <= S_SAMPLER;
            end
          end

          S_SAMPLER: begin
            if (!act_q) begin
              dly_valid_q <= 1'b1;
              dly_op_q <= PGW_DLY_WRITE;
              dly_group_q <= PGW_GRP_TRK;
              dly_codes_q <= sampler_lanes;
              act_q <= 1'b1;
            end else if (dly_idle) begin
              act_q   <= 1'b0;
              state_q <= S_FINAL_APPLY;
            end
          end

          // Let every request, response and burst in flight finish
          S_DRAIN: begin
            if (drained) begin
              act_q   <= 1'b0;
              state_q <= leveling_q ? S_CLEAN_OFF : S_CLEAN_RESTORE;
            end
          end

          S_CLEAN_OFF: begin
            if (!act_q) begin
              cmd_valid_q <= 1'b1;
              cmd_addr_q <= wrlev_ma_q;
              cmd_data_q <= level_off_data;
              cmd_level_q <= 1'b0;
              act_q <= 1'b1;
            end else if (cmd_idle) begin
              act_q   <= 1'b0;
              state_q <= S_CLEAN_RESTORE;
            end
          end

          S_CLEAN_RESTORE: begin
            if (!act_q) begin
              dly_valid_q <= 1'b1;
              dly_op_q <= PGW_DLY_RESTORE;
              act_q <= 1'b1;
            end else if (dly_idle) begin
              act_q   <= 1'b0;
              state_q <= S_FINISH;
            end
          end

          // End a killed step without reporting
          S_KILL_DRAIN: begin
            if (drained) begin
              state_q <= S_IDLE;
            end
          end

          S_FINISH: begin
            done_q  <= 1'b1;
            ok_q    <= !cleanup_q;
            state_q <= S_IDLE;
          end

          default: begin
            state_q <= S_IDLE;
            act_q   <= 1'b0;
          end
        endcase
      end
    end
  end

  // Route the probe requests of the scan and of the search
  wire req_valid = in_scan ? scan_req_q : (search_take && prb_req_valid);
  wire [PGW_BYTES-1:0] req_mask = in_scan ? scan_mask : prb_req_mask[PGW_BYTES-1:0];
  wire [BYTE_CODES_W-1:0] req_fine = in_scan ? scan_codes : prb_req_codes[BYTE_CODES_W-1:0];

  pgw_wlvl_probe u_probe (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_gate(gate_q),
      .cfg_trials(trials_q),
      .cfg_wlo(wlo_q),
      .cfg_fb_lanes(fb_lanes_q),
      .cfg_rd_operand(rd_operand_q),
      .probe_stop(probe_stop),
      .probe_busy(probe_busy),
      .probe_reads_idle(probe_reads_idle),
      .req_valid(req_valid),
      .probe_req_ready(probe_req_ready),
      .req_mask(req_mask),
      .req_coarse_en(in_scan),
      .req_coarse(scan_coarse),
      .req_fine(req_fine),
      .probe_rsp_valid(probe_rsp_valid),
      .probe_rsp_high(probe_rsp_high),
      .probe_cmd_valid(probe_cmd_valid),
      .cmd_ready(cmd_ready && !cmd_valid_q),
      .probe_cmd_data(probe_cmd_data),
      .rsp_valid(rsp_valid),
      .probe_dly_valid(probe_dly_valid),
      .dly_req_ready(dly_req_ready && !dly_valid_q),
      .probe_dly_op(probe_dly_op),
      .probe_dly_group(probe_dly_group),
      .probe_dly_mask(probe_dly_mask),
      .probe_dly_codes(probe_dly_codes),
      .dly_rsp_valid(dly_rsp_valid),
      .probe_dqs(probe_dqs),
      .phy_dq_sample(phy_dq_sample),
      .phy_gate_dqs(phy_gate_dqs),
      .phy_trk_valid(phy_trk_valid)
  );

  // Step outputs
  assign wlvl_done = done_q;
  assign wlvl_ok = ok_q;
  assign wlvl_err = err_q;
  assign wlvl_busy = (state_q != S_IDLE);

  // Command port outputs, read bursts from the probe engine
  assign wlvl_cmd_valid = port_cmd_valid;
  assign wlvl_cmd_op = probe_cmd_valid ? PGW_OP_MPC_RD : PGW_OP_MRW;
  assign wlvl_cmd_rank = rank_q;
  assign wlvl_cmd_addr = cmd_addr_q;
  assign wlvl_cmd_data = probe_cmd_valid ? probe_cmd_data : cmd_data_q;
  assign wlvl_cmd_ca = {PGW_CA_W{1'b0}};
  assign wlvl_cmd_wait_idx = PGW_T_NONE;

  // Delay register port outputs
  assign wlvl_dly_req_valid = port_dly_valid;
  assign wlvl_dly_req_op = dly_valid_q ? dly_op_q : probe_dly_op;
  assign wlvl_dly_req_rank = rank_q;
  assign wlvl_dly_req_group = dly_valid_q ? dly_group_q : probe_dly_group;
  assign wlvl_dly_req_mask = dly_valid_q ? BYTE_LANES : probe_dly_mask;
  assign wlvl_dly_req_codes = dly_valid_q ? dly_codes_q : probe_dly_codes;

  // Edge search outputs
  assign wlvl_edge_start = edge_start_q;
  assign wlvl_edge_abort = edge_abort_q;
  assign wlvl_edge_lane_en = {{(PGW_LANES - PGW_BYTES) {1'b0}}, lanes_q};
  assign wlvl_edge_seed = {{(PGW_LANE_CODES_W - BYTE_CODES_W) {1'b0}}, seeds_q};
  assign wlvl_edge_coarse = coarse_q;
  assign wlvl_edge_hyst = hyst_q;
  assign wlvl_edge_thresh = half_high;
  assign wlvl_edge_bound = bound_q;
  assign wlvl_prb_req_ready = search_take && probe_req_ready;
  assign wlvl_prb_rsp_valid = in_search && probe_rsp_valid;
  assign wlvl_prb_rsp_count = {{(PGW_LANE_CNT_W - BYTE_CNT_W) {1'b0}}, probe_rsp_high};

  assign wlvl_dqs = probe_dqs;

  // Hold refresh off from the presented entry write on
  assign wlvl_ref_hold = leveling_q || (cmd_valid_q && cmd_level_q);

endmodule
