// Stagger arbiter proof wrapper

module pgw_seq_arb_fv (
    clk,
    rst_n,
    arb_req,
    arb_block
);

  parameter integer NUM_CH = 2;

  localparam integer PASS_W = 8;

  input wire clk;
  input wire rst_n;
  input wire [NUM_CH-1:0] arb_req;
  input wire arb_block;

  wire [NUM_CH-1:0] arb_grant;

  pgw_seq_arb #(
      .NUM_CH(NUM_CH)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .arb_req(arb_req),
      .arb_block(arb_block),
      .arb_grant(arb_grant)
  );

  // Hold the previous clock
  reg past_valid = 1'b0;
  reg past_rst_n;
  reg [NUM_CH-1:0] past_req;
  reg [NUM_CH-1:0] past_grant;

  always @(posedge clk) begin
    past_valid <= 1'b1;
    past_rst_n <= rst_n;
    past_req   <= arb_req;
    past_grant <= arb_grant;
  end

  wire checked = past_valid && past_rst_n && rst_n;
  wire new_grant = (arb_grant != '0) && (arb_grant != past_grant);

  // Count the new grants to others while a channel waits
  reg [PASS_W-1:0] passed[NUM_CH];
  integer c;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (c = 0; c < NUM_CH; c = c + 1) passed[c] <= '0;
    end else begin
      for (c = 0; c < NUM_CH; c = c + 1) begin
        if (!arb_req[c] || arb_grant[c]) passed[c] <= '0;
        else if (new_grant && (passed[c] != '1)) passed[c] <= passed[c] + 1'b1;
      end
    end
  end

  always @(*) begin
    if (!past_valid) assume (!rst_n);
  end

  // Grant one asking channel, keep it and pass nobody over twice
  always @(posedge clk) begin
    if (rst_n) begin
      a_grant_onehot : assert ((arb_grant & (arb_grant - 1'b1)) == '0);
      a_grant_requester : assert ((arb_grant & ~arb_req) == '0);
      a_grant_busy : assert ((arb_req == '0) || arb_block || (arb_grant != '0));
    end
    if (checked) begin
      a_block_no_new : assert (!arb_block || (arb_grant == '0) || (arb_grant == past_grant));
      a_grant_held : assert ((past_grant & past_req & arb_req & ~arb_grant) == '0);
    end
  end

  genvar w;
  generate
    for (w = 0; w < NUM_CH; w = w + 1) begin : g_wait
      always @(posedge clk) begin
        if (rst_n) begin
          a_grant_fair : assert (passed[w] < NUM_CH);
        end
      end
    end
  endgenerate

endmodule
