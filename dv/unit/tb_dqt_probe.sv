// DQ training probe path test

`timescale 1ns / 1ps

module tb_dqt_probe #(
    parameter integer NUM_CH   = 4,
    parameter integer NUM_RANK = 2
);

  `include "pgw_defs.vh"
  `include "pgw_table.vh"

  localparam integer WORD_W = PGW_BEATS * PGW_LANES;
  localparam integer BURST_W = 2 * WORD_W;
  localparam integer TIMING_BUS_W = PGW_TIMING_ENTRIES * PGW_TBL_W;
  localparam integer DEFAULT_PROBES = 400;
  localparam integer DEVICE_FIFO = 5;
  localparam integer PAT_FIFO_DEPTH = 16;
  localparam integer PROBE_TIMEOUT = 4000;
  localparam integer MAX_PRINTED_ERRORS = 40;
  localparam int KIND_READ = 0;
  localparam int KIND_WRITE = 1;
  localparam int KIND_HVREF = 2;
  localparam int KIND_VREF_DQ = 3;
  localparam int MR_VREF_DQ = 14;

  reg clk;
  reg rst_n;
  int errors;
  longint cyc;

  // Table and configuration
  reg [PGW_TBL_BUS_W-1:0] table_bus;
  reg [PGW_CNT_W-1:0] csr_trials;
  reg [1:0] csr_pat_mode;
  reg [22:0] csr_pat_seed;
  reg [31:0] csr_rdq_cfg;
  wire [TIMING_BUS_W-1:0] tbl_cur = table_bus[PGW_TBL_TIMING_SP0*PGW_TBL_W+:TIMING_BUS_W];

  // Probe port
  reg req_valid;
  wire req_ready;
  reg [1:0] req_kind;
  reg req_rank;
  reg req_sp;
  reg [PGW_VCODE_W-1:0] req_vcode;
  reg [PGW_LANES-1:0] req_mask;
  reg [PGW_LANE_CODES_W-1:0] req_codes;
  reg req_stop;
  wire busy;
  wire rsp_valid_p;
  wire [PGW_LANE_CNT_W-1:0] rsp_count;
  wire [PGW_CNT_W-1:0] rsp_all;

  // Command and delay ports
  wire cmd_valid;
  wire [PGW_OP_W-1:0] cmd_op;
  wire cmd_rank;
  wire [5:0] cmd_addr;
  wire [7:0] cmd_data;
  wire [PGW_CA_W-1:0] cmd_ca;
  wire [PGW_TIDX_W-1:0] cmd_wait_idx;
  wire [BURST_W-1:0] cmd_wrdata;
  wire cmd_ready;
  wire eng_rsp_valid;
  wire [15:0] eng_rsp_data;
  wire dly_valid;
  wire [PGW_DLY_OP_W-1:0] dly_op;
  wire dly_rank;
  wire [PGW_GRP_W-1:0] dly_group;
  wire [PGW_LANES-1:0] dly_mask;
  wire [PGW_LANE_CODES_W-1:0] dly_codes;
  reg dly_ready;
  reg dly_rsp;

  // Pattern unit
  wire pat_start;
  wire pat_pair;
  wire pat_fixed;
  wire [1:0] pat_mode;
  wire [22:0] pat_seed;
  wire [PGW_CNT_W-1:0] pat_trials;
  wire [3:0] pat_beats;
  wire [4:0] pat_lanes;
  wire [PGW_LANES-1:0] pat_lane_en;
  wire [15:0] pat_fix_pattern;
  wire [15:0] pat_fix_invert;
  wire gen_valid;
  wire gen_ready;
  wire [WORD_W-1:0] gen_data;
  wire res_valid;
  wire [PGW_LANE_CNT_W-1:0] res_count;
  wire [PGW_CNT_W-1:0] res_all_count;
  wire trial_valid;
  wire [WORD_W-1:0] trial_data;

  // Engine and PHY side
  wire [PGW_ADDR_W-1:0] eng_address;
  wire [PGW_PHASES*NUM_RANK-1:0] eng_cs;
  wire [PGW_PHASES*NUM_RANK-1:0] eng_cke;
  wire eng_reset_n;
  wire [PGW_PHASES-1:0] eng_rddata_en;
  wire [PGW_PHASES-1:0] eng_wrdata_en;
  wire [PGW_DATA_W-1:0] eng_wrdata;
  wire [PGW_MASK_W-1:0] eng_wrdata_mask;
  wire blk_rd_busy;
  wire ctrl_rd_zero;
  wire [PGW_ADDR_W-1:0] phy_address;
  wire [PGW_PHASES*NUM_RANK-1:0] phy_cs;
  wire [PGW_PHASES*NUM_RANK-1:0] phy_cke;
  wire phy_reset_n;
  wire [PGW_DATA_W-1:0] phy_wrdata;
  wire [PGW_MASK_W-1:0] phy_wrdata_mask;
  wire [PGW_PHASES-1:0] phy_wrdata_en;
  wire [PGW_PHASES-1:0] phy_rddata_en;
  reg [PGW_DATA_W-1:0] phy_rddata;
  reg [PGW_MASK_W-1:0] phy_rddata_dbi;
  reg [PGW_PHASES-1:0] phy_rddata_valid;
  wire [PGW_DATA_W-1:0] mc_rddata;
  wire [PGW_MASK_W-1:0] mc_rddata_dbi;
  wire [PGW_PHASES-1:0] mc_rddata_valid;
  wire cmd_idle;
  wire blk_quiet;
  wire gap_fits;

  pgw_dqt_probe dut (
      .clk(clk),
      .rst_n(rst_n),
      .csr_table(table_bus),
      .csr_trials(csr_trials),
      .csr_pat_mode(csr_pat_mode),
      .csr_pat_seed(csr_pat_seed),
      .csr_rdq_cfg(csr_rdq_cfg),
      .dqt_probe_valid(req_valid),
      .dqp_ready(req_ready),
      .dqt_probe_kind(req_kind),
      .dqt_probe_rank(req_rank),
      .dqt_probe_sp(req_sp),
      .dqt_probe_vcode(req_vcode),
      .dqt_probe_mask(req_mask),
      .dqt_probe_codes(req_codes),
      .dqt_probe_stop(req_stop),
      .dqp_busy(busy),
      .dqp_rsp_valid(rsp_valid_p),
      .dqp_rsp_count(rsp_count),
      .dqp_rsp_all(rsp_all),
      .dqp_cmd_valid(cmd_valid),
      .dqp_cmd_op(cmd_op),
      .dqp_cmd_rank(cmd_rank),
      .dqp_cmd_addr(cmd_addr),
      .dqp_cmd_data(cmd_data),
      .dqp_cmd_ca(cmd_ca),
      .dqp_cmd_wait_idx(cmd_wait_idx),
      .dqp_cmd_wrdata(cmd_wrdata),
      .dqt_probe_cmd_ready(cmd_ready),
      .dqt_probe_rsp_valid(eng_rsp_valid),
      .dqp_dly_req_valid(dly_valid),
      .dqp_dly_req_op(dly_op),
      .dqp_dly_req_rank(dly_rank),
      .dqp_dly_req_group(dly_group),
      .dqp_dly_req_mask(dly_mask),
      .dqp_dly_req_codes(dly_codes),
      .dqt_probe_dly_ready(dly_ready),
      .dqt_probe_dly_rsp(dly_rsp),
      .dqp_pat_start(pat_start),
      .dqp_pat_pair(pat_pair),
      .dqp_pat_fixed(pat_fixed),
      .dqp_pat_mode(pat_mode),
      .dqp_pat_seed(pat_seed),
      .dqp_pat_trials(pat_trials),
      .dqp_pat_beats(pat_beats),
      .dqp_pat_lanes(pat_lanes),
      .dqp_pat_lane_en(pat_lane_en),
      .dqp_pat_fix_pattern(pat_fix_pattern),
      .dqp_pat_fix_invert(pat_fix_invert),
      .gen_valid(gen_valid),
      .dqp_gen_ready(gen_ready),
      .gen_data(gen_data),
      .res_valid(res_valid),
      .res_count(res_count),
      .res_all_count(res_all_count)
  );

  pgw_pat #(
      .FIFO_DEPTH(PAT_FIFO_DEPTH)
  ) u_pat (
      .clk(clk),
      .rst_n(rst_n),
      .pat_start(pat_start),
      .pat_clear(1'b0),
      .pat_mode(pat_mode),
      .pat_seed(pat_seed),
      .pat_trials(pat_trials),
      .pat_beats(pat_beats),
      .pat_lanes(pat_lanes),
      .pat_lane_en(pat_lane_en),
      .gen_valid(gen_valid),
      .gen_ready(gen_ready),
      .gen_data(gen_data),
      .cmp_valid(trial_valid),
      .cmp_data(trial_data),
      .res_valid(res_valid),
      .res_count(res_count),
      .res_all_count(res_all_count),
      .pat_pair(pat_pair),
      .pat_fixed(pat_fixed),
      .pat_fix_pattern(pat_fix_pattern),
      .pat_fix_invert(pat_fix_invert)
  );

  pgw_dfi_cmd #(
      .NUM_RANK(NUM_RANK)
  ) u_cmd (
      .clk(clk),
      .rst_n(rst_n),
      .tbl_cur(tbl_cur),
      .own_state(PGW_OWN_INIT),
      .eng_run(1'b1),
      .mc_dfi_init_start(1'b0),
      .mc_cke_last({NUM_RANK{1'b0}}),
      .mc_dfi_reset_n(1'b1),
      .phy_dfi_address(phy_address),
      .phy_dfi_cs(phy_cs),
      .phy_dfi_rddata(phy_rddata),
      .phy_dfi_rddata_valid(phy_rddata_valid),
      .phy_dq_sample({PGW_DQ_W{1'b0}}),
      .ctrl_rd_zero(ctrl_rd_zero),
      .cmd_valid(cmd_valid),
      .cmd_ready(cmd_ready),
      .cmd_op(cmd_op),
      .cmd_rank(cmd_rank),
      .cmd_addr(cmd_addr),
      .cmd_data(cmd_data),
      .cmd_ca(cmd_ca),
      .cmd_wait_idx(cmd_wait_idx),
      .rsp_valid(eng_rsp_valid),
      .rsp_data(eng_rsp_data),
      .cmd_idle(cmd_idle),
      .eng_address(eng_address),
      .eng_cs(eng_cs),
      .eng_cke(eng_cke),
      .eng_reset_n(eng_reset_n),
      .eng_rddata_en(eng_rddata_en),
      .blk_rd_busy(blk_rd_busy),
      .blk_quiet(blk_quiet),
      .fit_limit(9'd0),
      .gap_fits(gap_fits),
      .phy_rd_en(phy_rddata_en),
      .phy_dfi_rddata_dbi(phy_rddata_dbi),
      .cmd_wrdata(cmd_wrdata),
      .eng_wrdata_en(eng_wrdata_en),
      .eng_wrdata(eng_wrdata),
      .eng_wrdata_mask(eng_wrdata_mask),
      .rd_trial_valid(trial_valid),
      .rd_trial_data(trial_data)
  );

  pgw_dfi_mux #(
      .NUM_RANK(NUM_RANK)
  ) u_mux (
      .clk(clk),
      .rst_n(rst_n),
      .own_state(PGW_OWN_INIT),
      .mc_dfi_address({PGW_ADDR_W{1'b0}}),
      .mc_dfi_cs({PGW_PHASES * NUM_RANK{1'b0}}),
      .mc_dfi_cke({PGW_PHASES * NUM_RANK{1'b0}}),
      .mc_dfi_reset_n(1'b1),
      .mc_dfi_wrdata({PGW_DATA_W{1'b0}}),
      .mc_dfi_wrdata_mask({PGW_MASK_W{1'b0}}),
      .mc_dfi_wrdata_en({PGW_PHASES{1'b0}}),
      .mc_dfi_rddata_en({PGW_PHASES{1'b0}}),
      .mc_dfi_rddata(mc_rddata),
      .mc_dfi_rddata_dbi(mc_rddata_dbi),
      .mc_dfi_rddata_valid(mc_rddata_valid),
      .eng_address(eng_address),
      .eng_cs(eng_cs),
      .eng_cke(eng_cke),
      .eng_reset_n(eng_reset_n),
      .eng_rddata_en(eng_rddata_en),
      .phy_dfi_address(phy_address),
      .phy_dfi_cs(phy_cs),
      .phy_dfi_cke(phy_cke),
      .phy_dfi_reset_n(phy_reset_n),
      .phy_dfi_wrdata(phy_wrdata),
      .phy_dfi_wrdata_mask(phy_wrdata_mask),
      .phy_dfi_wrdata_en(phy_wrdata_en),
      .phy_dfi_rddata_en(phy_rddata_en),
      .phy_dfi_rddata(phy_rddata),
      .phy_dfi_rddata_dbi(phy_rddata_dbi),
      .phy_dfi_rddata_valid(phy_rddata_valid),
      .blk_rd_busy(blk_rd_busy),
      .ctrl_rd_zero(ctrl_rd_zero),
      .eng_wrdata_en(eng_wrdata_en),
      .eng_wrdata(eng_wrdata),
      .eng_wrdata_mask(eng_wrdata_mask)
  );

  // Report an error with the clock it was seen in
  task automatic fail(input string text);
    errors++;
    if (errors <= MAX_PRINTED_ERRORS) $display("ERROR: clock %0d: %s", cyc, text);
  endtask

  function automatic int timing(input int idx);
    return int'(tbl_cur[idx*PGW_TBL_W+:PGW_TBL_W]);
  endfunction

  function automatic int entry(input int idx);
    return int'(table_bus[idx*PGW_TBL_W+:PGW_TBL_W]);
  endfunction

  task automatic set_entry(input int idx, input int value);
    table_bus[idx*PGW_TBL_W+:PGW_TBL_W] = PGW_TBL_W'(value);
  endtask

  // Delay registers: shadow and active codes, one request at a time
  int rdq_shadow[2][PGW_LANES];
  int wdq_shadow[2][PGW_LANES];
  int rdq_active[2][PGW_LANES];
  int wdq_active[2][PGW_LANES];
  int hvref_shadow;
  int hvref_active;
  int vdq_shadow[2];
  int vdq_active[2];
  int dly_due;
  int dly_writes;
  int dly_applies;
  int dly_last_group;

  // Eyes: a lane passes inside [lo, hi], each edge code half the time
  int rdq_lo[2][PGW_LANES];
  int rdq_hi[2][PGW_LANES];
  int wdq_lo[2][PGW_LANES];
  int wdq_hi[2][PGW_LANES];
  int hvref_lo;
  int hvref_hi;
  int vdq_lo[2];
  int vdq_hi[2];
  int device_vdq[2];

  // Expected counts of the running probe
  int exp_count[PGW_LANES];
  int exp_all;
  int exp_bursts;
  logic [PGW_LANES-1:0] exp_mask;

  // Device state and traffic seen on the PHY side
  logic [BURST_W-1:0] device_fifo[2][$];
  logic [WORD_W-1:0] rd_return[$];
  longint rd_return_due[$];
  longint wr_due[$];
  int wr_due_rank[$];
  logic [WORD_W-1:0] wr_first[$];
  longint last_mrw_cyc;
  longint last_wr_cyc;
  int mrw_seen;
  int mpc_rd_seen;
  int mpc_wr_seen;
  int rd_en_left;
  int probes_all_pass;
  int probes_part_pass;

  function automatic logic lane_passes(input int code, input int lo, input int hi);
    if (code < lo || code > hi) return 1'b0;
    if (code == lo || code == hi) return 1'($urandom_range(0, 1));
    return 1'b1;
  endfunction

  // Build the read DQ calibration burst of the mode registers in RDQ_CFG
  function automatic logic [BURST_W-1:0] dqcal_burst();
    logic [BURST_W-1:0] burst;
    logic [7:0] pattern[2];
    logic [15:0] invert;
    pattern[0] = csr_rdq_cfg[7:0];
    pattern[1] = csr_rdq_cfg[15:8];
    invert = csr_rdq_cfg[31:16];
    for (int w = 0; w < 2; w++) begin
      for (int b = 0; b < PGW_BEATS; b++) begin
        for (int l = 0; l < PGW_LANES; l++) begin
          logic bit_value;
          bit_value = pattern[w][b];
          if (l < PGW_DQ_W && invert[l]) bit_value = ~bit_value;
          burst[w*WORD_W+b*PGW_LANES+l] = bit_value;
        end
      end
    end
    return burst;
  endfunction

  // Spoil one beat of every lane that misses its eye, and count the passes
  function automatic logic [BURST_W-1:0] spoil(input logic [BURST_W-1:0] burst,
                                               input logic [PGW_LANES-1:0] pass);
    for (int l = 0; l < PGW_LANES; l++) begin
      if (!pass[l]) begin
        int beat;
        beat = $urandom_range(0, 15);
        burst[(beat/8)*WORD_W+(beat%8)*PGW_LANES+l] ^= 1'b1;
      end
    end
    return burst;
  endfunction

  task automatic count_burst(input logic [PGW_LANES-1:0] pass);
    logic all_pass;
    all_pass = 1'b1;
    for (int l = 0; l < PGW_LANES; l++) begin
      if (pass[l]) exp_count[l]++;
      if (exp_mask[l] && !pass[l]) all_pass = 1'b0;
    end
    if (all_pass) exp_all++;
    exp_bursts++;
  endtask

  // Serve the delay register port
  always @(posedge clk) begin
    if (!rst_n) begin
      dly_ready <= 1'b0;
      dly_rsp <= 1'b0;
      dly_due <= -1;
    end else begin
      dly_rsp <= 1'b0;
      if (dly_due > 0) dly_due <= dly_due - 1;
      if (dly_due == 0) begin
        dly_rsp <= 1'b1;
        dly_due <= -1;
      end
      if (dly_valid && dly_ready) begin
        if (dly_due >= 0) fail("delay request while the previous one is unanswered");
        dly_due <= $urandom_range(0, 3);
        dly_last_group <= int'(dly_group);
        if (dly_op == PGW_DLY_WRITE) begin
          dly_writes++;
          for (int l = 0; l < PGW_LANES; l++) begin
            if (dly_mask[l]) begin
              int code;
              code = int'(dly_codes[l*PGW_TAP_W+:PGW_TAP_W]);
              case (dly_group)
                PGW_GRP_RDQ: rdq_shadow[dly_rank][l] = code;
                PGW_GRP_WDQ: wdq_shadow[dly_rank][l] = code;
                PGW_GRP_HVREF: if (l == 0) hvref_shadow = code;
                PGW_GRP_VREF_DQ: if (l == 0) vdq_shadow[dly_rank] = code;
                default: fail($sformatf("write of unexpected group %0d", dly_group));
              endcase
            end
          end
        end else if (dly_op == PGW_DLY_APPLY) begin
          dly_applies++;
          rdq_active = rdq_shadow;
          wdq_active = wdq_shadow;
          hvref_active = hvref_shadow;
          vdq_active = vdq_shadow;
        end else begin
          fail($sformatf("unexpected delay operation %0d", dly_op));
        end
      end
      dly_ready <= ($urandom_range(0, 3) != 0);
    end
  end

  // Model the devices and the PHY at the PHY-side outputs
  always @(posedge clk) begin
    if (!rst_n) begin
      phy_rddata_valid <= '0;
      phy_rddata <= '0;
      phy_rddata_dbi <= '0;
      rd_en_left = 0;
    end else begin
      int rank;
      logic [4:0] first_ca;
      logic [PGW_VCODE_W-1:0] operand;
      cyc <= cyc + 1;

      // Return read words T_RDLAT after their enables
      phy_rddata_valid <= '0;
      if (rd_return_due.size() > 0 && rd_return_due[0] == cyc + 1) begin
        logic [WORD_W-1:0] word;
        void'(rd_return_due.pop_front());
        word = rd_return.pop_front();
        phy_rddata_valid <= '1;
        for (int b = 0; b < PGW_BEATS; b++) begin
          phy_rddata[b*PGW_DQ_W+:PGW_DQ_W] <= word[b*PGW_LANES+:PGW_DQ_W];
          phy_rddata_dbi[b*PGW_BYTES+:PGW_BYTES] <= word[b*PGW_LANES+PGW_DQ_W+:PGW_BYTES];
        end
      end

      // Check the read enables of a burst
      if (rd_en_left > 0) begin
        if (phy_rddata_en != 4'b1111) fail("second read enable clock of a burst missing");
        rd_en_left = rd_en_left - 1;
      end else if (phy_rddata_en != 4'b0000 && !(phy_cs[0+:NUM_RANK] != '0)) begin
        fail("read enable without a burst");
      end

      // Check and take write data
      if (phy_wrdata_en != 4'b0000) begin
        if (wr_due.size() == 0 || (wr_due[0] != cyc && wr_due[0] + 1 != cyc)) begin
          fail("write data enable outside a burst's two data clocks");
        end else if (phy_wrdata_en != 4'b1111) begin
          fail("write data enable on some phases only");
        end else begin
          logic [WORD_W-1:0] word;
          for (int b = 0; b < PGW_BEATS; b++) begin
            word[b*PGW_LANES+:PGW_LANES] = {
              phy_wrdata_mask[b*PGW_BYTES+:PGW_BYTES], phy_wrdata[b*PGW_DQ_W+:PGW_DQ_W]
            };
          end
          if (wr_due[0] == cyc) begin
            wr_first.push_back(word);
          end else begin
            logic [BURST_W-1:0] burst;
            logic [PGW_LANES-1:0] pass;
            int wrank;
            wrank = wr_due_rank.pop_front();
            void'(wr_due.pop_front());
            burst = {word, wr_first.pop_front()};
            for (int l = 0; l < PGW_LANES; l++) begin
              pass[l] = lane_passes(wdq_active[wrank][l], wdq_lo[wrank][l], wdq_hi[wrank][l]) &&
                  (device_vdq[wrank] >= vdq_lo[wrank]) && (device_vdq[wrank] <= vdq_hi[wrank]);
            end
            count_burst(pass);
            device_fifo[wrank].push_back(spoil(burst, pass));
            if (device_fifo[wrank].size() > DEVICE_FIFO) fail("device write FIFO overflow");
          end
        end
      end else if (wr_due.size() > 0 && (wr_due[0] == cyc || wr_due[0] + 1 == cyc)) begin
        fail("write data missing in a burst's data clock");
      end

      // Decode the command of this clock
      rank = -1;
      for (int r = 0; r < NUM_RANK; r++) if (phy_cs[0*NUM_RANK+r]) rank = r;
      first_ca = phy_address[0+:5];
      operand = {phy_address[5], phy_address[PGW_CA_W+:PGW_CA_W]};
      if (rank >= 0 && first_ca == PGW_CA_MPC_A[4:0]) begin
        if (operand == PGW_VCODE_W'(entry(PGW_TBL_MPC_RD_DQCAL)) ||
            operand == PGW_VCODE_W'(entry(PGW_TBL_MPC_RD_FIFO))) begin
          logic [BURST_W-1:0] burst;
          mpc_rd_seen++;
          if (cyc - last_wr_cyc < longint'(timing(PGW_T_WR_GAP))) begin
            fail("read burst less than T_WR_GAP after a write-FIFO burst");
          end
          if (phy_rddata_en != 4'b1111) fail("read burst without its first read enable");
          rd_en_left = 1;
          if (operand == PGW_VCODE_W'(entry(PGW_TBL_MPC_RD_DQCAL))) begin
            logic [PGW_LANES-1:0] pass;
            for (int l = 0; l < PGW_LANES; l++) begin
              pass[l] = lane_passes(rdq_active[rank][l], rdq_lo[rank][l], rdq_hi[rank][l]) &&
                  (hvref_active >= hvref_lo) && (hvref_active <= hvref_hi);
            end
            count_burst(pass);
            burst = spoil(dqcal_burst(), pass);
          end else if (device_fifo[rank].size() == 0) begin
            fail("read FIFO burst with the device write FIFO empty");
            burst = '0;
          end else begin
            burst = device_fifo[rank].pop_front();
          end
          rd_return.push_back(burst[0+:WORD_W]);
          rd_return_due.push_back(cyc + timing(PGW_T_RDLAT));
          rd_return.push_back(burst[WORD_W+:WORD_W]);
          rd_return_due.push_back(cyc + 1 + timing(PGW_T_RDLAT));
        end else if (operand == PGW_VCODE_W'(entry(PGW_TBL_MPC_WR_FIFO))) begin
          int w;
          mpc_wr_seen++;
          last_wr_cyc = cyc;
          w = timing(PGW_T_WRLAT);
          if (w < 1) w = 1;
          wr_due.push_back(cyc + w);
          wr_due_rank.push_back(rank);
        end else begin
          fail($sformatf("MPC with unexpected operand 0x%02h", operand));
        end
      end else if (rank >= 0 && first_ca == PGW_CA_MRW1_A[4:0]) begin
        int ma;
        int op;
        ma = int'(phy_address[PGW_CA_W+:PGW_CA_W]);
        op = int'({phy_address[5], phy_address[2*PGW_CA_W+5], phy_address[3*PGW_CA_W+:PGW_CA_W]});
        mrw_seen++;
        last_mrw_cyc = cyc;
        if (ma != MR_VREF_DQ) fail($sformatf("MRW to MR%0d", ma));
        device_vdq[rank] = op & 8'h7F;
        if ((op & 8'h80) != (entry(PGW_TBL_FIELD_BASE_SP0 + PGW_F_VREF_DQ) & 8'h80) && !req_sp) begin
          fail("MRW of VREF(DQ) changed the bit outside the field");
        end
      end else if (rank >= 0) begin
        fail("unexpected command");
      end
    end
  end

  // Draw a new configuration and new eyes
  task automatic draw_setup();
    set_entry(PGW_TBL_TIMING_SP0 + PGW_T_MRR, $urandom_range(2, 4));
    set_entry(PGW_TBL_TIMING_SP0 + PGW_T_MRD, $urandom_range(1, 4));
    set_entry(PGW_TBL_TIMING_SP0 + PGW_T_MPC, $urandom_range(1, 4));
    set_entry(PGW_TBL_TIMING_SP0 + PGW_T_RDLAT, $urandom_range(3, 14));
    set_entry(PGW_TBL_TIMING_SP0 + PGW_T_WRLAT, $urandom_range(0, 6));
    set_entry(PGW_TBL_TIMING_SP0 + PGW_T_WR_GAP, $urandom_range(2, 18));
    set_entry(PGW_TBL_TIMING_SP0 + PGW_T_VREFCA_LONG, $urandom_range(0, 40));
    set_entry(PGW_TBL_WR_FIFO_BURSTS, $urandom_range(0, 7));
    set_entry(PGW_TBL_T_HVREF, $urandom_range(0, 20));
    csr_trials = PGW_CNT_W'($urandom_range(1, 15));
    csr_pat_mode = 2'($urandom_range(0, 3));
    csr_pat_seed = 23'($urandom);
    csr_rdq_cfg = $urandom;
    for (int r = 0; r < 2; r++) begin
      for (int l = 0; l < PGW_LANES; l++) begin
        rdq_lo[r][l] = $urandom_range(10, 60);
        rdq_hi[r][l] = rdq_lo[r][l] + $urandom_range(0, 50);
        wdq_lo[r][l] = $urandom_range(10, 60);
        wdq_hi[r][l] = wdq_lo[r][l] + $urandom_range(0, 50);
      end
      vdq_lo[r] = $urandom_range(10, 45);
      vdq_hi[r] = vdq_lo[r] + $urandom_range(10, 60);
    end
    hvref_lo = $urandom_range(10, 45);
    hvref_hi = hvref_lo + $urandom_range(10, 60);
  endtask

  // Run one probe and check its answer
  task automatic run_probe(input int index);
    int kind;
    int stop_after;
    int centred;
    int waited;
    int answers;
    int start_rd;
    int start_wr;
    int start_mrw;
    int start_writes;
    int start_applies;
    longint take_cyc;
    take_cyc = 0;
    kind = $urandom_range(0, 9);
    kind = (kind < 4) ? KIND_READ : (kind < 8) ? KIND_WRITE : (kind < 9) ? KIND_HVREF :
        KIND_VREF_DQ;
    stop_after = ($urandom_range(0, 9) == 0) ? $urandom_range(0, 80) : -1;
    req_kind = 2'(kind);
    req_rank = 1'($urandom_range(0, NUM_RANK - 1));
    req_sp = 1'b0;
    req_vcode = PGW_VCODE_W'($urandom_range(0, 90));
    req_mask = ($urandom_range(0, 2) == 0) ? PGW_LANES'($urandom) : '1;
    centred = ($urandom_range(0, 1) == 0);
    for (int l = 0; l < PGW_LANES; l++) begin
      int lo;
      int hi;
      lo = (kind == KIND_READ) ? rdq_lo[req_rank][l] : wdq_lo[req_rank][l];
      hi = (kind == KIND_READ) ? rdq_hi[req_rank][l] : wdq_hi[req_rank][l];
      req_codes[l*PGW_TAP_W+:PGW_TAP_W] = centred ? 7'($urandom_range(lo, hi)) :
          7'($urandom_range(0, 120));
    end
    for (int l = 0; l < PGW_LANES; l++) exp_count[l] = 0;
    exp_all = 0;
    exp_bursts = 0;
    exp_mask = req_mask;
    start_rd = mpc_rd_seen;
    start_wr = mpc_wr_seen;
    start_mrw = mrw_seen;
    start_writes = dly_writes;
    start_applies = dly_applies;

    // Offer the request until it is taken
    waited = 0;
    @(posedge clk);
    #0.1 req_valid = 1'b1;
    while (!req_ready && waited < PROBE_TIMEOUT) begin
      @(posedge clk);
      #0.1;
      waited++;
    end
    @(posedge clk);
    take_cyc = cyc;
    #0.1 req_valid = 1'b0;

    // Wait for the answer, or stop the probe
    answers = 0;
    waited = 0;
    do begin
      @(posedge clk);
      #0.1;
      waited++;
      if (rsp_valid_p) answers++;
      if (waited == stop_after && busy) begin
        req_stop = 1'b1;
        @(posedge clk);
        #0.1 req_stop = 1'b0;
        waited++;
        if (rsp_valid_p) answers++;
      end
    end while ((busy || rsp_valid_p) && waited < PROBE_TIMEOUT);
    if (busy) fail($sformatf("probe %0d still busy after %0d clocks", index, waited));
    if (stop_after >= 0 && answers > 1) fail($sformatf("stopped probe %0d answered twice", index));
    if (stop_after < 0 && answers != 1) begin
      fail($sformatf("probe %0d answered %0d times", index, answers));
    end
    for (int r = 0; r < NUM_RANK; r++) begin
      if (device_fifo[r].size() != 0) begin
        fail($sformatf("probe %0d left %0d bursts in the write FIFO of rank %0d", index,
                       device_fifo[r].size(), r));
        device_fifo[r].delete();
      end
    end
    if (answers == 0) begin
      $display("tb_dqt_probe: probe %0d kind %0d stopped after %0d clocks", index, kind, waited);
      return;
    end

    // Compare the answer with the counts of the models
    if (kind == KIND_READ || kind == KIND_WRITE) begin
      if (exp_bursts != int'(csr_trials)) begin
        fail($sformatf("probe %0d kind %0d sent %0d bursts, expected %0d (round entry %0d)", index,
                       kind, exp_bursts, csr_trials, entry(PGW_TBL_WR_FIFO_BURSTS)));
      end
      if (dly_writes != start_writes + 1) begin
        fail($sformatf("probe %0d made %0d code writes", index, dly_writes - start_writes));
      end
      for (int l = 0; l < PGW_LANES; l++) begin
        int want;
        want = req_mask[l] ? exp_count[l] : 0;
        if (int'(rsp_count[l*PGW_CNT_W+:PGW_CNT_W]) != want) begin
          fail($sformatf("probe %0d kind %0d lane %0d count %0d, expected %0d", index, kind, l,
                         rsp_count[l*PGW_CNT_W+:PGW_CNT_W], want));
        end
      end
      if (exp_all == int'(csr_trials)) probes_all_pass++;
      else if (exp_all > 0) probes_part_pass++;
      if (int'(rsp_all) != exp_all) begin
        fail($sformatf("probe %0d kind %0d composite %0d, expected %0d", index, kind, rsp_all,
                       exp_all));
      end
    end else begin
      if (rsp_count != '0 || rsp_all != '0) fail($sformatf("VREF probe %0d with counts", index));
      if (mpc_rd_seen != start_rd || mpc_wr_seen != start_wr) begin
        fail($sformatf("VREF probe %0d sent bursts", index));
      end
      if (kind == KIND_HVREF) begin
        if (hvref_active != int'(req_vcode)) fail($sformatf("host VREF %0d not applied", index));
        if (waited < entry(PGW_TBL_T_HVREF)) fail("host VREF probe answered before T_HVREF");
      end else begin
        if (mrw_seen != start_mrw + 1) fail($sformatf("VREF(DQ) probe %0d sent no MRW", index));
        if (device_vdq[req_rank] != int'(req_vcode)) fail("VREF(DQ) field not written");
        if (vdq_active[req_rank] != int'(req_vcode)) fail("VREF(DQ) mirror not applied");
        if (cyc - last_mrw_cyc < longint'(timing(PGW_T_VREFCA_LONG))) begin
          fail("VREF(DQ) probe answered before T_VREFCA_LONG");
        end
      end
    end
    if (dly_applies != start_applies + 1) fail($sformatf("probe %0d applied %0d times", index,
                                                         dly_applies - start_applies));
  endtask

  // Print every handshake on request
  bit trace;
  initial trace = $test$plusargs("trace");

  always @(posedge clk) begin
    if (trace && rst_n) begin
      $display("trace %0d: st %0d busy %b req %b/%b stop %b cmd %b/%b op %0d rsp %b dly %b/%b op %0d rsp %b pstart %b gen %b/%b trial %b res %b cnt %0d all %0d",
               cyc, dut.state_q, busy, req_valid, req_ready, req_stop, cmd_valid, cmd_ready,
               cmd_op, eng_rsp_valid, dly_valid, dly_ready, dly_op, dly_rsp, pat_start, gen_valid,
               gen_ready, trial_valid, res_valid, res_count[3:0], res_all_count);
    end
  end

  // Clock
  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  initial begin
    int seed;
    int probes;
    errors = 0;
    cyc = 0;
    mrw_seen = 0;
    last_wr_cyc = -1000;
    mpc_rd_seen = 0;
    mpc_wr_seen = 0;
    probes_all_pass = 0;
    probes_part_pass = 0;
    dly_writes = 0;
    dly_applies = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("probes=%d", probes)) probes = DEFAULT_PROBES;
    void'($urandom(seed));
    $display("tb_dqt_probe: seed %0d, %0d probes", seed, probes);
    table_bus = '0;
    set_entry(PGW_TBL_FIELD + PGW_F_VREF_DQ, 32'h00600e);
    set_entry(PGW_TBL_FIELD_BASE_SP0 + PGW_F_VREF_DQ, $urandom_range(0, 255));
    set_entry(PGW_TBL_MPC_RD_FIFO, 7'h41);
    set_entry(PGW_TBL_MPC_WR_FIFO, 7'h47);
    set_entry(PGW_TBL_MPC_RD_DQCAL, 7'h43);
    for (int r = 0; r < 2; r++) begin
      for (int l = 0; l < PGW_LANES; l++) begin
        rdq_shadow[r][l] = 64;
        wdq_shadow[r][l] = 64;
      end
      vdq_shadow[r] = 50;
      device_vdq[r] = 50;
    end
    hvref_shadow = 50;
    rdq_active = rdq_shadow;
    wdq_active = wdq_shadow;
    vdq_active = vdq_shadow;
    hvref_active = 50;
    draw_setup();
    req_valid = 1'b0;
    req_stop = 1'b0;
    req_kind = 2'd0;
    req_rank = 1'b0;
    req_sp = 1'b0;
    req_vcode = '0;
    req_mask = '0;
    req_codes = '0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #0.1 rst_n = 1'b1;
    repeat (2) @(posedge clk);
    for (int i = 0; i < probes; i++) begin
      if (i % 25 == 0) begin
        draw_setup();
        $display("tb_dqt_probe: probe %0d, %0d errors so far", i, errors);
      end
      run_probe(i);
    end
    $display("tb_dqt_probe: %0d probes, %0d read bursts, %0d write bursts, %0d MRW", probes,
             mpc_rd_seen, mpc_wr_seen, mrw_seen);
    $display("tb_dqt_probe: composite passed every trial in %0d probes and some in %0d",
             probes_all_pass, probes_part_pass);
    if (probes_all_pass == 0 || probes_part_pass == 0) begin
      fail("the run never reached both a full and a partial composite count");
    end
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("tb_dqt_probe: %0d errors", errors);
      $display("TEST FAILED");
      $fatal(1);
    end
  end

endmodule
