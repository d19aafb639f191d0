// Registers, table and results store checks

module pgw_csr_chk #(
    parameter int NUM_CH   = 4,
    parameter int NUM_RANK = 2
) (
    clk,
    rst_n,
    paddr,
    psel,
    penable,
    pwrite,
    pwdata,
    pstrb,
    prdata,
    pready,
    pslverr,
    irq,
    csr_table_valid,
    csr_table,
    csr_config,
    csr_cold_start,
    csr_retrain,
    csr_abort,
    ch_busy,
    ch_init_accept,
    ch_evt_done,
    ch_evt_fail,
    ch_evt_retrain,
    ch_evt_proto,
    ch_res_valid,
    csr_res_ready,
    ch_res_we,
    ch_res_addr,
    ch_res_wdata,
    csr_res_rvalid,
    apb_res_req,
    apb_res_grant,
    irq_status,
    irq_mask,
    eye_done,
    eye_res_row,
    eye_res_col,
    eye_res_max,
    eye_res_no_eye
);

  `include "pgw_defs.vh"
  `include "pgw_table.vh"
  `include "pgw_regs.vh"
  `include "pgw_eye.vh"

  localparam int TRIAL_W = 2 * PGW_CNT_W + 4 + 3 + 8;
  localparam int CBT_W = 2 * PGW_VROW_W + PGW_TAP_W + PGW_CC_CS_PATTERN_W;
  localparam int EYE_W = 2 * PGW_EYE_TAPS_W + PGW_EYE_VMARGIN_W + PGW_EYE_RMARGIN_W + PGW_EYE_CELL_W;
  localparam int MAPS_W = 3 * (2 * PGW_VCODE_W + 2);
  localparam int WDOG_W = PGW_NUM_WDOG * PGW_TIME_W;
  localparam int CONFIG_W = PGW_NUM_STEPS + 4 + WDOG_W + TRIAL_W + 2 + 23 + CBT_W + MAPS_W +
      PGW_TAP_W + 8 + 4 + EYE_W;
  localparam logic [15:0] WDOG_END = PGW_REG_WDOG_BASE + 16'(4 * PGW_NUM_WDOG);
  localparam logic [2:0] CH_LIMIT = 3'(NUM_CH);
  localparam int NUM_REQ = NUM_CH + 1;
  localparam int READ_LATENCY_MAX = 8;
  localparam int CLEAR_CLOCKS = 256;
  localparam int REQ_WAIT_MAX = CLEAR_CLOCKS + 4 * NUM_REQ + 8;

  input logic clk;
  input logic rst_n;
  input logic [15:0] paddr;
  input logic psel;
  input logic penable;
  input logic pwrite;
  input logic [31:0] pwdata;
  input logic [3:0] pstrb;
  input logic [31:0] prdata;
  input logic pready;
  input logic pslverr;
  input logic irq;
  input logic csr_table_valid;
  input logic [PGW_TBL_BUS_W-1:0] csr_table;
  input logic [CONFIG_W-1:0] csr_config;
  input logic [NUM_CH-1:0] csr_cold_start;
  input logic [NUM_CH-1:0] csr_retrain;
  input logic [NUM_CH-1:0] csr_abort;
  input logic [NUM_CH-1:0] ch_busy;
  input logic [NUM_CH-1:0] ch_init_accept;
  input logic [NUM_CH-1:0] ch_evt_done;
  input logic [NUM_CH-1:0] ch_evt_fail;
  input logic [NUM_CH-1:0] ch_evt_retrain;
  input logic [NUM_CH-1:0] ch_evt_proto;
  input logic [NUM_CH-1:0] ch_res_valid;
  input logic [NUM_CH-1:0] csr_res_ready;
  input logic [NUM_CH-1:0] ch_res_we;
  input logic [NUM_CH*8-1:0] ch_res_addr;
  input logic [NUM_CH*16-1:0] ch_res_wdata;
  input logic [NUM_CH-1:0] csr_res_rvalid;
  input logic apb_res_req;
  input logic apb_res_grant;
  input logic [31:0] irq_status;
  input logic [31:0] irq_mask;
  input logic [NUM_CH-1:0] eye_done;
  input logic [5:0] eye_res_row;
  input logic [6:0] eye_res_col;
  input logic [3:0] eye_res_max;
  input logic eye_res_no_eye;

  // Transfer classes
  wire [15:0] word_addr = {paddr[15:2], 2'b00};
  wire in_results = paddr[15:12] == PGW_REG_RESULTS_BASE[15:12];
  wire in_map = paddr[15:12] == PGW_REG_EYE_MAP_BASE[15:12];
  wire in_rows = paddr[15:10] == PGW_REG_EYE_ROWS_BASE[15:10];
  wire in_window = in_results || in_map || in_rows;
  wire setup = psel && !penable;
  wire access = psel && penable;
  wire write_done = pready && pwrite && !pslverr;
  wire ctrl_write = write_done && word_addr == PGW_REG_CTRL;
  wire abort_write = write_done && word_addr == PGW_REG_ABORT;
  wire [NUM_REQ-1:0] req_all = {apb_res_req, ch_res_valid};
  wire [NUM_REQ-1:0] grant_all = {apb_res_grant, csr_res_ready};

  // Defined interrupt bits
  logic [31:0] irq_bits;
  always_comb begin
    irq_bits = '0;
    for (int c = 0; c < NUM_CH; c++) begin
      irq_bits[PGW_IRQ_DONE_LSB+c] = 1'b1;
      irq_bits[PGW_IRQ_FAIL_LSB+c] = 1'b1;
      irq_bits[PGW_IRQ_RETRAIN_LSB+c] = 1'b1;
      irq_bits[PGW_IRQ_PROTO_LSB+c] = 1'b1;
    end
  end

  // Reset holds the bus and the interrupt low. Start checking one edge into the reset, because
  // a reset that is low from time zero gives the flops no edge until the first clock.
  logic reset_held = 1'b0;
  always_ff @(posedge clk) reset_held <= !rst_n;

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n && reset_held |-> !pready && !irq && csr_abort == '0);

  // Master side of APB
  a_apb_enable_with_select :
  assert property (@(posedge clk) disable iff (!rst_n) penable |-> psel);
  a_apb_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n) setup |=> access);
  a_apb_setup_stable :
  assert property (@(posedge clk) disable iff (!rst_n) setup |=> $stable(
      {paddr, pwrite, pwdata, pstrb}
  ));
  a_apb_wait_held :
  assert property (@(posedge clk) disable iff (!rst_n) access && !pready |=> access && $stable(
      {paddr, pwrite, pwdata, pstrb}
  ));
  a_apb_access_after_setup :
  assert property (@(posedge clk) disable iff (!rst_n) access |-> $past(
      setup
  ) || $past(
      access && !pready
  ));

  // Slave side of APB
  a_ready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> access);
  a_error_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> pready);
  a_write_no_wait :
  assert property (@(posedge clk) disable iff (!rst_n) setup && pwrite |=> pready);
  a_register_read_one_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      setup && !pwrite && !in_window |=> !pready ##1 pready);
  a_rows_read_two_waits :
  assert property (@(posedge clk) disable iff (!rst_n)
      setup && !pwrite && in_rows |=> !pready ##1 !pready ##1 pready);
  a_map_read_three_waits :
  assert property (@(posedge clk) disable iff (!rst_n)
      setup && !pwrite && in_map |=> !pready ##1 !pready ##1 !pready);
  a_results_read_two_waits :
  assert property (@(posedge clk) disable iff (!rst_n)
      setup && !pwrite && in_results |=> !pready ##1 !pready);
  a_read_data_registered :
  assert property (@(posedge clk) disable iff (!rst_n) !$stable(prdata) |-> $past(psel && !pwrite));

  // Results reads end within the store's bound
  int unsigned apb_wait;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) apb_wait <= 0;
    else if (access && !pready) apb_wait <= apb_wait + 1;
    else apb_wait <= 0;
  end
  a_apb_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n) apb_wait <= REQ_WAIT_MAX);

  // Table and configuration hold while a channel is busy
  a_table_stable_busy :
  assert property (@(posedge clk) disable iff (!rst_n) |ch_busy |=> $stable(csr_table));
  a_config_stable_busy :
  assert property (@(posedge clk) disable iff (!rst_n) |ch_busy |=> $stable(
      csr_config
  ) && $stable(
      csr_table_valid
  ));

  // Only an accepted write changes the table or configuration
  a_change_needs_write :
  assert property (@(posedge clk) disable iff (!rst_n) !$stable(
      csr_table
  ) || !$stable(
      csr_config
  ) || !$stable(
      csr_table_valid
  ) |-> $past(
      write_done
  ));
  a_refused_write_silent :
  assert property (@(posedge clk) disable iff (!rst_n) pready && pwrite && pslverr |=> $stable(
      csr_table
  ) && $stable(
      csr_config
  ) && $stable(
      csr_table_valid
  ) && $stable(
      irq_mask
  ) && csr_abort == '0);

  // Refusals that the address and data alone decide
  wire guarded = word_addr == PGW_REG_CTRL ||
      (word_addr >= PGW_REG_STEP_EN && word_addr <= PGW_REG_EYE_CFG) ||
      (word_addr >= PGW_REG_WDOG_BASE && word_addr < WDOG_END) ||
      (word_addr >= PGW_REG_TRK_CTRL && word_addr <= PGW_REG_TRK_GAIN) ||
      word_addr == PGW_REG_TRK_MR4 ||
      (paddr[15:12] == PGW_REG_TABLE_BASE[15:12]);
  wire [1:0] results_channel = paddr[11:10];
  wire results_rank = paddr[9];
  wire results_missing = {1'b0, results_channel} >= CH_LIMIT;
  wire rows_missing = {1'b0, paddr[9:8]} >= CH_LIMIT;
  wire cbt_rows_bad = word_addr == PGW_REG_CBT_CFG &&
      pwdata[PGW_CC_ROW_FIRST_LSB+:PGW_VROW_W] > pwdata[PGW_CC_ROW_LAST_LSB+:PGW_VROW_W];
  wire trials_bad = word_addr == PGW_REG_TRIAL_CFG &&
      (pwdata[PGW_TC_TRIALS_LSB+:4] == 4'd0 ||
       pwdata[PGW_TC_THRESH_LSB+:4] > pwdata[PGW_TC_TRIALS_LSB+:4]);

  a_refuse_strobe :
  assert property (@(posedge clk) disable iff (!rst_n)
      pready && pwrite && pstrb != 4'hF |-> pslverr);
  a_refuse_results_write :
  assert property (@(posedge clk) disable iff (!rst_n) pready && pwrite && in_results |-> pslverr);
  a_refuse_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      pready && pwrite && guarded && |ch_busy |-> pslverr);
  a_take_backoff :
  assert property (@(posedge clk) disable iff (!rst_n)
      pready && pwrite && word_addr == PGW_REG_UPD_CFG && pstrb == 4'hF |-> !pslverr);
  a_refuse_trials :
  assert property (@(posedge clk) disable iff (!rst_n) pready && pwrite && trials_bad |-> pslverr);
  a_refuse_window_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      pready && pwrite && (in_map || in_rows) |-> pslverr);
  a_refuse_cbt_rows :
  assert property (@(posedge clk) disable iff (!rst_n) pready && pwrite && cbt_rows_bad |-> pslverr);
  a_refuse_rows_unit :
  assert property (@(posedge clk) disable iff (!rst_n) pready && in_rows && rows_missing |-> pslverr);
  a_map_read_accepted :
  assert property (@(posedge clk) disable iff (!rst_n) pready && !pwrite && in_map |-> !pslverr);

  // CH_EYE reads the last done pulse of its channel
  logic [31:0] ch_eye_model_q[NUM_CH];
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < NUM_CH; c++) ch_eye_model_q[c] <= '0;
    end else begin
      for (int c = 0; c < NUM_CH; c++) begin
        if (eye_done[c]) begin
          ch_eye_model_q[c] <= (32'(eye_res_row) << PGW_CE_ROW_LSB) |
              (32'(eye_res_col) << PGW_CE_COL_LSB) | (32'(eye_res_max) << PGW_CE_MAX_LSB) |
              (32'(eye_res_no_eye) << PGW_CE_NO_EYE) | (32'd1 << PGW_CE_VALID);
        end
      end
    end
  end

  wire [15:0] ch_block_ofs = word_addr - PGW_REG_CH_BASE;
  wire ch_eye_read = pready && !pwrite && !pslverr && word_addr >= PGW_REG_CH_BASE &&
      word_addr < PGW_REG_CH_BASE + 16'(NUM_CH) * PGW_REG_CH_STRIDE &&
      ch_block_ofs[4:0] == PGW_REG_CH_EYE[4:0];
  // The read data left the register one clock before pready
  logic [31:0] ch_eye_model_sel;
  always_comb begin
    ch_eye_model_sel = '0;
    for (int c = 0; c < NUM_CH; c++) begin
      if (int'(ch_block_ofs[7:5]) == c) ch_eye_model_sel = ch_eye_model_q[c];
    end
  end
  a_ch_eye_value :
  assert property (@(posedge clk) disable iff (!rst_n) ch_eye_read |-> prdata == $past(
      ch_eye_model_sel
  ));

  a_refuse_results_unit :
  assert property (@(posedge clk) disable iff (!rst_n)
      pready && in_results && (results_missing || (NUM_RANK == 1 && results_rank)) |-> pslverr);

  // Abort pulses follow ABORT writes bit for bit
  a_abort_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) csr_abort == ($past(
      abort_write
  ) ? $past(
      pwdata[NUM_CH-1:0]
  ) : '0));

  // Interrupt
  a_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(irq_status & irq_mask));
  a_irq_reserved_zero :
  assert property (@(posedge clk) disable iff (!rst_n) ((irq_status | irq_mask) & ~irq_bits) == '0);

  generate
    for (genvar c = 0; c < NUM_CH; c++) begin : g_chan
      // Events set their status bit even against a clear
      a_irq_done_set :
      assert property (@(posedge clk) disable iff (!rst_n)
          ch_evt_done[c] |=> irq_status[PGW_IRQ_DONE_LSB+c]);
      a_irq_fail_set :
      assert property (@(posedge clk) disable iff (!rst_n)
          ch_evt_fail[c] |=> irq_status[PGW_IRQ_FAIL_LSB+c]);
      a_irq_retrain_set :
      assert property (@(posedge clk) disable iff (!rst_n)
          ch_evt_retrain[c] |=> irq_status[PGW_IRQ_RETRAIN_LSB+c]);
      a_irq_proto_set :
      assert property (@(posedge clk) disable iff (!rst_n)
          ch_evt_proto[c] |=> irq_status[PGW_IRQ_PROTO_LSB+c]);

      // Start marks appear on CTRL writes and leave on acceptance
      a_cold_mark_set :
      assert property (@(posedge clk) disable iff (!rst_n)
          ctrl_write && pwdata[PGW_CTRL_COLD_START] |=> csr_cold_start[c]);
      a_cold_mark_rise :
      assert property (@(posedge clk) disable iff (!rst_n) $rose(
          csr_cold_start[c]
      ) |-> $past(
          ctrl_write && pwdata[PGW_CTRL_COLD_START]
      ));
      a_cold_mark_taken :
      assert property (@(posedge clk) disable iff (!rst_n)
          ch_init_accept[c] && !(ctrl_write && pwdata[PGW_CTRL_COLD_START]) |=>
          !csr_cold_start[c]);
      a_retrain_mark_set :
      assert property (@(posedge clk) disable iff (!rst_n)
          ctrl_write && pwdata[PGW_CTRL_RETRAIN] |=> csr_retrain[c]);
      a_retrain_mark_rise :
      assert property (@(posedge clk) disable iff (!rst_n) $rose(
          csr_retrain[c]
      ) |-> $past(
          ctrl_write && pwdata[PGW_CTRL_RETRAIN]
      ));
      a_retrain_mark_taken :
      assert property (@(posedge clk) disable iff (!rst_n)
          ch_init_accept[c] && !(ctrl_write && pwdata[PGW_CTRL_RETRAIN]) |=> !csr_retrain[c]);

      // Channel request held until taken, with a stable payload
      a_res_ready_needs_valid :
      assert property (@(posedge clk) disable iff (!rst_n) csr_res_ready[c] |-> ch_res_valid[c]);
      a_res_valid_held :
      assert property (@(posedge clk) disable iff (!rst_n)
          ch_res_valid[c] && !csr_res_ready[c] |=> ch_res_valid[c] &&
          $stable(
          {ch_res_we[c], ch_res_addr[c*8+:8], ch_res_wdata[c*16+:16]}
      ));
    end
  endgenerate

  // One grant at a time, only to a requester
  a_res_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant_all));
  a_res_grant_needs_req :
  assert property (@(posedge clk) disable iff (!rst_n) (grant_all & ~req_all) == '0);
  a_res_one_answer :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(csr_res_rvalid));

  // Round robin: no requester passes a waiting one twice
  logic [NUM_REQ-1:0] passed_q[NUM_REQ];
  int unsigned req_wait_q[NUM_REQ];
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int w = 0; w < NUM_REQ; w++) begin
        passed_q[w]   <= '0;
        req_wait_q[w] <= 0;
      end
    end else begin
      for (int w = 0; w < NUM_REQ; w++) begin
        if (!req_all[w] || grant_all[w]) begin
          passed_q[w]   <= '0;
          req_wait_q[w] <= 0;
        end else begin
          passed_q[w]   <= passed_q[w] | grant_all;
          req_wait_q[w] <= req_wait_q[w] + 1;
        end
      end
    end
  end

  generate
    for (genvar w = 0; w < NUM_REQ; w++) begin : g_fair
      a_res_round_robin :
      assert property (@(posedge clk) disable iff (!rst_n)
          req_all[w] && !grant_all[w] |-> (grant_all & passed_q[w]) == '0);
      a_res_wait_bound :
      assert property (@(posedge clk) disable iff (!rst_n) req_wait_q[w] <= REQ_WAIT_MAX);
    end
  endgenerate

  // Every accepted channel read is answered exactly once
  int unsigned pending_q[NUM_CH];
  int unsigned pending_age_q[NUM_CH];
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < NUM_CH; c++) begin
        pending_q[c] <= 0;
        pending_age_q[c] <= 0;
      end
    end else begin
      for (int c = 0; c < NUM_CH; c++) begin
        pending_q[c] <= pending_q[c] + (csr_res_ready[c] && !ch_res_we[c]) - csr_res_rvalid[c];
        pending_age_q[c] <= (pending_q[c] != 0 && !csr_res_rvalid[c]) ? pending_age_q[c] + 1 : 0;
      end
    end
  end

  generate
    for (genvar c = 0; c < NUM_CH; c++) begin : g_answer
      a_res_answer_expected :
      assert property (@(posedge clk) disable iff (!rst_n) csr_res_rvalid[c] |-> pending_q[c] != 0);
      a_res_answer_in_time :
      assert property (@(posedge clk) disable iff (!rst_n) pending_age_q[c] <= READ_LATENCY_MAX);
      a_res_one_pending :
      assert property (@(posedge clk) disable iff (!rst_n) pending_q[c] <= 1);
    end
  endgenerate

endmodule

bind pgw_csr pgw_csr_chk #(
    .NUM_CH  (NUM_CH),
    .NUM_RANK(NUM_RANK)
) u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .paddr(paddr),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .pwdata(pwdata),
    .pstrb(pstrb),
    .prdata(prdata),
    .pready(pready),
    .pslverr(pslverr),
    .irq(irq),
    .csr_table_valid(csr_table_valid),
    .csr_table(csr_table),
    .csr_config({
      csr_step_en,
      csr_retry,
      csr_wdog,
      csr_trials,
      csr_thresh,
      csr_coarse,
      csr_hyst,
      csr_bound,
      csr_pat_mode,
      csr_pat_seed,
      csr_cbt_row_first,
      csr_cbt_row_last,
      csr_cbt_seed,
      csr_cbt_cs_pattern,
      csr_vref_ca_start,
      csr_vref_ca_step,
      csr_vref_dq_start,
      csr_vref_dq_step,
      csr_hvref_start,
      csr_hvref_step,
      csr_vref_ca_boot,
      csr_vref_dq_boot,
      csr_hvref_boot,
      csr_default_code,
      csr_blackout_limit,
      csr_step_limit,
      csr_eye_row_coef,
      csr_eye_col_coef,
      csr_eye_value_margin,
      csr_eye_run_margin,
      csr_eye_min
    }),
    .csr_cold_start(csr_cold_start),
    .csr_retrain(csr_retrain),
    .csr_abort(csr_abort),
    .ch_busy(ch_busy),
    .ch_init_accept(ch_init_accept),
    .ch_evt_done(ch_evt_done),
    .ch_evt_fail(ch_evt_fail),
    .ch_evt_retrain(ch_evt_retrain),
    .ch_evt_proto(ch_evt_proto),
    .ch_res_valid(ch_res_valid),
    .csr_res_ready(csr_res_ready),
    .ch_res_we(ch_res_we),
    .ch_res_addr(ch_res_addr),
    .ch_res_wdata(ch_res_wdata),
    .csr_res_rvalid(csr_res_rvalid),
    .apb_res_req(apb_res_req_q),
    .apb_res_grant(res_apb_grant),
    .irq_status(irq_status),
    .irq_mask(irq_mask),
    .eye_done(eye_done),
    .eye_res_row(eye_res_row),
    .eye_res_col(eye_res_col),
    .eye_res_max(eye_res_max),
    .eye_res_no_eye(eye_res_no_eye)
);
