// Stagger arbiter checks

module pgw_seq_arb_chk #(
    parameter integer NUM_CH = 4
) (
    input wire clk,
    input wire rst_n,
    input wire [NUM_CH-1:0] arb_req,
    input wire arb_block,
    input wire [NUM_CH-1:0] arb_grant
);

  a_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(arb_grant));

  a_grant_requester :
  assert property (@(posedge clk) disable iff (!rst_n) (arb_grant & ~arb_req) == '0);

  a_grant_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      arb_req != '0 && !arb_block |-> arb_grant != '0);

  // Let a waiting channel see at most NUM_CH - 1 new grants to others
  logic [NUM_CH-1:0] holder_prev;
  wire new_grant = (arb_grant != '0) && (arb_grant != holder_prev);
  int passed[NUM_CH];

  a_block_no_new :
  assert property (@(posedge clk) disable iff (!rst_n)
      arb_block |-> arb_grant == '0 || arb_grant == holder_prev)
  else $error("pgw_seq_arb_chk: new grant while a set-point change runs");

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      holder_prev <= '0;
      for (int c = 0; c < NUM_CH; c++) passed[c] <= 0;
    end else begin
      holder_prev <= arb_grant;
      for (int c = 0; c < NUM_CH; c++) begin
        if (!arb_req[c] || arb_grant[c]) passed[c] <= 0;
        else if (new_grant) passed[c] <= passed[c] + 1;
      end
    end
  end

  genvar w;
  generate
    for (w = 0; w < NUM_CH; w = w + 1) begin : g_wait
      a_grant_fair :
      assert property (@(posedge clk) disable iff (!rst_n) passed[w] < NUM_CH)
      else $error("pgw_seq_arb_chk: channel %0d passed over %0d times", w, passed[w]);
    end
  endgenerate

  // Keep each grant while its channel requests
  genvar ch;
  generate
    for (ch = 0; ch < NUM_CH; ch = ch + 1) begin : g_hold
      a_grant_held :
      assert property (@(posedge clk) disable iff (!rst_n)
          arb_grant[ch] && arb_req[ch] ##1 arb_req[ch] |-> arb_grant[ch]);
    end
  endgenerate

endmodule

bind pgw_seq_arb pgw_seq_arb_chk #(
    .NUM_CH(NUM_CH)
) u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .arb_req(arb_req),
    .arb_block(arb_block),
    .arb_grant(arb_grant)
);
