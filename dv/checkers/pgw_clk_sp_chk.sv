// Set-point clock checks

module pgw_clk_sp_chk #(
    parameter integer NUM_CH   = 4,
    parameter integer NUM_RANK = 2
) (
    input wire clk,
    input wire rst_n,
    input wire clk_sp_req,
    input wire clk_sp_cur,
    input wire clk_sp,
    input wire [NUM_CH*NUM_RANK*2-1:0] ch_ca_trained,
    input wire [NUM_CH*4*NUM_RANK-1:0] phy_dfi_cs,
    input wire [NUM_CH*4*NUM_RANK-1:0] phy_dfi_cke,
    input wire [NUM_CH-1:0] phy_dfi_reset_n
);

  localparam integer PHASES = 4;
  localparam integer CMD_W = PHASES * NUM_RANK;

  wire switching = clk_sp_req != clk_sp;

  genvar c;
  genvar r;
  genvar p;
  generate
    for (c = 0; c < NUM_CH; c = c + 1) begin : g_ch
      for (r = 0; r < NUM_RANK; r = r + 1) begin : g_rank

        // Collect the rank's CS and CKE over the four phases
        wire [PHASES-1:0] rank_cs;
        wire [PHASES-1:0] rank_cke;
        wire [PHASES-1:0] rank_cmd;
        for (p = 0; p < PHASES; p = p + 1) begin : g_phase
          assign rank_cs[p]  = phy_dfi_cs[c*CMD_W+p*NUM_RANK+r];
          assign rank_cke[p] = phy_dfi_cke[c*CMD_W+p*NUM_RANK+r];
          assign rank_cmd[p] = rank_cs[p] && rank_cke[p];
        end
        wire trained_here = ch_ca_trained[(c*NUM_RANK+r)*2+clk_sp];

        // Send commands only with codes trained for the clock, or at set point 0
        a_cmd_trained :
        assert property (@(posedge clk) disable iff (!rst_n)
            phy_dfi_reset_n[c] && rank_cmd != '0 |-> !clk_sp || trained_here)
        else
          $error(
              "pgw_clk_sp_chk: ch%0d rank%0d command at the set point 1 clock with untrained codes",
              c,
              r
          );

        // Hold CKE low on a rank out of reset from the request to the arrival of the clock
        a_cke_low_switch :
        assert property (@(posedge clk) disable iff (!rst_n)
            switching && phy_dfi_reset_n[c] |-> rank_cke == '0)
        else
          $error(
              "pgw_clk_sp_chk: ch%0d rank%0d CKE %b during a switch to set point %0d",
              c,
              r,
              rank_cke,
              clk_sp_req
          );

        // Send no CS at all while a switch is running
        a_cs_idle_switch :
        assert property (@(posedge clk) disable iff (!rst_n) switching |-> rank_cs == '0)
        else $error("pgw_clk_sp_chk: ch%0d rank%0d CS %b during a switch", c, r, rank_cs);
      end
    end
  endgenerate

  // Ask for set point 0 while reset is asserted
  a_req_reset :
  assert property (@(posedge clk) !rst_n |-> !clk_sp_req)
  else $error("pgw_clk_sp_chk: set-point request %b while rst_n is low", $sampled(clk_sp_req));

  // Keep one target until the clock arrives
  a_req_held :
  assert property (@(posedge clk) disable iff (!rst_n) switching |=> $stable(clk_sp_req))
  else $error("pgw_clk_sp_chk: set-point request changed before the clock arrived");
endmodule

bind pgw_top pgw_clk_sp_chk #(
    .NUM_CH  (NUM_CH),
    .NUM_RANK(NUM_RANK)
) u_clk_sp_chk (
    .clk(clk),
    .rst_n(rst_n),
    .clk_sp_req(clk_sp_req),
    .clk_sp_cur(clk_sp_cur),
    .clk_sp(clk_sp),
    .ch_ca_trained(ch_ca_trained),
    .phy_dfi_cs(phy_dfi_cs),
    .phy_dfi_cke(phy_dfi_cke),
    .phy_dfi_reset_n(phy_dfi_reset_n)
);
