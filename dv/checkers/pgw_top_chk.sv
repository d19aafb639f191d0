// Stagger checks across the channels

module pgw_top_chk #(
    parameter integer NUM_CH = 4
) (
    input wire clk,
    input wire rst_n,
    input wire [NUM_CH*2-1:0] ch_own,
    input wire [NUM_CH-1:0] arb_upd_grant,
    input wire [NUM_CH-1:0] mc_dfi_phyupd_req,
    input wire [NUM_CH-1:0] mc_dfi_ctrlupd_ack
);

  localparam [1:0] OWN_UPD = 2'd3;

  // Collect the channels inside a window
  logic [NUM_CH-1:0] in_upd;

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) in_upd[c] = (ch_own[c*2+:2] == OWN_UPD);
  end

  a_one_window :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(in_upd))
  else $error("pgw_top_chk: channels %b in update windows at once", in_upd);

  a_one_handshake :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      mc_dfi_phyupd_req | mc_dfi_ctrlupd_ack | in_upd
  ))
  else $error("pgw_top_chk: more than one channel holds an update handshake");

  a_window_granted :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((mc_dfi_phyupd_req | mc_dfi_ctrlupd_ack | in_upd) & ~arb_upd_grant) == '0)
  else $error("pgw_top_chk: update handshake without the stagger grant");

endmodule

bind pgw_top pgw_top_chk #(
    .NUM_CH(NUM_CH)
) u_top_chk (
    .clk(clk),
    .rst_n(rst_sync_n),
    .ch_own(ch_own),
    .arb_upd_grant(arb_upd_grant),
    .mc_dfi_phyupd_req(mc_dfi_phyupd_req),
    .mc_dfi_ctrlupd_ack(mc_dfi_ctrlupd_ack)
);
