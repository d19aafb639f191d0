// APB port proof wrapper

module pgw_csr_fv (
    clk,
    rst_n,
    paddr,
    psel,
    penable,
    pwrite,
    pwdata,
    pstrb,
    pprot,
    ch_own,
    ch_busy,
    ch_step,
    ch_done,
    ch_failed,
    ch_aborted,
    ch_retries,
    ch_err,
    ch_fail_step,
    ch_trained,
    ch_sp,
    ch_step_status,
    ch_time,
    ch_blk_max,
    ch_blk_over,
    ch_blk_count,
    ch_edge,
    ch_evt_done,
    ch_evt_fail,
    ch_evt_retrain,
    ch_evt_proto,
    ch_init_accept,
    ch_res_valid,
    ch_res_we,
    ch_res_addr,
    ch_res_wdata,
    eye_done,
    eye_res_row,
    eye_res_col,
    eye_res_max,
    eye_res_no_eye,
    eye_map_ack,
    eye_map_rdata,
    eye_rs_rdata,
    ch_upd_stat,
    ch_trk_stat,
    clk_status,
    clk_count
);

  parameter integer NUM_CH = 2;
  parameter integer NUM_RANK = 1;

  `include "pgw_defs.vh"
  `include "pgw_regs.vh"
  `include "pgw_table.vh"
  `include "pgw_eye.vh"

  input wire clk;
  input wire rst_n;
  input wire [PGW_APB_ADDR_W-1:0] paddr;
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [PGW_APB_DATA_W-1:0] pwdata;
  input wire [3:0] pstrb;
  input wire [2:0] pprot;
  input wire [NUM_CH*2-1:0] ch_own;
  input wire [NUM_CH-1:0] ch_busy;
  input wire [NUM_CH*PGW_STEP_W-1:0] ch_step;
  input wire [NUM_CH-1:0] ch_done;
  input wire [NUM_CH-1:0] ch_failed;
  input wire [NUM_CH-1:0] ch_aborted;
  input wire [NUM_CH*4-1:0] ch_retries;
  input wire [NUM_CH*PGW_ERR_W-1:0] ch_err;
  input wire [NUM_CH*PGW_STEP_W-1:0] ch_fail_step;
  input wire [NUM_CH*2-1:0] ch_trained;
  input wire [NUM_CH-1:0] ch_sp;
  input wire [NUM_CH*2*PGW_NUM_STEPS-1:0] ch_step_status;
  input wire [NUM_CH*32-1:0] ch_time;
  input wire [NUM_CH*8-1:0] ch_blk_max;
  input wire [NUM_CH-1:0] ch_blk_over;
  input wire [NUM_CH*16-1:0] ch_blk_count;
  input wire [NUM_CH*32-1:0] ch_edge;
  input wire [NUM_CH-1:0] ch_evt_done;
  input wire [NUM_CH-1:0] ch_evt_fail;
  input wire [NUM_CH-1:0] ch_evt_retrain;
  input wire [NUM_CH-1:0] ch_evt_proto;
  input wire [NUM_CH-1:0] ch_init_accept;
  input wire [NUM_CH-1:0] ch_res_valid;
  input wire [NUM_CH-1:0] ch_res_we;
  input wire [NUM_CH*8-1:0] ch_res_addr;
  input wire [NUM_CH*16-1:0] ch_res_wdata;
  input wire [NUM_CH-1:0] eye_done;
  input wire [PGW_EYE_ROW_W-1:0] eye_res_row;
  input wire [PGW_EYE_COL_W-1:0] eye_res_col;
  input wire [PGW_EYE_CELL_W-1:0] eye_res_max;
  input wire eye_res_no_eye;
  input wire eye_map_ack;
  input wire [PGW_APB_DATA_W-1:0] eye_map_rdata;
  input wire [PGW_EYE_ENTRY_W-1:0] eye_rs_rdata;
  input wire [NUM_CH*32-1:0] ch_upd_stat;
  input wire [NUM_CH*32-1:0] ch_trk_stat;
  input wire [31:0] clk_status;
  input wire [31:0] clk_count;

  wire [PGW_APB_DATA_W-1:0] prdata;
  wire pready;
  wire pslverr;
  wire irq;
  wire csr_table_valid;
  wire [PGW_TBL_BUS_W-1:0] csr_table;
  wire [PGW_NUM_STEPS-1:0] csr_step_en;
  wire [3:0] csr_retry;
  wire [PGW_NUM_WDOG*PGW_TIME_W-1:0] csr_wdog;
  wire [NUM_CH-1:0] csr_cold_start;
  wire [NUM_CH-1:0] csr_retrain;
  wire [NUM_CH-1:0] csr_abort;
  wire [PGW_CNT_W-1:0] csr_trials;
  wire [PGW_CNT_W-1:0] csr_thresh;
  wire [3:0] csr_coarse;
  wire [2:0] csr_hyst;
  wire [7:0] csr_bound;
  wire [1:0] csr_pat_mode;
  wire [22:0] csr_pat_seed;
  wire [PGW_VROW_W-1:0] csr_cbt_row_first;
  wire [PGW_VROW_W-1:0] csr_cbt_row_last;
  wire [PGW_TAP_W-1:0] csr_cbt_seed;
  wire [PGW_CC_CS_PATTERN_W-1:0] csr_cbt_cs_pattern;
  wire [PGW_EYE_TAPS_W-1:0] csr_eye_row_coef;
  wire [PGW_EYE_TAPS_W-1:0] csr_eye_col_coef;
  wire [PGW_EYE_VMARGIN_W-1:0] csr_eye_value_margin;
  wire [PGW_EYE_RMARGIN_W-1:0] csr_eye_run_margin;
  wire [PGW_EYE_CELL_W-1:0] csr_eye_min;
  wire [PGW_VCODE_W-1:0] csr_vref_ca_start;
  wire [1:0] csr_vref_ca_step;
  wire [PGW_VCODE_W-1:0] csr_vref_dq_start;
  wire [1:0] csr_vref_dq_step;
  wire [PGW_VCODE_W-1:0] csr_hvref_start;
  wire [1:0] csr_hvref_step;
  wire [PGW_APB_DATA_W-1:0] csr_rdq_cfg;
  wire [PGW_VC_W-1:0] csr_rvref_cfg;
  wire [PGW_VC_W-1:0] csr_wvref_cfg;
  wire [PGW_TAP_W-1:0] csr_default_code;
  wire [7:0] csr_blackout_limit;
  wire [3:0] csr_step_limit;
  wire [NUM_CH-1:0] csr_res_ready;
  wire [NUM_CH-1:0] csr_res_rvalid;
  wire [15:0] csr_res_rdata;
  wire csr_eye_map_req;
  wire [PGW_EYE_MAP_IDX_W-1:0] csr_eye_map_addr;
  wire [PGW_EYE_RS_IDX_W-1:0] csr_eye_rs_addr;
  wire [15:0] csr_backoff;
  wire csr_trk_en;
  wire [1:0] csr_trk_bursts;
  wire [7:0] csr_trk_bound;
  wire [7:0] csr_trk_dist;
  wire [31:0] csr_trk_period;
  wire [15:0] csr_trk_gain;
  wire [7:0] csr_trk_mr4_low;
  wire [7:0] csr_trk_mr4_high;

  pgw_csr #(
      .NUM_CH  (NUM_CH),
      .NUM_RANK(NUM_RANK)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .paddr(paddr),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .irq(irq),
      .csr_table_valid(csr_table_valid),
      .csr_table(csr_table),
      .csr_step_en(csr_step_en),
      .csr_retry(csr_retry),
      .csr_wdog(csr_wdog),
      .csr_cold_start(csr_cold_start),
      .csr_retrain(csr_retrain),
      .csr_abort(csr_abort),
      .csr_trials(csr_trials),
      .csr_thresh(csr_thresh),
      .csr_coarse(csr_coarse),
      .csr_hyst(csr_hyst),
      .csr_bound(csr_bound),
      .csr_pat_mode(csr_pat_mode),
      .csr_pat_seed(csr_pat_seed),
      .csr_cbt_row_first(csr_cbt_row_first),
      .csr_cbt_row_last(csr_cbt_row_last),
      .csr_cbt_seed(csr_cbt_seed),
      .csr_cbt_cs_pattern(csr_cbt_cs_pattern),
      .csr_eye_row_coef(csr_eye_row_coef),
      .csr_eye_col_coef(csr_eye_col_coef),
      .csr_eye_value_margin(csr_eye_value_margin),
      .csr_eye_run_margin(csr_eye_run_margin),
      .csr_eye_min(csr_eye_min),
      .csr_vref_ca_start(csr_vref_ca_start),
      .csr_vref_ca_step(csr_vref_ca_step),
      .csr_vref_dq_start(csr_vref_dq_start),
      .csr_vref_dq_step(csr_vref_dq_step),
      .csr_hvref_start(csr_hvref_start),
      .csr_hvref_step(csr_hvref_step),
      .csr_rdq_cfg(csr_rdq_cfg),
      .csr_rvref_cfg(csr_rvref_cfg),
      .csr_wvref_cfg(csr_wvref_cfg),
      .csr_default_code(csr_default_code),
      .csr_blackout_limit(csr_blackout_limit),
      .csr_step_limit(csr_step_limit),
      .ch_own(ch_own),
      .ch_busy(ch_busy),
      .ch_step(ch_step),
      .ch_done(ch_done),
      .ch_failed(ch_failed),
      .ch_aborted(ch_aborted),
      .ch_retries(ch_retries),
      .ch_err(ch_err),
      .ch_fail_step(ch_fail_step),
      .ch_trained(ch_trained),
      .ch_sp(ch_sp),
      .ch_step_status(ch_step_status),
      .ch_time(ch_time),
      .ch_blk_max(ch_blk_max),
      .ch_blk_over(ch_blk_over),
      .ch_blk_count(ch_blk_count),
      .ch_edge(ch_edge),
      .ch_evt_done(ch_evt_done),
      .ch_evt_fail(ch_evt_fail),
      .ch_evt_retrain(ch_evt_retrain),
      .ch_evt_proto(ch_evt_proto),
      .ch_init_accept(ch_init_accept),
      .ch_res_valid(ch_res_valid),
      .csr_res_ready(csr_res_ready),
      .ch_res_we(ch_res_we),
      .ch_res_addr(ch_res_addr),
      .ch_res_wdata(ch_res_wdata),
      .csr_res_rvalid(csr_res_rvalid),
      .csr_res_rdata(csr_res_rdata),
      .eye_done(eye_done),
      .eye_res_row(eye_res_row),
      .eye_res_col(eye_res_col),
      .eye_res_max(eye_res_max),
      .eye_res_no_eye(eye_res_no_eye),
      .csr_eye_map_req(csr_eye_map_req),
      .csr_eye_map_addr(csr_eye_map_addr),
      .eye_map_ack(eye_map_ack),
      .eye_map_rdata(eye_map_rdata),
      .csr_eye_rs_addr(csr_eye_rs_addr),
      .eye_rs_rdata(eye_rs_rdata),
      .csr_backoff(csr_backoff),
      .csr_trk_en(csr_trk_en),
      .csr_trk_bursts(csr_trk_bursts),
      .csr_trk_bound(csr_trk_bound),
      .csr_trk_dist(csr_trk_dist),
      .csr_trk_period(csr_trk_period),
      .csr_trk_gain(csr_trk_gain),
      .csr_trk_mr4_low(csr_trk_mr4_low),
      .csr_trk_mr4_high(csr_trk_mr4_high),
      .ch_upd_stat(ch_upd_stat),
      .ch_trk_stat(ch_trk_stat),
      .clk_status(clk_status),
      .clk_count(clk_count)
  );

  localparam integer NUM_REQ = NUM_CH + 1;
  localparam integer CLEAR_CLOCKS = 256;
  localparam integer WAIT_MAX = CLEAR_CLOCKS + 4 * NUM_REQ + 8;
  localparam integer ACCESS_W = 9;

  // Classify the transfer by its window
  wire in_results = (paddr[15:12] == PGW_REG_RESULTS_BASE[15:12]);
  wire in_map = (paddr[15:12] == PGW_REG_EYE_MAP_BASE[15:12]);
  wire in_rows = (paddr[15:10] == PGW_REG_EYE_ROWS_BASE[15:10]);
  wire in_window = in_results || in_map || in_rows;
  wire setup = psel && !penable;
  wire access = psel && penable;

  // Hold the previous clock and count the access cycles of a transfer
  reg past_valid = 1'b0;
  reg past_rst_n;
  reg past_setup;
  reg past_waiting;
  reg [15:0] past_paddr;
  reg past_pwrite;
  reg [31:0] past_pwdata;
  reg [3:0] past_pstrb;
  reg [ACCESS_W-1:0] access_count;

  always @(posedge clk) begin
    past_valid   <= 1'b1;
    past_rst_n   <= rst_n;
    past_setup   <= setup;
    past_waiting <= access && !pready;
    past_paddr   <= paddr;
    past_pwrite  <= pwrite;
    past_pwdata  <= pwdata;
    past_pstrb   <= pstrb;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      access_count <= '0;
    end else if (access && !pready) begin
      if (access_count != '1) access_count <= access_count + 1'b1;
    end else begin
      access_count <= '0;
    end
  end

  // Age the map read request since it rose or since its last answer
  reg [1:0] map_req_age;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_req_age <= 2'd0;
    end else if (!csr_eye_map_req || eye_map_ack) begin
      map_req_age <= 2'd0;
    end else if (map_req_age != 2'd3) begin
      map_req_age <= map_req_age + 1'b1;
    end
  end

  wire checked = past_valid && past_rst_n && rst_n;
  wire held = (paddr == past_paddr) && (pwrite == past_pwrite) && (pwdata == past_pwdata) &&
      (pstrb == past_pstrb);

  // Drive APB as a master does
  always @(*) begin
    if (!past_valid) assume (!rst_n);
    if (penable) assume (psel);
    if (checked && (past_setup || past_waiting)) assume (access && held);
    if (checked && access) assume (past_setup || past_waiting);
    if (!past_rst_n) assume (!psel);
    if (eye_map_ack) assume (csr_eye_map_req && (map_req_age >= 2'd2));
  end

  // Answer each transfer once, in its access phase, within its wait states
  always @(posedge clk) begin
    if (checked) begin
      a_ready_in_access : assert (!pready || access);
      a_error_with_ready : assert (!pslverr || pready);
      a_write_no_wait : assert (!(access && pwrite && (access_count == 0)) || pready);
      a_register_read_wait :
      assert (!(access && !pwrite && !in_window) || (pready == (access_count == 1)));
      a_rows_read_waits :
      assert (!(access && !pwrite && in_rows) || (pready == (access_count == 2)));
      a_results_read_waits :
      assert (!(access && !pwrite && in_results && (access_count < 2)) || !pready);
      a_map_read_waits : assert (!(access && !pwrite && in_map && (access_count < 3)) || !pready);
`ifdef PGW_FV_WAIT
      a_wait_bound : assert (!(access && !in_map) || (access_count <= WAIT_MAX));
`endif
    end
  end

endmodule
