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
  localparam integer OFFSET_W = 8;
  localparam integer TIME_W = 24;
  localparam integer LEN_W = 8;
  localparam integer SUM_W = 12;
  localparam integer READS_W = 4;

  // Ends of the offset field
  localparam [OFFSET_W-1:0] OFFSET_HI = (1 << (OFFSET_W - 1)) - 1;
  localparam [OFFSET_W-1:0] OFFSET_LO = 1 << (OFFSET_W - 1);

  // Fixed clocks of a full window around its reads
  localparam [SUM_W-1:0] LEN_RETURN = 11;
  localparam [SUM_W-1:0] LEN_EDGES = 6;
  localparam [LEN_W-1:0] GAP_MIN = 2;
  localparam [LEN_W-1:0] LAST_MPC_MIN = 4;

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

  // Take the magnitudes and the sign of the product straight from the count
  // and baseline registers. Synthesis builds a multiplier from a slow encoder
  // and a long ripple adder, so the product is formed below from gated rows
  // of the difference in an add tree of four registered levels.
  reg mag_valid_q;
  reg mag_rank_q;
  reg mag_neg_q;
  reg [COUNT_W-1:0] diff_mag_q;
  reg [GAIN_W-1:0] gain_mag_q;

  wire count_low = (calc_count < calc_baseline);
  wire [COUNT_W-1:0] count_up = calc_count - calc_baseline;
  wire [COUNT_W-1:0] count_down = calc_baseline - calc_count;
  wire [GAIN_W-1:0] gain_abs = calc_gain[GAIN_W-1] ? -calc_gain : calc_gain;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mag_valid_q <= 1'b0;
      mag_rank_q  <= 1'b0;
      mag_neg_q   <= 1'b0;
      diff_mag_q  <= {COUNT_W{1'b0}};
      gain_mag_q  <= {GAIN_W{1'b0}};
    end else begin
      mag_valid_q <= calc_in_valid;
      if (calc_in_valid) begin
        mag_rank_q <= calc_in_rank;
        mag_neg_q  <= count_low ^ calc_gain[GAIN_W-1];
        diff_mag_q <= count_low ? count_down : count_up;
        gain_mag_q <= gain_abs;
      end
    end
  end

  // Add the gated rows in pairs, then the pair sums in pairs, and so on. The
  // first pair also takes the rounding term, so the tree gives the magnitude
  // P + 128 of a positive product and P + 127 of a negative one. Shifting
  // those right by 8 gives floor((P + 128) / 256) and, negated,
  // floor((128 - P) / 256), which is the rounded offset in both cases.
  localparam integer PAIRS = GAIN_W / 2;
  localparam integer SUM1_W = COUNT_W + 2;
  localparam integer SUM2_W = COUNT_W + 4;
  localparam integer SUM3_W = COUNT_W + 8;
  localparam integer MAG_PROD_W = COUNT_W + GAIN_W;
  localparam [SUM1_W-1:0] ROUND_POS = 128;
  localparam [SUM1_W-1:0] ROUND_NEG = 127;

  reg [3:0] tree_valid_q;
  reg [3:0] tree_rank_q;
  reg [3:0] tree_neg_q;
  reg [PAIRS*SUM1_W-1:0] sum1_q;
  reg [PAIRS/2*SUM2_W-1:0] sum2_q;
  reg [PAIRS/4*SUM3_W-1:0] sum3_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // The fraction is dropped once the rounding term is in
  reg [MAG_PROD_W-1:0] prod_q;
  /* verilator lint_on UNUSEDSIGNAL */

  wire [SUM1_W-1:0] round_term = mag_neg_q ? ROUND_NEG : ROUND_POS;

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
            ({1'b0, diff_mag_q, 1'b0} & {SUM1_W{gain_mag_q[2*k+1]}}) +
            ((k == 0) ? round_term : {SUM1_W{1'b0}});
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

  // Drop the fraction, hold the magnitude within the field and apply the sign
  localparam integer TAPS_W = MAG_PROD_W - FRAC_W;

  wire [TAPS_W-1:0] taps_mag = prod_q[MAG_PROD_W-1:FRAC_W];
  wire taps_high = |taps_mag[TAPS_W-1:OFFSET_W];
  wire over = !prod_neg && (taps_high || taps_mag[OFFSET_W-1]);
  wire under = prod_neg && (taps_high || (taps_mag[OFFSET_W-1] && |taps_mag[OFFSET_W-2:0]));
  wire [OFFSET_W-1:0] taps_low = taps_mag[OFFSET_W-1:0];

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
      out_valid_q <= prod_valid;
      if (prod_valid) begin
        out_rank_q <= prod_rank;
        clamped_q  <= over || under;
        if (over) offset_q <= OFFSET_HI;
        else if (under) offset_q <= OFFSET_LO;
        else if (prod_neg) offset_q <= -taps_low;
        else offset_q <= taps_low;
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
  reg [LEN_W-1:0] last_mpc_q;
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
      last_mpc_q <= LAST_MPC_MIN;
      rdlat_q <= {LEN_W{1'b0}};
      reads_q <= {READS_W{1'b0}};
    end else begin
      gap_read_q <= (mrr_clip > GAP_MIN) ? mrr_clip : GAP_MIN;
      gap_mpc_q <= (mpc_clip > GAP_MIN) ? mpc_clip : GAP_MIN;
      last_mpc_q <= (mpc_clip > LAST_MPC_MIN) ? mpc_clip : LAST_MPC_MIN;
      rdlat_q <= clip(len_t_rdlat);
      reads_q <= (len_num_rank == 2'd2) ? {reads_per_rank[READS_W-2:0], 1'b0} : reads_per_rank;
    end
  end

  // Form the read span and the tail after the last read
  reg [SUM_W-1:0] span_q;
  reg [SUM_W-1:0] tail_q;

  // Allow at least 4 clocks after the last MPC for its response and the apply
  wire [SUM_W-1:0] mpc_first = (len_num_rank == 2'd2) ? {{(SUM_W - LEN_W) {1'b0}}, gap_mpc_q} :
      {SUM_W{1'b0}};
  wire [SUM_W-1:0] mpc_span = mpc_first + {{(SUM_W - LEN_W) {1'b0}}, last_mpc_q};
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
