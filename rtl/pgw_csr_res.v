// Results store

module pgw_csr_res (
    clk,
    rst_n,
    apb_res_req,
    apb_res_addr,
    res_apb_grant,
    res_apb_rvalid,
    res_apb_rdata,
    ch_res_valid,
    csr_res_ready,
    ch_res_we,
    ch_res_addr,
    ch_res_wdata,
    csr_res_rvalid,
    csr_res_rdata
);

  parameter integer NUM_CH = 4;

  `include "pgw_defs.vh"
  `include "pgw_regs.vh"

  // Local sizes
  localparam integer NUM_REQ = NUM_CH + 1;
  localparam integer APB_REQ = NUM_CH;
  localparam integer REQ_IDX_W = 3;
  localparam integer WORD_W = 16;
  localparam integer LANE_SEL_W = 2;
  localparam integer RAM_DEPTH = 256;
  localparam integer RAM_WIDTH = 64;
  localparam integer RAM_ADDR_W = 8;
  localparam integer CH_RES_ADDR_W = 8;
  localparam integer CH_NUM_W = 2;
  localparam integer RAM_LAST = RAM_DEPTH - 1;
  localparam [RAM_ADDR_W-1:0] RAM_LAST_ROW = RAM_LAST[RAM_ADDR_W-1:0];

  // Results store states
  localparam integer RS_W = 3;
  localparam [RS_W-1:0] RS_CLEAR = 3'd0;
  localparam [RS_W-1:0] RS_IDLE = 3'd1;
  localparam [RS_W-1:0] RS_TAKE = 3'd2;
  localparam [RS_W-1:0] RS_READ = 3'd3;
  localparam [RS_W-1:0] RS_DATA = 3'd4;

  input wire clk;
  input wire rst_n;

  // APB side
  input wire apb_res_req;
  input wire [PGW_RES_ADDR_W-1:0] apb_res_addr;
  output wire res_apb_grant;
  output wire res_apb_rvalid;
  output wire [WORD_W-1:0] res_apb_rdata;

  // Channel ports
  input wire [NUM_CH-1:0] ch_res_valid;
  output wire [NUM_CH-1:0] csr_res_ready;
  input wire [NUM_CH-1:0] ch_res_we;
  input wire [NUM_CH*CH_RES_ADDR_W-1:0] ch_res_addr;
  input wire [NUM_CH*WORD_W-1:0] ch_res_wdata;
  output wire [NUM_CH-1:0] csr_res_rvalid;
  output wire [WORD_W-1:0] csr_res_rdata;

  // Requests, channels first and APB last
  wire [NUM_REQ-1:0] res_req = {apb_res_req, ch_res_valid};
  reg [RS_W-1:0] res_state_q;
  reg [REQ_IDX_W-1:0] res_last_q;
  reg [NUM_REQ-1:0] res_grant_q;
  reg [REQ_IDX_W-1:0] res_grant_idx_q;
  reg [NUM_REQ-1:0] res_pick;
  reg [NUM_REQ-1:0] res_pick_hi;
  reg [NUM_REQ-1:0] res_pick_lo;
  reg [REQ_IDX_W-1:0] res_pick_idx;
  reg [REQ_IDX_W-1:0] res_pick_idx_hi;
  reg [REQ_IDX_W-1:0] res_pick_idx_lo;
  reg res_found_hi;
  reg res_found_lo;
  integer ir;

  // Pick the next requester after the last one taken
  always @(*) begin
    res_pick_hi = {NUM_REQ{1'b0}};
    res_pick_lo = {NUM_REQ{1'b0}};
    res_pick_idx_hi = {REQ_IDX_W{1'b0}};
    res_pick_idx_lo = {REQ_IDX_W{1'b0}};
    res_found_hi = 1'b0;
    res_found_lo = 1'b0;
    for (ir = 0; ir < NUM_REQ; ir = ir + 1) begin
      if (res_req[ir] && !res_found_hi && ir > res_last_q) begin
        res_pick_hi[ir] = 1'b1;
        res_pick_idx_hi = ir[REQ_IDX_W-1:0];
        res_found_hi = 1'b1;
      end
      if (res_req[ir] && !res_found_lo) begin
        res_pick_lo[ir] = 1'b1;
        res_pick_idx_lo = ir[REQ_IDX_W-1:0];
        res_found_lo = 1'b1;
      end
    end
    if (res_found_hi) begin
      res_pick = res_pick_hi;
      res_pick_idx = res_pick_idx_hi;
    end else begin
      res_pick = res_pick_lo;
      res_pick_idx = res_pick_idx_lo;
    end
  end

  // The grant comes from a flop, so ready depends on no logic of the requesters.
  wire res_pick_en = (res_state_q == RS_IDLE) || (res_state_q == RS_DATA);
  wire res_pick_any = res_pick_en && (|res_pick);
  wire [NUM_REQ-1:0] res_take = res_grant_q & res_req;

  assign csr_res_ready = res_take[NUM_CH-1:0];
  assign res_apb_grant = res_take[APB_REQ];

  // Select the granted request
  reg req_we;
  reg [RAM_ADDR_W-1:0] req_row;
  reg [LANE_SEL_W-1:0] req_lane;
  reg [WORD_W-1:0] req_wdata;
  reg [CH_NUM_W+CH_RES_ADDR_W-1:0] req_addr;
  integer is;

  always @(*) begin
    req_we = 1'b0;
    req_wdata = {WORD_W{1'b0}};
    req_addr = apb_res_addr;
    for (is = 0; is < NUM_CH; is = is + 1) begin
      if (res_grant_q[is]) begin
        req_we = ch_res_we[is];
        req_wdata = ch_res_wdata[is*WORD_W+:WORD_W];
        req_addr = {is[CH_NUM_W-1:0], ch_res_addr[is*CH_RES_ADDR_W+:CH_RES_ADDR_W]};
      end
    end
    req_row  = req_addr[PGW_RES_ADDR_W-1:LANE_SEL_W];
    req_lane = req_addr[LANE_SEL_W-1:0];
  end

  // Store port sequence
  reg ram_ce_q;
  reg ram_we_q;
  reg [RAM_ADDR_W-1:0] ram_addr_q;
  reg [RAM_WIDTH-1:0] ram_wdata_q;
  wire [RAM_WIDTH-1:0] ram_rdata;
  reg [NUM_REQ-1:0] op_owner_q;
  reg op_we_q;
  reg [LANE_SEL_W-1:0] op_lane_q;
  reg [WORD_W-1:0] op_wdata_q;
  reg [NUM_CH-1:0] res_rvalid_q;
  reg [WORD_W-1:0] res_rdata_q;
  reg [RAM_WIDTH-1:0] ram_merged;
  integer il;

  wire [WORD_W-1:0] ram_word = ram_rdata[op_lane_q*WORD_W+:WORD_W];

  // Merge the new word into the row
  always @(*) begin
    ram_merged = ram_rdata;
    for (il = 0; il < RAM_WIDTH / WORD_W; il = il + 1) begin
      if (op_lane_q == il[LANE_SEL_W-1:0]) begin
        ram_merged[il*WORD_W+:WORD_W] = op_wdata_q;
      end
    end
  end

  // The macro holds no reset, so clear every row before the first request.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_state_q <= RS_CLEAR;
      res_last_q <= APB_REQ[REQ_IDX_W-1:0];
      res_grant_q <= {NUM_REQ{1'b0}};
      res_grant_idx_q <= {REQ_IDX_W{1'b0}};
      ram_ce_q <= 1'b0;
      ram_we_q <= 1'b0;
      ram_addr_q <= {RAM_ADDR_W{1'b0}};
      ram_wdata_q <= {RAM_WIDTH{1'b0}};
      op_owner_q <= {NUM_REQ{1'b0}};
      op_we_q <= 1'b0;
      op_lane_q <= {LANE_SEL_W{1'b0}};
      op_wdata_q <= {WORD_W{1'b0}};
      res_rvalid_q <= {NUM_CH{1'b0}};
      res_rdata_q <= {WORD_W{1'b0}};
    end else begin
      ram_ce_q <= 1'b0;
      res_rvalid_q <= {NUM_CH{1'b0}};
      res_grant_q <= res_pick_any ? res_pick : {NUM_REQ{1'b0}};
      if (res_pick_any) begin
        res_grant_idx_q <= res_pick_idx;
      end
      case (res_state_q)
        RS_CLEAR: begin
          ram_ce_q <= 1'b1;
          ram_we_q <= 1'b1;
          ram_wdata_q <= {RAM_WIDTH{1'b0}};
          if (ram_ce_q) begin
            ram_addr_q <= ram_addr_q + 1'b1;
          end
          if (ram_ce_q && ram_addr_q == RAM_LAST_ROW - 1'b1) begin
            res_state_q <= RS_IDLE;
          end
        end
        RS_IDLE: begin
          if (res_pick_any) begin
            res_state_q <= RS_TAKE;
          end
        end
        RS_TAKE: begin
          if (|res_take) begin
            ram_ce_q <= 1'b1;
            ram_we_q <= 1'b0;
            ram_addr_q <= req_row;
            op_owner_q <= res_take;
            op_we_q <= req_we;
            op_lane_q <= req_lane;
            op_wdata_q <= req_wdata;
            res_last_q <= res_grant_idx_q;
            res_state_q <= RS_READ;
          end else begin
            res_state_q <= RS_IDLE;
          end
        end
        RS_READ: begin
          res_state_q <= RS_DATA;
        end
        RS_DATA: begin
          if (op_we_q) begin
            ram_ce_q <= 1'b1;
            ram_we_q <= 1'b1;
            ram_wdata_q <= ram_merged;
          end else if (!op_owner_q[APB_REQ]) begin
            res_rvalid_q <= op_owner_q[NUM_CH-1:0];
            res_rdata_q  <= ram_word;
          end
          res_state_q <= res_pick_any ? RS_TAKE : RS_IDLE;
        end
        default: begin
          res_state_q <= RS_IDLE;
        end
      endcase
    end
  end

  assign csr_res_rvalid = res_rvalid_q;
  assign csr_res_rdata  = res_rdata_q;
  assign res_apb_rvalid = (res_state_q == RS_DATA) & ~op_we_q & op_owner_q[APB_REQ];
  assign res_apb_rdata  = ram_word;

  pgw_ram_sp #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(RAM_WIDTH)
  ) u_res_ram (
      .clk(clk),
      .rst_n(rst_n),
      .ram_ce(ram_ce_q),
      .ram_we(ram_we_q),
      .ram_addr(ram_addr_q),
      .ram_wdata(ram_wdata_q),
      .ram_rdata(ram_rdata)
  );

endmodule
