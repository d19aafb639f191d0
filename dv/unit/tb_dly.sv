// Delay register unit test

`timescale 1ns / 1ps

module tb_dly #(
    parameter integer NUM_CH   = 4,
    parameter integer NUM_RANK = 2
);

  `include "pgw_defs.vh"

  localparam real CLK_HALF_NS = 0.938;
  localparam real SETTLE_NS = 0.2;
  localparam integer RANKS = 2;
  localparam integer SLOTS = PGW_NUM_DLY_SLOTS;
  localparam integer GROUPS = 11;
  localparam integer RESET_DELAY = 64;
  localparam integer DEFAULT_REQUESTS = 5000;
  localparam integer FREE_BOUND = 16;
  localparam integer OPEN_BOUND = 16;
  localparam integer MAX_PRINTED_ERRORS = 200;
  localparam integer OPS = 8;
  localparam integer COARSE_MAX = 15;

  reg clk;
  reg rst_n;
  reg dfi_window_open;
  reg [PGW_TAP_W-1:0] csr_default_code;
  reg [3:0] csr_step_limit;
  reg [PGW_VCODE_W-1:0] csr_vref_ca_boot;
  reg [PGW_VCODE_W-1:0] csr_vref_dq_boot;
  reg [PGW_VCODE_W-1:0] csr_hvref_boot;
  reg dly_fsp;
  reg dly_dev_reset;
  reg dly_commit_ca;
  reg dly_commit_dq;
  reg dly_commit_rank;
  reg [PGW_VCODE_W-1:0] dly_commit_code;
  reg dly_req_valid;
  wire dly_req_ready;
  reg [2:0] dly_req_op;
  reg dly_req_rank;
  reg [PGW_GRP_W-1:0] dly_req_group;
  reg [PGW_LANES-1:0] dly_req_mask;
  reg [PGW_LANE_CODES_W-1:0] dly_req_codes;
  wire dly_rsp_valid;
  wire dly_rsp_at_target;
  reg dly_rd_rank;
  reg [PGW_SLOT_W-1:0] dly_rd_slot;
  wire [PGW_TAP_W-1:0] dly_rd_data;
  wire [NUM_RANK*PGW_CA_W*PGW_TAP_W-1:0] dly_ca_code;
  wire [NUM_RANK*PGW_TAP_W-1:0] dly_cs_code;
  wire [NUM_RANK*PGW_BYTES*PGW_TAP_W-1:0] dly_wdqs_code;
  wire [NUM_RANK*PGW_BYTES*PGW_TAP_W-1:0] dly_gate_code;
  wire [NUM_RANK*PGW_BYTES*PGW_COARSE_W-1:0] dly_gate_coarse;
  wire [NUM_RANK*PGW_BYTES*PGW_TAP_W-1:0] dly_trk_code;
  wire [NUM_RANK*PGW_LANES*PGW_TAP_W-1:0] dly_rdq_code;
  wire [NUM_RANK*PGW_LANES*PGW_TAP_W-1:0] dly_wdq_code;
  wire [PGW_VCODE_W-1:0] dly_hvref_code;
  wire [NUM_RANK*PGW_VCODE_W-1:0] dly_vref_ca;
  wire [NUM_RANK*PGW_VCODE_W-1:0] dly_vref_dq;
  reg [7:0] dly_taps_per_ck;
  wire dly_rsp_sat;

  pgw_dly #(
      .NUM_RANK(NUM_RANK)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .dfi_window_open  (dfi_window_open),
      .csr_default_code (csr_default_code),
      .csr_step_limit   (csr_step_limit),
      .csr_vref_ca_boot (csr_vref_ca_boot),
      .csr_vref_dq_boot (csr_vref_dq_boot),
      .csr_hvref_boot   (csr_hvref_boot),
      .dly_fsp          (dly_fsp),
      .dly_dev_reset    (dly_dev_reset),
      .dly_commit_ca    (dly_commit_ca),
      .dly_commit_dq    (dly_commit_dq),
      .dly_commit_rank  (dly_commit_rank),
      .dly_commit_code  (dly_commit_code),
      .dly_req_valid    (dly_req_valid),
      .dly_req_ready    (dly_req_ready),
      .dly_req_op       (dly_req_op),
      .dly_req_rank     (dly_req_rank),
      .dly_req_group    (dly_req_group),
      .dly_req_mask     (dly_req_mask),
      .dly_req_codes    (dly_req_codes),
      .dly_rsp_valid    (dly_rsp_valid),
      .dly_rsp_at_target(dly_rsp_at_target),
      .dly_rd_rank      (dly_rd_rank),
      .dly_rd_slot      (dly_rd_slot),
      .dly_rd_data      (dly_rd_data),
      .dly_ca_code      (dly_ca_code),
      .dly_cs_code      (dly_cs_code),
      .dly_wdqs_code    (dly_wdqs_code),
      .dly_gate_code    (dly_gate_code),
      .dly_gate_coarse  (dly_gate_coarse),
      .dly_trk_code     (dly_trk_code),
      .dly_rdq_code     (dly_rdq_code),
      .dly_wdq_code     (dly_wdq_code),
      .dly_hvref_code   (dly_hvref_code),
      .dly_vref_ca      (dly_vref_ca),
      .dly_vref_dq      (dly_vref_dq),
      .dly_taps_per_ck  (dly_taps_per_ck),
      .dly_rsp_sat      (dly_rsp_sat)
  );

  typedef int codes_t[RANKS][SLOTS];
  typedef int mirror_t[RANKS][2][2];
  typedef int trained_t[RANKS][PGW_LANES];

  // Run state
  int unsigned rng_state;
  int errors;
  longint cycles;
  longint edges;
  int seed;
  int requests;
  int watchdog_cycles;

  // Behavioural model
  codes_t shadow;
  codes_t active;
  codes_t snapshot;
  codes_t post_shadow;
  codes_t post_active;
  codes_t post_snapshot;
  trained_t trained;
  trained_t post_trained;
  codes_t seen;

  // Committed VREF(CA) and VREF(DQ) per rank and FSP copy
  mirror_t mirror;
  mirror_t mirror_snap;
  mirror_t post_mirror;
  mirror_t post_mirror_snap;
  int boot_due;
  int post_boot_due;
  int boot_loads;
  int mirror_checks;
  int mirror_commits;
  codes_t last_seen;
  codes_t shown;
  codes_t shown_other;
  int seen_valid;

  // Request in flight
  int pending;
  int pend_op;
  int pend_index;
  int pend_at_target;
  int pend_sat;
  int pend_open;
  int pend_changes;
  int switched;
  longint pend_edge;

  // Request on offer
  int offered;
  int offer_index;
  longint offer_edge;

  // Window pacing
  int window_left;

  // Values driven before the next edge
  reg pre_rst_n;
  reg pre_window;
  reg pre_valid;
  reg pre_ready;
  reg [2:0] pre_op;
  reg pre_rank;
  reg [PGW_GRP_W-1:0] pre_group;
  reg [PGW_LANES-1:0] pre_mask;
  reg [PGW_LANE_CODES_W-1:0] pre_codes;
  reg pre_rd_rank;
  reg [PGW_SLOT_W-1:0] pre_rd_slot;
  reg [3:0] pre_step_limit;
  reg [PGW_TAP_W-1:0] pre_default_code;
  reg [PGW_VCODE_W-1:0] pre_vref_ca_boot;
  reg [PGW_VCODE_W-1:0] pre_vref_dq_boot;
  reg [PGW_VCODE_W-1:0] pre_hvref_boot;
  reg pre_fsp;
  reg pre_commit_ca;
  reg pre_commit_dq;
  reg pre_commit_rank;
  reg [PGW_VCODE_W-1:0] pre_commit_code;
  reg pre_dev_reset;
  reg [7:0] pre_taps_per_ck;

  // Totals
  int op_count[OPS];
  int sat_seen;
  int carries_seen;
  int closed_waits;
  int back_to_back;
  int at_target_seen[2];
  int reads_checked;
  int code_changes;
  int resets_done;

  // Drive the clock
  initial begin
    clk = 1'b0;
    forever #(CLK_HALF_NS) clk = ~clk;
  end

  // Stop a hung run
  initial begin
    cycles = 0;
    watchdog_cycles = 2000000;
    void'($value$plusargs("watchdog=%d", watchdog_cycles));
    while (cycles < longint'(watchdog_cycles)) begin
      @(posedge clk);
      cycles = cycles + 1;
    end
    $display("FATAL: watchdog after %0d cycles", watchdog_cycles);
    $display("TEST FAILED");
    $fatal(1);
  end

  // Draw from a seeded xorshift generator
  `include "tb_unit_rng.svh"

  task automatic fail(input string what);
    errors = errors + 1;
    if (errors <= MAX_PRINTED_ERRORS) begin
      $display("ERROR %0s (edge %0d, time %0t)", what, edges, $time);
    end else if (errors == MAX_PRINTED_ERRORS + 1) begin
      $display("ERROR further errors are counted but not printed");
    end
  endtask

  function automatic string op_name(input int op);
    case (op)
      PGW_DLY_WRITE: return "write";
      PGW_DLY_APPLY: return "apply";
      PGW_DLY_APPLY_LIMIT: return "apply-limit";
      PGW_DLY_SNAPSHOT: return "snapshot";
      PGW_DLY_RESTORE: return "restore";
      PGW_DLY_DEFAULTS: return "defaults";
      PGW_DLY_TRACK: return "track";
      PGW_DLY_MARK: return "mark";
      default: return "unknown";
    endcase
  endfunction

  function automatic int op_waits(input int op);
    return (op == PGW_DLY_APPLY || op == PGW_DLY_APPLY_LIMIT || op == PGW_DLY_RESTORE ||
            op == PGW_DLY_DEFAULTS) ? 1 : 0;
  endfunction

  function automatic int is_coarse(input int slot);
    return (slot == PGW_SLOT_GATE_COARSE || slot == PGW_SLOT_GATE_COARSE + 1) ? 1 : 0;
  endfunction

  function automatic int is_vref(input int slot);
    return (slot >= PGW_SLOT_VREF_CA) ? 1 : 0;
  endfunction

  // First slot and lane count of a write group
  function automatic int group_base(input int group);
    case (group)
      PGW_GRP_CA: return PGW_SLOT_CA;
      PGW_GRP_CS: return PGW_SLOT_CS;
      PGW_GRP_WDQS: return PGW_SLOT_WDQS;
      PGW_GRP_GATE: return PGW_SLOT_GATE;
      PGW_GRP_GATE_COARSE: return PGW_SLOT_GATE_COARSE;
      PGW_GRP_TRK: return PGW_SLOT_TRK;
      PGW_GRP_RDQ: return PGW_SLOT_RDQ;
      PGW_GRP_WDQ: return PGW_SLOT_WDQ;
      PGW_GRP_HVREF: return PGW_SLOT_HVREF;
      PGW_GRP_VREF_CA: return PGW_SLOT_VREF_CA;
      default: return PGW_SLOT_VREF_DQ;
    endcase
  endfunction

  function automatic int group_lanes(input int group);
    case (group)
      PGW_GRP_CA: return PGW_CA_W;
      PGW_GRP_WDQS, PGW_GRP_GATE, PGW_GRP_GATE_COARSE, PGW_GRP_TRK: return PGW_BYTES;
      PGW_GRP_RDQ, PGW_GRP_WDQ: return PGW_LANES;
      default: return 1;
    endcase
  endfunction

  // Load the reset copies
  task automatic model_reset();
    int rank;
    int slot;
    for (rank = 0; rank < RANKS; rank = rank + 1) begin
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        active[rank][slot]   = (is_coarse(slot) || is_vref(slot)) ? 0 : RESET_DELAY;
        shadow[rank][slot]   = active[rank][slot];
        snapshot[rank][slot] = active[rank][slot];
      end
      for (slot = 0; slot < PGW_LANES; slot = slot + 1) begin
        trained[rank][slot] = RESET_DELAY;
      end
      for (slot = 0; slot < 2; slot = slot + 1) begin
        mirror[rank][slot] = '{0, 0};
        mirror_snap[rank][slot] = '{0, 0};
      end
    end
    boot_due = 1;
    post_mirror = mirror;
    post_mirror_snap = mirror_snap;
    post_boot_due = boot_due;
    shown = active;
    pending = 0;
    offered = 0;
  endtask

  function automatic int fine_ok(input int code);
    return (code >= 0 && code <= PGW_TAP_MAX) ? 1 : 0;
  endfunction

  // Move one byte's gate and sampler by one tap, with carry and borrow
  task automatic model_move(input int move, input int taps, inout int coarse, inout int gate,
                            inout int sampler, output int sat);
    int step;
    int gate_next;
    int sampler_next;
    sat = 0;
    step = (move == 1) ? 1 : ((move == 2) ? -1 : 0);
    gate_next = gate + step;
    sampler_next = sampler + step;
    if (fine_ok(gate_next) && fine_ok(sampler_next)) begin
      gate = gate_next;
      sampler = sampler_next;
    end else if (gate_next > PGW_TAP_MAX || sampler_next > PGW_TAP_MAX) begin
      if (coarse < COARSE_MAX && fine_ok(gate_next - taps) && fine_ok(sampler_next - taps)) begin
        coarse = coarse + 1;
        gate = gate_next - taps;
        sampler = sampler_next - taps;
        carries_seen = carries_seen + 1;
      end else begin
        sat = 1;
      end
    end else begin
      if (coarse > 0 && fine_ok(gate_next + taps) && fine_ok(sampler_next + taps)) begin
        coarse = coarse - 1;
        gate = gate_next + taps;
        sampler = sampler_next + taps;
        carries_seen = carries_seen + 1;
      end else begin
        sat = 1;
      end
    end
  endtask

  // Work out the mirrors after one request. Only restore and defaults change
  // one, and a restore only in the copy named with the request.
  task automatic model_mirrors(input int op, input int vref_ca, input int vref_dq,
                               input int fsp);
    int r;
    int k;
    post_mirror = mirror;
    post_mirror_snap = mirror_snap;
    post_boot_due = boot_due;
    case (op)
      PGW_DLY_SNAPSHOT: post_mirror_snap = mirror;
      PGW_DLY_RESTORE: begin
        for (r = 0; r < RANKS; r = r + 1) post_mirror[r][fsp] = mirror_snap[r][fsp];
      end
      PGW_DLY_DEFAULTS: begin
        // The boot values load only after a device reset, which the testbench holds steady
        if (boot_due != 0 || dly_dev_reset) begin
          for (r = 0; r < RANKS; r = r + 1) begin
            for (k = 0; k < 2; k = k + 1) post_mirror[r][k] = '{vref_ca, vref_dq};
          end
          boot_loads = boot_loads + 1;
        end
        post_boot_due = dly_dev_reset ? 1 : 0;
      end
      default: begin
      end
    endcase
  endtask

  // Take a commit of the edge just passed into the copy named before it
  task automatic model_commit();
    int r;
    int f;
    int k;
    if (!pre_commit_ca && !pre_commit_dq) return;
    r = int'(pre_commit_rank);
    f = pre_fsp ? 1 : 0;
    k = pre_commit_ca ? 0 : 1;
    if (r < NUM_RANK) begin
      mirror[r][f][k] = int'(pre_commit_code);
      post_mirror[r][f][k] = int'(pre_commit_code);
      mirror_commits = mirror_commits + 1;
    end
  endtask

  // Check the mirror outputs of the copy named now against the model
  task automatic check_mirrors();
    int r;
    int k;
    int got;
    int copy;
    copy = dly_fsp ? 1 : 0;
    for (r = 0; r < NUM_RANK; r = r + 1) begin
      for (k = 0; k < 2; k = k + 1) begin
        got = k == 0 ? int'(dly_vref_ca[r*PGW_VCODE_W+:PGW_VCODE_W]) :
            int'(dly_vref_dq[r*PGW_VCODE_W+:PGW_VCODE_W]);
        if ((k == 0 ? $isunknown(
                dly_vref_ca
            ) : $isunknown(
                dly_vref_dq
            )) || (got != mirror[r][copy][k] &&
                   (pending == 0 || got != post_mirror[r][copy][k]))) begin
          fail($sformatf(
               "rank %0d %0s mirror of FSP copy %0d: %0d, expected %0d",
               r,
               k == 0 ? "VREF(CA)" : "VREF(DQ)",
               copy,
               got,
               mirror[r][copy][k]
               ));
        end
        mirror_checks = mirror_checks + 1;
      end
    end
  endtask

  // Work out the effect of one request from the values it was taken with
  task automatic model_request(
      input int op, input int rank, input int group, input reg [PGW_LANES-1:0] mask,
      input reg [PGW_LANE_CODES_W-1:0] codes, input int limit, input int default_code,
      input int vref_ca, input int vref_dq, input int hvref, input int taps, input int fsp,
      output int at_target, output int sat);
    int r;
    int slot;
    int lane;
    int diff;
    int offset;
    int target;
    int byte_sat;
    int coarse;
    int gate;
    int sampler;
    post_shadow = shadow;
    post_active = active;
    post_snapshot = snapshot;
    post_trained = trained;
    at_target = 1;
    sat = 0;
    model_mirrors(op, vref_ca, vref_dq, fsp);
    case (op)
      PGW_DLY_WRITE: begin
        for (lane = 0; lane < group_lanes(group); lane = lane + 1) begin
          if (mask[lane]) begin
            slot = group_base(group) + lane;
            post_shadow[rank][slot] = int'(codes[lane*PGW_TAP_W+:PGW_TAP_W]);
            if (is_coarse(slot)) begin
              post_shadow[rank][slot] = post_shadow[rank][slot] & ((1 << PGW_COARSE_W) - 1);
            end
          end
        end
      end
      PGW_DLY_APPLY: begin
        post_active = shadow;
      end
      PGW_DLY_APPLY_LIMIT: begin
        for (r = 0; r < NUM_RANK; r = r + 1) begin
          for (slot = 0; slot < SLOTS; slot = slot + 1) begin
            diff = shadow[r][slot] - active[r][slot];
            if (slot >= PGW_SLOT_WDQ && slot < PGW_SLOT_WDQ + PGW_LANES) begin
              if (diff > limit) begin
                diff = limit;
              end else if (diff < -limit) begin
                diff = -limit;
              end
            end
            post_active[r][slot] = active[r][slot] + diff;
            if (post_active[r][slot] != shadow[r][slot]) begin
              at_target = 0;
            end
          end
        end
      end
      PGW_DLY_SNAPSHOT: begin
        post_snapshot = active;
      end
      PGW_DLY_RESTORE: begin
        post_shadow = snapshot;
        post_active = snapshot;
      end
      PGW_DLY_TRACK: begin
        if (rank < NUM_RANK) begin
          offset = int'($signed(codes[7:0]));
          for (lane = 0; lane < PGW_LANES; lane = lane + 1) begin
            if (mask[lane]) begin
              target = trained[rank][lane] + offset;
              if (target < 0 || target > PGW_TAP_MAX) begin
                sat = 1;
                target = target < 0 ? 0 : PGW_TAP_MAX;
              end
              post_shadow[rank][PGW_SLOT_WDQ+lane] = target;
            end
          end
          for (lane = 0; lane < PGW_BYTES; lane = lane + 1) begin
            coarse = shadow[rank][PGW_SLOT_GATE_COARSE+lane];
            gate = shadow[rank][PGW_SLOT_GATE+lane];
            sampler = shadow[rank][PGW_SLOT_TRK+lane];
            model_move(int'(codes[8+2*lane+:2]), taps, coarse, gate, sampler, byte_sat);
            if (byte_sat != 0) begin
              sat = 1;
            end
            post_shadow[rank][PGW_SLOT_GATE_COARSE+lane] = coarse;
            post_shadow[rank][PGW_SLOT_GATE+lane] = gate;
            post_shadow[rank][PGW_SLOT_TRK+lane] = sampler;
          end
        end
      end
      PGW_DLY_MARK: begin
        if (rank < NUM_RANK) begin
          for (lane = 0; lane < PGW_LANES; lane = lane + 1) begin
            if (mask[lane]) begin
              post_trained[rank][lane] = active[rank][PGW_SLOT_WDQ+lane];
            end
          end
        end
      end
      default: begin
        for (r = 0; r < RANKS; r = r + 1) begin
          for (slot = 0; slot < SLOTS; slot = slot + 1) begin
            if (slot == PGW_SLOT_VREF_CA) begin
              post_active[r][slot] = vref_ca;
            end else if (slot == PGW_SLOT_VREF_DQ) begin
              post_active[r][slot] = vref_dq;
            end else if (slot == PGW_SLOT_HVREF) begin
              post_active[r][slot] = hvref;
            end else if (is_coarse(slot)) begin
              post_active[r][slot] = 0;
            end else begin
              post_active[r][slot] = default_code;
            end
            post_shadow[r][slot] = post_active[r][slot];
          end
        end
      end
    endcase
  endtask

  // Read the PHY code outputs into seen
  task automatic read_outputs();
    int r;
    int i;
    for (r = 0; r < NUM_RANK; r = r + 1) begin
      for (i = 0; i < PGW_CA_W; i = i + 1) begin
        seen[r][PGW_SLOT_CA+i] = int'(dly_ca_code[(r*PGW_CA_W+i)*PGW_TAP_W+:PGW_TAP_W]);
      end
      seen[r][PGW_SLOT_CS] = int'(dly_cs_code[r*PGW_TAP_W+:PGW_TAP_W]);
      for (i = 0; i < PGW_BYTES; i = i + 1) begin
        seen[r][PGW_SLOT_WDQS+i] = int'(dly_wdqs_code[(r*PGW_BYTES+i)*PGW_TAP_W+:PGW_TAP_W]);
        seen[r][PGW_SLOT_GATE+i] = int'(dly_gate_code[(r*PGW_BYTES+i)*PGW_TAP_W+:PGW_TAP_W]);
        seen[r][PGW_SLOT_GATE_COARSE+i] = int'(dly_gate_coarse[(r*PGW_BYTES+i)*PGW_COARSE_W+:
                                                               PGW_COARSE_W]);
        seen[r][PGW_SLOT_TRK+i] = int'(dly_trk_code[(r*PGW_BYTES+i)*PGW_TAP_W+:PGW_TAP_W]);
      end
      for (i = 0; i < PGW_LANES; i = i + 1) begin
        seen[r][PGW_SLOT_RDQ+i] = int'(dly_rdq_code[(r*PGW_LANES+i)*PGW_TAP_W+:PGW_TAP_W]);
        seen[r][PGW_SLOT_WDQ+i] = int'(dly_wdq_code[(r*PGW_LANES+i)*PGW_TAP_W+:PGW_TAP_W]);
      end
      // The VREF outputs show the mirrors, so read the active VREF slots inside
      seen[r][PGW_SLOT_VREF_CA] =
          int'(dut.dly_active_flat[(r*SLOTS+PGW_SLOT_VREF_CA)*PGW_TAP_W+:PGW_TAP_W]);
      seen[r][PGW_SLOT_VREF_DQ] =
          int'(dut.dly_active_flat[(r*SLOTS+PGW_SLOT_VREF_DQ)*PGW_TAP_W+:PGW_TAP_W]);
      seen[r][PGW_SLOT_HVREF] = r == 0 ? int'(dly_hvref_code) : 0;
    end

    // Unknown bits read as -1
    if ($isunknown(
            {
              dly_ca_code,
              dly_cs_code,
              dly_wdqs_code,
              dly_gate_code,
              dly_gate_coarse,
              dly_trk_code,
              dly_rdq_code,
              dly_wdq_code,
              dly_hvref_code,
              dut.dly_active_flat
            }
        )) begin
      seen[0][0] = -1;
    end
  endtask

  // Count the visible codes that differ from a model state
  function automatic int visible_diff(input codes_t state, output int first_rank,
                                      output int first_slot);
    int r;
    int slot;
    int count;
    count = 0;
    first_rank = -1;
    first_slot = -1;
    for (r = 0; r < NUM_RANK; r = r + 1) begin
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        if (slot != PGW_SLOT_HVREF || r == 0) begin
          if (seen[r][slot] != state[r][slot]) begin
            if (count == 0) begin
              first_rank = r;
              first_slot = slot;
            end
            count = count + 1;
          end
        end
      end
    end
    return count;
  endfunction

  function automatic int visible_same(input codes_t a, input codes_t b);
    int r;
    int slot;
    for (r = 0; r < NUM_RANK; r = r + 1) begin
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        if ((slot != PGW_SLOT_HVREF || r == 0) && a[r][slot] != b[r][slot]) begin
          return 0;
        end
      end
    end
    return 1;
  endfunction

  // Report the outputs against a model state
  task automatic check_codes(input codes_t state, input string what);
    int count;
    int rank;
    int slot;
    count = visible_diff(state, rank, slot);
    if (count != 0) begin
      fail($sformatf(
           "%0s: %0d codes differ, first rank %0d slot %0d is %0d, expected %0d",
           what,
           count,
           rank,
           slot,
           seen[rank][slot],
           state[rank][slot]
           ));
    end
  endtask

  // Close the request in flight on its response
  task automatic finish_request();
    if (op_waits(pend_op) != 0 && pend_open == 0) begin
      fail($sformatf(
           "request %0d (%0s): answered without an open window", pend_index, op_name(pend_op)));
    end
    if (pend_op == PGW_DLY_APPLY_LIMIT) begin
      if (dly_rsp_at_target !== 1'(pend_at_target)) begin
        fail($sformatf(
             "request %0d (apply-limit): at_target %0b, expected %0d",
             pend_index,
             dly_rsp_at_target,
             pend_at_target
             ));
      end
      at_target_seen[pend_at_target] = at_target_seen[pend_at_target] + 1;
    end
    if (dly_rsp_sat !== 1'(pend_sat)) begin
      fail($sformatf(
           "request %0d (%0s): sat %0b, expected %0d",
           pend_index,
           op_name(
               pend_op
           ),
           dly_rsp_sat,
           pend_sat
           ));
    end
    sat_seen = sat_seen + pend_sat;
    trained = post_trained;
    shadow = post_shadow;
    active = post_active;
    snapshot = post_snapshot;
    mirror = post_mirror;
    mirror_snap = post_mirror_snap;
    boot_due = post_boot_due;
    pending = 0;

    // Time a request offered behind this one from the answer, because a
    // waiting request holds the port until the window opens again
    if (offered != 0) begin
      offer_edge = edges;
    end
  endtask

  // Account for the edge just passed and check the outputs after it
  task automatic observe();
    int got_rsp;
    int at_target;
    int count;
    int rank;
    int slot;
    int expected;
    int other;
    int sat;
    codes_t matched;

    // Check the reset values
    if (!rst_n || !pre_rst_n) begin
      model_reset();
      read_outputs();
      check_codes(active, "in reset");
      if (dly_rsp_valid !== 1'b0) begin
        fail("rsp_valid high in reset");
      end
      if (!rst_n && dly_rd_data !== {PGW_TAP_W{1'b0}}) begin
        fail($sformatf("read data %0d in reset, expected 0", dly_rd_data));
      end
      last_seen  = seen;
      seen_valid = 1;
      return;
    end

    // Take a commit, which the testbench drives only between requests
    model_commit();

    // Note a device reset held over the edge
    if (pre_dev_reset) begin
      boot_due = 1;
      if (pending == 0) post_boot_due = 1;
    end

    // Take a request
    got_rsp = dly_rsp_valid === 1'b1 ? 1 : 0;
    if (dly_rsp_valid !== 1'b0 && dly_rsp_valid !== 1'b1) begin
      fail("rsp_valid unknown");
    end
    if (pre_valid && pre_ready) begin
      if (pending != 0) begin
        if (got_rsp != 0) begin
          finish_request();
          got_rsp = 0;
        end else begin
          fail($sformatf("request %0d taken while request %0d is in flight", offer_index, pend_index
               ));
        end
      end
      model_request(int'(pre_op), int'(pre_rank), int'(pre_group), pre_mask, pre_codes,
                    int'(pre_step_limit), int'(pre_default_code), int'(pre_vref_ca_boot),
                    int'(pre_vref_dq_boot), int'(pre_hvref_boot), int'(pre_taps_per_ck),
                    int'(pre_fsp), at_target, sat);
      pending = 1;
      pend_op = int'(pre_op);
      pend_index = offer_index;
      pend_at_target = at_target;
      pend_sat = sat;
      pend_open = pre_window ? 1 : 0;
      pend_edge = edges;
      pend_changes = visible_same(active, post_active) ? 0 : 1;
      switched = 0;
      offered = 0;
      op_count[pend_op] = op_count[pend_op] + 1;
    end else if (pending != 0 && pre_window) begin
      pend_open = pend_open + 1;
    end

    // Take a response
    if (got_rsp != 0) begin
      if (pending != 0) begin
        finish_request();
      end else begin
        fail("response with no request in flight");
      end
    end

    // Check every code against the model
    read_outputs();
    check_mirrors();
    matched = active;
    if (pending != 0 && pend_changes != 0) begin
      count = visible_diff(post_active, rank, slot);
      if (count == 0) begin
        switched = 1;
        matched  = post_active;
      end else if (switched != 0) begin
        check_codes(post_active, $sformatf(
                    "request %0d (%0s) after its change", pend_index, op_name(pend_op)));
        matched = post_active;
      end else begin
        check_codes(active, $sformatf("request %0d (%0s) in flight", pend_index, op_name(pend_op)));
      end
    end else begin
      check_codes(active, pending != 0 ? $sformatf(
                  "request %0d (%0s) in flight", pend_index, op_name(pend_op)) : "idle");
    end

    // Check that codes change only in an open window
    if (seen_valid != 0 && !visible_same(seen, last_seen)) begin
      code_changes = code_changes + 1;
      if (!pre_window) begin
        fail("codes changed while the window was closed");
      end
    end

    // Check the read port against the codes before the edge
    if (pre_rd_slot < SLOTS && (NUM_RANK == 2 || pre_rd_rank == 1'b0)) begin
      expected = shown[pre_rd_rank][pre_rd_slot];
      other = shown_other[pre_rd_rank][pre_rd_slot];
      if ((int'(dly_rd_data) != expected && int'(dly_rd_data) != other) || $isunknown(
              dly_rd_data
          )) begin
        fail($sformatf(
             "read rank %0d slot %0d: %0d, expected %0d",
             pre_rd_rank,
             pre_rd_slot,
             dly_rd_data,
             expected
             ));
      end
      reads_checked = reads_checked + 1;
    end

    // Allow either copy where no output shows whether the request has acted
    shown = matched;
    shown_other = (pending != 0 && pend_changes == 0) ? post_active : matched;
    last_seen = seen;
    seen_valid = 1;
  endtask

  // Sample what the next edge takes, wait for it and check the result
  task automatic tick();
    #(SETTLE_NS);
    pre_rst_n = rst_n;
    pre_window = dfi_window_open;
    pre_valid = dly_req_valid;
    pre_ready = dly_req_ready;
    pre_op = dly_req_op;
    pre_rank = dly_req_rank;
    pre_group = dly_req_group;
    pre_mask = dly_req_mask;
    pre_codes = dly_req_codes;
    pre_rd_rank = dly_rd_rank;
    pre_rd_slot = dly_rd_slot;
    pre_step_limit = csr_step_limit;
    pre_default_code = csr_default_code;
    pre_vref_ca_boot = csr_vref_ca_boot;
    pre_vref_dq_boot = csr_vref_dq_boot;
    pre_hvref_boot = csr_hvref_boot;
    pre_fsp = dly_fsp;
    pre_commit_ca = dly_commit_ca;
    pre_commit_dq = dly_commit_dq;
    pre_commit_rank = dly_commit_rank;
    pre_commit_code = dly_commit_code;
    pre_dev_reset = dly_dev_reset;
    pre_taps_per_ck = dly_taps_per_ck;
    if (pre_valid && $isunknown(pre_ready)) begin
      fail("req_ready unknown");
    end
    @(negedge clk);
    edges = edges + 1;
    observe();
  endtask

  // Drive the read port at random
  task automatic drive_read();
    if (below(16) == 0) dly_fsp = ~dly_fsp;
    dly_rd_rank = NUM_RANK == 2 ? 1'(below(2)) : 1'b0;
    dly_rd_slot = PGW_SLOT_W'(below(SLOTS));
  endtask

  // Commit a VREF code now and then when allowed, and scramble the fields otherwise
  task automatic drive_commit(input int allow);
    dly_commit_ca = 1'b0;
    dly_commit_dq = 1'b0;
    dly_commit_rank = 1'(draw());
    dly_commit_code = PGW_VCODE_W'(draw());
    if (allow != 0 && below(3) == 0) begin
      if (below(2) == 0) dly_commit_ca = 1'b1;
      else dly_commit_dq = 1'b1;
      dly_commit_rank = NUM_RANK == 2 ? 1'(below(2)) : 1'b0;
    end
  endtask

  // Toggle the window in runs of random length
  task automatic drive_window();
    if (window_left <= 0) begin
      dfi_window_open = ~dfi_window_open;
      if (dfi_window_open) begin
        window_left = below(4) == 0 ? between(1, 3) : between(4, 40);
      end else begin
        window_left = below(4) == 0 ? between(1, 3) : between(4, 60);
      end
    end
    window_left = window_left - 1;
  endtask

  // Scramble the request fields, which matter only while valid
  task automatic scramble_request();
    dly_req_op = 3'(draw());
    dly_req_rank = 1'(draw());
    dly_req_group = PGW_GRP_W'(draw());
    dly_req_mask = PGW_LANES'(draw());
    dly_req_codes = PGW_LANE_CODES_W'({draw(), draw(), draw(), draw()});
  endtask

  // Offer one request
  task automatic offer(input int index, input int op);
    int lane;
    int group;
    int edge_write;
    int near_code;
    dly_req_valid = 1'b1;
    dly_req_op = 3'(op);
    dly_req_rank = NUM_RANK == 2 ? 1'(below(2)) : 1'b0;
    group = below(GROUPS);
    dly_req_group = PGW_GRP_W'(group);
    dly_req_mask = below(4) == 0 ? {PGW_LANES{1'b1}} : PGW_LANES'(draw());
    for (lane = 0; lane < PGW_LANES; lane = lane + 1) begin
      dly_req_codes[lane*PGW_TAP_W+:PGW_TAP_W] = group == PGW_GRP_GATE_COARSE ? PGW_TAP_W
          '(below(1 << PGW_COARSE_W)) : PGW_TAP_W'(below(2) == 0 ? below(128) : between(54, 74));
    end

    // Push the gate and sampler toward the ends of their ranges now and then
    edge_write = (op == PGW_DLY_WRITE) && (group == PGW_GRP_GATE || group == PGW_GRP_TRK);
    if (edge_write && below(2) == 0) begin
      for (lane = 0; lane < PGW_BYTES; lane = lane + 1) begin
        near_code = below(2) == 0 ? below(3) : between(125, 127);
        dly_req_codes[lane*PGW_TAP_W+:PGW_TAP_W] = PGW_TAP_W'(near_code);
      end
    end

    // Draw an offset and the byte moves for a track request
    if (op == PGW_DLY_TRACK) begin
      dly_req_codes[7:0] = below(4) == 0 ? 8'(draw()) : 8'(between(-8, 8));
      dly_req_codes[8+:2*PGW_BYTES] = (2 * PGW_BYTES)'(draw());
    end
    offered = 1;
    offer_index = index;
    offer_edge = edges;
  endtask

  function automatic int pick_op();
    int choice;
    choice = below(100);
    if (choice < 30) return PGW_DLY_WRITE;
    if (choice < 40) return PGW_DLY_APPLY;
    if (choice < 56) return PGW_DLY_APPLY_LIMIT;
    if (choice < 63) return PGW_DLY_SNAPSHOT;
    if (choice < 70) return PGW_DLY_RESTORE;
    if (choice < 75) return PGW_DLY_DEFAULTS;
    if (choice < 92) return PGW_DLY_TRACK;
    return PGW_DLY_MARK;
  endfunction

  // Change the configuration inputs while nothing is offered or in flight
  task automatic scramble_config();
    csr_default_code = PGW_TAP_W'(draw());
    csr_step_limit = below(3) == 0 ? 4'(draw()) : 4'(below(4));
    csr_vref_ca_boot = PGW_VCODE_W'(draw());
    csr_vref_dq_boot = PGW_VCODE_W'(draw());
    csr_hvref_boot = PGW_VCODE_W'(draw());
    dly_taps_per_ck = below(4) == 0 ? 8'(draw()) : 8'(between(1, 80));
    dly_dev_reset = below(4) == 0;
  endtask

  // Check that requests are taken and answered in time
  task automatic check_progress(output int stuck);
    stuck = 0;
    if (offered != 0 && pending == 0 && op_waits(
            int'(dly_req_op)
        ) == 0 && edges - offer_edge > FREE_BOUND) begin
      fail($sformatf(
           "request %0d (%0s): not taken within %0d clocks",
           offer_index,
           op_name(
               int'(dly_req_op)
           ),
           FREE_BOUND
           ));
      stuck = 1;
    end
    if (pending != 0 && op_waits(pend_op) == 0 && edges - pend_edge > FREE_BOUND) begin
      fail($sformatf(
           "request %0d (%0s): no response within %0d clocks",
           pend_index,
           op_name(
               pend_op
           ),
           FREE_BOUND
           ));
      stuck = 1;
    end
    if (pending != 0 && op_waits(pend_op) != 0 && pend_open > OPEN_BOUND) begin
      fail($sformatf(
           "request %0d (%0s): no response within %0d open-window clocks",
           pend_index,
           op_name(
               pend_op
           ),
           OPEN_BOUND
           ));
      stuck = 1;
    end
    if (offered != 0 && pending == 0 && edges - offer_edge > 4 * (FREE_BOUND + 60)) begin
      fail($sformatf(
           "request %0d (%0s): not taken within %0d clocks",
           offer_index,
           op_name(
               int'(dly_req_op)
           ),
           4 * (FREE_BOUND + 60)
           ));
      stuck = 1;
    end
  endtask

  // Reset the unit with scrambled configuration inputs
  task automatic apply_reset(input int clocks);
    rst_n = 1'b0;
    dly_req_valid = 1'b0;
    scramble_request();
    scramble_config();
    if (csr_default_code == PGW_TAP_W'(RESET_DELAY)) begin
      csr_default_code = PGW_TAP_W'(RESET_DELAY + 1);
    end
    csr_vref_ca_boot = csr_vref_ca_boot | 7'h01;
    csr_hvref_boot = csr_hvref_boot | 7'h02;
    resets_done = resets_done + 1;
    repeat (clocks) begin
      drive_read();
      dfi_window_open = 1'(draw());
      tick();
    end
    rst_n   = 1'b1;
    offered = 0;
    pending = 0;
  endtask

  // Send one request right after reset and wait for its answer
  task automatic first_request(input int op);
    int stuck;
    $display("tb_dly: %0s in the first clock after reset", op_name(op));
    dfi_window_open = 1'b1;
    window_left = 8;
    offer(-1, op);
    stuck = 0;
    while ((offered != 0 || pending != 0) && stuck == 0) begin
      drive_read();
      tick();
      if (offered == 0 && dly_req_valid) begin
        dly_req_valid = 1'b0;
        scramble_request();
      end
      check_progress(stuck);
    end
    if (code_changes_since_reset()) begin
      fail($sformatf("%0s right after reset changed a code", op_name(op)));
    end
  endtask

  function automatic int code_changes_since_reset();
    int rank;
    int slot;
    codes_t reset_codes;
    for (rank = 0; rank < RANKS; rank = rank + 1) begin
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        reset_codes[rank][slot] = (is_coarse(slot) || is_vref(slot)) ? 0 : RESET_DELAY;
      end
    end
    return visible_same(seen, reset_codes) ? 0 : 1;
  endfunction

  // Tests
  initial begin
    int index;
    int stuck;
    int errors_before;
    int reset_at;
    int op;
    errors = 0;
    edges = 0;
    seen_valid = 0;
    closed_waits = 0;
    back_to_back = 0;
    at_target_seen[0] = 0;
    at_target_seen[1] = 0;
    reads_checked = 0;
    code_changes = 0;
    resets_done = 0;
    sat_seen = 0;
    carries_seen = 0;
    mirror_checks = 0;
    mirror_commits = 0;
    boot_loads = 0;
    dly_fsp = 1'b0;
    dly_dev_reset = 1'b0;
    drive_commit(0);
    for (op = 0; op < OPS; op = op + 1) begin
      op_count[op] = 0;
    end
    seed = 1;
    requests = DEFAULT_REQUESTS;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("requests=%d", requests));
    rng_state = 32'h9E3779B9 ^ (int'(seed) * 32'h01000193);
    if (rng_state == 0) begin
      rng_state = 1;
    end
    $display("tb_dly: seed %0d, %0d requests, build NUM_CH=%0d NUM_RANK=%0d", seed, requests,
             NUM_CH, NUM_RANK);

    // Reset, then apply in the first clock after it
    rst_n = 1'b0;
    dly_req_valid = 1'b0;
    dfi_window_open = 1'b0;
    window_left = 0;
    scramble_request();
    scramble_config();
    drive_read();
    model_reset();
    #(SETTLE_NS);
    @(negedge clk);
    apply_reset(4);
    first_request(PGW_DLY_APPLY);

    // Random requests with resets now and then
    reset_at = between(requests / 4, requests / 2);
    for (index = 0; index < requests; index = index + 1) begin
      errors_before = errors;
      op = pick_op();
      if (index % 500 == 0) begin
        $display("tb_dly: request %0d, window %0s, %0d code changes so far", index,
                 dfi_window_open ? "open" : "closed", code_changes);
      end

      // Change the configuration between requests
      if (offered == 0 && pending == 0 && below(8) == 0) begin
        scramble_config();
      end

      // Offer a request, at once behind the one in flight now and then
      if (offered == 0) begin
        if (pending != 0) begin
          back_to_back = back_to_back + 1;
        end
        offer(index, op);
        if (op_waits(op) != 0 && !dfi_window_open) begin
          closed_waits = closed_waits + 1;
        end
      end

      // Serve it until it is answered
      stuck = 0;
      while ((offered != 0 || (pending != 0 && below(
          6
      ) != 0)) && stuck == 0) begin
        drive_read();
        drive_window();
        drive_commit(0);
        tick();
        if (offered == 0 && dly_req_valid) begin
          dly_req_valid = 1'b0;
          scramble_request();
        end
        check_progress(stuck);
        if (index >= reset_at && pending != 0) begin
          $display("tb_dly: request %0d: reset with %0s in flight", index, op_name(pend_op));
          apply_reset(between(1, 3));
          first_request(below(2) == 0 ? PGW_DLY_APPLY : PGW_DLY_APPLY_LIMIT);
          reset_at = index + between(requests / 4, requests / 2);
        end
      end

      // Let a few clocks pass now and then
      if (pending == 0 && below(4) == 0) begin
        repeat (between(
            1, 5
        )) begin
          drive_read();
          drive_window();
          drive_commit(1);
          tick();
        end
        drive_commit(0);
      end

      // Reset the unit after a failure so that the next request means something
      if (errors != errors_before) begin
        $display("tb_dly: request %0d: %0d errors, resetting the unit", index,
                 errors - errors_before);
        apply_reset(2);
      end
    end

    // Finish the last request
    stuck = 0;
    while (pending != 0 && stuck == 0) begin
      drive_read();
      drive_window();
      tick();
      check_progress(stuck);
    end

    $display("tb_dly: write %0d apply %0d apply-limit %0d snapshot %0d restore %0d defaults %0d",
             op_count[PGW_DLY_WRITE], op_count[PGW_DLY_APPLY], op_count[PGW_DLY_APPLY_LIMIT],
             op_count[PGW_DLY_SNAPSHOT], op_count[PGW_DLY_RESTORE], op_count[PGW_DLY_DEFAULTS]);
    $display("tb_dly: track %0d mark %0d, %0d saturated answers, %0d carries or borrows",
             op_count[PGW_DLY_TRACK], op_count[PGW_DLY_MARK], sat_seen, carries_seen);
    $display(
        "tb_dly: at target %0d, short of target %0d, %0d offered in a closed window, %0d back to back",
        at_target_seen[1], at_target_seen[0], closed_waits, back_to_back);
    $display("tb_dly: %0d reads checked, %0d code changes, %0d resets", reads_checked,
             code_changes, resets_done);
    $display("tb_dly: %0d mirror checks, %0d mirror commits, %0d boot loads", mirror_checks,
             mirror_commits, boot_loads);
    if (boot_loads == 0) fail("no defaults loaded the boot values");
    if (mirror_commits == 0) fail("no VREF mirror was committed");
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("tb_dly: %0d errors", errors);
      $display("TEST FAILED");
      $fatal(1);
    end
  end

endmodule
