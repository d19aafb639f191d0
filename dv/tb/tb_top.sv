// Top-level testbench

`timescale 1ns / 1ps

module tb_top #(
    parameter integer NUM_CH   = 4,
    parameter integer NUM_RANK = 2
);

  `include "pgw_defs.vh"
  `include "pgw_table.vh"
  `include "pgw_regs.vh"

  localparam integer CMD_W = PGW_PHASES * NUM_RANK;
  localparam integer RANK_CODES_W = 1024;
  localparam integer MAX_CH = 4;
  localparam integer MAX_RANK = 2;
  localparam integer BLACKOUT_TARGET = 64;

  // Clock, reset and counters
  wire clk;
  reg rst_n = 1'b1;

  // Judge the block only after its first reset. Under Verilator a clock edge at time 0 can come
  // before the reset edge at 0.5 ns, while every register still holds its random start value.
  reg reset_seen = 1'b0;
  wire monitor_on = rst_n && reset_seen;
  always @(negedge rst_n) reset_seen = 1'b1;
  integer cyc;
  integer errors;
  integer seed;
  integer max_cycles;
  string test_name;
  string table_file;

  // Set-point clock from the SoC clock unit, which starts at set point 0 after reset is asserted
  wire clk_sp_req;
  wire clk_sp_cur;

  tb_clkunit clku (
      .rst_n (rst_n),
      .sp_req(clk_sp_req),
      .clk   (clk),
      .sp_cur(clk_sp_cur)
  );

  // Clock the device models only once the block has seen edges in reset, because a random
  // start state stays at the outputs until the first edge
  reg  phy_clk_en = 1'b0;
  wire phy_clk = clk & phy_clk_en;

  initial begin
    repeat (2) @(posedge clk);
    @(negedge clk);
    phy_clk_en = 1'b1;
  end

  initial cyc = 0;
  always @(posedge clk) cyc <= cyc + 1;

  // APB
  wire [PGW_APB_ADDR_W-1:0] paddr;
  wire psel;
  wire penable;
  wire pwrite;
  wire [PGW_APB_DATA_W-1:0] pwdata;
  wire [3:0] pstrb;
  wire [2:0] pprot;
  wire [PGW_APB_DATA_W-1:0] prdata;
  wire pready;
  wire pslverr;
  wire irq;

  // DFI, controller side
  wire [NUM_CH*PGW_ADDR_W-1:0] mc_dfi_address;
  wire [NUM_CH*CMD_W-1:0] mc_dfi_cs;
  wire [NUM_CH*CMD_W-1:0] mc_dfi_cke;
  wire [NUM_CH-1:0] mc_dfi_reset_n;
  wire [NUM_CH*PGW_DATA_W-1:0] mc_dfi_wrdata;
  wire [NUM_CH*PGW_MASK_W-1:0] mc_dfi_wrdata_mask;
  wire [NUM_CH*PGW_PHASES-1:0] mc_dfi_wrdata_en;
  wire [NUM_CH*PGW_PHASES-1:0] mc_dfi_rddata_en;
  wire [NUM_CH*PGW_DATA_W-1:0] mc_dfi_rddata;
  wire [NUM_CH*PGW_MASK_W-1:0] mc_dfi_rddata_dbi;
  wire [NUM_CH*PGW_PHASES-1:0] mc_dfi_rddata_valid;
  wire [NUM_CH-1:0] mc_dfi_init_start;
  wire [NUM_CH-1:0] mc_dfi_frequency;
  wire [NUM_CH-1:0] mc_dfi_init_complete;
  wire [NUM_CH-1:0] mc_dfi_phyupd_req;
  wire [NUM_CH*2-1:0] mc_dfi_phyupd_type;
  wire [NUM_CH-1:0] mc_dfi_phyupd_ack;
  wire [NUM_CH-1:0] mc_dfi_ctrlupd_req;
  wire [NUM_CH-1:0] mc_dfi_ctrlupd_ack;

  // DFI, PHY side
  wire [NUM_CH*PGW_ADDR_W-1:0] phy_dfi_address;
  wire [NUM_CH*CMD_W-1:0] phy_dfi_cs;
  wire [NUM_CH*CMD_W-1:0] phy_dfi_cke;
  wire [NUM_CH-1:0] phy_dfi_reset_n;
  wire [NUM_CH*PGW_DATA_W-1:0] phy_dfi_wrdata;
  wire [NUM_CH*PGW_MASK_W-1:0] phy_dfi_wrdata_mask;
  wire [NUM_CH*PGW_PHASES-1:0] phy_dfi_wrdata_en;
  wire [NUM_CH*PGW_PHASES-1:0] phy_dfi_rddata_en;
  wire [NUM_CH*PGW_DATA_W-1:0] phy_dfi_rddata;
  wire [NUM_CH*PGW_MASK_W-1:0] phy_dfi_rddata_dbi;
  wire [NUM_CH*PGW_PHASES-1:0] phy_dfi_rddata_valid;

  // PHY codes and training sideband
  wire [NUM_CH*NUM_RANK*PGW_CA_W*PGW_TAP_W-1:0] phy_ca_code;
  wire [NUM_CH*NUM_RANK*PGW_TAP_W-1:0] phy_cs_code;
  wire [NUM_CH*NUM_RANK*PGW_BYTES*PGW_TAP_W-1:0] phy_wdqs_code;
  wire [NUM_CH*NUM_RANK*PGW_BYTES*PGW_TAP_W-1:0] phy_gate_code;
  wire [NUM_CH*NUM_RANK*PGW_BYTES*PGW_COARSE_W-1:0] phy_gate_coarse;
  wire [NUM_CH*NUM_RANK*PGW_BYTES*PGW_TAP_W-1:0] phy_trk_code;
  wire [NUM_CH*NUM_RANK*PGW_LANES*PGW_TAP_W-1:0] phy_rdq_code;
  wire [NUM_CH*NUM_RANK*PGW_LANES*PGW_TAP_W-1:0] phy_wdq_code;
  wire [NUM_CH*PGW_VCODE_W-1:0] phy_hvref_code;
  wire [NUM_CH*PGW_DQ_W-1:0] phy_train_dq_oe;
  wire [NUM_CH*PGW_DQ_W-1:0] phy_train_dq;
  wire [NUM_CH*PGW_BYTES-1:0] phy_train_dqs;
  wire [NUM_CH*PGW_DQ_W-1:0] phy_dq_sample;
  wire [NUM_CH*PGW_BYTES-1:0] phy_gate_dqs;
  wire [NUM_CH*NUM_RANK*PGW_BYTES-1:0] phy_trk_dqs;
  wire [NUM_CH-1:0] phy_trk_valid;

  pgw_top #(
      .NUM_CH  (NUM_CH),
      .NUM_RANK(NUM_RANK)
  ) dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .paddr               (paddr),
      .psel                (psel),
      .penable             (penable),
      .pwrite              (pwrite),
      .pwdata              (pwdata),
      .pstrb               (pstrb),
      .pprot               (pprot),
      .prdata              (prdata),
      .pready              (pready),
      .pslverr             (pslverr),
      .irq                 (irq),
      .mc_dfi_address      (mc_dfi_address),
      .mc_dfi_cs           (mc_dfi_cs),
      .mc_dfi_cke          (mc_dfi_cke),
      .mc_dfi_reset_n      (mc_dfi_reset_n),
      .mc_dfi_wrdata       (mc_dfi_wrdata),
      .mc_dfi_wrdata_mask  (mc_dfi_wrdata_mask),
      .mc_dfi_wrdata_en    (mc_dfi_wrdata_en),
      .mc_dfi_rddata_en    (mc_dfi_rddata_en),
      .mc_dfi_rddata       (mc_dfi_rddata),
      .mc_dfi_rddata_dbi   (mc_dfi_rddata_dbi),
      .mc_dfi_rddata_valid (mc_dfi_rddata_valid),
      .mc_dfi_init_start   (mc_dfi_init_start),
      .mc_dfi_frequency    (mc_dfi_frequency),
      .mc_dfi_init_complete(mc_dfi_init_complete),
      .mc_dfi_phyupd_req   (mc_dfi_phyupd_req),
      .mc_dfi_phyupd_type  (mc_dfi_phyupd_type),
      .mc_dfi_phyupd_ack   (mc_dfi_phyupd_ack),
      .mc_dfi_ctrlupd_req  (mc_dfi_ctrlupd_req),
      .mc_dfi_ctrlupd_ack  (mc_dfi_ctrlupd_ack),
      .phy_dfi_address     (phy_dfi_address),
      .phy_dfi_cs          (phy_dfi_cs),
      .phy_dfi_cke         (phy_dfi_cke),
      .phy_dfi_reset_n     (phy_dfi_reset_n),
      .phy_dfi_wrdata      (phy_dfi_wrdata),
      .phy_dfi_wrdata_mask (phy_dfi_wrdata_mask),
      .phy_dfi_wrdata_en   (phy_dfi_wrdata_en),
      .phy_dfi_rddata_en   (phy_dfi_rddata_en),
      .phy_dfi_rddata      (phy_dfi_rddata),
      .phy_dfi_rddata_dbi  (phy_dfi_rddata_dbi),
      .phy_dfi_rddata_valid(phy_dfi_rddata_valid),
      .phy_ca_code         (phy_ca_code),
      .phy_cs_code         (phy_cs_code),
      .phy_wdqs_code       (phy_wdqs_code),
      .phy_gate_code       (phy_gate_code),
      .phy_gate_coarse     (phy_gate_coarse),
      .phy_trk_code        (phy_trk_code),
      .phy_rdq_code        (phy_rdq_code),
      .phy_wdq_code        (phy_wdq_code),
      .phy_hvref_code      (phy_hvref_code),
      .phy_train_dq_oe     (phy_train_dq_oe),
      .phy_train_dq        (phy_train_dq),
      .phy_train_dqs       (phy_train_dqs),
      .phy_dq_sample       (phy_dq_sample),
      .phy_gate_dqs        (phy_gate_dqs),
      .phy_trk_dqs         (phy_trk_dqs),
      .phy_trk_valid       (phy_trk_valid),
      .clk_sp_req          (clk_sp_req),
      .clk_sp_cur          (clk_sp_cur)
  );

  tb_apb #(
      .NUM_CH  (NUM_CH),
      .NUM_RANK(NUM_RANK)
  ) apb (
      .clk    (clk),
      .paddr  (paddr),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .pprot  (pprot),
      .prdata (prdata),
      .pready (pready),
      .pslverr(pslverr)
  );

  // Controller model control, one slice per channel
  reg [NUM_CH-1:0] mc_traffic_en;
  reg [NUM_CH-1:0] mc_ctrlupd_en;
  reg [NUM_CH-1:0] mc_phyupd_allowed;
  reg [NUM_CH-1:0] mc_freq;
  reg [NUM_CH-1:0] mc_force_start;
  reg [NUM_CH*16-1:0] mc_phyupd_delay;
  reg [NUM_CH*16-1:0] mc_init_req;
  reg [31:0] mc_init_timeout;
  wire [NUM_CH-1:0] mc_init_busy;
  wire [NUM_CH*2-1:0] mc_init_result;
  wire [NUM_CH*32-1:0] mc_errors;
  wire [NUM_CH*32-1:0] mc_cmds;
  wire [NUM_CH*32-1:0] mc_reset_cmds;
  wire [NUM_CH*32-1:0] mc_rd_phases;
  wire [NUM_CH*32-1:0] mc_rd_owed;
  wire [NUM_CH*32-1:0] mc_ctrlupds;
  reg [NUM_CH*2-1:0] mc_pre_ack_cmd;
  reg [NUM_CH*16-1:0] mc_ctrlupd_hold;
  reg [NUM_CH-1:0] mc_late_ack_en;
  wire [NUM_CH*32-1:0] mc_phyupd_acks;
  wire [NUM_CH*32-1:0] mc_ctrlupd_acks;
  wire [NUM_CH*32-1:0] mc_late_acks;
  wire [NUM_CH*32-1:0] mc_pre_acks;
  reg [NUM_CH*8-1:0] mc_ctrlupd_odds;

  // Device model requests and answers
  typedef struct packed {
    logic [7:0] ch;
    logic [7:0] rank;
    logic [7:0] bit_index;
    logic [7:0] sp;
    logic [7:0] centre;
    logic [7:0] width;
    logic [7:0] vref_centre;
    logic [7:0] half_height;
  } eye_t;

  eye_t eye_cmds[$];
  event phy_setup_ev;
  event phy_query_ev;

  // Tracking model requests: drift rate, drift step, edge, oscillator slope and MR4
  typedef struct {
    int  ch;
    int  rank;
    int  index;
    int  kind;
    real value;
  } trk_cmd_t;

  localparam integer TRK_CMD_RATE = 0;
  localparam integer TRK_CMD_STEP = 1;
  localparam integer TRK_CMD_EDGE = 2;
  localparam integer TRK_CMD_WDQ = 3;
  localparam integer TRK_CMD_OSC_SLOPE = 4;
  localparam integer TRK_CMD_REF_RATE = 5;
  localparam integer TRK_CMD_SP = 6;

  trk_cmd_t trk_cmds[$];
  reg [MAX_CH-1:0] trk_recentre = '0;
  event trk_setup_ev;
  event trk_query_ev;
  real q_rdqs_edge[MAX_CH][MAX_RANK][PGW_BYTES];
  real q_wdq_centre[MAX_CH][MAX_RANK][PGW_LANES];
  real q_drift[MAX_CH][MAX_RANK][PGW_BYTES];
  integer q_osc_runs[MAX_CH][MAX_RANK];
  integer q_osc_reads[MAX_CH][MAX_RANK];
  integer q_trk_samples[MAX_CH][MAX_RANK];
  integer q_cmd_eye_check;
  integer q_phy_sp;
  integer q_true_sp;
  integer q_mr_fsp;
  integer q_mr_ma;
  integer q_in_cbt[MAX_CH][MAX_RANK];
  integer q_vref_ca[MAX_CH][MAX_RANK];
  integer q_cke[MAX_CH][MAX_RANK];
  integer q_mr[MAX_CH][MAX_RANK];
  integer q_true_centre[MAX_CH][MAX_RANK][PGW_CA_W+1];
  integer q_dev_errors[MAX_CH];

  genvar gc;
  generate
    for (gc = 0; gc < NUM_CH; gc = gc + 1) begin : g_ch
      tb_mc #(
          .NUM_RANK(NUM_RANK),
          .CH      (gc)
      ) mc (
          .clk                 (clk),
          .rst_n               (rst_n),
          .mc_dfi_address      (mc_dfi_address[gc*PGW_ADDR_W+:PGW_ADDR_W]),
          .mc_dfi_cs           (mc_dfi_cs[gc*CMD_W+:CMD_W]),
          .mc_dfi_cke          (mc_dfi_cke[gc*CMD_W+:CMD_W]),
          .mc_dfi_reset_n      (mc_dfi_reset_n[gc]),
          .mc_dfi_wrdata       (mc_dfi_wrdata[gc*PGW_DATA_W+:PGW_DATA_W]),
          .mc_dfi_wrdata_mask  (mc_dfi_wrdata_mask[gc*PGW_MASK_W+:PGW_MASK_W]),
          .mc_dfi_wrdata_en    (mc_dfi_wrdata_en[gc*PGW_PHASES+:PGW_PHASES]),
          .mc_dfi_rddata_en    (mc_dfi_rddata_en[gc*PGW_PHASES+:PGW_PHASES]),
          .mc_dfi_rddata       (mc_dfi_rddata[gc*PGW_DATA_W+:PGW_DATA_W]),
          .mc_dfi_rddata_dbi   (mc_dfi_rddata_dbi[gc*PGW_MASK_W+:PGW_MASK_W]),
          .mc_dfi_rddata_valid (mc_dfi_rddata_valid[gc*PGW_PHASES+:PGW_PHASES]),
          .mc_dfi_init_start   (mc_dfi_init_start[gc]),
          .mc_dfi_frequency    (mc_dfi_frequency[gc]),
          .mc_dfi_init_complete(mc_dfi_init_complete[gc]),
          .mc_dfi_phyupd_req   (mc_dfi_phyupd_req[gc]),
          .mc_dfi_phyupd_type  (mc_dfi_phyupd_type[gc*2+:2]),
          .mc_dfi_phyupd_ack   (mc_dfi_phyupd_ack[gc]),
          .mc_dfi_ctrlupd_req  (mc_dfi_ctrlupd_req[gc]),
          .mc_dfi_ctrlupd_ack  (mc_dfi_ctrlupd_ack[gc]),
          .phy_dfi_address     (phy_dfi_address[gc*PGW_ADDR_W+:PGW_ADDR_W]),
          .phy_dfi_cs          (phy_dfi_cs[gc*CMD_W+:CMD_W]),
          .phy_dfi_cke         (phy_dfi_cke[gc*CMD_W+:CMD_W]),
          .phy_dfi_reset_n     (phy_dfi_reset_n[gc]),
          .phy_dfi_wrdata      (phy_dfi_wrdata[gc*PGW_DATA_W+:PGW_DATA_W]),
          .phy_dfi_wrdata_mask (phy_dfi_wrdata_mask[gc*PGW_MASK_W+:PGW_MASK_W]),
          .phy_dfi_wrdata_en   (phy_dfi_wrdata_en[gc*PGW_PHASES+:PGW_PHASES]),
          .phy_dfi_rddata_en   (phy_dfi_rddata_en[gc*PGW_PHASES+:PGW_PHASES]),
          .phy_dfi_rddata      (phy_dfi_rddata[gc*PGW_DATA_W+:PGW_DATA_W]),
          .phy_dfi_rddata_dbi  (phy_dfi_rddata_dbi[gc*PGW_MASK_W+:PGW_MASK_W]),
          .phy_dfi_rddata_valid(phy_dfi_rddata_valid[gc*PGW_PHASES+:PGW_PHASES]),
          .traffic_en          (mc_traffic_en[gc]),
          .ctrlupd_en          (mc_ctrlupd_en[gc]),
          .phyupd_allowed      (mc_phyupd_allowed[gc]),
          .phyupd_delay        (mc_phyupd_delay[gc*16+:16]),
          .init_req            (mc_init_req[gc*16+:16]),
          .init_freq           (mc_freq[gc]),
          .force_start         (mc_force_start[gc]),
          .init_timeout        (mc_init_timeout),
          .init_busy           (mc_init_busy[gc]),
          .init_result         (mc_init_result[gc*2+:2]),
          .error_count         (mc_errors[gc*32+:32]),
          .mc_cmd_count        (mc_cmds[gc*32+:32]),
          .reset_cmd_count     (mc_reset_cmds[gc*32+:32]),
          .rd_phase_count      (mc_rd_phases[gc*32+:32]),
          .rd_owed_count       (mc_rd_owed[gc*32+:32]),
          .ctrlupd_count       (mc_ctrlupds[gc*32+:32]),
          .pre_ack_cmd         (mc_pre_ack_cmd[gc*2+:2]),
          .ctrlupd_hold        (mc_ctrlupd_hold[gc*16+:16]),
          .late_ack_en         (mc_late_ack_en[gc]),
          .phyupd_ack_count    (mc_phyupd_acks[gc*32+:32]),
          .ctrlupd_ack_count   (mc_ctrlupd_acks[gc*32+:32]),
          .late_ack_count      (mc_late_acks[gc*32+:32]),
          .pre_ack_count       (mc_pre_acks[gc*32+:32]),
          .ctrlupd_odds        (mc_ctrlupd_odds[gc*8+:8])
      );

      tb_phy #(
          .NUM_RANK(NUM_RANK),
          .CH      (gc)
      ) phy (
          .clk             (phy_clk),
          .dfi_address     (phy_dfi_address[gc*PGW_ADDR_W+:PGW_ADDR_W]),
          .dfi_cs          (phy_dfi_cs[gc*CMD_W+:CMD_W]),
          .dfi_cke         (phy_dfi_cke[gc*CMD_W+:CMD_W]),
          .dfi_reset_n     (phy_dfi_reset_n[gc]),
          .dfi_wrdata      (phy_dfi_wrdata[gc*PGW_DATA_W+:PGW_DATA_W]),
          .dfi_wrdata_mask (phy_dfi_wrdata_mask[gc*PGW_MASK_W+:PGW_MASK_W]),
          .dfi_wrdata_en   (phy_dfi_wrdata_en[gc*PGW_PHASES+:PGW_PHASES]),
          .dfi_rddata_en   (phy_dfi_rddata_en[gc*PGW_PHASES+:PGW_PHASES]),
          .dfi_rddata      (phy_dfi_rddata[gc*PGW_DATA_W+:PGW_DATA_W]),
          .dfi_rddata_dbi  (phy_dfi_rddata_dbi[gc*PGW_MASK_W+:PGW_MASK_W]),
          .dfi_rddata_valid(phy_dfi_rddata_valid[gc*PGW_PHASES+:PGW_PHASES]),
          .ca_code         (phy_ca_code[gc*NUM_RANK*42+:NUM_RANK*42]),
          .cs_code         (phy_cs_code[gc*NUM_RANK*7+:NUM_RANK*7]),
          .wdqs_code       (phy_wdqs_code[gc*NUM_RANK*14+:NUM_RANK*14]),
          .gate_code       (phy_gate_code[gc*NUM_RANK*14+:NUM_RANK*14]),
          .gate_coarse     (phy_gate_coarse[gc*NUM_RANK*8+:NUM_RANK*8]),
          .trk_code        (phy_trk_code[gc*NUM_RANK*14+:NUM_RANK*14]),
          .rdq_code        (phy_rdq_code[gc*NUM_RANK*126+:NUM_RANK*126]),
          .wdq_code        (phy_wdq_code[gc*NUM_RANK*126+:NUM_RANK*126]),
          .hvref_code      (phy_hvref_code[gc*7+:7]),
          .train_dq_oe     (phy_train_dq_oe[gc*16+:16]),
          .train_dq        (phy_train_dq[gc*16+:16]),
          .train_dqs       (phy_train_dqs[gc*2+:2]),
          .dq_sample       (phy_dq_sample[gc*16+:16]),
          .gate_dqs        (phy_gate_dqs[gc*2+:2]),
          .trk_dqs         (phy_trk_dqs[gc*NUM_RANK*2+:NUM_RANK*2]),
          .trk_valid       (phy_trk_valid[gc])
      );

      // Answer device model requests for this channel
      always @(phy_setup_ev) begin : phy_setup
        integer i;
        for (i = 0; i < eye_cmds.size(); i = i + 1) begin
          if (integer'(eye_cmds[i].ch) == gc) begin
            phy.set_ca_eye(integer'(eye_cmds[i].rank), integer'(eye_cmds[i].bit_index),
                           integer'(eye_cmds[i].sp), integer'(eye_cmds[i].centre),
                           integer'(eye_cmds[i].width), integer'(eye_cmds[i].vref_centre),
                           integer'(eye_cmds[i].half_height));
          end
        end
        phy.set_cmd_eye_check(q_cmd_eye_check != 0);
      end

      // Carry out tracking model requests for this channel
      always @(trk_setup_ev) begin : trk_setup
        integer i;
        for (i = 0; i < trk_cmds.size(); i = i + 1) begin
          if (trk_cmds[i].ch == gc) begin
            case (trk_cmds[i].kind)
              TRK_CMD_RATE:
              phy.set_trk_rate(trk_cmds[i].rank, trk_cmds[i].index, trk_cmds[i].value);
              TRK_CMD_STEP: phy.step_trk(trk_cmds[i].rank, trk_cmds[i].index, trk_cmds[i].value);
              TRK_CMD_EDGE:
              phy.set_rdqs_edge(trk_cmds[i].rank, trk_cmds[i].index, trk_cmds[i].value);
              TRK_CMD_WDQ:
              phy.set_wdq_centre(trk_cmds[i].rank, trk_cmds[i].index, trk_cmds[i].value);
              TRK_CMD_OSC_SLOPE: phy.set_osc(trk_cmds[i].rank, -1, trk_cmds[i].value);
              // Ignore a set-point request, because the clock unit moves the models
              TRK_CMD_SP: ;
              default: phy.set_ref_rate(trk_cmds[i].rank, integer'(trk_cmds[i].value));
            endcase
          end
        end
      end

      // Put the write DQ eye centres on the PHY's write codes when asked
      always @(negedge clk) begin : wdq_recentre
        integer r;
        integer l;
        if (trk_recentre[gc]) begin
          for (r = 0; r < NUM_RANK; r = r + 1)
          for (l = 0; l < PGW_LANES; l = l + 1)
          phy.set_wdq_centre(
              r, l, real'(phy_wdq_code[((gc*NUM_RANK+r)*PGW_LANES+l)*PGW_TAP_W+:PGW_TAP_W]));
          trk_recentre[gc] = 1'b0;
        end
      end

      always @(trk_query_ev) begin : trk_query
        integer r;
        integer y;
        integer l;
        for (r = 0; r < NUM_RANK; r = r + 1) begin
          for (y = 0; y < PGW_BYTES; y = y + 1) begin
            q_rdqs_edge[gc][r][y] = phy.rdqs_edge(r, y);
            q_drift[gc][r][y] = phy.trk_drift(r, y);
          end
          for (l = 0; l < PGW_LANES; l = l + 1) q_wdq_centre[gc][r][l] = phy.wdq_centre(r, l);
          q_osc_runs[gc][r] = phy.osc_runs(r);
          q_osc_reads[gc][r] = phy.osc_reads(r);
          q_trk_samples[gc][r] = phy.trk_samples(r);
        end
      end

      always @(phy_query_ev) begin : phy_query
        integer r;
        integer b;
        for (r = 0; r < NUM_RANK; r = r + 1) begin
          q_in_cbt[gc][r] = integer'(phy.in_cbt(r));
          q_vref_ca[gc][r] = integer'(phy.vref_ca(r));
          q_cke[gc][r] = integer'(phy.cke(r));
          q_mr[gc][r] = integer'(phy.mr(r, q_mr_fsp, q_mr_ma));
          for (b = 0; b <= PGW_CA_W; b = b + 1)
          q_true_centre[gc][r][b] = (q_true_sp < 0) ? integer'(phy.true_ca_centre(r, b)) :
              integer'(phy.true_ca_centre_sp(r, b, q_true_sp));
        end
        q_dev_errors[gc] = integer'(phy.error_count());
      end
    end
  endgenerate

  // Reference model over DPI

  import "DPI-C" function int pgw_ref_edge_init(
    input int id,
    input int seed,
    input int coarse,
    input int hyst,
    input int thresh,
    input int bound,
    input int trials
  );
  import "DPI-C" function int pgw_ref_edge_trial(
    input int id,
    input int code,
    input int pass
  );
  import "DPI-C" function int pgw_ref_edge_expected(input int id);
  import "DPI-C" function int pgw_ref_edge_result(
    input int id,
    input int what
  );
  import "DPI-C" function int pgw_ref_pat_init(
    input int id,
    input int mode,
    input int seed,
    input int lanes,
    input int beats
  );
  import "DPI-C" function int pgw_ref_pat_next_ca(input int id);

  import "DPI-C" function int pgw_ref_clk_plan(
    input int cold,
    input int clock_sp,
    input int target,
    input int trained0,
    input int trained1,
    input int retrain,
    input int cbt_en,
    input int num_rank
  );
  import "DPI-C" function int pgw_ref_clk_switches(
    input int clock_sp,
    input int target,
    input int rounds,
    input int rounds_back
  );
  import "DPI-C" function int pgw_ref_clk_fallback(
    input int clock_sp,
    input int change_running
  );
  import "DPI-C" function int pgw_ref_clk_gather_fails(
    input int gather_clocks,
    input int t_skew,
    input int t_phyupd_resp,
    input int blackout_limit
  );
  import "DPI-C" function int pgw_ref_clk_switch_late(
    input int switch_clocks,
    input int t_sw_max
  );

  function automatic int ref_edge_init(input int id, input int seed_code, input int coarse,
                                       input int hyst, input int thresh, input int bound,
                                       input int trials);
    return pgw_ref_edge_init(id, seed_code, coarse, hyst, thresh, bound, trials);
  endfunction

  function automatic int ref_edge_trial(input int id, input int code, input int pass);
    return pgw_ref_edge_trial(id, code, pass);
  endfunction

  function automatic int ref_edge_expected(input int id);
    return pgw_ref_edge_expected(id);
  endfunction

  function automatic int ref_edge_result(input int id, input int what);
    return pgw_ref_edge_result(id, what);
  endfunction

  function automatic int ref_pat_init(input int id, input int mode, input int pat_seed);
    return pgw_ref_pat_init(id, mode, pat_seed, PGW_CA_W, 1);
  endfunction

  function automatic int ref_pat_next_ca(input int id);
    return pgw_ref_pat_next_ca(id);
  endfunction

  // CBT pulse monitor

  typedef struct packed {
    logic [7:0]  ch;
    logic [7:0]  rank;
    logic [15:0] session;
    logic [5:0]  pattern;
    logic [41:0] codes;
    logic [31:0] cyc;
    logic [31:0] due;
    logic [6:0]  cs_code;
    logic [15:0] lanes;
  } pulse_t;

  pulse_t pulses[$];
  logic [15:0] pulse_fb[$];
  integer fb_ptr;
  integer session[MAX_CH][MAX_RANK];
  reg [41:0] last_pulse_codes[MAX_CH][MAX_RANK];
  reg prev_cke_r[MAX_CH][MAX_RANK];
  // Ranks whose CKE fell with the CBT mode lane high
  reg cbt_entered_r[MAX_CH][MAX_RANK];
  // Ranks that left CBT in this initialization, and a REFab since
  reg left_cbt_r[MAX_CH][MAX_RANK];
  reg ref_since_left_r[MAX_CH][MAX_RANK];
  integer cbt_returns[MAX_CH][MAX_RANK];
  // Rank (c * MAX_RANK + r, upper word) and cycle (lower word) of every continued session
  longint cbt_return_log[$];
  integer monitor_errors;
  integer code_errors;

  initial begin : monitor_init
    integer c;
    integer r;
    fb_ptr = 0;
    monitor_errors = 0;
    code_errors = 0;
    for (c = 0; c < MAX_CH; c = c + 1) begin
      for (r = 0; r < MAX_RANK; r = r + 1) begin
        session[c][r] = 0;
        prev_cke_r[c][r] = 1'b0;
        cbt_entered_r[c][r] = 1'b0;
        left_cbt_r[c][r] = 1'b0;
        ref_since_left_r[c][r] = 1'b0;
        cbt_returns[c][r] = 0;
        last_pulse_codes[c][r] = '1;
      end
    end
  end

  function automatic integer table_entry(input integer index);
    return integer'(tb_pkg::tbl[index]) & 32'h00FF_FFFF;
  endfunction

  function automatic integer timing(input integer sp, input integer entry);
    return table_entry((sp ? PGW_TBL_TIMING_SP1 : PGW_TBL_TIMING_SP0) + entry);
  endfunction

  always @(negedge clk) begin : cbt_monitor
    integer c;
    integer r;
    integer p;
    integer other;
    pulse_t pl;
    reg cke_now;
    reg mode_high;
    for (c = 0; c < NUM_CH; c = c + 1) begin
      mode_high = phy_train_dq_oe[c*PGW_DQ_W+tb_pkg::tbl_lane_cbt_mode()] === 1'b1 &&
                  phy_train_dq[c*PGW_DQ_W+tb_pkg::tbl_lane_cbt_mode()] === 1'b1;
      for (r = 0; r < NUM_RANK; r = r + 1) begin
        cke_now = phy_dfi_cke[c*CMD_W+r];
        if (phy_dfi_reset_n[c] !== 1'b1) cbt_entered_r[c][r] = 1'b0;

        // Continue the session across a leave of CBT for refresh, that is an exit and an entry
        // of one initialization with a REFab of the channel between them
        if (mc_dfi_init_complete[c] !== 1'b0 || mc_dfi_init_start[c] === 1'b1 ||
            phy_dfi_reset_n[c] !== 1'b1) begin
          left_cbt_r[c][r] = 1'b0;
          ref_since_left_r[c][r] = 1'b0;
        end
        if (left_cbt_r[c][r]) begin
          for (other = 0; other < NUM_RANK; other = other + 1) begin
            for (p = 0; p < PGW_PHASES; p = p + 1) begin
              if (phy_dfi_cke[c*CMD_W+p*NUM_RANK+other] === 1'b1 &&
                  phy_dfi_cs[c*CMD_W+p*NUM_RANK+other] === 1'b1 &&
                  phy_dfi_address[c*PGW_ADDR_W+p*6+:6] === 6'b101000)
                ref_since_left_r[c][r] = 1'b1;
            end
          end
        end

        // Open or continue a session only on a CBT entry. A clock switch also holds CKE low, but
        // with the mode lane low, and its CKE rise must not read as a leave for refresh.
        if (phy_dfi_reset_n[c] === 1'b1 && prev_cke_r[c][r] === 1'b1 && cke_now === 1'b0 &&
            mode_high) begin
          cbt_entered_r[c][r] = 1'b1;
          if (left_cbt_r[c][r] && ref_since_left_r[c][r]) begin
            cbt_returns[c][r] = cbt_returns[c][r] + 1;
            cbt_return_log.push_back((longint'(c * MAX_RANK + r) << 32) | longint'(cyc));
            $display("cbt monitor: ch%0d rank%0d back in CBT after a refresh at cycle %0d, session %0d goes on",
                     c, r, cyc, session[c][r]);
          end else begin
            session[c][r] = session[c][r] + 1;
          end
          left_cbt_r[c][r] = 1'b0;
          ref_since_left_r[c][r] = 1'b0;
        end
        if (phy_dfi_reset_n[c] === 1'b1 && prev_cke_r[c][r] === 1'b0 && cke_now === 1'b1 &&
            cbt_entered_r[c][r]) begin
          if (session[c][r] > 0 && mc_dfi_init_complete[c] === 1'b0) left_cbt_r[c][r] = 1'b1;
          cbt_entered_r[c][r] = 1'b0;
        end
        prev_cke_r[c][r] = cke_now;

        // Record a CS pulse of a rank held in CKE low
        if (monitor_on && phy_dfi_reset_n[c] === 1'b1 && cke_now === 1'b0 && phy_dfi_cs[c*CMD_W+r] === 1'b1) begin
          pl.ch = 8'(c);
          pl.rank = 8'(r);
          pl.session = 16'(session[c][r]);
          pl.pattern = phy_dfi_address[c*PGW_ADDR_W+:6];
          pl.codes = phy_ca_code[(c*NUM_RANK+r)*42+:42];
          pl.cs_code = phy_cs_code[(c*NUM_RANK+r)*7+:7];
          pl.cyc = 32'(cyc);
          pl.due = 32'(cyc + timing(tb_pkg::clk_sp, PGW_T_ADR));
          pl.lanes = phy_dq_sample[c*16+:16];
          for (p = 1; p < PGW_PHASES; p = p + 1) begin
            if (phy_dfi_address[c*PGW_ADDR_W+p*6+:6] !== pl.pattern) begin
              $display("ERROR ch%0d rank%0d CBT pulse phase %0d carries CA %b, phase 0 %b at %0t",
                       c, r, p, phy_dfi_address[c*PGW_ADDR_W+p*6+:6], pl.pattern, $time);
              monitor_errors = monitor_errors + 1;
            end
          end
          for (p = 0; p < PGW_PHASES; p = p + 1) begin
            for (other = 0; other < NUM_RANK; other = other + 1) begin
              if ((p != 0 || other != r) && phy_dfi_cs[c*CMD_W+p*NUM_RANK+other] !== 1'b0) begin
                $display("ERROR ch%0d rank%0d CBT pulse with CS of phase %0d rank %0d high at %0t",
                         c, r, p, other, $time);
                monitor_errors = monitor_errors + 1;
              end
            end
          end
          pulses.push_back(pl);
          last_pulse_codes[c][r] = pl.codes;
        end
      end
    end

    // Take the feedback of each pulse T_ADR clocks after its issue clock
    while (fb_ptr < pulses.size() && integer'(pulses[fb_ptr].due) <= cyc) begin
      if (integer'(pulses[fb_ptr].due) < cyc) begin
        $display("ERROR monitor: feedback of a pulse taken late at %0t", $time);
        monitor_errors = monitor_errors + 1;
      end
      pulse_fb.push_back(phy_dq_sample[integer'(pulses[fb_ptr].ch)*16+:16]);
      fb_ptr = fb_ptr + 1;
    end
  end

  // Eye engine traffic monitor

  localparam integer EYE_EV_CLEAR = 0;
  localparam integer EYE_EV_WRITE = 1;
  localparam integer EYE_EV_REQUEST = 2;
  localparam integer EYE_EV_CANCEL = 3;
  localparam integer EYE_EV_DONE = 4;

  typedef struct packed {
    logic [7:0]  ch;
    logic [7:0]  rank;
    logic [15:0] session;
    logic [3:0]  kind;
    logic [5:0]  addr;
    logic [15:0] data;
    logic [3:0]  trials;
    logic [5:0]  row;
    logic [6:0]  col;
    logic [3:0]  max;
    logic        no_eye;
    logic        locked;
    logic [31:0] cyc;
  } eye_ev_t;

  eye_ev_t eye_events[$];

  // Rank and session of a CBT eye job in flight, so that a job that ends while its rank has
  // left CBT for refresh is still given to its session
  integer eye_job_rank[MAX_CH];
  integer eye_job_session[MAX_CH];
  initial begin : eye_job_init
    integer c;
    for (c = 0; c < MAX_CH; c = c + 1) eye_job_rank[c] = -1;
  end

  // Rank of a channel held in CBT with CKE low, or all ones when none is
  function automatic integer cbt_rank_of(input integer c);
    integer r;
    for (r = 0; r < NUM_RANK; r = r + 1) begin
      if (phy_dfi_reset_n[c] === 1'b1 && phy_dfi_cke[c*CMD_W+r] === 1'b0 && tb_pkg::dev_get(
              c, r
          ).cbt)
        return r;
    end
    return 8'hFF;
  endfunction

  always @(negedge clk) begin : eye_monitor
    integer  c;
    integer  r;
    eye_ev_t ev;
    for (c = 0; c < NUM_CH; c = c + 1) begin
      r = cbt_rank_of(c);
      ev = '0;
      ev.ch = 8'(c);
      ev.rank = 8'(r);
      ev.session = (r < NUM_RANK) ? 16'(session[c][r]) : 16'hFFFF;
      if (r >= NUM_RANK && eye_job_rank[c] >= 0 && left_cbt_r[c][eye_job_rank[c]]) begin
        ev.rank = 8'(eye_job_rank[c]);
        ev.session = 16'(eye_job_session[c]);
      end
      ev.locked = dut.eye_row_lock[c];
      ev.cyc = 32'(cyc);
      if (monitor_on && dut.chan_eye_row_clear[c] === 1'b1) begin
        ev.kind = EYE_EV_CLEAR;
        eye_events.push_back(ev);
      end
      if (monitor_on && dut.chan_eye_row_we[c] === 1'b1) begin
        ev.kind = EYE_EV_WRITE;
        ev.addr = dut.chan_eye_row_addr[c*6+:6];
        ev.data = dut.chan_eye_row_data[c*16+:16];
        eye_events.push_back(ev);
      end
      if (monitor_on && dut.chan_eye_req[c] === 1'b1) begin
        ev.kind   = EYE_EV_REQUEST;
        ev.trials = dut.chan_eye_trials[c*4+:4];
        eye_events.push_back(ev);
        eye_job_rank[c] = (r < NUM_RANK) ? r : -1;
        eye_job_session[c] = integer'(ev.session);
      end
      if (monitor_on && dut.chan_eye_cancel[c] === 1'b1) begin
        ev.kind = EYE_EV_CANCEL;
        eye_events.push_back(ev);
        eye_job_rank[c] = -1;
      end
      if (monitor_on && dut.eye_done[c] === 1'b1) begin
        ev.kind = EYE_EV_DONE;
        ev.row = dut.eye_res_row;
        ev.col = dut.eye_res_col;
        ev.max = dut.eye_res_max;
        ev.no_eye = dut.eye_res_no_eye;
        eye_events.push_back(ev);
        eye_job_rank[c] = -1;
      end
    end
  end

  // Codes change only in INIT or UPD

  function automatic [RANK_CODES_W-1:0] channel_codes(input integer c);
    reg [RANK_CODES_W-1:0] v;
    v = '0;
    v[0+:NUM_RANK*42] = phy_ca_code[c*NUM_RANK*42+:NUM_RANK*42];
    v[84+:NUM_RANK*7] = phy_cs_code[c*NUM_RANK*7+:NUM_RANK*7];
    v[100+:NUM_RANK*14] = phy_wdqs_code[c*NUM_RANK*14+:NUM_RANK*14];
    v[130+:NUM_RANK*14] = phy_gate_code[c*NUM_RANK*14+:NUM_RANK*14];
    v[160+:NUM_RANK*8] = phy_gate_coarse[c*NUM_RANK*8+:NUM_RANK*8];
    v[180+:NUM_RANK*14] = phy_trk_code[c*NUM_RANK*14+:NUM_RANK*14];
    v[210+:NUM_RANK*126] = phy_rdq_code[c*NUM_RANK*126+:NUM_RANK*126];
    v[470+:NUM_RANK*126] = phy_wdq_code[c*NUM_RANK*126+:NUM_RANK*126];
    v[730+:7] = phy_hvref_code[c*7+:7];
    return v;
  endfunction

  reg [RANK_CODES_W-1:0] prev_codes[MAX_CH];
  reg prev_in_mc[MAX_CH];

  always @(negedge clk) begin : code_monitor
    integer c;
    reg [RANK_CODES_W-1:0] now_codes;
    reg in_mc;
    for (c = 0; c < NUM_CH; c = c + 1) begin
      now_codes = channel_codes(c);
      in_mc = monitor_on && mc_dfi_init_complete[c] === 1'b1 && !window_open(c);
      if (prev_in_mc[c] === 1'b1 && in_mc && now_codes !== prev_codes[c]) begin
        $display("ERROR ch%0d PHY codes changed in MC at %0t", c, $time);
        code_errors = code_errors + 1;
      end
      prev_codes[c] = now_codes;
      prev_in_mc[c] = in_mc;
    end
  end

  // Update window monitor

  integer win_len[MAX_CH];
  integer win_max[MAX_CH];
  integer win_max_reset[MAX_CH];
  integer win_count_reset[MAX_CH];
  integer win_count[MAX_CH];
  integer win_start[MAX_CH];
  integer win_total;
  integer win_errors;
  reg win_was_open[MAX_CH];

  initial begin : window_init
    integer c;
    win_total  = 0;
    win_errors = 0;
    for (c = 0; c < MAX_CH; c = c + 1) begin
      win_len[c] = 0;
      win_max[c] = 0;
      win_max_reset[c] = 0;
      win_count_reset[c] = 0;
      win_count[c] = 0;
      win_start[c] = 0;
      win_was_open[c] = 1'b0;
      win_acked[c] = 1'b0;
      ctrl_prev_ack[c] = 1'b0;
      ctrl_taken[c] = 1'b0;
    end
  end

  reg win_acked[MAX_CH];
  reg win_ctrl[MAX_CH];
  reg ctrl_prev_ack[MAX_CH];
  reg ctrl_taken[MAX_CH];

  // The controller does not own the channel from a phyupd acknowledge or a ctrlupd acknowledge on
  function automatic bit window_open(input integer c);
    return (mc_dfi_phyupd_req[c] === 1'b1 && mc_dfi_phyupd_ack[c] === 1'b1) ||
        mc_dfi_ctrlupd_ack[c] === 1'b1;
  endfunction

  // Count a window's clocks at the DFI as the specification defines them: the clocks after the
  // acknowledge clock while the phyupd request or the ctrlupd acknowledge is high
  always @(negedge clk) begin : window_monitor
    integer c;
    integer open_now;
    reg counted;
    open_now = 0;
    for (c = 0; c < NUM_CH; c = c + 1) begin
      counted = 1'b0;
      if (monitor_on && mc_dfi_ctrlupd_ack[c] === 1'b1) begin
        // A ctrlupd window starts after the acknowledge clock, and only when the request was still up
        if (!ctrl_prev_ack[c]) ctrl_taken[c] = (mc_dfi_ctrlupd_req[c] === 1'b1);
        counted = ctrl_prev_ack[c] && ctrl_taken[c];
        win_ctrl[c] = 1'b1;
      end else if (monitor_on && mc_dfi_phyupd_req[c] === 1'b1 && mc_dfi_phyupd_ack[c] === 1'b1) begin
        counted = win_acked[c];
        win_acked[c] = 1'b1;
        win_ctrl[c] = 1'b0;
      end else begin
        win_acked[c] = 1'b0;
      end
      ctrl_prev_ack[c] = monitor_on && mc_dfi_ctrlupd_ack[c] === 1'b1;
      if (!rst_n) begin
        win_was_open[c] = 1'b0;
        win_len[c] = 0;
        win_max_reset[c] = 0;
        win_count_reset[c] = 0;
      end else if (counted) begin
        if (!win_was_open[c]) begin
          win_start[c] = cyc;
          win_len[c]   = 0;
        end
        win_len[c] = win_len[c] + 1;
        win_was_open[c] = 1'b1;
        open_now = open_now + 1;
      end else if (win_was_open[c]) begin
        win_was_open[c] = 1'b0;
        win_count[c] = win_count[c] + 1;
        win_total = win_total + 1;
        if (win_len[c] > win_max[c]) win_max[c] = win_len[c];
        if (win_len[c] > win_max_reset[c]) win_max_reset[c] = win_len[c];
        if (win_count_reset[c] < 16'hFFFF) win_count_reset[c] = win_count_reset[c] + 1;
        window_closed(c, win_start[c], win_len[c], win_ctrl[c]);
      end
    end
    if (open_now > 1) begin
      $display("ERROR update windows of %0d channels open at once at %0t", open_now, $time);
      win_errors = win_errors + 1;
    end
  end

  // Print the longest window of every channel and fail above the target
  task automatic report_blackout();
    /*verilator no_inline_task*/
    integer c;
    for (c = 0; c < NUM_CH; c = c + 1) begin
      // Judge a window that is still open too, because a window that never closes is never measured
      if (win_was_open[c] && win_len[c] > win_max[c]) begin
        $display("blackout: ch%0d window open for %0d clocks at the end of the test", c, win_len[c]);
        win_max[c] = win_len[c];
      end
      $display("blackout: ch%0d max %0d clocks over %0d windows", c, win_max[c], win_count[c]);
      if (win_max[c] > BLACKOUT_TARGET) begin
        $display("ERROR blackout: ch%0d window of %0d clocks exceeds %0d", c, win_max[c],
                 BLACKOUT_TARGET);
        win_errors = win_errors + 1;
      end
    end
  endtask

  // Stop a hung run
  always @(posedge clk) begin
    if (cyc == max_cycles) begin
      $display("ERROR watchdog: test %0s still running after %0d clocks", test_name, max_cycles);
      $display("TEST FAILED");
      $fatal(1, "watchdog");
    end
  end

  `include "tb_tests.svh"
  `include "tb_tests_wl.svh"
  `include "tb_tests_dqt.svh"
  `include "tb_tests_close.svh"
  `include "tb_tests_rel.svh"
  `include "tb_tests_kill.svh"
  `include "tb_tests_rev.svh"
  `include "tb_tests_ref.svh"
  `include "tb_tests_race.svh"
  `include "tb_tests_port.svh"
  `include "tb_tests_port_seq.svh"
  `include "tb_tests_leave.svh"
  `include "tb_tests_csp.svh"
  `include "tb_tests_stop.svh"
  `include "tb_tests_again.svh"
  `include "tb_tests_carry.svh"
  `include "tb_tests_redo.svh"
  `include "tb_tests_midchange.svh"

  // Run the selected test
  initial begin : main
    errors = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = $urandom;
    void'($urandom(seed));
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 4000000;
    if (!$value$plusargs("test=%s", test_name)) test_name = "";
    if (!$value$plusargs("table=%s", table_file)) table_file = "dv/tests/cases/table_default.txt";
    #(0.5);
    rst_n = 1'b0;
    mc_traffic_en = '0;
    mc_ctrlupd_en = '0;
    mc_phyupd_allowed = '1;
    mc_pre_ack_cmd = '0;
    mc_ctrlupd_hold = '0;
    mc_ctrlupd_odds = '0;
    mc_late_ack_en = '0;
    mc_freq = '0;
    mc_force_start = '0;
    mc_phyupd_delay = '0;
    mc_init_req = '0;
    mc_init_timeout = 32'd1000000;
    q_cmd_eye_check = 1;
    q_phy_sp = 1;
    q_true_sp = -1;
    q_mr_fsp = 0;
    q_mr_ma = 12;
    tb_pkg::load_table(table_file);
    $display("tb_top: test %0s, build NUM_CH=%0d NUM_RANK=%0d, seed %0d, table %0s", test_name,
             NUM_CH, NUM_RANK, seed, table_file);
    #(0.1);
    if (test_name.len() > 3 && test_name.substr(0, 2) == "wl_") run_wl_test(test_name);
    else if (test_name.len() > 4 && test_name.substr(0, 3) == "dqt_") run_dqt_test(test_name);
    else if (test_name.len() > 5 && test_name.substr(0, 4) == "kill_") run_close_test(test_name);
    else if (test_name.len() > 4 && test_name.substr(0, 3) == "rel_") run_rel_test(test_name);
    else if (test_name.len() > 4 && test_name.substr(0, 3) == "rev_") run_rev_test(test_name);
    else if (test_name.len() > 5 && test_name.substr(0, 4) == "race_") run_race_test(test_name);
    else if (test_name.len() > 9 && test_name.substr(0, 8) == "port_seq_") run_port_seq_test(test_name);
    else if (test_name.len() > 5 && test_name.substr(0, 4) == "port_") run_port_test(test_name);
    else if (test_name.len() > 6 && test_name.substr(0, 5) == "fault_") run_fault_test(test_name);
    else if (test_name.len() > 4 && test_name.substr(0, 3) == "ref_") run_ref_test(test_name);
    else if (test_name.len() > 6 && test_name.substr(0, 5) == "leave_") run_leave_test(test_name);
    else if (test_name.len() > 4 && test_name.substr(0, 3) == "csp_") run_csp_test(test_name);
    else if (test_name.len() > 5 && test_name.substr(0, 4) == "stop_") run_stop_test(test_name);
    else if (test_name.len() > 6 && test_name.substr(0, 5) == "again_") run_again_test(test_name);
    else if (test_name.len() > 6 && test_name.substr(0, 5) == "carry_") run_carry_test(test_name);
    else if (test_name.len() > 5 && test_name.substr(0, 4) == "redo_") run_redo_test(test_name);
    else if (test_name.len() > 10 && test_name.substr(0, 9) == "midchange_") run_midchange_test(test_name);
    else run_test(test_name);
    finish_test();
  end

endmodule
