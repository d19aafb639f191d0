// Tracking offset and window length

module pgw_trk_calc (
    clk,
    rst_n,
    calc_in_valid,
    calc_in_rank,
    calc_count,
    calc_baseline,
    calc_gain,
    calc_out_valid,
    calc_out_rank,
    calc_offset,
    calc_clamped,
    len_num_rank,
    len_bursts,
    len_t_mrr,
    len_t_mpc,
    len_t_rdlat,
    len_full
);

  localparam integer COUNT_W = 16;
  localparam integer GAIN_W = 16;
  localparam integer FRAC_W = 8;
  localparam integer DIFF_W = COUNT_W + 1;
  localparam integer PROD_W = DIFF_W + GAIN_W;
  localparam integer ROUND_W = PROD_W + 1;
  localparam integer OFFSET_W = 8;
  localparam integer TIME_W = 24;
  localparam integer LEN_W = 8;
  localparam integer SUM_W = 12;
  localparam integer READS_W = 4;

  // Half of one tap in the product's fraction
  localparam signed [ROUND_W-1:0] ROUND_HALF = 1 <<< (FRAC_W - 1);
  localparam signed [ROUND_W-FRAC_W-1:0] OFFSET_HI = (1 <<< (OFFSET_W - 1)) - 1;
  localparam signed [ROUND_W-FRAC_W-1:0] OFFSET_LO = -(1 <<< (OFFSET_W - 1));

  // Fixed clocks of a full window around its reads
  localparam [SUM_W-1:0] LEN_RETURN = 11;
  localparam [SUM_W-1:0] LEN_EDGES = 6;
  localparam [LEN_W-1:0] GAP_MIN = 2;

  input wire clk;
  input wire rst_n;

  // Offset of one rank
  input wire calc_in_valid;
  input wire calc_in_rank;
  input wire [COUNT_W-1:0] calc_count;
  input wire [COUNT_W-1:0] calc_baseline;
  input wire [GAIN_W-1:0] calc_gain;
  output wire calc_out_valid;
  output wire calc_out_rank;
  output wire [OFFSET_W-1:0] calc_offset;
  output wire calc_clamped;

  // Worst-case length of a full window
  input wire [1:0] len_num_rank;
  input wire [1:0] len_bursts;
  input wire [TIME_W-1:0] len_t_mrr;
  input wire [TIME_W-1:0] len_t_mpc;
  input wire [TIME_W-1:0] len_t_rdlat;
  output wire [LEN_W-1:0] len_full;

  // Take the magnitudes and the sign of the product. Synthesis builds a
  // multiplier from a slow encoder and a long ripple adder, so the product is
  // formed below from gated rows of the difference in an add tree of four
  // registered levels.
  // Register the operands
  reg in_valid_q;
  reg in_rank_q;
  reg [COUNT_W-1:0] in_count_q;
  reg [COUNT_W-1:0] in_base_q;
  reg [GAIN_W-1:0] in_gain_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_q <= 1'b0;
      in_rank_q  <= 1'b0;
      in_count_q <= {COUNT_W{1'b0}};
      in_base_q  <= {COUNT_W{1'b0}};
      in_gain_q  <= {GAIN_W{1'b0}};
    end else begin
      in_valid_q <= calc_in_valid;
      if (calc_in_valid) begin
        in_rank_q  <= calc_in_rank;
        in_count_q <= calc_count;
        in_base_q  <= calc_baseline;
        in_gain_q  <= calc_gain;
      end
    end
  end

  reg mag_valid_q;
  reg mag_rank_q;
  reg mag_neg_q;
  reg [COUNT_W-1:0] diff_mag_q;
  reg [GAIN_W-1:0] gain_mag_q;

  wire count_low = (in_count_q < in_base_q);
  wire [COUNT_W-1:0] count_up = in_count_q - in_base_q;
  wire [COUNT_W-1:0] count_down = in_base_q - in_count_q;
  wire [GAIN_W-1:0] gain_abs = in_gain_q[GAIN_W-1] ? -in_gain_q : in_gain_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mag_valid_q <= 1'b0;
      mag_rank_q  <= 1'b0;
      mag_neg_q   <= 1'b0;
      diff_mag_q  <= {COUNT_W{1'b0}};
      gain_mag_q  <= {GAIN_W{1'b0}};
    end else begin
      mag_valid_q <= in_valid_q;
      if (in_valid_q) begin
        mag_rank_q <= in_rank_q;
        mag_neg_q  <= count_low ^ in_gain_q[GAIN_W-1];
        diff_mag_q <= count_low ? count_down : count_up;
        gain_mag_q <= gain_abs;
      end
    end
  end

  // Add the gated rows in pairs, then the pair sums in pairs, and so on
  localparam integer PAIRS = GAIN_W / 2;
  localparam integer SUM1_W = COUNT_W + 2;
  localparam integer SUM2_W = COUNT_W + 4;
  localparam integer SUM3_W = COUNT_W + 8;
  localparam integer MAG_PROD_W = COUNT_W + GAIN_W;

  reg [3:0] tree_valid_q;
  reg [3:0] tree_rank_q;
  reg [3:0] tree_neg_q;
  reg [PAIRS*SUM1_W-1:0] sum1_q;
  reg [PAIRS/2*SUM2_W-1:0] sum2_q;
  reg [PAIRS/4*SUM3_W-1:0] sum3_q;
  reg [MAG_PROD_W-1:0] prod_q;

  integer k;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tree_valid_q <= 4'd0;
      tree_rank_q <= 4'd0;
      tree_neg_q <= 4'd0;
      sum1_q <= {PAIRS * SUM1_W{1'b0}};
      sum2_q <= {PAIRS / 2 * SUM2_W{1'b0}};
      sum3_q <= {PAIRS / 4 * SUM3_W{1'b0}};
      prod_q <= {MAG_PROD_W{1'b0}};
    end else begin
      tree_valid_q <= {tree_valid_q[2:0], mag_valid_q};
      tree_rank_q  <= {tree_rank_q[2:0], mag_rank_q};
      tree_neg_q   <= {tree_neg_q[2:0], mag_neg_q};
      for (k = 0; k < PAIRS; k = k + 1) begin
        sum1_q[k*SUM1_W+:SUM1_W] <=
            ({2'b00, diff_mag_q} & {SUM1_W{gain_mag_q[2*k]}}) +
            ({1'b0, diff_mag_q, 1'b0} & {SUM1_W{gain_mag_q[2*k+1]}});
      end
      for (k = 0; k < PAIRS / 2; k = k + 1) begin
        sum2_q[k*SUM2_W+:SUM2_W] <= {2'b00, sum1_q[2*k*SUM1_W+:SUM1_W]} +
            {sum1_q[(2*k+1)*SUM1_W+:SUM1_W], 2'b00};
      end
      for (k = 0; k < PAIRS / 4; k = k + 1) begin
        sum3_q[k*SUM3_W+:SUM3_W] <= {4'b0000, sum2_q[2*k*SUM2_W+:SUM2_W]} +
            {sum2_q[(2*k+1)*SUM2_W+:SUM2_W], 4'b0000};
      end
      prod_q <= {8'd0, sum3_q[0+:SUM3_W]} + {sum3_q[SUM3_W+:SUM3_W], 8'd0};
    end
  end

  wire prod_valid = tree_valid_q[3];
  wire prod_rank = tree_rank_q[3];
  wire prod_neg = tree_neg_q[3];

  // Apply the sign and add half a tap in one add, so that the shift rounds
  // halves up. A negative product -P is ~P + 1, so it takes the half plus one.
  reg round_valid_q;
  reg round_rank_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // The fraction is dropped once the half tap is added
  reg signed [ROUND_W-1:0] round_q;
  /* verilator lint_on UNUSEDSIGNAL */

  wire [ROUND_W-1:0] prod_wide = {{(ROUND_W - MAG_PROD_W) {1'b0}}, prod_q};
  wire [ROUND_W-1:0] prod_signed = prod_neg ? ~prod_wide : prod_wide;
  wire [ROUND_W-1:0] round_add = prod_neg ? ROUND_HALF + 1'b1 : ROUND_HALF;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      round_valid_q <= 1'b0;
      round_rank_q <= 1'b0;
      round_q <= {ROUND_W{1'b0}};
    end else begin
      round_valid_q <= prod_valid;
      if (prod_valid) begin
        round_rank_q <= prod_rank;
        round_q <= $signed(prod_signed + round_add);
      end
    end
  end

  // Drop the fraction and hold the offset within its field
  wire signed [ROUND_W-FRAC_W-1:0] taps = round_q[ROUND_W-1:FRAC_W];
  wire over = (taps > OFFSET_HI);
  wire under = (taps < OFFSET_LO);

  reg out_valid_q;
  reg out_rank_q;
  reg [OFFSET_W-1:0] offset_q;
  reg clamped_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      out_rank_q <= 1'b0;
      offset_q <= {OFFSET_W{1'b0}};
      clamped_q <= 1'b0;
    end else begin
      out_valid_q <= round_valid_q;
      if (round_valid_q) begin
        out_rank_q <= round_rank_q;
        clamped_q  <= over || under;
        if (over) offset_q <= OFFSET_HI[OFFSET_W-1:0];
        else if (under) offset_q <= OFFSET_LO[OFFSET_W-1:0];
        else offset_q <= taps[OFFSET_W-1:0];
      end
    end
  end

  assign calc_out_valid = out_valid_q;
  assign calc_out_rank = out_rank_q;
  assign calc_offset = offset_q;
  assign calc_clamped = clamped_q;

  // Hold each timing entry at the length field's end
  function automatic [LEN_W-1:0] clip;
    input [TIME_W-1:0] value;
    begin
      clip = (|value[TIME_W-1:LEN_W]) ? {LEN_W{1'b1}} : value[LEN_W-1:0];
    end
  endfunction

  // Take the read and MPC spacing
  reg [LEN_W-1:0] gap_read_q;
  reg [LEN_W-1:0] gap_mpc_q;
  reg [LEN_W-1:0] rdlat_q;
  reg [READS_W-1:0] reads_q;

  wire [LEN_W-1:0] mrr_clip = clip(len_t_mrr);
  wire [LEN_W-1:0] mpc_clip = clip(len_t_mpc);
  wire [1:0] bursts = (len_bursts == 2'd0) ? 2'd1 : len_bursts;
  wire [READS_W-1:0] reads_per_rank = 4'd2 + {2'b00, bursts};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap_read_q <= GAP_MIN;
      gap_mpc_q <= GAP_MIN;
      rdlat_q <= {LEN_W{1'b0}};
      reads_q <= {READS_W{1'b0}};
    end else begin
      gap_read_q <= (mrr_clip > GAP_MIN) ? mrr_clip : GAP_MIN;
      gap_mpc_q <= (mpc_clip > GAP_MIN) ? mpc_clip : GAP_MIN;
      rdlat_q <= clip(len_t_rdlat);
      reads_q <= (len_num_rank == 2'd2) ? {reads_per_rank[READS_W-2:0], 1'b0} : reads_per_rank;
    end
  end

  // Form the read span and the tail after the last read
  reg [SUM_W-1:0] span_q;
  reg [SUM_W-1:0] tail_q;

  wire [SUM_W-1:0] mpc_span = (len_num_rank == 2'd2) ? {{(SUM_W - LEN_W - 1) {1'b0}}, gap_mpc_q, 1'b0} :
      {{(SUM_W - LEN_W) {1'b0}}, gap_mpc_q};
  wire [SUM_W-1:0] tail_mpc = {{(SUM_W - LEN_W) {1'b0}}, gap_read_q} + mpc_span;
  wire [SUM_W-1:0] tail_read = {{(SUM_W - LEN_W) {1'b0}}, rdlat_q} + LEN_RETURN;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      span_q <= {SUM_W{1'b0}};
      tail_q <= {SUM_W{1'b0}};
    end else begin
      span_q <= reads_q * gap_read_q;
      tail_q <= (tail_read > tail_mpc) ? tail_read : tail_mpc;
    end
  end

  // Add the edges and hold the sum at the field's end
  reg  [LEN_W-1:0] len_q;

  wire [  SUM_W:0] len_sum = {1'b0, span_q} + {1'b0, tail_q} + {1'b0, LEN_EDGES};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      len_q <= {LEN_W{1'b1}};
    end else begin
      len_q <= (|len_sum[SUM_W:LEN_W]) ? {LEN_W{1'b1}} : len_sum[LEN_W-1:0];
    end
  end

  assign len_full = len_q;

endmodule
