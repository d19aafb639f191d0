// Pattern unit reset miter

module tb_m0011_miter (
    clk,
    rst_n,
    pat_start,
    pat_clear,
    pat_mode,
    pat_seed,
    pat_trials,
    pat_beats,
    pat_lanes,
    pat_lane_en,
    gen_ready,
    cmp_valid,
    cmp_data
);

  `include "pgw_defs.vh"

  localparam integer DATA_W = PGW_BEATS * PGW_LANES;

  input wire clk;
  input wire rst_n;
  input wire pat_start;
  input wire pat_clear;
  input wire [1:0] pat_mode;
  input wire [22:0] pat_seed;
  input wire [PGW_CNT_W-1:0] pat_trials;
  input wire [3:0] pat_beats;
  input wire [4:0] pat_lanes;
  input wire [PGW_LANES-1:0] pat_lane_en;
  input wire gen_ready;
  input wire cmp_valid;
  input wire [DATA_W-1:0] cmp_data;

  wire orig_gen_valid;
  wire [DATA_W-1:0] orig_gen_data;
  wire orig_res_valid;
  wire [PGW_LANE_CNT_W-1:0] orig_res_count;
  wire [PGW_CNT_W-1:0] orig_res_all_count;
  wire mut_gen_valid;
  wire [DATA_W-1:0] mut_gen_data;
  wire mut_res_valid;
  wire [PGW_LANE_CNT_W-1:0] mut_res_count;
  wire [PGW_CNT_W-1:0] mut_res_all_count;

  // Original pattern unit
  pgw_pat u_orig (
      .clk(clk),
      .rst_n(rst_n),
      .pat_start(pat_start),
      .pat_clear(pat_clear),
      .pat_mode(pat_mode),
      .pat_seed(pat_seed),
      .pat_trials(pat_trials),
      .pat_beats(pat_beats),
      .pat_lanes(pat_lanes),
      .pat_lane_en(pat_lane_en),
      .gen_valid(orig_gen_valid),
      .gen_ready(gen_ready),
      .gen_data(orig_gen_data),
      .cmp_valid(cmp_valid),
      .cmp_data(cmp_data),
      .res_valid(orig_res_valid),
      .res_count(orig_res_count),
      .res_all_count(orig_res_all_count)
  );

  // Mutant pattern unit
  pgw_pat_mut u_mut (
      .clk(clk),
      .rst_n(rst_n),
      .pat_start(pat_start),
      .pat_clear(pat_clear),
      .pat_mode(pat_mode),
      .pat_seed(pat_seed),
      .pat_trials(pat_trials),
      .pat_beats(pat_beats),
      .pat_lanes(pat_lanes),
      .pat_lane_en(pat_lane_en),
      .gen_valid(mut_gen_valid),
      .gen_ready(gen_ready),
      .gen_data(mut_gen_data),
      .cmp_valid(cmp_valid),
      .cmp_data(cmp_data),
      .res_valid(mut_res_valid),
      .res_count(mut_res_count),
      .res_all_count(mut_res_all_count)
  );

  // Hold reset in the first cycle
  reg first_q = 1'b1;

  always @(posedge clk) begin
    first_q <= 1'b0;
  end

  always @* begin
    if (first_q) begin
      assume (!rst_n);
    end
  end

  // Compare the outputs that carry no qualifier in every cycle
  always @* begin
    assert (orig_gen_valid == mut_gen_valid);
    assert (orig_gen_data == mut_gen_data);
    assert (orig_res_valid == mut_res_valid);
    assert (orig_res_count == mut_res_count);
  end

  // Compare the total count always, or only while the result is valid
  always @* begin
`ifdef CHECK_ALL
    assert (orig_res_all_count == mut_res_all_count);
`else
    if (orig_res_valid) begin
      assert (orig_res_all_count == mut_res_all_count);
    end
`endif
  end

endmodule
