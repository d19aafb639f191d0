// Delay and VREF register assertions

module pgw_dly_chk #(
    parameter integer NUM_RANK = 2,
    parameter integer SLOTS = 54,
    parameter integer TAP_W = 7,
    parameter integer VCODE_W = 7,
    parameter integer COARSE_W = 4,
    parameter integer CA_W = 6,
    parameter integer BYTES = 2,
    parameter integer LANES = 18,
    parameter integer GRP_W = 4,
    parameter [2:0] DLY_APPLY = 1,
    parameter [2:0] DLY_APPLY_LIMIT = 2,
    parameter [2:0] DLY_RESTORE = 4,
    parameter [2:0] DLY_DEFAULTS = 5,
    parameter [2:0] DLY_TRACK = 6,
    parameter [2:0] DLY_MARK = 7,
    parameter integer SLOT_GATE = 9,
    parameter integer SLOT_TRK = 13,
    parameter integer SLOT_WDQ = 33
) (
    input wire clk,
    input wire rst_n,
    input wire dfi_window_open,
    input wire [3:0] csr_step_limit,
    input wire dly_fsp,
    input wire dly_commit_ca,
    input wire dly_commit_dq,
    input wire dly_commit_rank,
    input wire [VCODE_W-1:0] dly_commit_code,
    input wire dly_req_valid,
    input wire dly_req_ready,
    input wire [2:0] dly_req_op,
    input wire dly_req_rank,
    input wire [GRP_W-1:0] dly_req_group,
    input wire [LANES-1:0] dly_req_mask,
    input wire [LANES*TAP_W-1:0] dly_req_codes,
    input wire dly_rsp_valid,
    input wire dly_rsp_at_target,
    input wire [NUM_RANK*CA_W*TAP_W-1:0] dly_ca_code,
    input wire [NUM_RANK*TAP_W-1:0] dly_cs_code,
    input wire [NUM_RANK*BYTES*TAP_W-1:0] dly_wdqs_code,
    input wire [NUM_RANK*BYTES*TAP_W-1:0] dly_gate_code,
    input wire [NUM_RANK*BYTES*COARSE_W-1:0] dly_gate_coarse,
    input wire [NUM_RANK*BYTES*TAP_W-1:0] dly_trk_code,
    input wire [NUM_RANK*LANES*TAP_W-1:0] dly_rdq_code,
    input wire [NUM_RANK*LANES*TAP_W-1:0] dly_wdq_code,
    input wire [VCODE_W-1:0] dly_hvref_code,
    input wire [NUM_RANK*SLOTS*TAP_W-1:0] dly_active_flat,
    input wire [NUM_RANK*4*VCODE_W-1:0] dly_mirror_flat,
    input wire [NUM_RANK*SLOTS*TAP_W-1:0] dly_shadow_flat
);

  wire req_fire = dly_req_valid && dly_req_ready;
  wire op_waits = (dly_req_op == DLY_APPLY) || (dly_req_op == DLY_APPLY_LIMIT) ||
      (dly_req_op == DLY_RESTORE) || (dly_req_op == DLY_DEFAULTS);
  wire rank_built = (NUM_RANK > 1) || !dly_req_rank;
  wire [NUM_RANK*(CA_W+1+3*BYTES+2*LANES)*TAP_W+NUM_RANK*BYTES*COARSE_W+VCODE_W-1:0] phy_codes = {
    dly_ca_code,
    dly_cs_code,
    dly_wdqs_code,
    dly_gate_code,
    dly_gate_coarse,
    dly_trk_code,
    dly_rdq_code,
    dly_wdq_code,
    dly_hvref_code
  };

  // Track the request in flight and keep its operation for the response
  reg req_open;
  reg [2:0] pend_op;
  reg pend_built;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_open <= 1'b0;
      pend_op <= 3'd0;
      pend_built <= 1'b0;
    end else if (req_fire) begin
      req_open <= 1'b1;
      pend_op <= dly_req_op;
      pend_built <= rank_built;
    end else if (dly_rsp_valid) begin
      req_open <= 1'b0;
    end
  end

  // A request changes the codes in the clock before its response
  wire rsp_apply = dly_rsp_valid && pend_built && (pend_op == DLY_APPLY);
  wire rsp_limit = dly_rsp_valid && pend_built && (pend_op == DLY_APPLY_LIMIT);
  wire rsp_track = dly_rsp_valid && (pend_op == DLY_TRACK);
  wire rsp_mark = dly_rsp_valid && (pend_op == DLY_MARK);

  // Change codes only inside a window
  a_active_in_window :
  assert property (@(posedge clk) disable iff (!rst_n) !$stable(
      dly_active_flat
  ) |-> $past(
      dfi_window_open
  ))
  else $error("pgw_dly: active code changed outside INIT and UPD");

  a_phy_in_window :
  assert property (@(posedge clk) disable iff (!rst_n) !$stable(
      phy_codes
  ) |-> $past(
      dfi_window_open
  ))
  else $error("pgw_dly: PHY code changed outside INIT and UPD");

  a_wait_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      (dly_req_valid && op_waits && !dfi_window_open) |-> !dly_req_ready)
  else $error("pgw_dly: op %0d accepted while the window is closed", dly_req_op);

  // Keep every PHY code a defined value within its field
  a_phy_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(phy_codes))
  else $error("pgw_dly: PHY code not a defined value");

  // Hold a request until it is taken
  a_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (dly_req_valid && !dly_req_ready) |=> dly_req_valid)
  else $error("pgw_dly: dly_req_valid dropped before dly_req_ready");

  a_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (dly_req_valid && !dly_req_ready) |=>
      $stable(
      {dly_req_op, dly_req_rank, dly_req_group, dly_req_mask, dly_req_codes}
  ))
  else $error("pgw_dly: request payload changed while waiting for dly_req_ready");

  // Serve one request at a time
  a_one_request :
  assert property (@(posedge clk) disable iff (!rst_n) req_fire |-> !req_open)
  else $error("pgw_dly: request accepted while another is in flight");

  a_rsp_open :
  assert property (@(posedge clk) disable iff (!rst_n) dly_rsp_valid |-> req_open)
  else $error("pgw_dly: response without a request");

  a_rank_built :
  assert property (@(posedge clk) disable iff (!rst_n) dly_req_valid |-> rank_built)
  else $error("pgw_dly: request for rank 1 in a build with one rank");

  // Change codes only in the clock before a response
  a_change_answered :
  assert property (@(posedge clk) disable iff (!rst_n) (!$stable(
      dly_active_flat
  ) || !$stable(
      dly_shadow_flat
  )) |-> dly_rsp_valid)
  else $error("pgw_dly: codes changed with no response in the same clock");

  // Change the committed VREF mirrors only by a commit, restore or defaults
  wire rsp_mirror = dly_rsp_valid && pend_built && ((pend_op == DLY_RESTORE) ||
      (pend_op == DLY_DEFAULTS));
  wire commit_now = (dly_commit_ca || dly_commit_dq) && ((NUM_RANK > 1) || !dly_commit_rank);
  reg commit_q;
  reg [VCODE_W-1:0] commit_code_q;
  integer commit_at_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_q <= 1'b0;
      commit_code_q <= '0;
      commit_at_q <= 0;
    end else begin
      commit_q <= commit_now;
      commit_code_q <= dly_commit_code;
      commit_at_q <= ((dly_commit_rank ? 4 : 0) + (dly_fsp ? 2 : 0) + (dly_commit_dq ? 1 : 0)) *
          VCODE_W;
    end
  end

  a_mirror_commit :
  assert property (@(posedge clk) disable iff (!rst_n) !$stable(dly_mirror_flat) |->
      (rsp_mirror || commit_q))
  else $error("pgw_dly: a VREF mirror changed outside a commit, restore or defaults");

  a_commit_lands :
  assert property (@(posedge clk) disable iff (!rst_n) commit_q |->
      (dly_mirror_flat[commit_at_q+:VCODE_W] == commit_code_q))
  else $error("pgw_dly: a committed VREF code did not reach its mirror");

  // Bring every code to its shadow on apply
  a_apply_arrives :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_apply |-> (dly_active_flat == dly_shadow_flat))
  else $error("pgw_dly: active codes differ from shadow after apply");

  a_at_target :
  assert property (@(posedge clk) disable iff (!rst_n)
      dly_rsp_valid |-> (dly_rsp_at_target == (dly_active_flat == dly_shadow_flat)))
  else $error("pgw_dly: dly_rsp_at_target does not match the codes");

  // Leave the active codes alone on track and mark
  a_track_active :
  assert property (@(posedge clk) disable iff (!rst_n) (rsp_track || rsp_mark) |-> $stable(
      dly_active_flat
  ))
  else $error("pgw_dly: track or mark changed an active code");

  a_mark_shadow :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_mark |-> $stable(dly_shadow_flat))
  else $error("pgw_dly: mark changed a shadow code");

  // Keep last clock's codes and step limit of every code
  reg [NUM_RANK*SLOTS*TAP_W-1:0] active_flat_q;
  reg [NUM_RANK*SLOTS*TAP_W-1:0] shadow_flat_q;
  reg [TAP_W:0] step_limit_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_flat_q <= '0;
      shadow_flat_q <= '0;
      step_limit_q  <= '0;
    end else begin
      active_flat_q <= dly_active_flat;
      shadow_flat_q <= dly_shadow_flat;
      step_limit_q  <= {{(TAP_W - 3) {1'b0}}, csr_step_limit};
    end
  end

  // Step each write DQ code toward its shadow by at most the limit, and bring
  // every other code to its shadow
  genvar i;
  generate
    for (i = 0; i < NUM_RANK * SLOTS; i = i + 1) begin : g_code
      localparam integer SLOT = i % SLOTS;
      localparam bit LIMITED = (SLOT >= SLOT_WDQ) && (SLOT < SLOT_WDQ + LANES);
      localparam bit TRACKED = LIMITED || ((SLOT >= SLOT_GATE) && (SLOT < SLOT_TRK + BYTES));
      wire [TAP_W-1:0] active = dly_active_flat[i*TAP_W+:TAP_W];
      wire [TAP_W-1:0] shadow = dly_shadow_flat[i*TAP_W+:TAP_W];
      wire [TAP_W-1:0] active_q = active_flat_q[i*TAP_W+:TAP_W];
      wire [TAP_W-1:0] shadow_q = shadow_flat_q[i*TAP_W+:TAP_W];
      wire [  TAP_W:0] step_q = step_limit_q;
      wire [  TAP_W:0] distance = (shadow_q > active_q) ? shadow_q - active_q : active_q - shadow_q;
      wire [  TAP_W:0] moved = (active > active_q) ? active - active_q : active_q - active;

      a_limit_full :
      assert property (@(posedge clk) disable iff (!rst_n) (rsp_limit && !LIMITED) |-> (active == shadow_q))
      else $error("pgw_dly: code %0d did not take its shadow on a limited apply", i);

      // Change only the tracked groups on a track request
      a_track_groups :
      assert property (@(posedge clk) disable iff (!rst_n)
          (rsp_track && !TRACKED) |-> (shadow == shadow_q))
      else $error("pgw_dly: track changed the shadow of code %0d", i);

      a_limit_step :
      assert property (@(posedge clk) disable iff (!rst_n)
          (rsp_limit && LIMITED) |-> (((distance <= step_q) && (active == shadow_q)) ||
          ((distance > step_q) && (moved == step_q) &&
          ((step_q == '0) || ((shadow_q > active_q) == (active > active_q))))))
      else
        $error(
            "pgw_dly: code %0d stepped from %0d to %0d toward %0d with limit %0d",
            i,
            active_q,
            active,
            shadow_q,
            step_q
        );
    end
  endgenerate

endmodule

bind pgw_dly pgw_dly_chk #(
    .NUM_RANK(NUM_RANK),
    .SLOTS(PGW_NUM_DLY_SLOTS),
    .TAP_W(PGW_TAP_W),
    .VCODE_W(PGW_VCODE_W),
    .COARSE_W(PGW_COARSE_W),
    .CA_W(PGW_CA_W),
    .BYTES(PGW_BYTES),
    .LANES(PGW_LANES),
    .GRP_W(PGW_GRP_W),
    .DLY_APPLY(PGW_DLY_APPLY),
    .DLY_APPLY_LIMIT(PGW_DLY_APPLY_LIMIT),
    .DLY_RESTORE(PGW_DLY_RESTORE),
    .DLY_DEFAULTS(PGW_DLY_DEFAULTS),
    .DLY_TRACK(PGW_DLY_TRACK),
    .DLY_MARK(PGW_DLY_MARK),
    .SLOT_GATE(PGW_SLOT_GATE),
    .SLOT_TRK(PGW_SLOT_TRK),
    .SLOT_WDQ(PGW_SLOT_WDQ)
) u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .dfi_window_open(dfi_window_open),
    .csr_step_limit(csr_step_limit),
    .dly_fsp(dly_fsp),
    .dly_commit_ca(dly_commit_ca),
    .dly_commit_dq(dly_commit_dq),
    .dly_commit_rank(dly_commit_rank),
    .dly_commit_code(dly_commit_code),
    .dly_req_valid(dly_req_valid),
    .dly_req_ready(dly_req_ready),
    .dly_req_op(dly_req_op),
    .dly_req_rank(dly_req_rank),
    .dly_req_group(dly_req_group),
    .dly_req_mask(dly_req_mask),
    .dly_req_codes(dly_req_codes),
    .dly_rsp_valid(dly_rsp_valid),
    .dly_rsp_at_target(dly_rsp_at_target),
    .dly_ca_code(dly_ca_code),
    .dly_cs_code(dly_cs_code),
    .dly_wdqs_code(dly_wdqs_code),
    .dly_gate_code(dly_gate_code),
    .dly_gate_coarse(dly_gate_coarse),
    .dly_trk_code(dly_trk_code),
    .dly_rdq_code(dly_rdq_code),
    .dly_wdq_code(dly_wdq_code),
    .dly_hvref_code(dly_hvref_code),
    .dly_active_flat(dly_active_flat),
    .dly_mirror_flat(dly_mirror_flat),
    .dly_shadow_flat(dly_shadow_flat)
);
