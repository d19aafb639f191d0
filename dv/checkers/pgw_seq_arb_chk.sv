// Stagger arbiter checks

module pgw_seq_arb_chk #(
    parameter integer NUM_CH = 4
) (
    input wire clk,
    input wire rst_n,
    input wire [NUM_CH-1:0] arb_req,
    input wire [NUM_CH-1:0] arb_grant
);

  a_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(arb_grant));

  a_grant_requester :
  assert property (@(posedge clk) disable iff (!rst_n) (arb_grant & ~arb_req) == '0);

  a_grant_busy :
  assert property (@(posedge clk) disable iff (!rst_n) arb_req != '0 |-> arb_grant != '0);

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
    .arb_grant(arb_grant)
);
