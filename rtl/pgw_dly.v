// Shadow, active and snapshot codes

module pgw_dly (
    clk,
    rst_n,
    dfi_window_open,
    csr_default_code,
    csr_step_limit,
    csr_vref_ca_boot,
    csr_vref_dq_boot,
    csr_hvref_boot,
    dly_fsp,
    dly_dev_reset,
    dly_commit_ca,
    dly_commit_dq,
    dly_commit_rank,
    dly_commit_code,
    dly_req_valid,
    dly_req_ready,
    dly_req_op,
    dly_req_rank,
    dly_req_group,
    dly_req_mask,
    dly_req_codes,
    dly_rsp_valid,
    dly_rsp_at_target,
    dly_rd_rank,
    dly_rd_slot,
    dly_rd_data,
    dly_ca_code,
    dly_cs_code,
    dly_wdqs_code,
    dly_gate_code,
    dly_gate_coarse,
    dly_trk_code,
    dly_rdq_code,
    dly_wdq_code,
    dly_hvref_code,
    dly_vref_ca,
    dly_vref_dq,
    dly_taps_per_ck,
    dly_rsp_sat
);

  parameter integer NUM_RANK = 2;

  `include "pgw_defs.vh"
  `include "pgw_regs.vh"

  input wire clk;
  input wire rst_n;

  // Configuration
  input wire dfi_window_open;
  input wire [PGW_TAP_W-1:0] csr_default_code;
  input wire [3:0] csr_step_limit;
  input wire [PGW_VCODE_W-1:0] csr_vref_ca_boot;
  input wire [PGW_VCODE_W-1:0] csr_vref_dq_boot;
  input wire [PGW_VCODE_W-1:0] csr_hvref_boot;

  // FSP copy that the requests commit to, and the devices held in reset
  input wire dly_fsp;
  input wire dly_dev_reset;

  // Committed VREF values, in the issue clock of the command that sets them
  input wire dly_commit_ca;
  input wire dly_commit_dq;
  input wire dly_commit_rank;
  input wire [PGW_VCODE_W-1:0] dly_commit_code;

  // Request port
  input wire dly_req_valid;
  output wire dly_req_ready;
  input wire [2:0] dly_req_op;
  input wire dly_req_rank;
  input wire [PGW_GRP_W-1:0] dly_req_group;
  input wire [PGW_LANES-1:0] dly_req_mask;
  input wire [PGW_LANE_CODES_W-1:0] dly_req_codes;
  output wire dly_rsp_valid;
  output wire dly_rsp_at_target;

  // Read port
  input wire dly_rd_rank;
  input wire [PGW_SLOT_W-1:0] dly_rd_slot;
  output wire [PGW_TAP_W-1:0] dly_rd_data;

  // PHY codes
  output wire [NUM_RANK*PGW_CA_W*PGW_TAP_W-1:0] dly_ca_code;
  output wire [NUM_RANK*PGW_TAP_W-1:0] dly_cs_code;
  output wire [NUM_RANK*PGW_BYTES*PGW_TAP_W-1:0] dly_wdqs_code;
  output wire [NUM_RANK*PGW_BYTES*PGW_TAP_W-1:0] dly_gate_code;
  output wire [NUM_RANK*PGW_BYTES*PGW_COARSE_W-1:0] dly_gate_coarse;
  output wire [NUM_RANK*PGW_BYTES*PGW_TAP_W-1:0] dly_trk_code;
  output wire [NUM_RANK*PGW_LANES*PGW_TAP_W-1:0] dly_rdq_code;
  output wire [NUM_RANK*PGW_LANES*PGW_TAP_W-1:0] dly_wdq_code;
  output wire [PGW_VCODE_W-1:0] dly_hvref_code;
  output wire [NUM_RANK*PGW_VCODE_W-1:0] dly_vref_ca;
  output wire [NUM_RANK*PGW_VCODE_W-1:0] dly_vref_dq;

  // Tracking moves
  input wire [7:0] dly_taps_per_ck;
  output wire dly_rsp_sat;

  localparam integer SLOTS = PGW_NUM_DLY_SLOTS;
  localparam integer RANK_CODES_W = SLOTS * PGW_TAP_W;
  localparam integer STEP_W = 4;
  localparam integer READ_RANKS = 2;
  localparam integer READ_SLOTS = 1 << PGW_SLOT_W;
  localparam integer OFFSET_W = 8;
  localparam integer MOVE_W = 2;
  localparam integer POS_W = 10;
  localparam integer MOVE_RES_W = 1 + PGW_COARSE_W + 2 * PGW_TAP_W;
  localparam [PGW_COARSE_W-1:0] COARSE_MAX = {PGW_COARSE_W{1'b1}};
  localparam [MOVE_W-1:0] MOVE_LATER = 2'b01;
  localparam [MOVE_W-1:0] MOVE_EARLIER = 2'b10;
  localparam signed [POS_W-1:0] POS_MAX = PGW_TAP_MAX[POS_W-1:0];
  localparam signed [POS_W-1:0] POS_ZERO = 0;

  // Slot kinds
  localparam integer KIND_DELAY = 0;
  localparam integer KIND_COARSE = 1;
  localparam integer KIND_VREF_CA = 2;
  localparam integer KIND_VREF_DQ = 3;
  localparam integer KIND_HVREF = 4;

  // Group of a slot
  function automatic [PGW_GRP_W-1:0] slot_group;
    input integer slot;
    begin
      if (slot >= PGW_SLOT_HVREF) slot_group = PGW_GRP_HVREF;
      else if (slot >= PGW_SLOT_VREF_DQ) slot_group = PGW_GRP_VREF_DQ;
      else if (slot >= PGW_SLOT_VREF_CA) slot_group = PGW_GRP_VREF_CA;
      else if (slot >= PGW_SLOT_WDQ) slot_group = PGW_GRP_WDQ;
      else if (slot >= PGW_SLOT_RDQ) slot_group = PGW_GRP_RDQ;
      else if (slot >= PGW_SLOT_TRK) slot_group = PGW_GRP_TRK;
      else if (slot >= PGW_SLOT_GATE_COARSE) slot_group = PGW_GRP_GATE_COARSE;
      else if (slot >= PGW_SLOT_GATE) slot_group = PGW_GRP_GATE;
      else if (slot >= PGW_SLOT_WDQS) slot_group = PGW_GRP_WDQS;
      else if (slot >= PGW_SLOT_CS) slot_group = PGW_GRP_CS;
      else slot_group = PGW_GRP_CA;
    end
  endfunction

  // Lane of a slot within its group
  function automatic integer slot_lane;
    input integer slot;
    begin
      if (slot >= PGW_SLOT_HVREF) slot_lane = slot - PGW_SLOT_HVREF;
      else if (slot >= PGW_SLOT_VREF_DQ) slot_lane = slot - PGW_SLOT_VREF_DQ;
      else if (slot >= PGW_SLOT_VREF_CA) slot_lane = slot - PGW_SLOT_VREF_CA;
      else if (slot >= PGW_SLOT_WDQ) slot_lane = slot - PGW_SLOT_WDQ;
      else if (slot >= PGW_SLOT_RDQ) slot_lane = slot - PGW_SLOT_RDQ;
      else if (slot >= PGW_SLOT_TRK) slot_lane = slot - PGW_SLOT_TRK;
      else if (slot >= PGW_SLOT_GATE_COARSE) slot_lane = slot - PGW_SLOT_GATE_COARSE;
      else if (slot >= PGW_SLOT_GATE) slot_lane = slot - PGW_SLOT_GATE;
      else if (slot >= PGW_SLOT_WDQS) slot_lane = slot - PGW_SLOT_WDQS;
      else if (slot >= PGW_SLOT_CS) slot_lane = slot - PGW_SLOT_CS;
      else slot_lane = slot - PGW_SLOT_CA;
    end
  endfunction

  // Kind of a slot
  function automatic integer slot_kind;
    input integer slot;
    begin
      if (slot == PGW_SLOT_HVREF) slot_kind = KIND_HVREF;
      else if (slot == PGW_SLOT_VREF_DQ) slot_kind = KIND_VREF_DQ;
      else if (slot == PGW_SLOT_VREF_CA) slot_kind = KIND_VREF_CA;
      else if (slot_group(slot) == PGW_GRP_GATE_COARSE) slot_kind = KIND_COARSE;
      else slot_kind = KIND_DELAY;
    end
  endfunction

  // Check a combined position for the fine range
  function automatic in_range;
    input signed [POS_W-1:0] code;
    begin
      in_range = (code >= POS_ZERO) && (code <= POS_MAX);
    end
  endfunction

  // Move the gate and the sampler of one byte together, with carry and borrow
  function automatic [MOVE_RES_W-1:0] byte_move;
    input [PGW_COARSE_W-1:0] coarse;
    input [PGW_TAP_W-1:0] gate;
    input [PGW_TAP_W-1:0] sampler;
    input [MOVE_W-1:0] move;
    input [7:0] taps;
    reg signed [POS_W-1:0] step;
    reg signed [POS_W-1:0] span;
    reg signed [POS_W-1:0] gate_next;
    reg signed [POS_W-1:0] sampler_next;
    reg signed [POS_W-1:0] gate_wrap;
    reg signed [POS_W-1:0] sampler_wrap;
    reg over;
    reg under;
    reg wrap_ok;
    begin
      step = (move == MOVE_LATER) ? 1 : ((move == MOVE_EARLIER) ? -1 : 0);
      span = $signed({{(POS_W - 8) {1'b0}}, taps});
      gate_next = $signed({{(POS_W - PGW_TAP_W) {1'b0}}, gate}) + step;
      sampler_next = $signed({{(POS_W - PGW_TAP_W) {1'b0}}, sampler}) + step;
      over = (gate_next > POS_MAX) || (sampler_next > POS_MAX);
      under = (gate_next < POS_ZERO) || (sampler_next < POS_ZERO);
      gate_wrap = over ? gate_next - span : gate_next + span;
      sampler_wrap = over ? sampler_next - span : sampler_next + span;
      wrap_ok = in_range(gate_wrap) && in_range(sampler_wrap);
      byte_move = {1'b0, coarse, gate, sampler};
      if (!over && !under) begin
        byte_move = {1'b0, coarse, gate_next[PGW_TAP_W-1:0], sampler_next[PGW_TAP_W-1:0]};
      end else if (over && coarse != COARSE_MAX && wrap_ok) begin
        byte_move = {1'b0, coarse + 1'b1, gate_wrap[PGW_TAP_W-1:0], sampler_wrap[PGW_TAP_W-1:0]};
      end else if (under && coarse != 0 && wrap_ok) begin
        byte_move = {1'b0, coarse - 1'b1, gate_wrap[PGW_TAP_W-1:0], sampler_wrap[PGW_TAP_W-1:0]};
      end else begin
        byte_move = {1'b1, coarse, gate, sampler};
      end
    end
  endfunction

  reg dly_go_q;
  reg dly_waits_q;
  reg dly_write_q;
  reg dly_apply_q;
  reg dly_limit_q;
  reg dly_snapshot_q;
  reg dly_restore_q;
  reg dly_defaults_q;
  reg dly_track_q;
  reg dly_mark_q;
  reg dly_rank_q;
  reg dly_fsp_q;
  reg [PGW_GRP_W-1:0] dly_group_q;
  reg [PGW_LANES-1:0] dly_mask_q;
  reg [PGW_LANE_CODES_W-1:0] dly_codes_q;
  reg dly_rsp_valid_q;
  reg dly_sat_q;
  reg [PGW_TAP_W-1:0] dly_rd_data_q;

  wire [NUM_RANK*RANK_CODES_W-1:0] dly_active_flat;
  wire [NUM_RANK*RANK_CODES_W-1:0] dly_shadow_flat;
  wire op_waits;
  wire req_fire;
  wire rank_ok;
  wire dly_act;
  wire do_write;
  wire do_apply;
  wire do_limit;
  wire do_snapshot;
  wire do_restore;
  wire do_defaults;
  wire do_track;
  wire do_mark;
  wire [NUM_RANK*PGW_LANES-1:0] target_sat;
  wire [NUM_RANK*PGW_BYTES-1:0] move_sat;
  wire [NUM_RANK*PGW_BYTES*PGW_COARSE_W-1:0] move_coarse;
  wire [NUM_RANK*PGW_BYTES*PGW_TAP_W-1:0] move_gate;
  wire [NUM_RANK*PGW_BYTES*PGW_TAP_W-1:0] move_sampler;
  wire [OFFSET_W-1:0] track_offset = dly_codes_q[OFFSET_W-1:0];
  wire signed [POS_W-1:0] offset_wide = $signed(
      {{(POS_W - OFFSET_W) {track_offset[OFFSET_W-1]}}, track_offset}
  );
  wire [READ_RANKS*READ_SLOTS*PGW_TAP_W-1:0] read_flat;

  // Accept one request at a time, and hold code changes until the window opens
  assign op_waits = (dly_req_op == PGW_DLY_APPLY) || (dly_req_op == PGW_DLY_APPLY_LIMIT) ||
      (dly_req_op == PGW_DLY_RESTORE) || (dly_req_op == PGW_DLY_DEFAULTS);
  assign dly_req_ready = !dly_go_q && !dly_rsp_valid_q && (!op_waits || dfi_window_open);
  assign req_fire = dly_req_valid && dly_req_ready;

  // Ignore requests for a rank the build does not have
  assign rank_ok = (NUM_RANK > 1) || !dly_req_rank;

  // Register the request and its decoded operation, and act on it in the next
  // clock, so that the owner select in front of the port does not share a
  // clock with the fan-out to every code register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dly_go_q <= 1'b0;
      dly_waits_q <= 1'b0;
      dly_write_q <= 1'b0;
      dly_apply_q <= 1'b0;
      dly_limit_q <= 1'b0;
      dly_snapshot_q <= 1'b0;
      dly_restore_q <= 1'b0;
      dly_defaults_q <= 1'b0;
      dly_track_q <= 1'b0;
      dly_mark_q <= 1'b0;
    end else if (req_fire) begin
      dly_go_q <= 1'b1;
      dly_waits_q <= op_waits;
      dly_write_q <= rank_ok && (dly_req_op == PGW_DLY_WRITE);
      dly_apply_q <= rank_ok && (dly_req_op == PGW_DLY_APPLY);
      dly_limit_q <= rank_ok && (dly_req_op == PGW_DLY_APPLY_LIMIT);
      dly_snapshot_q <= rank_ok && (dly_req_op == PGW_DLY_SNAPSHOT);
      dly_restore_q <= rank_ok && (dly_req_op == PGW_DLY_RESTORE);
      dly_defaults_q <= rank_ok && (dly_req_op == PGW_DLY_DEFAULTS);
      dly_track_q <= rank_ok && (dly_req_op == PGW_DLY_TRACK);
      dly_mark_q <= rank_ok && (dly_req_op == PGW_DLY_MARK);
    end else if (dly_act) begin
      dly_go_q <= 1'b0;
    end
  end

  // Take the request fields in every clock with nothing taken, so that the
  // wide fields do not wait for the ready decode
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dly_rank_q  <= 1'b0;
      dly_fsp_q   <= 1'b0;
      dly_group_q <= {PGW_GRP_W{1'b0}};
      dly_mask_q  <= {PGW_LANES{1'b0}};
      dly_codes_q <= {PGW_LANE_CODES_W{1'b0}};
    end else if (!dly_go_q) begin
      dly_rank_q  <= dly_req_rank;
      dly_fsp_q   <= dly_fsp;
      dly_group_q <= dly_req_group;
      dly_mask_q  <= dly_req_mask;
      dly_codes_q <= dly_req_codes;
    end
  end

  // Act on the registered request. An owner keeps the window open until its
  // answer, but a request that changes active codes still waits here for an
  // open window, so that no active code changes in MC or RESET.
  assign dly_act = dly_go_q && (!dly_waits_q || dfi_window_open);

  assign do_write = dly_act && dly_write_q;
  assign do_apply = dly_act && dly_apply_q;
  assign do_limit = dly_act && dly_limit_q;
  assign do_snapshot = dly_act && dly_snapshot_q;
  assign do_restore = dly_act && dly_restore_q;
  assign do_defaults = dly_act && dly_defaults_q;
  assign do_track = dly_act && dly_track_q;
  assign do_mark = dly_act && dly_mark_q;

  // Code registers
  genvar r;
  genvar s;
  generate
    for (r = 0; r < NUM_RANK; r = r + 1) begin : g_rank
      for (s = 0; s < SLOTS; s = s + 1) begin : g_slot
        localparam [PGW_GRP_W-1:0] GROUP = slot_group(s);
        localparam integer LANE = slot_lane(s);
        localparam integer KIND = slot_kind(s);
        localparam integer WIDTH = (KIND == KIND_COARSE) ? PGW_COARSE_W : PGW_TAP_W;
        localparam [PGW_TAP_W-1:0] RESET_CODE = (KIND == KIND_DELAY) ?
            PGW_RST_DEFAULT_CODE[PGW_TAP_W-1:0] : (KIND == KIND_COARSE) ? {PGW_TAP_W{1'b0}} :
            PGW_RST_VREF_MAP[PGW_VM_START_LSB+:PGW_VCODE_W];

        reg [WIDTH-1:0] shadow_q;
        reg [WIDTH-1:0] active_q;
        reg [WIDTH-1:0] snap_q;

        wire [WIDTH-1:0] default_code;
        wire [WIDTH-1:0] write_code;
        wire [WIDTH-1:0] apply_limit_code;
        wire [WIDTH-1:0] track_code;
        wire write_hit;
        wire track_hit;

        // Select the defaults value
        if (KIND == KIND_VREF_CA) begin : g_default_vref_ca
          assign default_code = csr_vref_ca_boot;
        end else if (KIND == KIND_VREF_DQ) begin : g_default_vref_dq
          assign default_code = csr_vref_dq_boot;
        end else if (KIND == KIND_HVREF) begin : g_default_hvref
          assign default_code = csr_hvref_boot;
        end else if (KIND == KIND_COARSE) begin : g_default_coarse
          assign default_code = {WIDTH{1'b0}};
        end else begin : g_default_delay
          assign default_code = csr_default_code;
        end

        // Match the write to this slot
        assign write_hit = do_write && (dly_rank_q == r) && (dly_group_q == GROUP) &&
            dly_mask_q[LANE];
        assign write_code = dly_codes_q[LANE*PGW_TAP_W+:WIDTH];

        // Step the write DQ codes toward the shadow by at most the limit. Other
        // codes take the shadow at once, so a gate carry lands in one apply.
        if (GROUP == PGW_GRP_WDQ) begin : g_apply_limited
          wire [WIDTH:0] limit = {{(WIDTH + 1 - STEP_W) {1'b0}}, csr_step_limit};
          wire [WIDTH:0] rise = {1'b0, shadow_q} - {1'b0, active_q};
          wire [WIDTH:0] fall = {1'b0, active_q} - {1'b0, shadow_q};

          assign apply_limit_code = (shadow_q > active_q) ?
              ((rise <= limit) ? shadow_q : active_q + limit[WIDTH-1:0]) :
              ((fall <= limit) ? shadow_q : active_q - limit[WIDTH-1:0]);
        end else begin : g_apply_full
          assign apply_limit_code = shadow_q;
        end

        // Form the tracking target or move of this slot
        if (GROUP == PGW_GRP_WDQ) begin : g_track_wdq
          reg [PGW_TAP_W-1:0] trained_q;
          wire signed [POS_W-1:0] trained_wide = $signed({{(POS_W - PGW_TAP_W) {1'b0}}, trained_q});
          wire signed [POS_W-1:0] target_sum = trained_wide + offset_wide;

          assign track_hit = do_track && (dly_rank_q == r) && dly_mask_q[LANE];
          assign track_code = (target_sum < POS_ZERO) ? {WIDTH{1'b0}} :
              ((target_sum > POS_MAX) ? {WIDTH{1'b1}} : target_sum[WIDTH-1:0]);
          assign target_sat[r*PGW_LANES+LANE] = track_hit && ((target_sum < POS_ZERO) ||
              (target_sum > POS_MAX));

          // Keep the trained code
          always @(posedge clk or negedge rst_n) begin
            if (!rst_n) begin
              trained_q <= RESET_CODE;
            end else if (do_mark && (dly_rank_q == r) && dly_mask_q[LANE]) begin
              trained_q <= active_q;
            end
          end
        end else if (GROUP == PGW_GRP_GATE) begin : g_track_gate
          assign track_hit  = do_track && (dly_rank_q == r);
          assign track_code = move_gate[(r*PGW_BYTES+LANE)*PGW_TAP_W+:PGW_TAP_W];
        end else if (GROUP == PGW_GRP_GATE_COARSE) begin : g_track_coarse
          assign track_hit  = do_track && (dly_rank_q == r);
          assign track_code = move_coarse[(r*PGW_BYTES+LANE)*PGW_COARSE_W+:PGW_COARSE_W];
        end else if (GROUP == PGW_GRP_TRK) begin : g_track_sampler
          assign track_hit  = do_track && (dly_rank_q == r);
          assign track_code = move_sampler[(r*PGW_BYTES+LANE)*PGW_TAP_W+:PGW_TAP_W];
        end else begin : g_track_none
          assign track_hit  = 1'b0;
          assign track_code = shadow_q;
        end

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            shadow_q <= RESET_CODE[WIDTH-1:0];
            active_q <= RESET_CODE[WIDTH-1:0];
            snap_q   <= RESET_CODE[WIDTH-1:0];
          end else begin
            if (write_hit) begin
              shadow_q <= write_code;
            end
            if (do_apply) begin
              active_q <= shadow_q;
            end
            if (track_hit) begin
              shadow_q <= track_code;
            end
            if (do_limit) begin
              active_q <= apply_limit_code;
            end
            if (do_snapshot) begin
              snap_q <= active_q;
            end
            if (do_restore) begin
              shadow_q <= snap_q;
              active_q <= snap_q;
            end
            if (do_defaults) begin
              shadow_q <= default_code;
              active_q <= default_code;
            end
          end
        end

        // Drive the PHY code of this slot
        if (GROUP == PGW_GRP_CA) begin : g_ca
          assign dly_ca_code[(r*PGW_CA_W+LANE)*PGW_TAP_W+:PGW_TAP_W] = active_q;
        end else if (GROUP == PGW_GRP_CS) begin : g_cs
          assign dly_cs_code[r*PGW_TAP_W+:PGW_TAP_W] = active_q;
        end else if (GROUP == PGW_GRP_WDQS) begin : g_wdqs
          assign dly_wdqs_code[(r*PGW_BYTES+LANE)*PGW_TAP_W+:PGW_TAP_W] = active_q;
        end else if (GROUP == PGW_GRP_GATE) begin : g_gate
          assign dly_gate_code[(r*PGW_BYTES+LANE)*PGW_TAP_W+:PGW_TAP_W] = active_q;
        end else if (GROUP == PGW_GRP_GATE_COARSE) begin : g_gate_coarse
          assign dly_gate_coarse[(r*PGW_BYTES+LANE)*PGW_COARSE_W+:PGW_COARSE_W] = active_q;
        end else if (GROUP == PGW_GRP_TRK) begin : g_trk
          assign dly_trk_code[(r*PGW_BYTES+LANE)*PGW_TAP_W+:PGW_TAP_W] = active_q;
        end else if (GROUP == PGW_GRP_RDQ) begin : g_rdq
          assign dly_rdq_code[(r*PGW_LANES+LANE)*PGW_TAP_W+:PGW_TAP_W] = active_q;
        end else if (GROUP == PGW_GRP_WDQ) begin : g_wdq
          assign dly_wdq_code[(r*PGW_LANES+LANE)*PGW_TAP_W+:PGW_TAP_W] = active_q;
        end else if (GROUP == PGW_GRP_HVREF && r == 0) begin : g_hvref
          assign dly_hvref_code = active_q;
        end

        assign dly_active_flat[(r*SLOTS+s)*PGW_TAP_W+:PGW_TAP_W] = {
          {(PGW_TAP_W - WIDTH) {1'b0}}, active_q
        };
        assign dly_shadow_flat[(r*SLOTS+s)*PGW_TAP_W+:PGW_TAP_W] = {
          {(PGW_TAP_W - WIDTH) {1'b0}}, shadow_q
        };
      end
    end
  endgenerate

  // Keep the committed VREF(CA) and VREF(DQ) of each rank and FSP copy. Only
  // the owner's commit in the issue clock of the command changes one, so a
  // slot write and apply, as every sweep row makes, never reaches a mirror.
  localparam integer COPIES = 2;
  localparam integer MIRROR_W = 2 * PGW_VCODE_W;

  // Every mirror of every rank, for the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NUM_RANK*COPIES*MIRROR_W-1:0] dly_mirror_flat;
  /* verilator lint_on UNUSEDSIGNAL */

  // Note a device reset, after which the next defaults loads the boot values
  reg boot_due_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      boot_due_q <= 1'b1;
    end else if (dly_dev_reset) begin
      boot_due_q <= 1'b1;
    end else if (do_defaults) begin
      boot_due_q <= 1'b0;
    end
  end

  wire boot_load = do_defaults && (boot_due_q || dly_dev_reset);

  generate
    for (r = 0; r < NUM_RANK; r = r + 1) begin : g_mirror
      wire commit_rank = (dly_commit_rank == r);
      wire commit_ca = dly_commit_ca && commit_rank;
      wire commit_dq = dly_commit_dq && commit_rank;
      reg [MIRROR_W-1:0] mirror_q[0:COPIES-1];
      reg [MIRROR_W-1:0] mirror_snap_q[0:COPIES-1];
      integer f;

      // Boot values, cleanup restore and commits of both copies
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          for (f = 0; f < COPIES; f = f + 1) begin
            mirror_q[f] <= {MIRROR_W{1'b0}};
            mirror_snap_q[f] <= {MIRROR_W{1'b0}};
          end
        end else begin
          for (f = 0; f < COPIES; f = f + 1) begin
            if (boot_load) begin
              mirror_q[f] <= {csr_vref_dq_boot, csr_vref_ca_boot};
            end else if (do_restore && (dly_fsp_q == f[0])) begin
              mirror_q[f] <= mirror_snap_q[f];
            end
            if (dly_fsp == f[0]) begin
              if (commit_ca) mirror_q[f][0+:PGW_VCODE_W] <= dly_commit_code;
              if (commit_dq) mirror_q[f][PGW_VCODE_W+:PGW_VCODE_W] <= dly_commit_code;
            end
            if (do_snapshot) begin
              mirror_snap_q[f] <= mirror_q[f];
            end
          end
        end
      end

      assign dly_mirror_flat[r*COPIES*MIRROR_W+:COPIES*MIRROR_W] = {mirror_q[1], mirror_q[0]};

      // Present the copy that the owner writes
      wire [MIRROR_W-1:0] mirror_now = dly_fsp ? mirror_q[1] : mirror_q[0];
      assign dly_vref_ca[r*PGW_VCODE_W+:PGW_VCODE_W] = mirror_now[0+:PGW_VCODE_W];
      assign dly_vref_dq[r*PGW_VCODE_W+:PGW_VCODE_W] = mirror_now[PGW_VCODE_W+:PGW_VCODE_W];
    end
  endgenerate

  // Move each byte's gate and sampler for a track request
  genvar y;
  generate
    for (r = 0; r < NUM_RANK; r = r + 1) begin : g_move_rank
      for (y = 0; y < PGW_BYTES; y = y + 1) begin : g_move_byte
        localparam integer BYTE = r * PGW_BYTES + y;
        wire [MOVE_RES_W-1:0] result;

        assign result = byte_move(
            dly_shadow_flat[(r*SLOTS+PGW_SLOT_GATE_COARSE+y)*PGW_TAP_W+:PGW_COARSE_W],
            dly_shadow_flat[(r*SLOTS+PGW_SLOT_GATE+y)*PGW_TAP_W+:PGW_TAP_W],
            dly_shadow_flat[(r*SLOTS+PGW_SLOT_TRK+y)*PGW_TAP_W+:PGW_TAP_W],
            dly_codes_q[OFFSET_W+y*MOVE_W+:MOVE_W],
            dly_taps_per_ck
        );
        assign move_sat[BYTE] = do_track && (dly_rank_q == r) && result[MOVE_RES_W-1];
        assign move_coarse[BYTE*PGW_COARSE_W+:PGW_COARSE_W] = result[2*PGW_TAP_W+:PGW_COARSE_W];
        assign move_gate[BYTE*PGW_TAP_W+:PGW_TAP_W] = result[PGW_TAP_W+:PGW_TAP_W];
        assign move_sampler[BYTE*PGW_TAP_W+:PGW_TAP_W] = result[0+:PGW_TAP_W];
      end
    end
  endgenerate

  // Respond in the clock after the change
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dly_rsp_valid_q <= 1'b0;
      dly_sat_q <= 1'b0;
    end else begin
      dly_rsp_valid_q <= dly_act;
      if (req_fire) begin
        dly_sat_q <= 1'b0;
      end else if (do_track) begin
        dly_sat_q <= |target_sat || |move_sat;
      end
    end
  end

  // Pad the read table to every rank and slot address with zero codes
  genvar a;
  generate
    for (a = 0; a < READ_RANKS * READ_SLOTS; a = a + 1) begin : g_read
      if ((a / READ_SLOTS < NUM_RANK) && (a % READ_SLOTS < SLOTS)) begin : g_code
        assign read_flat[a*PGW_TAP_W+:PGW_TAP_W] =
            dly_active_flat[((a/READ_SLOTS)*SLOTS+(a%READ_SLOTS))*PGW_TAP_W+:PGW_TAP_W];
      end else begin : g_zero
        assign read_flat[a*PGW_TAP_W+:PGW_TAP_W] = {PGW_TAP_W{1'b0}};
      end
    end
  endgenerate

  // Read one active code
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dly_rd_data_q <= {PGW_TAP_W{1'b0}};
    end else begin
      dly_rd_data_q <= read_flat[{dly_rd_rank, dly_rd_slot}*PGW_TAP_W+:PGW_TAP_W];
    end
  end

  assign dly_rsp_valid = dly_rsp_valid_q;
  assign dly_rsp_at_target = (dly_active_flat == dly_shadow_flat);
  assign dly_rsp_sat = dly_sat_q;
  assign dly_rd_data = dly_rd_data_q;

endmodule
