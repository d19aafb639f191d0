// Eye job queue proof wrapper

module pgw_eye_fv (
    clk,
    rst_n,
    chan_eye_row_we,
    chan_eye_row_addr,
    chan_eye_row_data,
    chan_eye_row_clear,
    chan_eye_req,
    chan_eye_trials,
    chan_eye_cancel,
    csr_eye_row_coef,
    csr_eye_col_coef,
    csr_eye_value_margin,
    csr_eye_run_margin,
    csr_eye_min,
    csr_eye_map_req,
    csr_eye_map_addr,
    csr_eye_rs_addr
);

  parameter integer NUM_CH = 2;

  `include "pgw_defs.vh"
  `include "pgw_eye.vh"

  input wire clk;
  input wire rst_n;
  input wire [NUM_CH-1:0] chan_eye_row_we;
  input wire [NUM_CH*PGW_EYE_ROW_W-1:0] chan_eye_row_addr;
  input wire [NUM_CH*PGW_EYE_ENTRY_W-1:0] chan_eye_row_data;
  input wire [NUM_CH-1:0] chan_eye_row_clear;
  input wire [NUM_CH-1:0] chan_eye_req;
  input wire [NUM_CH*PGW_CNT_W-1:0] chan_eye_trials;
  input wire [NUM_CH-1:0] chan_eye_cancel;
  input wire [PGW_EYE_TAPS_W-1:0] csr_eye_row_coef;
  input wire [PGW_EYE_TAPS_W-1:0] csr_eye_col_coef;
  input wire [PGW_EYE_VMARGIN_W-1:0] csr_eye_value_margin;
  input wire [PGW_EYE_RMARGIN_W-1:0] csr_eye_run_margin;
  input wire [PGW_EYE_CELL_W-1:0] csr_eye_min;
  input wire csr_eye_map_req;
  input wire [PGW_EYE_MAP_IDX_W-1:0] csr_eye_map_addr;
  input wire [PGW_EYE_RS_IDX_W-1:0] csr_eye_rs_addr;

  wire [NUM_CH-1:0] eye_row_lock;
  wire [NUM_CH-1:0] eye_done;
  wire [PGW_EYE_ROW_W-1:0] eye_res_row;
  wire [PGW_EYE_COL_W-1:0] eye_res_col;
  wire [PGW_EYE_CELL_W-1:0] eye_res_max;
  wire eye_res_no_eye;
  wire eye_map_ack;
  wire [31:0] eye_map_rdata;
  wire [PGW_EYE_ENTRY_W-1:0] eye_rs_rdata;

  pgw_eye #(
      .NUM_CH(NUM_CH)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .chan_eye_row_we(chan_eye_row_we),
      .chan_eye_row_addr(chan_eye_row_addr),
      .chan_eye_row_data(chan_eye_row_data),
      .chan_eye_row_clear(chan_eye_row_clear),
      .chan_eye_req(chan_eye_req),
      .chan_eye_trials(chan_eye_trials),
      .chan_eye_cancel(chan_eye_cancel),
      .eye_row_lock(eye_row_lock),
      .eye_done(eye_done),
      .eye_res_row(eye_res_row),
      .eye_res_col(eye_res_col),
      .eye_res_max(eye_res_max),
      .eye_res_no_eye(eye_res_no_eye),
      .csr_eye_row_coef(csr_eye_row_coef),
      .csr_eye_col_coef(csr_eye_col_coef),
      .csr_eye_value_margin(csr_eye_value_margin),
      .csr_eye_run_margin(csr_eye_run_margin),
      .csr_eye_min(csr_eye_min),
      .csr_eye_map_req(csr_eye_map_req),
      .csr_eye_map_addr(csr_eye_map_addr),
      .eye_map_ack(eye_map_ack),
      .eye_map_rdata(eye_map_rdata),
      .csr_eye_rs_addr(csr_eye_rs_addr),
      .eye_rs_rdata(eye_rs_rdata)
  );

  // Track each channel's job from its accepted request to its done or cancel
  reg past_valid = 1'b0;
  reg past_rst_n;
  reg [NUM_CH-1:0] job_q;

  wire [NUM_CH-1:0] accept = chan_eye_req & ~eye_row_lock & ~chan_eye_cancel;
  wire [NUM_CH-1:0] drop = chan_eye_cancel & eye_row_lock;

  always @(posedge clk) begin
    past_valid <= 1'b1;
    past_rst_n <= rst_n;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_q <= '0;
    end else begin
      job_q <= (job_q & ~eye_done & ~drop) | accept;
    end
  end

  always @(*) begin
    if (!past_valid) assume (!rst_n);
  end

  // Lock while a job is queued or running, and end each job at most once
  always @(posedge clk) begin
    if (rst_n) begin
      a_lock_job : assert (eye_row_lock == (job_q & ~eye_done));
      a_done_job : assert ((eye_done & ~job_q) == '0);
      a_one_done : assert ((eye_done & (eye_done - 1'b1)) == '0);
    end
  end

  // Relate the engine's queue, running job and state to the tracked jobs
`ifdef PGW_FV_LEMMAS
  wire run = u_dut.job_run;
  wire [NUM_CH-1:0] running = run ? u_dut.job_onehot : '0;

  always @(posedge clk) begin
    if (rst_n) begin
      l_state : assert (u_dut.state_q <= 3'd5);
      l_queued_locked : assert ((u_dut.queued_q & ~eye_row_lock) == '0);
      l_running_locked : assert ((running & ~eye_row_lock) == '0);
      l_running_not_queued : assert ((running & u_dut.queued_q) == '0);
      l_locked_served : assert ((eye_row_lock & ~(u_dut.queued_q | running)) == '0);
      l_done_idle : assert ((eye_done == '0) || !run);
    end
  end
`endif

endmodule
