// Update window stagger arbiter

module pgw_seq_arb (
    clk,
    rst_n,
    arb_req,
    arb_block,
    arb_grant
);

  parameter integer NUM_CH = 4;

  `include "pgw_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire [NUM_CH-1:0] arb_req;
  input wire arb_block;
  output reg [NUM_CH-1:0] arb_grant;

  localparam integer PTR_W = (NUM_CH > 1) ? $clog2(NUM_CH) : 1;
  localparam integer LAST_CH_I = NUM_CH - 1;
  localparam [PTR_W:0] CH_COUNT = NUM_CH[PTR_W:0];
  localparam [PTR_W-1:0] LAST_CH = LAST_CH_I[PTR_W-1:0];

  reg [NUM_CH-1:0] holder_q;
  reg [PTR_W-1:0] ptr_q;

  reg [NUM_CH-1:0] pick;
  reg [PTR_W-1:0] pick_idx;
  reg pick_any;
  reg [PTR_W:0] idx;
  integer k;

  // Find the first requester at or after the pointer
  always @* begin
    pick = {NUM_CH{1'b0}};
    pick_idx = {PTR_W{1'b0}};
    pick_any = 1'b0;
    for (k = NUM_CH - 1; k >= 0; k = k - 1) begin
      idx = {1'b0, ptr_q} + k[PTR_W:0];
      if (idx >= CH_COUNT) idx = idx - CH_COUNT;
      if (arb_req[idx[PTR_W-1:0]]) begin
        pick = {NUM_CH{1'b0}};
        pick[idx[PTR_W-1:0]] = 1'b1;
        pick_idx = idx[PTR_W-1:0];
        pick_any = 1'b1;
      end
    end
  end

  // Keep the holder while it requests, and grant no new window while blocked
  wire hold = |(holder_q & arb_req);
  wire pick_ok = pick_any && !arb_block;

  always @* begin
    if (hold) arb_grant = holder_q;
    else if (arb_block) arb_grant = {NUM_CH{1'b0}};
    else arb_grant = pick;
  end

  // Move the pointer past each new winner
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      holder_q <= {NUM_CH{1'b0}};
      ptr_q <= {PTR_W{1'b0}};
    end else begin
      holder_q <= arb_grant;
      if (!hold && pick_ok) begin
        if (pick_idx == LAST_CH) ptr_q <= {PTR_W{1'b0}};
        else ptr_q <= pick_idx + 1'b1;
      end
    end
  end

endmodule
