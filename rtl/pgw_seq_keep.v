// Kept CBT codes and trained-code flags

module pgw_seq_keep (
    clk,
    rst_n,
    keep_we,
    keep_rank,
    cbt_final_codes,
    back_enter,
    back_step,
    back_target,
    back_cbt,
    back_skip,
    back_req,
    back_op,
    back_done,
    back_rank,
    back_codes,
    back_mask,
    back_group,
    flag_defaults,
    flag_restore,
    flag_record,
    flag_apply,
    flag_rank,
    flag_sp,
    seq_ca_trained,
    keep_sp1_all
);

  parameter integer NUM_RANK = 2;

  `include "pgw_defs.vh"

  input wire clk;
  input wire rst_n;

  // Codes of a successful CBT step at a borrowed clock
  input wire keep_we;
  input wire keep_rank;
  input wire [PGW_FINAL_W-1:0] cbt_final_codes;

  // Write-back of the kept codes at the operating switch
  input wire back_enter;
  input wire back_step;
  input wire back_target;
  input wire back_cbt;
  input wire back_skip;
  output wire back_req;
  output wire [PGW_DLY_OP_W-1:0] back_op;
  output wire back_done;

  // Request of one group of one rank
  output wire back_rank;
  output reg [PGW_LANE_CODES_W-1:0] back_codes;
  output reg [PGW_LANES-1:0] back_mask;
  output reg [PGW_GRP_W-1:0] back_group;

  // Events that change which set point the codes are trained for
  input wire flag_defaults;
  input wire flag_restore;
  input wire flag_record;
  input wire flag_apply;
  input wire flag_rank;
  input wire flag_sp;
  output reg [NUM_RANK*2-1:0] seq_ca_trained;
  output reg keep_sp1_all;

  localparam integer CA_CODES_W = PGW_CA_W * PGW_TAP_W;
  localparam integer VREF_LSB = CA_CODES_W + PGW_TAP_W;
  localparam integer LAST_RANK_I = NUM_RANK - 1;
  localparam [0:0] LAST_RANK = LAST_RANK_I[0:0];

  reg [PGW_BACK_W-1:0] back_kind_q;
  reg back_rank_q;
  reg back_sent_q;

  // Keep each rank's codes, two entries in both builds so that a rank bit never indexes past the end
  reg [PGW_FINAL_W-1:0] final_q[0:1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      final_q[0] <= {PGW_FINAL_W{1'b0}};
      final_q[1] <= {PGW_FINAL_W{1'b0}};
    end else if (keep_we) begin
      final_q[keep_rank] <= cbt_final_codes;
    end
  end

  // Step through the groups of every rank, one request each, then the apply.
  // With CBT disabled the codes at hand are taken as the target's, so only an apply marks them.
  assign back_req = back_step && !back_skip && !back_sent_q;
  assign back_op = !back_target ? PGW_DLY_DEFAULTS :
      ((back_kind_q == PGW_BACK_APPLY) ? PGW_DLY_APPLY : PGW_DLY_WRITE);
  assign back_done = back_step && (back_skip || (back_sent_q && (!back_target ||
      back_kind_q == PGW_BACK_APPLY)));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      back_kind_q <= PGW_BACK_CA;
      back_rank_q <= 1'b0;
      back_sent_q <= 1'b0;
    end else if (back_enter) begin
      back_kind_q <= back_cbt ? PGW_BACK_CA : PGW_BACK_APPLY;
      back_rank_q <= 1'b0;
      back_sent_q <= 1'b0;
    end else if (back_step && !back_skip) begin
      back_sent_q <= !back_sent_q;
      if (back_sent_q && back_target && back_kind_q != PGW_BACK_APPLY) begin
        if (back_kind_q != PGW_BACK_VREF) begin
          back_kind_q <= back_kind_q + 1'b1;
        end else if (back_rank_q == LAST_RANK) begin
          back_kind_q <= PGW_BACK_APPLY;
        end else begin
          back_kind_q <= PGW_BACK_CA;
          back_rank_q <= 1'b1;
        end
      end
    end
  end

  // Select the codes that a write-back request carries
  assign back_rank = (NUM_RANK > 1) && back_rank_q;
  wire [PGW_FINAL_W-1:0] back_final = final_q[back_rank];

  always @* begin
    back_codes = {PGW_LANE_CODES_W{1'b0}};
    back_mask  = {PGW_LANES{1'b0}};
    back_group = PGW_GRP_CA;
    case (back_kind_q)
      PGW_BACK_CS: begin
        back_codes[PGW_TAP_W-1:0] = back_final[CA_CODES_W+:PGW_TAP_W];
        back_mask[0] = 1'b1;
        back_group = PGW_GRP_CS;
      end
      PGW_BACK_VREF: begin
        back_codes[PGW_VCODE_W-1:0] = back_final[VREF_LSB+:PGW_VCODE_W];
        back_mask[0] = 1'b1;
        back_group = PGW_GRP_VREF_CA;
      end
      default: begin
        back_codes[CA_CODES_W-1:0] = back_final[CA_CODES_W-1:0];
        back_mask[PGW_CA_W-1:0] = {PGW_CA_W{1'b1}};
      end
    endcase
  end

  // Track which set point each rank's CA and CS codes are trained for
  reg [NUM_RANK*2-1:0] flags_next;
  integer r;

  always @* begin
    flags_next = seq_ca_trained;
    if (flag_defaults) flags_next = {NUM_RANK * 2{1'b0}};
    if (flag_restore) begin
      for (r = 0; r < NUM_RANK; r = r + 1) begin
        flags_next[r*2+:2] = flag_sp ? 2'b10 : 2'b01;
      end
    end
    if (flag_record) begin
      for (r = 0; r < NUM_RANK; r = r + 1) begin
        if (flag_rank == r[0]) flags_next[r*2+:2] = flag_sp ? 2'b10 : 2'b01;
      end
    end
    if (flag_apply) begin
      for (r = 0; r < NUM_RANK; r = r + 1) begin
        flags_next[r*2+:2] = 2'b10;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) seq_ca_trained <= {NUM_RANK * 2{1'b0}};
    else seq_ca_trained <= flags_next;
  end

  // Find whether every rank's codes are trained for set point 1
  always @* begin
    keep_sp1_all = 1'b1;
    for (r = 0; r < NUM_RANK; r = r + 1) begin
      keep_sp1_all = keep_sp1_all && seq_ca_trained[2*r+1];
    end
  end

endmodule
