// Memory controller model

`timescale 1ns / 1ps

module tb_mc #(
    parameter integer NUM_RANK = 2,
    parameter integer CH = 0
) (
    input wire clk,
    input wire rst_n,

    // Controller side of the block
    output reg  [          23:0] mc_dfi_address,
    output reg  [4*NUM_RANK-1:0] mc_dfi_cs,
    output reg  [4*NUM_RANK-1:0] mc_dfi_cke,
    output reg                   mc_dfi_reset_n,
    output reg  [         127:0] mc_dfi_wrdata,
    output reg  [          15:0] mc_dfi_wrdata_mask,
    output reg  [           3:0] mc_dfi_wrdata_en,
    output reg  [           3:0] mc_dfi_rddata_en,
    input  wire [         127:0] mc_dfi_rddata,
    input  wire [          15:0] mc_dfi_rddata_dbi,
    input  wire [           3:0] mc_dfi_rddata_valid,
    output wire                  mc_dfi_init_start,
    output reg                   mc_dfi_frequency,
    input  wire                  mc_dfi_init_complete,
    input  wire                  mc_dfi_phyupd_req,
    input  wire [           1:0] mc_dfi_phyupd_type,
    output reg                   mc_dfi_phyupd_ack,
    output reg                   mc_dfi_ctrlupd_req,
    input  wire                  mc_dfi_ctrlupd_ack,

    // PHY side of the block, observed
    input wire [          23:0] phy_dfi_address,
    input wire [4*NUM_RANK-1:0] phy_dfi_cs,
    input wire [4*NUM_RANK-1:0] phy_dfi_cke,
    input wire                  phy_dfi_reset_n,
    input wire [         127:0] phy_dfi_wrdata,
    input wire [          15:0] phy_dfi_wrdata_mask,
    input wire [           3:0] phy_dfi_wrdata_en,
    input wire [           3:0] phy_dfi_rddata_en,
    input wire [         127:0] phy_dfi_rddata,
    input wire [          15:0] phy_dfi_rddata_dbi,
    input wire [           3:0] phy_dfi_rddata_valid,

    // Control from the test
    input wire        traffic_en,
    input wire        ctrlupd_en,
    input wire        phyupd_allowed,
    input wire [15:0] phyupd_delay,
    input wire [15:0] init_req,
    input wire        init_freq,
    input wire        force_start,
    input wire [31:0] init_timeout,

    // Status to the test
    output reg         init_busy,
    output reg  [ 1:0] init_result,
    output wire [31:0] error_count,
    output wire [31:0] mc_cmd_count,
    output wire [31:0] reset_cmd_count,
    output wire [31:0] rd_phase_count,
    output wire [31:0] rd_owed_count,
    output wire [31:0] ctrlupd_count,

    // Update window control from the test
    input wire [ 1:0] pre_ack_cmd,
    input wire [15:0] ctrlupd_hold,
    input wire        late_ack_en,

    // Update window status to the test
    output wire [31:0] phyupd_ack_count,
    output wire [31:0] ctrlupd_ack_count,
    output wire [31:0] late_ack_count,
    output wire [31:0] pre_ack_count,

    // Chance of a ctrlupd offer per idle clock, one in this many, 0 for 200
    input wire [7:0] ctrlupd_odds
);

  `include "pgw_defs.vh"
  `include "pgw_table.vh"

  localparam integer RDEN_OFS = 2;
  localparam integer WREN_OFS = 3;
  localparam integer RESULT_NONE = 0;
  localparam integer RESULT_DONE = 1;
  localparam integer RESULT_TIMEOUT = 2;

  // Traffic states
  localparam integer TR_IDLE = 0;
  localparam integer TR_OPEN = 1;

  // Commands sent right before an acknowledge, and the delay that never acknowledges
  localparam integer PRE_NONE = 0;
  localparam integer PRE_REFAB = 1;
  localparam integer PRE_WRITE = 2;
  localparam integer PRE_READ = 3;
  localparam integer ACK_NEVER = 16'hFFFF;

  // Steps of the command sent before an acknowledge
  localparam integer PA_IDLE = 0;
  localparam integer PA_ACT = 1;
  localparam integer PA_ACCESS = 2;
  localparam integer PA_DRAIN = 3;
  localparam integer PA_ACK = 4;

  integer errors;
  integer mc_cmds;
  integer reset_cmds;
  integer rd_phases;
  integer ctrlupds;
  integer seed;

  reg start_q;
  reg pre_init;
  reg init_active;
  reg traffic_idle;
  integer tr_state;
  integer tr_wait;
  integer tr_rank;
  integer tr_bank;
  integer tr_accesses;
  reg [7:0] rden_sched;
  reg [7:0] wren_sched;
  integer rd_outstanding;
  integer ctrlupd_left;
  integer phyupd_wait;
  integer phyupd_acks;
  integer ctrlupd_acks;
  integer late_acks;
  integer pre_acks;
  integer pa_state;
  integer pa_wait;
  integer late_wait;
  reg ctrlupd_taken;
  reg ctrlupd_ack_seen;
  integer ctrlupd_late;

  assign mc_dfi_init_start = start_q | force_start;
  assign error_count = errors;
  assign mc_cmd_count = mc_cmds;
  assign reset_cmd_count = reset_cmds;
  assign rd_phase_count = rd_phases;
  assign ctrlupd_count = ctrlupds;
  assign phyupd_ack_count = phyupd_acks;
  assign ctrlupd_ack_count = ctrlupd_acks;
  assign late_ack_count = late_acks;
  assign pre_ack_count = pre_acks;

  // Count a failed check
  task automatic fail(input string what);
    $display("ERROR ch%0d %0s at %0t", CH, what, $time);
    errors = errors + 1;
  endtask

  function automatic integer popcount4(input [3:0] v);
    return integer'(v[0]) + integer'(v[1]) + integer'(v[2]) + integer'(v[3]);
  endfunction

  function automatic integer tval(input integer sp, input [4:0] entry);
    return integer'(tb_pkg::tbl[(sp?PGW_TBL_TIMING_SP1 : PGW_TBL_TIMING_SP0)+entry]);
  endfunction

  initial begin
    errors = 0;
    mc_cmds = 0;
    reset_cmds = 0;
    rd_phases = 0;
    ctrlupds = 0;
    phyupd_acks = 0;
    ctrlupd_acks = 0;
    ctrlupd_late = 0;
    late_acks = 0;
    pre_acks = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = $urandom;
    start_q = 1'b0;
    mc_dfi_frequency = 1'b0;
    init_busy = 1'b0;
    init_result = RESULT_NONE[1:0];
    init_active = 1'b0;
  end

  // Random traffic

  // Drive one command on the four phases of this clock
  task automatic drive_cmd(input integer rank, input [5:0] ca0, input [5:0] ca2,
                           input bit two_ticks);
    reg [23:0] addr;
    reg [4*NUM_RANK-1:0] cs;
    addr = 24'($urandom);
    addr[5:0] = ca0;
    cs = '0;
    cs[0*NUM_RANK+rank] = 1'b1;
    if (two_ticks) begin
      addr[17:12] = ca2;
      cs[2*NUM_RANK+rank] = 1'b1;
    end
    mc_dfi_address <= addr;
    mc_dfi_cs <= cs;
  endtask

  always @(posedge clk or negedge rst_n) begin : traffic
    reg allowed;
    reg owned;
    reg offer;
    reg seeded;
    integer rank;
    integer bank;
    if (seeded !== 1'b1) begin
      void'($urandom(seed * 7 + CH * 131 + 11));
      seeded = 1'b1;
    end
    if (!rst_n) begin
      mc_dfi_address <= 24'h0;
      mc_dfi_cs <= '0;
      mc_dfi_cke <= '0;
      mc_dfi_reset_n <= 1'b0;
      mc_dfi_wrdata <= 128'h0;
      mc_dfi_wrdata_mask <= 16'h0;
      mc_dfi_wrdata_en <= 4'h0;
      mc_dfi_rddata_en <= 4'h0;
      mc_dfi_ctrlupd_req <= 1'b0;
      mc_dfi_phyupd_ack <= 1'b0;
      pre_init <= 1'b1;
      traffic_idle <= 1'b1;
      tr_state <= TR_IDLE;
      tr_wait <= 0;
      tr_rank <= 0;
      tr_bank <= 0;
      tr_accesses <= 0;
      rden_sched <= 8'h0;
      wren_sched <= 8'h0;
      rd_outstanding <= 0;
      ctrlupd_left <= 0;
      phyupd_wait <= 0;
      pa_state <= PA_IDLE;
      pa_wait <= 0;
      late_wait <= -1;
      ctrlupd_taken <= 1'b0;
      ctrlupd_ack_seen <= 1'b0;
    end else begin
      // Devices out of reset with CKE high on every rank
      mc_dfi_reset_n <= 1'b1;
      mc_dfi_cke <= '1;
      if (mc_dfi_init_start) pre_init <= 1'b0;
      owned = mc_dfi_init_complete && !(mc_dfi_phyupd_req && mc_dfi_phyupd_ack) && !mc_dfi_ctrlupd_ack;

      // Read and write data enables at fixed offsets
      mc_dfi_rddata_en <= rden_sched[0] ? 4'hF : 4'h0;
      mc_dfi_wrdata_en <= wren_sched[0] ? 4'hF : 4'h0;
      rden_sched <= rden_sched >> 1;
      wren_sched <= wren_sched >> 1;
      mc_dfi_wrdata <= {$urandom, $urandom, $urandom, $urandom};
      mc_dfi_wrdata_mask <= 16'($urandom);
      if (rden_sched[0] && owned)
        rd_outstanding <= rd_outstanding + 4 - popcount4(mc_dfi_rddata_valid);
      else rd_outstanding <= rd_outstanding - popcount4(mc_dfi_rddata_valid);

      // Idle command bus unless a command goes out below
      mc_dfi_address <= 24'($urandom);
      mc_dfi_cs <= '0;

      allowed = traffic_en && !init_active && !mc_dfi_init_start && !mc_dfi_ctrlupd_req &&
          !mc_dfi_ctrlupd_ack && !mc_dfi_phyupd_req && !mc_dfi_phyupd_ack && (pre_init || owned);
      if (tr_wait > 0) tr_wait <= tr_wait - 1;

      // Decide a ctrlupd offer first, so that no command goes out in the clock it rises
      offer = !mc_dfi_ctrlupd_req && ctrlupd_en && owned && !init_active && !mc_dfi_init_start &&
          !mc_dfi_ctrlupd_ack && tr_state == TR_IDLE && rden_sched == 8'h0 && wren_sched == 8'h0 &&
          mc_dfi_rddata_en == 4'h0 && mc_dfi_wrdata_en == 4'h0 && pa_state == PA_IDLE &&
          !mc_dfi_phyupd_req && $urandom_range(
              0, (ctrlupd_odds == 8'd0) ? 199 : integer'(ctrlupd_odds) - 1
          ) == 0;

      // Pick and issue the next command
      if (tr_wait == 0 && (pre_init || owned) && !offer) begin
        if (tr_state == TR_OPEN && (!allowed || tr_accesses == 0)) begin
          drive_cmd(tr_rank, 6'b010000, 6'h0, 1'b0);
          mc_dfi_address[8:6] <= 3'(tr_bank);
          tr_state <= TR_IDLE;
          tr_wait <= 3 + $urandom_range(0, 4);
          if (pre_init) reset_cmds <= reset_cmds + 1;
          else mc_cmds <= mc_cmds + 1;
        end else if (tr_state == TR_OPEN) begin
          if ($urandom_range(0, 1) == 0) begin
            drive_cmd(tr_rank, 6'b000010, 6'b010010, 1'b1);
            mc_dfi_address[11:6] <= {1'b0, 2'($urandom), 3'(tr_bank)};
            rden_sched[RDEN_OFS] <= 1'b1;
          end else begin
            drive_cmd(tr_rank, 6'b000100, 6'b010010, 1'b1);
            mc_dfi_address[11:6] <= {1'b0, 2'($urandom), 3'(tr_bank)};
            wren_sched[WREN_OFS] <= 1'b1;
          end
          tr_accesses <= tr_accesses - 1;
          tr_wait <= 5 + $urandom_range(0, 4);
          if (pre_init) reset_cmds <= reset_cmds + 1;
          else mc_cmds <= mc_cmds + 1;
        end else if (allowed && $urandom_range(0, 3) == 0) begin
          if ($urandom_range(0, 7) == 0) begin
            drive_cmd($urandom_range(0, NUM_RANK - 1), 6'b101000, 6'h0, 1'b0);
            tr_wait <= tval(tb_pkg::clk_sp, PGW_T_RFCAB) + 2;
          end else begin
            rank = $urandom_range(0, NUM_RANK - 1);
            tr_rank <= rank;
            bank = $urandom_range(0, 7);
            tr_bank <= bank;
            drive_cmd(rank, 6'b000001, 6'b000011, 1'b1);
            mc_dfi_address[8:6] <= 3'(bank);
            tr_state <= TR_OPEN;
            tr_accesses <= $urandom_range(1, 3);
            tr_wait <= 4 + $urandom_range(0, 4);
          end
          if (pre_init) reset_cmds <= reset_cmds + 1;
          else mc_cmds <= mc_cmds + 1;
        end
      end

      traffic_idle <= (tr_state == TR_IDLE) && (tr_wait <= 1) && (rden_sched == 8'h0) &&
          (wren_sched == 8'h0) && (mc_dfi_rddata_en == 4'h0) && (mc_dfi_wrdata_en == 4'h0);

      // Count each acknowledge once, a window only when the offer was still up
      if (mc_dfi_ctrlupd_ack && !ctrlupd_ack_seen) begin
        if (mc_dfi_ctrlupd_req) begin
          ctrlupd_acks <= ctrlupd_acks + 1;
        end else begin
          ctrlupd_late <= ctrlupd_late + 1;
          $display(
              "tb_mc ch%0d: ctrlupd acknowledged in the clock its request fell, no window, at %0t",
              CH, $time);
        end
      end
      ctrlupd_ack_seen <= mc_dfi_ctrlupd_ack;

      // Offer update windows, hold an offer until it is taken or its time is up
      if (mc_dfi_ctrlupd_req) begin
        if (mc_dfi_ctrlupd_ack) begin
          ctrlupd_taken <= 1'b1;
        end else if (ctrlupd_taken) begin
          mc_dfi_ctrlupd_req <= 1'b0;
          ctrlupd_taken <= 1'b0;
        end else begin
          if (ctrlupd_left <= 1) mc_dfi_ctrlupd_req <= 1'b0;
          ctrlupd_left <= ctrlupd_left - 1;
        end
      end else if (offer) begin
        mc_dfi_ctrlupd_req <= 1'b1;
        ctrlupd_left <= (ctrlupd_hold != 16'd0) ? integer'(ctrlupd_hold) : 4 + $urandom_range(
            0, 16
        );
        ctrlupd_taken <= 1'b0;
        ctrlupds <= ctrlupds + 1;
      end

      // Grant PHY update requests after the programmed delay, with a command right before
      if (mc_dfi_phyupd_req && !mc_dfi_phyupd_ack) begin
        phyupd_wait <= phyupd_wait + 1;
        late_wait   <= phyupd_wait + 1;
        if (pa_wait > 0) pa_wait <= pa_wait - 1;
        case (pa_state)
          PA_IDLE: begin
            if (phyupd_delay != ACK_NEVER[15:0] && phyupd_wait >= integer'(phyupd_delay) &&
                tr_state == TR_IDLE && tr_wait == 0 && rden_sched == 8'h0 && wren_sched == 8'h0) begin
              if (pre_ack_cmd == PRE_REFAB[1:0]) begin
                drive_cmd(0, 6'b101000, 6'h0, 1'b0);
                mc_cmds  <= mc_cmds + 1;
                pre_acks <= pre_acks + 1;
                pa_state <= PA_ACK;
              end else if (pre_ack_cmd != PRE_NONE[1:0]) begin
                // Open the bank early enough that the access, not the ACT, sets the entry wait
                drive_cmd(0, 6'b000001, 6'b000011, 1'b1);
                mc_dfi_address[8:6] <= 3'd5;
                mc_cmds <= mc_cmds + 1;
                pa_wait <= tval(
                    tb_pkg::clk_sp, PGW_T_ACT_GAP
                ) - tval(
                    tb_pkg::clk_sp, PGW_T_WR_GAP
                ) + 4;
                pa_state <= PA_ACT;
              end else begin
                mc_dfi_phyupd_ack <= 1'b1;
                phyupd_acks <= phyupd_acks + 1;
              end
            end
          end
          PA_ACT: begin
            // Read or write with auto-precharge, so every bank is closed at the acknowledge
            if (pa_wait <= 1) begin
              if (pre_ack_cmd == PRE_READ[1:0]) begin
                drive_cmd(0, 6'b000010, 6'b010010, 1'b1);
                rden_sched[RDEN_OFS] <= 1'b1;
              end else begin
                drive_cmd(0, 6'b000100, 6'b010010, 1'b1);
                wren_sched[WREN_OFS] <= 1'b1;
              end
              mc_dfi_address[11:6] <= {1'b1, 2'($urandom), 3'd5};
              mc_cmds <= mc_cmds + 1;
              pre_acks <= pre_acks + 1;
              pa_state <= PA_DRAIN;
            end
          end
          PA_DRAIN: begin
            if (rden_sched == 8'h0 && wren_sched == 8'h0) pa_state <= PA_ACK;
          end
          default: begin
            mc_dfi_phyupd_ack <= 1'b1;
            phyupd_acks <= phyupd_acks + 1;
            pa_state <= PA_IDLE;
          end
        endcase
      end else if (!mc_dfi_phyupd_req) begin
        mc_dfi_phyupd_ack <= 1'b0;
        phyupd_wait <= 0;
        pa_state <= PA_IDLE;

        // Acknowledge a withdrawn request once, late, when asked to
        if (late_wait >= 0) begin
          if (late_ack_en && phyupd_delay != ACK_NEVER[15:0] && late_wait >= integer'(phyupd_delay) &&
              !mc_dfi_phyupd_ack && allowed_late(
                  late_wait
              )) begin
            mc_dfi_phyupd_ack <= 1'b1;
            late_acks <= late_acks + 1;
            late_wait <= -1;
          end else if (late_wait > integer'(phyupd_delay) + 8 || phyupd_delay == ACK_NEVER[15:0] ||
                       !late_ack_en) begin
            late_wait <= -1;
          end else begin
            late_wait <= late_wait + 1;
          end
        end
      end
    end
  end

  // A late acknowledge goes out only while the bus is idle
  function automatic bit allowed_late(input integer waited);
    return tr_state == TR_IDLE && rden_sched == 8'h0 && wren_sched == 8'h0 && waited >= 0;
  endfunction

  // Initialization sequence

  // Follow the requested frequency while init_start is low, hold it while high
  always @(posedge clk) begin
    if (!mc_dfi_init_start) mc_dfi_frequency <= init_freq;
  end

  // Run the DFI initialization sequence
  task automatic run_init();
    integer n;
    integer hold;
    init_busy   = 1'b1;
    init_result = RESULT_NONE[1:0];
    init_active <= 1'b1;

    // Stop traffic and let it drain
    n = 0;
    @(posedge clk);
    @(posedge clk);
    while (!(traffic_idle && tr_state == TR_IDLE && !mc_dfi_ctrlupd_req && (rd_outstanding == 0 || pre_init ||
                                                                             !mc_dfi_init_complete))) begin
      @(posedge clk);
      n = n + 1;
      if (n > 4000) begin
        fail("traffic did not drain before the initialization");
        break;
      end
    end

    // Raise init_start with the frequency
    @(posedge clk);
    start_q <= 1'b1;
    $display("tb_mc ch%0d: init_start high, frequency %0d at %0t", CH, init_freq, $time);

    // Wait for init_complete low
    n = 0;
    forever begin
      @(negedge clk);
      if (!mc_dfi_init_complete) break;
      n = n + 1;
      if (n > 1000) begin
        fail("init_complete did not fall after init_start");
        break;
      end
    end

    // Hold init_start for a random time, the clock being the clock unit's
    hold = $urandom_range(0, 50);
    repeat (hold) @(posedge clk);
    @(posedge clk);
    start_q <= 1'b0;

    // Wait for init_complete high
    n = 0;
    forever begin
      @(negedge clk);
      if (mc_dfi_init_complete && !mc_dfi_init_start) break;
      n = n + 1;
      if (n > init_timeout) begin
        fail($sformatf("init_complete did not rise within %0d clocks", init_timeout));
        init_result = RESULT_TIMEOUT[1:0];
        break;
      end
    end
    if (init_result == RESULT_NONE[1:0]) begin
      init_result = RESULT_DONE[1:0];
      $display("tb_mc ch%0d: init_complete high after %0d clocks (held init_start %0d) at %0t", CH,
               n, hold, $time);
    end
    @(posedge clk);
    init_active <= 1'b0;
    init_busy = 1'b0;
  endtask

  initial begin : init_seq
    reg [15:0] served;
    served = 16'h0;
    void'($urandom(seed * 13 + CH * 977 + 5));
    forever begin
      @(posedge clk);
      if (init_req != served) begin
        served = init_req;
        run_init();
      end
    end
  end

  // One-clock checker and protocol checks

  reg                      prev_valid;
  reg                      prev_mc;
  reg     [          23:0] prev_address;
  reg     [4*NUM_RANK-1:0] prev_cs;
  reg     [4*NUM_RANK-1:0] prev_cke;
  reg                      prev_reset_n;
  reg     [         127:0] prev_wrdata;
  reg     [          15:0] prev_wrdata_mask;
  reg     [           3:0] prev_wrdata_en;
  reg     [           3:0] prev_rddata_en;
  reg     [         127:0] prev_rddata;
  reg     [          15:0] prev_rddata_dbi;
  reg     [           3:0] prev_rddata_valid;
  reg                      prev_phyupd_req;
  reg                      prev_ctrlupd_ack;
  reg                      prev_ctrlupd_req;
  integer                  outstanding_seen;
  reg                      reset_held;
  reg                      reset_dropped;
  reg                      prev_complete;
  reg                      prev_phy_reset_n;
  integer                  start_clocks;
  reg                      reset_seen = 1'b0;

  // Set by a test to take a run that completes with RESET_n low as a hold too, for a hold whose
  // RST_LO finds the devices already in reset and so shows no edge at the port
  reg                      hold_if_low = 1'b0;

  assign rd_owed_count = outstanding_seen;

  initial begin
    prev_valid = 1'b0;
    reset_held = 1'b0;
    prev_complete = 1'b0;
    outstanding_seen = 0;
    prev_phyupd_req = 1'b0;
    prev_ctrlupd_ack = 1'b0;
    prev_ctrlupd_req = 1'b0;
    start_clocks = 0;
  end

  // Judge nothing before the first reset. Under Verilator a clock edge at time 0 can come before
  // the reset edge, while the block's registers still hold their random start values.
  always @(negedge clk) begin : pass_check
    reg mc_now;
    if (!rst_n) begin
      reset_seen = 1'b1;
      prev_valid = 1'b0;
      outstanding_seen = 0;
      reset_held = 1'b0;
      reset_dropped = 1'b0;
      prev_complete = 1'b0;
      prev_phy_reset_n = 1'b0;
      start_clocks = 0;
    end else if (reset_seen) begin
      // Take a run that put the devices into reset and ended with them there as a reset hold,
      // which lasts until reset is released again. A run that sends no command keeps the hold.
      if (phy_dfi_reset_n === 1'b1) begin
        reset_held = 1'b0;
        reset_dropped = 1'b0;
      end else if (prev_phy_reset_n === 1'b1 && mc_dfi_init_complete !== 1'b1) begin
        reset_dropped = 1'b1;
      end
      if (mc_dfi_init_complete === 1'b1 && !prev_complete &&
          (reset_dropped || (hold_if_low && phy_dfi_reset_n !== 1'b1))) begin
        reset_held = 1'b1;
        reset_dropped = 1'b0;
        $display(
            "tb_mc ch%0d: completed after putting the devices into reset, expecting a hold at %0t",
            CH, $time);
      end
      if (mc_dfi_init_complete !== 1'b1 && prev_complete) reset_dropped = 1'b0;
      prev_complete = (mc_dfi_init_complete === 1'b1);
      prev_phy_reset_n = (phy_dfi_reset_n === 1'b1);

      // Controller to PHY and back, one register stage in MC
      if (prev_valid && prev_mc) begin
        if (phy_dfi_address !== prev_address)
          fail("phy_dfi_address differs from the last clock's controller value");
        if (phy_dfi_cs !== prev_cs)
          fail("phy_dfi_cs differs from the last clock's controller value");
        if (reset_held) begin
          if (phy_dfi_cke !== '0) fail("phy_dfi_cke high while the devices are held in reset");
          if (phy_dfi_reset_n !== 1'b0)
            fail("phy_dfi_reset_n high while the devices are held in reset");
        end else begin
          if (phy_dfi_cke !== prev_cke)
            fail("phy_dfi_cke differs from the last clock's controller value");
          if (phy_dfi_reset_n !== prev_reset_n)
            fail("phy_dfi_reset_n differs from the last clock's controller value");
        end
        if (phy_dfi_wrdata !== prev_wrdata)
          fail("phy_dfi_wrdata differs from the last clock's controller value");
        if (phy_dfi_wrdata_mask !== prev_wrdata_mask)
          fail("phy_dfi_wrdata_mask differs from the last clock's controller value");
        if (phy_dfi_wrdata_en !== prev_wrdata_en)
          fail("phy_dfi_wrdata_en differs from the last clock's controller value");
        if (phy_dfi_rddata_en !== prev_rddata_en)
          fail("phy_dfi_rddata_en differs from the last clock's controller value");
        if (mc_dfi_rddata_valid !== prev_rddata_valid)
          fail("mc_dfi_rddata_valid differs from the last clock's PHY value");
        // Compare data only where the PHY drove known levels
        if (!$isunknown(prev_rddata) && mc_dfi_rddata !== prev_rddata)
          fail("mc_dfi_rddata differs from the last clock's PHY value");
        if (!$isunknown(prev_rddata_dbi) && mc_dfi_rddata_dbi !== prev_rddata_dbi)
          fail("mc_dfi_rddata_dbi differs from the last clock's PHY value");
      end

      // Count the controller's read phases still to return
      if (prev_valid && prev_mc) outstanding_seen = outstanding_seen + popcount4(prev_rddata_en);
      if (mc_dfi_rddata_valid !== 4'h0) begin
        if (popcount4(mc_dfi_rddata_valid) > outstanding_seen)
          fail($sformatf(
               "mc_dfi_rddata_valid %b with %0d read phases outstanding",
               mc_dfi_rddata_valid,
               outstanding_seen
               ));
        outstanding_seen = outstanding_seen - popcount4(mc_dfi_rddata_valid);
        if (outstanding_seen < 0) outstanding_seen = 0;
      end
      rd_phases = rd_phases + popcount4(mc_dfi_rddata_valid);

      // Nothing forwarded before the first initialization
      if (pre_init && !mc_dfi_init_start) begin
        if (phy_dfi_cs !== '0) fail("phy_dfi_cs high in RESET");
        if (phy_dfi_cke !== '0) fail("phy_dfi_cke high in RESET");
        if (phy_dfi_reset_n !== 1'b0) fail("phy_dfi_reset_n high in RESET");
        if (phy_dfi_wrdata_en !== 4'h0) fail("phy_dfi_wrdata_en high in RESET");
        if (phy_dfi_rddata_en !== 4'h0) fail("phy_dfi_rddata_en high in RESET");
        if (mc_dfi_rddata_valid !== 4'h0) fail("mc_dfi_rddata_valid high in RESET");
        if (mc_dfi_init_complete !== 1'b0) fail("mc_dfi_init_complete high in RESET");
      end

      // No command while init_start is high in INIT, past the clock of the rise. The block
      // issued the command of that clock before it could see the rise.
      if (mc_dfi_init_start === 1'b1 && start_clocks != 0 && mc_dfi_init_complete !== 1'b1 &&
          phy_dfi_cs !== '0)
        fail($sformatf("phy_dfi_cs %b while init_start is high in INIT, %0d clocks after the rise",
                       phy_dfi_cs, start_clocks));
      start_clocks = (mc_dfi_init_start === 1'b1) ? start_clocks + 1 : 0;

      // Update handshakes
      if (mc_dfi_ctrlupd_ack === 1'b1 && !prev_ctrlupd_ack && !prev_ctrlupd_req)
        fail("mc_dfi_ctrlupd_ack rose without a ctrlupd request");
      if (mc_dfi_ctrlupd_ack !== 1'b0 && mc_dfi_ctrlupd_ack !== 1'b1)
        fail("mc_dfi_ctrlupd_ack unknown");
      if (mc_dfi_ctrlupd_ack === 1'b1 && mc_dfi_phyupd_req === 1'b1)
        fail("mc_dfi_ctrlupd_ack high while the channel's phyupd request is up");
      prev_ctrlupd_ack = (mc_dfi_ctrlupd_ack === 1'b1);
      prev_ctrlupd_req = (mc_dfi_ctrlupd_req === 1'b1);
      if (mc_dfi_phyupd_type !== 2'b00)
        fail($sformatf("mc_dfi_phyupd_type %b", mc_dfi_phyupd_type));
      if (mc_dfi_phyupd_req === 1'b1 && !prev_phyupd_req && !phyupd_allowed)
        fail("mc_dfi_phyupd_req high");
      if (mc_dfi_phyupd_req !== 1'b0 && mc_dfi_phyupd_req !== 1'b1)
        fail("mc_dfi_phyupd_req unknown");
      if (mc_dfi_init_complete !== 1'b0 && mc_dfi_init_complete !== 1'b1)
        fail("mc_dfi_init_complete unknown");
      prev_phyupd_req = (mc_dfi_phyupd_req === 1'b1);

      // Keep this clock's values for the next
      mc_now = (mc_dfi_init_complete === 1'b1) && !(mc_dfi_phyupd_req === 1'b1 && mc_dfi_phyupd_ack === 1'b1) &&
          !(mc_dfi_ctrlupd_ack === 1'b1);
      prev_valid = 1'b1;
      prev_mc = mc_now;
      prev_address = mc_dfi_address;
      prev_cs = mc_dfi_cs;
      prev_cke = mc_dfi_cke;
      prev_reset_n = mc_dfi_reset_n;
      prev_wrdata = mc_dfi_wrdata;
      prev_wrdata_mask = mc_dfi_wrdata_mask;
      prev_wrdata_en = mc_dfi_wrdata_en;
      prev_rddata_en = mc_dfi_rddata_en;
      prev_rddata = phy_dfi_rddata;
      prev_rddata_dbi = phy_dfi_rddata_dbi;
      prev_rddata_valid = phy_dfi_rddata_valid;
    end
  end

endmodule
