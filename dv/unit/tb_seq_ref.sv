// Warm-start refresh unit test

`timescale 1ns / 1ps

module tb_seq_ref #(
    parameter integer NUM_CH   = 4,
    parameter integer NUM_RANK = 2
);

  `include "pgw_defs.vh"
  `include "pgw_table.vh"

  localparam integer RUNS = 16;
  localparam integer RUN_CLOCKS = 30000;
  localparam integer MRR_LATENCY = 12;
  localparam integer T_RFCAB = 20;
  localparam integer PROBE_MAX = 60;
  localparam integer MAX_PRINTED_ERRORS = 30;
  localparam integer RATE_LOWEST = 1;
  localparam integer CBT_ADDR = 13;
  localparam integer CBT_BIT = 0;
  localparam integer WRLEV_ADDR = 2;
  localparam integer WRLEV_BIT = 7;
  localparam integer PULL_TIMEOUT = 20000;

  reg clk;
  reg rst_n;
  int errors;
  longint cyc;
  int unsigned rng_state;

  `include "tb_unit_rng.svh"

  // Stimulus of the unit
  reg [PGW_TBL_BUS_W-1:0] table_bus;
  reg clk_sp;
  reg mc_init_start;
  reg dfi_restart;
  reg seq_accept;
  reg seq_warm;
  reg seq_ref_open;
  reg seq_ref_pull;
  reg seq_own_eng;
  reg own_hold;
  reg own_wlvl;
  reg own_valid;
  reg [PGW_OP_W-1:0] own_op;
  reg [5:0] own_addr;
  reg [7:0] own_data;
  reg eng_ready_q;
  reg eng_rsp;
  reg [15:0] eng_data;
  reg eng_idle;
  reg eng_rsp_mine;
  reg edge_valid;
  reg own_prb_ready;
  reg prb_rsp;
  reg [PGW_PHASES*NUM_RANK-1:0] cke;
  reg reset_pin;

  // Outputs of the unit
  wire own_ready;
  wire ref_valid;
  wire [PGW_OP_W-1:0] ref_op;
  wire ref_rank;
  wire [5:0] ref_addr;
  wire [7:0] ref_data;
  wire [PGW_CA_W-1:0] ref_ca;
  wire [PGW_TIDX_W-1:0] ref_wait_idx;
  wire own_rsp;
  wire prb_valid_out;
  wire prb_ready_out;
  wire ref_due;
  wire ref_urgent;
  wire ref_idle;
  wire ref_pulled;
  wire ref_entry_wait;
  wire ref_busy;

  // Engine ready, which pgw_dfi holds low from the clock after a rise of the request
  reg init_start_d;
  bit eng_hold;
  longint eng_force_at;
  wire eng_ready = (cyc == eng_force_at) || (eng_ready_q && !(mc_init_start && init_start_d) &&
                                              !(eng_hold && ref_busy && ref_op == PGW_OP_REFAB));

  pgw_seq_ref #(
      .NUM_RANK(NUM_RANK)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .csr_table(table_bus),
      .clk_sp(clk_sp),
      .clk_sw_busy(1'b0),
      .mc_dfi_init_start(mc_init_start),
      .dfi_init_restart(dfi_restart),
      .seq_init_accept(seq_accept),
      .seq_warm(seq_warm),
      .seq_ref_open(seq_ref_open),
      .seq_own_eng(seq_own_eng),
      .seq_ref_pull(seq_ref_pull),
      .own_ref_hold(own_hold),
      .own_wlvl(own_wlvl),
      .own_cmd_valid(own_valid),
      .own_cmd_op(own_op),
      .own_cmd_rank(1'b0),
      .own_cmd_addr(own_addr),
      .own_cmd_data(own_data),
      .own_cmd_ca({PGW_CA_W{1'b0}}),
      .own_cmd_wait_idx(PGW_T_NONE),
      .own_cmd_ready(own_ready),
      .ref_cmd_valid(ref_valid),
      .ref_cmd_op(ref_op),
      .ref_cmd_rank(ref_rank),
      .ref_cmd_addr(ref_addr),
      .ref_cmd_data(ref_data),
      .ref_cmd_ca(ref_ca),
      .ref_cmd_wait_idx(ref_wait_idx),
      .eng_cmd_ready(eng_ready),
      .eng_rsp_valid(eng_rsp),
      .eng_rsp_data(eng_data),
      .own_rsp_valid(own_rsp),
      .dfi_cmd_idle(eng_idle),
      .edge_prb_req_valid(edge_valid),
      .own_prb_req_ready(own_prb_ready),
      .prb_rsp_valid(prb_rsp),
      .ref_prb_req_valid(prb_valid_out),
      .ref_prb_req_ready(prb_ready_out),
      .phy_dfi_cke(cke),
      .phy_dfi_reset_n(reset_pin),
      .ref_due(ref_due),
      .ref_urgent(ref_urgent),
      .ref_idle(ref_idle),
      .ref_pulled(ref_pulled),
      .ref_entry_wait(ref_entry_wait),
      .ref_busy(ref_busy)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) cyc <= cyc + 1;

  task automatic fail(input string what);
    errors = errors + 1;
    if (errors <= MAX_PRINTED_ERRORS) $display("ERROR %0s (cycle %0d)", what, cyc);
  endtask

  // Run parameters
  int rate[NUM_RANK];
  int postpone;
  int pullin;
  int back_cbt;
  int back_wl;
  int refi[2];
  bit warm_run;

  function automatic int weight_of(input int f);
    if (f <= 3) return 1;
    if (f == 4) return 2;
    return 4;
  endfunction

  function automatic int quarter();
    int q;
    q = refi[clk_sp] / 4;
    return q == 0 ? 1 : q;
  endfunction

  // Engine model: ready at random, REFab holds the next command for T_RFCAB,
  // responses in order, MRR data after MRR_LATENCY clocks
  typedef struct {
    longint due;
    bit mrr;
    int rank;
    bit mine;
  } rsp_t;
  rsp_t rsp_q[$];
  longint gap_until;
  int owner_sent;
  int owner_answered;
  int refs[NUM_RANK];
  int mrrs[NUM_RANK];
  int arb_cmds;

  // Reference count
  int ref_count[NUM_RANK];
  int weight[NUM_RANK];
  int surplus[NUM_RANK];
  int mr4_stage[NUM_RANK];
  bit capture_tick[NUM_RANK];
  bit entry_shown;
  bit entry_armed;
  int entries;
  int owed_min;
  int timer;
  bit init_prev;
  int owed_max;

  // Restart state of the reference: the count runs on from a restart until the next accept
  bit carry;
  bit restart_seen;
  bit run_warm_model;
  bit warm_tick_fall;
  bit warm_tick_run;
  bit held_over;
  int fall_entries;
  int restart_falls;
  int handover_falls;

  // Count the cases that the restarts must reach
  int falls_on_tick;
  int falls_on_refab;
  int falls_on_mr4;
  int falls_in_carry;
  int accepts_on_tick;
  int accepts_before_tick;
  int short_pulses;
  int long_pulses;
  int cold_restarts;
  int warm_restarts;
  int cold_after_warm;

  // Mode entry from the field descriptors
  function automatic bit mode_entry(input [PGW_OP_W-1:0] op, input [5:0] addr, input [7:0] data);
    reg [PGW_TBL_W-1:0] cbt;
    reg [PGW_TBL_W-1:0] wrlev;
    cbt = table_bus[(PGW_TBL_FIELD+PGW_F_CBT)*PGW_TBL_W+:PGW_TBL_W];
    wrlev = table_bus[(PGW_TBL_FIELD+PGW_F_WRLEV)*PGW_TBL_W+:PGW_TBL_W];
    if (op != PGW_OP_MRW) return 1'b0;
    return (addr == cbt[5:0] && data[cbt[10:8]]) || (addr == wrlev[5:0] && data[wrlev[10:8]]);
  endfunction

  // Count after the MR4 surplus is taken back, where the clock leaves it open
  function automatic int count_low(input int k);
    if (mr4_stage[k] != 2) return ref_count[k];
    return ref_count[k] - surplus[k] * (4 - weight[k]);
  endfunction

  function automatic int count_high(input int k);
    if (mr4_stage[k] != 2 || !capture_tick[k]) return ref_count[k];
    return ref_count[k] + 4 - weight[k];
  endfunction

  // Owner's mode entry presented and not yet passed on
  function automatic bit entry_held();
    if (!own_valid || !mode_entry(own_op, own_addr, own_data)) return 1'b0;
    return !(ref_valid && !ref_busy && mode_entry(ref_op, ref_addr, ref_data));
  endfunction

  wire ref_take = ref_valid && eng_ready && ref_busy;
  wire own_take = own_valid && own_ready;

  always @(posedge clk) begin
    rsp_t r;
    bit   init_fall;
    bit   restart_fall;
    bit   run_now;
    bit   timer_zero;
    bit   tick;
    int   k;
    bit   popped;
    eng_rsp  <= 1'b0;
    eng_data <= 16'd0;
    popped = 1'b0;
    if (rst_n) begin
      // A fall ends a restart when pgw_dfi reported its rise, at the latest in the fall clock
      init_fall = init_prev && !mc_init_start;
      restart_fall = init_fall && (restart_seen || dfi_restart);
      run_now = seq_warm || carry || (dfi_restart && run_warm_model);
      timer_zero = init_fall && !(restart_fall && run_now);
      tick = !timer_zero && (timer >= quarter());

      // A mode entry reaches the engine only once no rank needs a REFab of the
      // pull-in; a tick after that does not call it back
      if (ref_valid && !ref_busy && !entry_shown && mode_entry(ref_op, ref_addr, ref_data) &&
          seq_warm && seq_ref_open && reset_pin && !mc_init_start) begin
        entries++;
        fall_entries++;
        for (k = 0; k < NUM_RANK; k++) begin
          if (cke[k] === 1'b1 && count_low(k) - 4 >= -4 * pullin)
            fail($sformatf("mode entry passed on with rank %0d at %0d quarters, pull-in limit %0d", k,
                           count_low(k), pullin));
        end
      end
      entry_shown = ref_valid && !ref_busy && !eng_ready && mode_entry(ref_op, ref_addr, ref_data);

      // First mode entry of a step
      if (ref_valid && !ref_busy && mode_entry(ref_op, ref_addr, ref_data)) entry_armed = 1'b0;
      else if (seq_own_eng) entry_armed = 1'b1;

      // Take in the MR4 value
      for (k = 0; k < NUM_RANK; k++) begin
        // The value is on the response bus in the clock after it is popped,
        // and the surplus goes in the clock after that
        case (mr4_stage[k])
          1: begin
            capture_tick[k] = tick && run_now;
            weight[k] = weight_of(rate[k]);
            mr4_stage[k] = 2;
          end
          2: begin
            ref_count[k] -= surplus[k] * (4 - weight[k]);
            surplus[k] = 0;
            mr4_stage[k] = 3;
          end
          default: ;
        endcase
      end

      // Accept a command
      if (ref_valid && eng_ready) begin
        r.mrr  = (ref_op == PGW_OP_MRR);
        r.rank = ref_rank;
        r.mine = ref_busy;
        r.due  = cyc + (r.mrr ? MRR_LATENCY : 1);
        rsp_q.push_back(r);
        if (ref_busy) begin
          arb_cmds++;
          if (!warm_run) fail("arbiter command in a cold run");
          if (ref_op == PGW_OP_REFAB) begin
            refs[ref_rank]++;
            gap_until <= cyc + T_RFCAB;
          end else if (ref_op == PGW_OP_MRR) begin
            if (!held_over) mrrs[ref_rank]++;
            if (ref_addr != 6'd4) fail($sformatf("MR4 read of address %0d", ref_addr));
          end else begin
            fail($sformatf("arbiter operation %0d", ref_op));
          end
          if (cke[ref_rank] !== 1'b1 || !reset_pin)
            fail("arbiter command with CKE low or in reset");
        end else begin
          owner_sent++;
        end
      end

      if (ref_valid && eng_ready && ref_busy) held_over = 1'b0;

      // Return the oldest response when due
      if (rsp_q.size() > 0 && rsp_q[0].due <= cyc) begin
        r = rsp_q.pop_front();
        popped = 1'b1;
        eng_rsp <= 1'b1;
        eng_rsp_mine <= r.mine;
        if (r.mrr) eng_data <= 16'((rate[r.rank] << RATE_LOWEST) | 16'h0001);
        if (r.mrr && r.mine) mr4_stage[r.rank] = 1;
      end

      // Keep the reference count
      timer = (timer_zero || tick) ? 1 : timer + 1;
      for (k = 0; k < NUM_RANK; k++) begin
        if (tick && run_now) begin
          ref_count[k] += weight[k];
          if (weight[k] == 4 && mr4_stage[k] < 3 && surplus[k] < 63) surplus[k]++;
        end
        if (ref_valid && eng_ready && ref_busy && ref_op == PGW_OP_REFAB && ref_rank == k)
          ref_count[k] -= 4;
        if (ref_count[k] > 255) ref_count[k] = 255;
        if (ref_count[k] < -4 * pullin) ref_count[k] = -4 * pullin;
        if (!reset_pin) begin
          ref_count[k] = 0;
          surplus[k] = 0;
        end
        if (init_fall && !restart_fall) begin
          ref_count[k] = 0;
          weight[k] = 4;
          surplus[k] = 0;
          mr4_stage[k] = 0;
        end
        // Read MR4 again after a restart, keeping the weight until it returns
        if (restart_fall && mr4_stage[k] == 3) mr4_stage[k] = 0;
        if (ref_count[k] / 4 > owed_max) owed_max = ref_count[k] / 4;
        if (ref_count[k] < owed_min) owed_min = ref_count[k];
      end

      // Track the ticks and MR4 reads since the last fall and the last accept
      if (tick && seq_warm) begin
        warm_tick_fall = 1'b1;
        warm_tick_run  = 1'b1;
      end
      if (init_fall) begin
        for (k = 0; k < NUM_RANK; k++) begin
          if (mrrs[k] > 1) fail($sformatf("rank %0d: %0d MR4 reads before a fall", k, mrrs[k]));
          mrrs[k] = 0;
        end
        warm_tick_fall = 1'b0;
        fall_entries = 0;
        // A read that waits through the fall belongs to the run before it
        held_over = ref_valid && ref_busy && !eng_ready;
        if (restart_fall) restart_falls++;
        else handover_falls++;
      end
      if (seq_accept) warm_tick_run = 1'b0;
      if (restart_fall && tick && run_now) falls_on_tick++;
      if (restart_fall && ref_valid && eng_ready && ref_busy && ref_op == PGW_OP_REFAB)
        falls_on_refab++;
      if (restart_fall && eng_rsp && eng_rsp_mine) falls_on_mr4++;
      if (restart_fall && carry) falls_in_carry++;
      if (seq_accept && carry && tick) accepts_on_tick++;
      if (seq_accept && carry && timer >= quarter()) accepts_before_tick++;

      // Run the count from a warm restart's report or a restart's fall to the next accept
      if (seq_accept) carry = 1'b0;
      if (dfi_restart && run_warm_model) carry = 1'b1;
      if (restart_fall) carry = 1'b1;
      if (init_fall && !restart_fall) carry = 1'b0;
      if (dfi_restart) restart_seen = 1'b1;
      if (init_fall) restart_seen = 1'b0;
      init_prev = mc_init_start;
    end
    eng_idle <= (rsp_q.size() == 0) && !popped;
  end

  always @(posedge clk) begin
    eng_ready_q <= (cyc + 1 >= gap_until) && (below(3) != 0);
  end

  // Report a rise in INIT as a restart in the next clock, as pgw_dfi does
  reg in_init;
  reg seq_finish;
  always @(posedge clk) begin
    init_start_d <= mc_init_start;
    dfi_restart  <= 1'b0;
    if (rst_n) begin
      if (mc_init_start && !init_start_d) begin
        if (in_init) dfi_restart <= 1'b1;
        in_init <= 1'b1;
      end else if (seq_finish) begin
        in_init <= 1'b0;
      end
    end
  end

  // Compare the unit's refresh state with the reference count
  function automatic int back_of();
    return own_wlvl ? back_wl : back_cbt;
  endfunction

  // Print the reference and the unit's outputs per clock between +trace_from and +trace_to
  longint trace_from;
  longint trace_to;
  initial begin
    if (!$value$plusargs("trace_from=%d", trace_from)) trace_from = -1;
    if (!$value$plusargs("trace_to=%d", trace_to)) trace_to = -1;
  end

  always @(negedge clk) begin
    string ranks;
    int k;
    if (cyc >= trace_from && cyc <= trace_to) begin
      ranks = "";
      for (k = 0; k < NUM_RANK; k++)
        ranks = {ranks, $sformatf(" rank %0d count %0d weight %0d mr4 %0d surplus %0d", k,
                                  ref_count[k], weight[k], mr4_stage[k], surplus[k])};
      $display("trace %0d: start %0d restart %0d accept %0d warm %0d open %0d carry %0d timer %0d%0s due %0d urgent %0d idle %0d cmd %0d/%0d busy %0d ready %0d rsp %0d",
               cyc, mc_init_start, dfi_restart, seq_accept, seq_warm, seq_ref_open, carry, timer,
               ranks, ref_due, ref_urgent, ref_idle, ref_valid, ref_op, ref_busy, eng_ready,
               eng_rsp);
    end
  end

  always @(negedge clk) begin
    int k;
    int low;
    int high;
    bit due_low;
    bit due_high;
    bit urgent_low;
    bit urgent_high;
    if (rst_n) begin
      due_low = 1'b0;
      due_high = 1'b0;
      urgent_low = 1'b0;
      urgent_high = 1'b0;
      for (k = 0; k < NUM_RANK; k++) begin
        // In the clock after the MR4 value returns the surplus may or may not
        // be taken back yet, and a tick of the return clock may be weighed
        // either way, so any count between the two is right there
        high = count_high(k);
        low = count_low(k);
        due_low = due_low || (low >= 4);
        due_high = due_high || (high >= 4);
        urgent_low = urgent_low || (seq_warm &&
            low + 4 * back_of() * (mr4_stage[k] == 2 ? weight_of(rate[k]) : weight[k]) >= 4 * postpone);
        urgent_high = urgent_high || (seq_warm &&
            high + 4 * back_of() * (mr4_stage[k] == 2 ? 4 : weight[k]) >= 4 * postpone);
      end
      if (ref_due !== due_low && ref_due !== due_high)
        fail($sformatf("ref_due %0d, reference %0d", ref_due, due_high));
      if (ref_urgent !== urgent_low && ref_urgent !== urgent_high)
        fail($sformatf("ref_urgent %0d, reference %0d", ref_urgent, urgent_high));
      if (!seq_warm && ref_idle !== 1'b1) fail("ref_idle low outside a warm run");
      if (!seq_warm && ref_pulled !== 1'b1) fail("ref_pulled low outside a warm run");
      if (!seq_warm && ref_entry_wait !== 1'b0) fail("ref_entry_wait high outside a warm run");
      if (ref_entry_wait !== (seq_warm && seq_ref_open && (entry_armed || seq_own_eng) &&
                              entry_held()))
        fail($sformatf("ref_entry_wait %0d, reference %0d", ref_entry_wait, !ref_entry_wait));
      if (own_rsp !== (eng_rsp && !eng_rsp_mine))
        fail($sformatf(
             "owner response %0d, engine response %0d of the arbiter %0d",
             own_rsp,
             eng_rsp,
             eng_rsp_mine
             ));
    end
  end

  always @(posedge clk) begin
    if (rst_n && own_rsp) owner_answered++;
  end

  // Owner model: commands and probes, and a training mode that it enters and
  // leaves with an MRW of its mode field, leaving when refresh is urgent, as the
  // step units do
  int probe_left;
  bit probe_open;
  bit owner_on;
  bit mode_left;
  // MRW to the mode field of the owning unit, or an MPC
  task automatic owner_command(input [PGW_OP_W-1:0] op, input bit mode_on);
    own_valid <= 1'b1;
    own_op <= op;
    own_addr <= 6'd0;
    own_data <= 8'd0;
    if (op == PGW_OP_MRW) begin
      own_addr <= own_wlvl ? WRLEV_ADDR : CBT_ADDR;
      own_data <= 8'(mode_on) << (own_wlvl ? WRLEV_BIT : CBT_BIT);
    end
  endtask

  task automatic owner_step();
    if (own_valid && own_ready) own_valid <= 1'b0;
    prb_rsp <= 1'b0;
    if (edge_valid && prb_valid_out && prb_ready_out) begin
      edge_valid <= 1'b0;
      own_prb_ready <= 1'b0;
      probe_open = 1'b1;
      probe_left = between(5, PROBE_MAX);
    end
    if (probe_open) begin
      probe_left--;
      if (probe_left <= 0) begin
        if (!own_valid) begin
          prb_rsp <= 1'b1;
          probe_open = 1'b0;
        end
      end else if (!own_valid && below(8) == 0) begin
        owner_command(PGW_OP_MPC, 1'b0);
      end
    end else if (owner_on && !edge_valid && !own_valid) begin
      // Leave the mode at a probe boundary once refresh is urgent, come back when nothing is owed
      if (own_hold && ref_urgent) begin
        owner_command(PGW_OP_MRW, 1'b0);
        own_hold <= 1'b0;
        mode_left = 1'b1;
      end else if (mode_left && !ref_due) begin
        owner_command(PGW_OP_MRW, 1'b1);
        own_hold <= 1'b1;
        mode_left = 1'b0;
      end else if (below(4) == 0) begin
        owner_command(PGW_OP_MPC, 1'b0);
      end else if (below(3) == 0) begin
        edge_valid <= 1'b1;
      end
    end
    if (edge_valid) own_prb_ready <= (below(2) == 0);
  endtask

  always @(posedge clk) begin
    if (rst_n && owner_on) owner_step();
  end

  // Restarts
  localparam integer ALIGN_NONE = 0;
  localparam integer ALIGN_TICK = 1;
  localparam integer ALIGN_REFAB = 2;
  localparam integer ALIGN_MR4 = 3;
  localparam integer SHORT_PULSE = 6;
  localparam integer PLAN_QUARTERS = 6;
  localparam integer REFAB_QUARTERS = 40;
  localparam integer CLEANUP_MAX = 30;

  bit chain_warm;
  int align_turn;
  bit reset_done;
  bit bound_waived;
  longint held_from;
  longint held_most;


  // Return at the clock edge after which new values show in clock t
  task automatic to_clock(input longint t);
    do @(posedge clk); while (cyc + 1 < t);
    if (cyc + 1 != t) fail($sformatf("stimulus slipped past clock %0d", t));
  endtask

  // First tick of the reference timer at or after clock from, seen from a falling edge
  function automatic longint next_tick(input longint from);
    longint t;
    t = cyc + ((timer >= quarter()) ? 0 : quarter() - timer);
    while (t < from) t += quarter();
    return t;
  endfunction

  // Stop the owner as the sequencer does when it aborts a step
  task automatic kill_owner();
    owner_on = 1'b0;
    mode_left = 1'b0;
    probe_open = 1'b0;
    own_valid <= 1'b0;
    edge_valid <= 1'b0;
    own_prb_ready <= 1'b0;
    prb_rsp <= 1'b0;
    own_hold <= 1'b0;
    seq_own_eng <= 1'b1;
    seq_ref_open <= 1'b0;
    seq_ref_pull <= 1'b0;
  endtask

  task automatic device_reset();
    int hold;
    hold = between(8, 80);
    $display("run: device reset for %0d clocks", hold);
    reset_pin <= 1'b0;
    repeat (hold) @(posedge clk);
    reset_pin <= 1'b1;
    reset_done = 1'b1;
  endtask

  // Raise the request again in INIT, with the fall placed on a tick, on a
  // REFab that the engine takes or on an MR4 response when asked
  task automatic restart(input int align, input int pulse, input int cleanup);
    longint rise;
    longint fall;
    longint clean_end;
    longint stop;
    longint t;
    longint give_up;
    longint answer;
    bit found;
    string how;
    @(negedge clk);
    rise = cyc + 1 + below(3);
    how = "at random";
    give_up = cyc + PLAN_QUARTERS * quarter();
    case (align)
      ALIGN_TICK: begin
        rise = next_tick(cyc + 1 + pulse) - pulse;
        how = "on a tick";
      end
      ALIGN_REFAB: begin
        // Hold the engine until a REFab waits, then let it go in the fall clock
        eng_hold = 1'b1;
        found = 1'b0;
        give_up = cyc + REFAB_QUARTERS * quarter();
        while (!found && cyc < give_up) begin
          @(negedge clk);
          found = ref_valid && ref_busy && ref_op == PGW_OP_REFAB && !eng_ready;
        end
        rise = cyc + 1;
        if (found) begin
          if (rise + pulse < gap_until) rise = gap_until - pulse;
          eng_force_at = rise + pulse;
          how = "on a REFab";
        end else begin
          eng_hold = 1'b0;
          how = "at random, no REFab waited";
        end
      end
      ALIGN_MR4: begin
        found = 1'b0;
        while (!found && cyc < give_up) begin
          @(negedge clk);
          found = rsp_q.size() > 0 && rsp_q[0].mrr && rsp_q[0].mine && rsp_q[0].due > cyc;
        end
        rise = cyc + 1;
        if (found) begin
          answer = rsp_q[0].due + 1;
          if (pulse > answer - cyc - 1) pulse = int'(answer - cyc - 1);
          rise = answer - pulse;
          how = "on an MR4 response";
        end else begin
          how = "at random, no MR4 read came";
        end
      end
      default: ;
    endcase
    fall = rise + pulse;
    clean_end = rise + 2 + cleanup;
    stop = fall > clean_end ? fall : clean_end;
    if (held_from < 0) held_from = rise;
    if (chain_warm) warm_restarts++;
    else cold_restarts++;
    if (pulse <= SHORT_PULSE) short_pulses++;
    else long_pulses++;
    $display("restart: %0s run, rise in clock %0d, %0d clocks high, cleanup %0d, fall %0s",
             chain_warm ? "warm" : "cold", rise, pulse, cleanup, how);

    for (t = rise; t <= stop; t++) begin
      to_clock(t);
      if (t == rise) mc_init_start <= 1'b1;
      if (t == rise + 2) kill_owner();
      if (t == clean_end) begin
        seq_warm <= 1'b0;
        seq_ref_open <= 1'b0;
      end
      if (t == fall) mc_init_start <= 1'b0;
    end
    eng_hold = 1'b0;
  endtask

  // Accept a run as the sequencer does, gap clocks after the call, or on the next tick
  task automatic accept(input bit warm, input int gap, input bit on_tick, input bit modes);
    longint at;
    @(negedge clk);
    at = cyc + 1 + gap;
    // Place the accept on a tick or in the clock before one
    if (on_tick) begin
      at = next_tick(at + 1);
      if (below(2) == 0) at = at - 1;
    end
    to_clock(at);
    seq_accept <= 1'b1;
    to_clock(at + 1);
    seq_accept <= 1'b0;
    seq_warm <= warm;
    seq_ref_open <= warm;
    if (held_from >= 0) begin
      if (at - held_from > held_most) held_most = at - held_from;
      held_from = -1;
      if (chain_warm && !warm) cold_after_warm++;
    end
    warm_run = warm;
    run_warm_model = warm;
    chain_warm = warm;
    reset_done = warm;
    $display("run: %0s run accepted in clock %0d", warm ? "warm" : "cold", at);

    // Hand the engines to a step
    to_clock(at + 3);
    seq_own_eng <= 1'b0;
    owner_on = 1'b1;
    own_hold <= 1'b0;
    mode_left = modes;
  endtask

  // One start from the hand-over at a fall of the initialization request,
  // through its restarts, to the completion
  task automatic run(input bit warm, input int clocks, input int restarts_wanted, input bit modes,
                     input bit force_pull);
    int k;
    int r;
    int sent;
    int align;
    bit pulled;
    bit next_warm;
    for (k = 0; k < NUM_RANK; k++) begin
      rate[k] = below(8);
      refs[k] = 0;
      mrrs[k] = 0;
    end
    // The way back must stay under P + A quarters of four, so P is drawn from what A allows
    pullin = between(1, 4);
    postpone = between(pullin >= 3 ? 2 : 5 - pullin, 8);
    back_cbt = 1;
    back_wl = postpone + pullin > 8 ? 2 : 1;
    clk_sp = below(2);
    own_wlvl <= below(2);
    table_bus[PGW_TBL_REF_POSTPONE*PGW_TBL_W+:PGW_TBL_W] = postpone;
    table_bus[PGW_TBL_REF_PULLIN*PGW_TBL_W+:PGW_TBL_W] = pullin;
    table_bus[PGW_TBL_REF_BACK_CBT*PGW_TBL_W+:PGW_TBL_W] = back_cbt;
    table_bus[PGW_TBL_REF_BACK_WL*PGW_TBL_W+:PGW_TBL_W] = back_wl;
    owed_max = 0;
    owed_min = 0;
    entries = 0;
    arb_cmds = 0;
    held_from = -1;
    held_most = 0;
    chain_warm = warm;
    $display("run: %0s, %0d clocks, %0d restarts, set point %0d, P %0d, A %0d, B %0d/%0d, MR4 rates %p, training mode %0d, pull-in %0d",
             warm ? "warm" : "cold", clocks, restarts_wanted, clk_sp, postpone, pullin, back_cbt,
             back_wl, rate, modes, force_pull);

    // Hand the channel over
    mc_init_start <= 1'b1;
    seq_own_eng <= 1'b1;
    repeat (between(1, 6)) @(posedge clk);
    mc_init_start <= 1'b0;
    accept(warm, between(1, 8), 1'b0, modes);

    for (r = 0; r < restarts_wanted; r++) begin
      // A cold run restarted after its device reset may start over warm
      if (!chain_warm && below(2) == 0) begin
        repeat (between(0, quarter())) @(posedge clk);
        device_reset();
      end
      if (!chain_warm) begin
        align = below(2);
      end else if (r == 0 && below(2) == 0) begin
        align = ALIGN_MR4;
      end else begin
        align = align_turn % 3;
        align_turn++;
      end
      if (align != ALIGN_MR4) repeat (between(quarter() / 2, 6 * quarter())) @(posedge clk);
      restart(align, below(4) == 0 ? between(SHORT_PULSE + 1, 2 * quarter()) :
              between(1, SHORT_PULSE), between(0, CLEANUP_MAX));

      // Restart again before the sequencer takes the new run
      if (below(5) == 0) begin
        repeat (between(0, 4)) @(posedge clk);
        restart(below(2), between(1, SHORT_PULSE), 0);
      end
      next_warm = (chain_warm || reset_done) && below(3) != 0;
      accept(next_warm, below(4) == 0 ? between(9, 40) : between(0, 8), below(3) == 0, modes);
    end
    if (!chain_warm) begin
      repeat (between(0, quarter())) @(posedge clk);
      device_reset();
    end
    repeat (clocks) @(posedge clk);

    // Finish as the sequencer does, then wait until the owner is quiet
    own_hold <= 1'b0;
    mode_left = 1'b0;
    owner_on  = 1'b0;
    while (own_valid || edge_valid || probe_open) begin
      @(posedge clk);
      owner_step();
    end
    @(posedge clk);
    prb_rsp <= 1'b0;
    seq_own_eng <= 1'b1;

    // Pull refresh in as before an operating switch. What ref_pulled shows in a
    // warm run without a pull request is left open, so it is checked only here
    pulled = chain_warm && (force_pull || (clocks > quarter() && below(2) == 0));
    if (pulled) begin
      seq_ref_pull <= 1'b1;
      @(posedge clk);
      k = 0;
      while (ref_pulled !== 1'b1 && k < PULL_TIMEOUT) begin
        @(posedge clk);
        k++;
      end
      if (k >= PULL_TIMEOUT) fail("ref_pulled stays low");
      for (k = 0; k < NUM_RANK; k++) begin
        if (count_low(k) - 4 >= -4 * pullin)
          fail($sformatf("ref_pulled with rank %0d at %0d quarters, pull-in limit %0d", k,
                         count_low(k), pullin));
        if (mrrs[k] != 1)
          fail($sformatf("ref_pulled with rank %0d after %0d MR4 reads", k, mrrs[k]));
      end
      $display("run: pulled in to %p quarters", ref_count);
      seq_ref_pull <= 1'b0;
    end
    while (!ref_idle) @(posedge clk);
    for (k = 0; k < NUM_RANK; k++) begin
      if (ref_count[k] >= 8)
        fail($sformatf("rank %0d owes %0d at the end of the run", k, ref_count[k] / 4));
      if (ref_count[k] < 0 || ref_count[k] >= 4)
        fail($sformatf("rank %0d count %0d quarters with ref_idle high", k, ref_count[k]));
    end
    seq_warm <= 1'b0;
    seq_ref_open <= 1'b0;
    seq_finish <= 1'b1;
    @(posedge clk);
    seq_finish <= 1'b0;
    while (own_valid || rsp_q.size() > 0) @(posedge clk);
    repeat (4) @(posedge clk);

    // MR4 is read at the first tick of the run, or at a pull-in that comes first.
    // A tick only in the cleanup after a restart's fall leaves the read open.
    sent = 0;
    for (k = 0; k < NUM_RANK; k++) begin
      sent = sent + refs[k];
      if (chain_warm && (warm_tick_run || pulled) && mrrs[k] != 1)
        fail($sformatf("rank %0d: %0d MR4 reads in a warm run", k, mrrs[k]));
      if (!warm_tick_fall && !pulled && fall_entries == 0 && mrrs[k] != 0)
        fail($sformatf("rank %0d: %0d MR4 reads with no tick since the fall", k, mrrs[k]));
      if (mrrs[k] > 1) fail($sformatf("rank %0d: %0d MR4 reads in one run", k, mrrs[k]));
    end

    // A restart that holds refresh off for long can leave more owed, so the
    // bound on the owed count is then not checked
    bound_waived = held_most > quarter() / 2;
    if (bound_waived)
      $display("run: owed bound not checked, a restart held refresh off for %0d clocks", held_most);
    else if (owed_max > postpone)
      fail($sformatf("%0d refreshes owed, limit %0d", owed_max, postpone));
    if (owed_min < -4 * pullin)
      fail($sformatf("%0d quarters ahead, limit %0d", -owed_min, 4 * pullin));
    if (owner_answered != owner_sent)
      fail($sformatf("owner sent %0d commands and got %0d responses", owner_sent, owner_answered));
    if (modes && chain_warm && clocks > 4 * quarter() && entries == 0)
      fail("no mode entry in a training run");
    $display("run: REFab %p, MR4 reads %p, most owed %0d, most ahead %0d, mode entries %0d, arbiter commands %0d",
             refs, mrrs, owed_max, -owed_min, entries, arb_cmds);
  endtask

  initial begin
    int n;
    int k;
    if (!$value$plusargs("seed=%d", rng_state)) rng_state = 1;
    rng_state = rng_state * 32'h9E3779B1 + 1;
    errors = 0;
    cyc = 0;
    rst_n = 1'b0;
    table_bus = '0;
    refi[0] = between(300, 500);
    refi[1] = between(700, 1200);
    table_bus[(PGW_TBL_TIMING_SP0+PGW_T_REFI)*PGW_TBL_W+:PGW_TBL_W] = refi[0];
    table_bus[(PGW_TBL_TIMING_SP1+PGW_T_REFI)*PGW_TBL_W+:PGW_TBL_W] = refi[1];
    table_bus[(PGW_TBL_FIELD+PGW_F_REF_RATE)*PGW_TBL_W+:PGW_TBL_W] = 24'h002004 | (RATE_LOWEST << 8);
    table_bus[(PGW_TBL_FIELD+PGW_F_CBT)*PGW_TBL_W+:PGW_TBL_W] = 24'h001000 | (CBT_BIT << 8) | CBT_ADDR;
    table_bus[(PGW_TBL_FIELD+PGW_F_WRLEV)*PGW_TBL_W+:PGW_TBL_W] = 24'h001000 | (WRLEV_BIT << 8) | WRLEV_ADDR;
    clk_sp = 1'b0;
    mc_init_start = 1'b0;
    init_start_d = 1'b0;
    dfi_restart = 1'b0;
    seq_accept = 1'b0;
    seq_finish = 1'b0;
    in_init = 1'b0;
    seq_warm = 1'b0;
    seq_ref_open = 1'b0;
    seq_ref_pull = 1'b0;
    seq_own_eng = 1'b0;
    own_hold = 1'b0;
    own_wlvl = 1'b0;
    own_valid = 1'b0;
    own_op = PGW_OP_MPC;
    own_addr = 6'd0;
    own_data = 8'd0;
    eng_ready_q = 1'b0;
    eng_hold = 1'b0;
    eng_force_at = -1;
    eng_rsp = 1'b0;
    eng_data = 16'd0;
    eng_idle = 1'b1;
    eng_rsp_mine = 1'b0;
    edge_valid = 1'b0;
    own_prb_ready = 1'b0;
    prb_rsp = 1'b0;
    cke = {PGW_PHASES * NUM_RANK{1'b1}};
    reset_pin = 1'b1;
    gap_until = 0;
    owner_sent = 0;
    owner_answered = 0;
    timer = 0;
    init_prev = 1'b0;
    carry = 1'b0;
    restart_seen = 1'b0;
    run_warm_model = 1'b0;
    warm_tick_fall = 1'b0;
    warm_tick_run = 1'b0;
    held_over = 1'b0;
    fall_entries = 0;
    owner_on = 1'b0;
    probe_open = 1'b0;
    for (k = 0; k < NUM_RANK; k++) begin
      ref_count[k] = 0;
      weight[k] = 4;
      surplus[k] = 0;
      mr4_stage[k] = 0;
      capture_tick[k] = 1'b0;
    end
    entry_shown = 1'b0;
    entry_armed = 1'b0;
    pullin = 0;
    postpone = 8;
    back_cbt = 1;
    back_wl = 1;
    $display("tb_seq_ref: NUM_RANK=%0d, tREFI %0d and %0d clocks, seed %0d", NUM_RANK, refi[0],
             refi[1], rng_state);
    repeat (4) @(posedge clk);
    rst_n = 1'b1;

    // A cold run sends nothing, nor does a warm run shorter than a quarter. A
    // pull-in ahead of the first tick reads MR4 first.
    run(1'b0, RUN_CLOCKS / 4, 0, 1'b0, 1'b0);
    run(1'b1, 20, 0, 1'b0, 1'b0);
    run(1'b1, 20, 0, 1'b0, 1'b1);
    for (n = 0; n < RUNS; n++) begin
      run(n % 4 != 2, between(RUN_CLOCKS / 4, RUN_CLOCKS / 2), n % 4 == 0 ? 0 : between(1, 3),
          n % 2 == 1, 1'b0);
    end

    // Fail a run whose restarts missed a case
    $display("tb_seq_ref: restarts of %0d warm and %0d cold runs, %0d short and %0d long pulses, %0d cold runs after a warm one",
             warm_restarts, cold_restarts, short_pulses, long_pulses, cold_after_warm);
    $display("tb_seq_ref: %0d restart falls and %0d hand-overs, falls on a tick %0d, a REFab %0d, an MR4 response %0d, a running count %0d, accepts on a tick %0d",
             restart_falls, handover_falls, falls_on_tick, falls_on_refab, falls_on_mr4,
             falls_in_carry, accepts_on_tick);
    $display("tb_seq_ref: %0d accepts in the clock before a tick", accepts_before_tick);
    if (warm_restarts == 0 || cold_restarts == 0 || long_pulses == 0 || cold_after_warm == 0 ||
        falls_on_tick == 0 || falls_on_refab == 0 || falls_on_mr4 == 0 || falls_in_carry == 0 ||
        accepts_on_tick == 0 || accepts_before_tick == 0)
      fail("restarts missed a case");

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("tb_seq_ref: %0d errors", errors);
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
