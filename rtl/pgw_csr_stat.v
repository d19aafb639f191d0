// Interrupt and channel status

module pgw_csr_stat (
    clk,
    rst_n,
    irq_status_wr,
    irq_mask_wr,
    apb_idx,
    apb_wdata,
    irq,
    irq_status,
    irq_mask,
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
    eye_done,
    eye_res_row,
    eye_res_col,
    eye_res_max,
    eye_res_no_eye,
    chan_state_rd,
    chan_step_rd,
    chan_blackout_rd,
    chan_time_rd,
    chan_edge_rd,
    chan_eye_rd
);

  parameter integer NUM_CH = 4;

  `include "pgw_defs.vh"
  `include "pgw_regs.vh"
  `include "pgw_eye.vh"

  localparam integer IRQ_W = 32;
  localparam [31:0] CH_EDGE_MASK = 32'h0F7F_7F7F;

  input wire clk;
  input wire rst_n;

  // Register access
  input wire irq_status_wr;
  input wire irq_mask_wr;
  input wire [2:0] apb_idx;
  input wire [PGW_APB_DATA_W-1:0] apb_wdata;
  output wire irq;
  output wire [IRQ_W-1:0] irq_status;
  output wire [IRQ_W-1:0] irq_mask;

  // Channel status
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

  // Channel events
  input wire [NUM_CH-1:0] ch_evt_done;
  input wire [NUM_CH-1:0] ch_evt_fail;
  input wire [NUM_CH-1:0] ch_evt_retrain;
  input wire [NUM_CH-1:0] ch_evt_proto;

  // Eye results
  input wire [NUM_CH-1:0] eye_done;
  input wire [PGW_EYE_ROW_W-1:0] eye_res_row;
  input wire [PGW_EYE_COL_W-1:0] eye_res_col;
  input wire [PGW_EYE_CELL_W-1:0] eye_res_max;
  input wire eye_res_no_eye;

  // Status words of the channel that the access names
  output reg [31:0] chan_state_rd;
  output reg [31:0] chan_step_rd;
  output reg [31:0] chan_blackout_rd;
  output reg [31:0] chan_time_rd;
  output reg [31:0] chan_edge_rd;
  output reg [31:0] chan_eye_rd;

  // Interrupt status and mask
  reg [IRQ_W-1:0] irq_status_q;
  reg [IRQ_W-1:0] irq_mask_q;
  reg irq_q;
  reg [IRQ_W-1:0] irq_event;
  reg [IRQ_W-1:0] irq_bits;
  integer ie;

  always @(*) begin
    irq_event = {IRQ_W{1'b0}};
    irq_bits  = {IRQ_W{1'b0}};
    for (ie = 0; ie < NUM_CH; ie = ie + 1) begin
      irq_event[PGW_IRQ_DONE_LSB+ie] = ch_evt_done[ie];
      irq_event[PGW_IRQ_FAIL_LSB+ie] = ch_evt_fail[ie];
      irq_event[PGW_IRQ_RETRAIN_LSB+ie] = ch_evt_retrain[ie];
      irq_event[PGW_IRQ_PROTO_LSB+ie] = ch_evt_proto[ie];
      irq_bits[PGW_IRQ_DONE_LSB+ie] = 1'b1;
      irq_bits[PGW_IRQ_FAIL_LSB+ie] = 1'b1;
      irq_bits[PGW_IRQ_RETRAIN_LSB+ie] = 1'b1;
      irq_bits[PGW_IRQ_PROTO_LSB+ie] = 1'b1;
    end
  end

  wire [IRQ_W-1:0] irq_clear = irq_status_wr ? apb_wdata : {IRQ_W{1'b0}};
  wire [IRQ_W-1:0] irq_status_d = ((irq_status_q & ~irq_clear) | irq_event) & irq_bits;
  wire [IRQ_W-1:0] irq_mask_d = irq_mask_wr ? (apb_wdata & irq_bits) : irq_mask_q;

  // Drive the interrupt from the next status so it never lags the register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= {IRQ_W{1'b0}};
      irq_mask_q <= {IRQ_W{1'b0}};
      irq_q <= 1'b0;
    end else begin
      irq_status_q <= irq_status_d;
      irq_mask_q <= irq_mask_d;
      irq_q <= |(irq_status_d & irq_mask_d);
    end
  end

  assign irq = irq_q;
  assign irq_status = irq_status_q;
  assign irq_mask = irq_mask_q;

  // Last eye result of each channel
  reg [NUM_CH*32-1:0] chan_eye_q;
  integer ie_ch;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chan_eye_q <= {(NUM_CH * 32) {1'b0}};
    end else begin
      for (ie_ch = 0; ie_ch < NUM_CH; ie_ch = ie_ch + 1) begin
        if (eye_done[ie_ch]) begin
          chan_eye_q[ie_ch*32+:32] <= 32'd0;
          chan_eye_q[ie_ch*32+PGW_CE_ROW_LSB+:PGW_EYE_ROW_W] <= eye_res_row;
          chan_eye_q[ie_ch*32+PGW_CE_COL_LSB+:PGW_EYE_COL_W] <= eye_res_col;
          chan_eye_q[ie_ch*32+PGW_CE_MAX_LSB+:PGW_EYE_CELL_W] <= eye_res_max;
          chan_eye_q[ie_ch*32+PGW_CE_NO_EYE] <= eye_res_no_eye;
          chan_eye_q[ie_ch*32+PGW_CE_VALID] <= 1'b1;
        end
      end
    end
  end

  // Channel status words
  integer ic;

  always @(*) begin
    chan_state_rd = 32'd0;
    chan_step_rd = 32'd0;
    chan_blackout_rd = 32'd0;
    chan_time_rd = 32'd0;
    chan_edge_rd = 32'd0;
    chan_eye_rd = 32'd0;
    for (ic = 0; ic < NUM_CH; ic = ic + 1) begin
      if (apb_idx == ic[2:0]) begin
        chan_state_rd[1:0] = ch_own[ic*2+:2];
        chan_state_rd[7:4] = ch_step[ic*PGW_STEP_W+:PGW_STEP_W];
        chan_state_rd[8] = ch_busy[ic];
        chan_state_rd[9] = ch_done[ic];
        chan_state_rd[10] = ch_failed[ic];
        chan_state_rd[11] = ch_aborted[ic];
        chan_state_rd[15:12] = ch_retries[ic*4+:4];
        chan_state_rd[19:16] = ch_err[ic*PGW_ERR_W+:PGW_ERR_W];
        chan_state_rd[23:20] = ch_fail_step[ic*PGW_STEP_W+:PGW_STEP_W];
        chan_state_rd[25:24] = ch_trained[ic*2+:2];
        chan_state_rd[26] = ch_sp[ic];
        chan_step_rd[2*PGW_NUM_STEPS-1:0] = ch_step_status[ic*2*PGW_NUM_STEPS+:2*PGW_NUM_STEPS];
        chan_blackout_rd[7:0] = ch_blk_max[ic*8+:8];
        chan_blackout_rd[8] = ch_blk_over[ic];
        chan_blackout_rd[31:16] = ch_blk_count[ic*16+:16];
        chan_time_rd = ch_time[ic*32+:32];
        chan_edge_rd = ch_edge[ic*32+:32] & CH_EDGE_MASK;
        chan_eye_rd = chan_eye_q[ic*32+:32];
      end
    end
  end

endmodule
