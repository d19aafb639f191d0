// Pattern generator and compare

module pgw_pat (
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
    gen_valid,
    gen_ready,
    gen_data,
    cmp_valid,
    cmp_data,
    res_valid,
    res_count,
    res_all_count,
    pat_pair,
    pat_fixed,
    pat_fix_pattern,
    pat_fix_invert
);

  parameter integer FIFO_DEPTH = 8;

  `include "pgw_defs.vh"

  input wire clk;
  input wire rst_n;

  // Run control, configuration sampled at start
  input wire pat_start;
  input wire pat_clear;
  input wire [1:0] pat_mode;
  input wire [22:0] pat_seed;
  input wire [PGW_CNT_W-1:0] pat_trials;
  input wire [3:0] pat_beats;
  input wire [4:0] pat_lanes;
  input wire [PGW_LANES-1:0] pat_lane_en;

  // Generated trials
  output wire gen_valid;
  input wire gen_ready;
  output wire [PGW_BEATS*PGW_LANES-1:0] gen_data;

  // Returned trials
  input wire cmp_valid;
  input wire [PGW_BEATS*PGW_LANES-1:0] cmp_data;

  // Counts after the last trial
  output wire res_valid;
  output wire [PGW_LANE_CNT_W-1:0] res_count;
  output wire [PGW_CNT_W-1:0] res_all_count;

  // Two-word trials and the fixed read calibration pattern
  input wire pat_pair;
  input wire pat_fixed;
  input wire [2*PGW_BEATS-1:0] pat_fix_pattern;
  input wire [PGW_DQ_W-1:0] pat_fix_invert;

  localparam integer WORD_W = PGW_BEATS * PGW_LANES;
  localparam integer LFSR_W = 23;
  localparam integer OUT_DEPTH = 2;
  localparam [1:0] OUT_FULL = OUT_DEPTH[1:0];
  localparam integer PTR_W = (FIFO_DEPTH > 1) ? $clog2(FIFO_DEPTH) : 1;
  localparam integer FILL_W = $clog2(FIFO_DEPTH + 1);
  localparam [FILL_W-1:0] FILL_FULL = FIFO_DEPTH[FILL_W-1:0];
  localparam integer LAST_SLOT = FIFO_DEPTH - 1;
  localparam [PTR_W-1:0] PTR_LAST = LAST_SLOT[PTR_W-1:0];
  localparam integer SEED_MUL_INT = 37;
  localparam [LFSR_W-1:0] SEED_MUL = SEED_MUL_INT[LFSR_W-1:0];
  localparam [LFSR_W-1:0] SEED_ADD = {{(LFSR_W - 1) {1'b0}}, 1'b1};
  localparam [3:0] BEATS_MAX = PGW_BEATS[3:0];
  localparam [4:0] LANES_MAX = PGW_LANES[4:0];
  localparam integer WORDS_W = PGW_CNT_W + 1;
  localparam integer PATTERN_W = 2 * PGW_BEATS;

  // Advance one register by one beat
  function automatic [LFSR_W-1:0] lfsr_next;
    input [LFSR_W-1:0] state;
    input [1:0] mode;
    begin
      case (mode)
        PGW_PAT_PRBS7: lfsr_next = {16'd0, state[5:0], state[6] ^ state[5]};
        PGW_PAT_PRBS15: lfsr_next = {8'd0, state[13:0], state[14] ^ state[13]};
        default: lfsr_next = {state[21:0], state[22] ^ state[17]};
      endcase
    end
  endfunction

  // Load one lane's register at the start of a run
  function automatic [LFSR_W-1:0] lfsr_seed;
    input [LFSR_W-1:0] seed;
    input [1:0] mode;
    input [LFSR_W-1:0] lane;
    reg [LFSR_W-1:0] offset;
    reg [LFSR_W-1:0] value;
    begin
      offset = lane * SEED_MUL + SEED_ADD;
      value  = seed ^ offset;
      if (mode == PGW_PAT_PRBS7) begin
        value = {16'd0, value[6:0]};
      end else if (mode == PGW_PAT_PRBS15) begin
        value = {8'd0, value[14:0]};
      end
      lfsr_seed = (value == {LFSR_W{1'b0}}) ? {{(LFSR_W - 1) {1'b0}}, 1'b1} : value;
    end
  endfunction

  // Run configuration
  reg run_q;
  reg [1:0] mode_q;
  reg [3:0] beats_q;
  reg [PGW_BEATS-1:0] beat_mask_q;
  reg [PGW_LANES-1:0] lane_mask_q;
  reg [PGW_LANES-1:0] lane_top_q;
  reg [PGW_LANES-1:0] lane_en_q;
  reg zero_run_q;
  reg pair_q;
  reg fixed_q;
  reg [WORDS_W-1:0] words_q;
  reg [PATTERN_W-1:0] fix_pattern_q;
  reg [PGW_DQ_W-1:0] fix_invert_q;

  // Generator state
  reg [LFSR_W-1:0] lfsr_q[0:PGW_LANES-1];
  reg [PGW_LANES-1:0] walk_q;
  reg [WORDS_W-1:0] made_q;

  // Output buffer
  reg [WORD_W-1:0] out_data_q[0:OUT_DEPTH-1];
  reg out_wr_q;
  reg out_rd_q;
  reg [1:0] out_count_q;

  // Expected FIFO
  reg [WORD_W-1:0] fifo_mem[0:FIFO_DEPTH-1];
  reg [PTR_W-1:0] wr_ptr_q;
  reg [PTR_W-1:0] rd_ptr_q;
  reg [FILL_W-1:0] fill_q;

  // Compare pipeline
  reg pass_valid_q;
  reg [PGW_LANES-1:0] pass_q;
  reg [PGW_LANES-1:0] pair_pass_q;
  reg [WORDS_W-1:0] cmp_count_q;
  reg [PGW_CNT_W-1:0] lane_count_q[0:PGW_LANES-1];
  reg [PGW_CNT_W-1:0] all_count_q;
  reg res_valid_q;

  wire fifo_full = (fill_q == FILL_FULL);
  wire fifo_empty = (fill_q == {FILL_W{1'b0}});
  wire out_empty = (out_count_q == 2'd0);
  wire out_full = (out_count_q == OUT_FULL);
  wire push = gen_valid && gen_ready;
  wire pop = run_q && cmp_valid && !fifo_empty;

  // Sample the run configuration
  integer l;
  integer b;
  reg [3:0] beats_eff;
  reg [4:0] lanes_eff;

  always @(*) begin
    beats_eff = pat_beats;
    if (pat_beats == 4'd0) beats_eff = 4'd1;
    if (pat_beats > BEATS_MAX) beats_eff = BEATS_MAX;
    lanes_eff = pat_lanes;
    if (pat_lanes == 5'd0) lanes_eff = 5'd1;
    if (pat_lanes > LANES_MAX) lanes_eff = LANES_MAX;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_q <= PGW_PAT_PRBS7;
      beats_q <= 4'd1;
      beat_mask_q <= {PGW_BEATS{1'b0}};
      lane_mask_q <= {PGW_LANES{1'b0}};
      lane_top_q <= {PGW_LANES{1'b0}};
      lane_en_q <= {PGW_LANES{1'b0}};
      pair_q <= 1'b0;
      fixed_q <= 1'b0;
      words_q <= {WORDS_W{1'b0}};
      fix_pattern_q <= {PATTERN_W{1'b0}};
      fix_invert_q <= {PGW_DQ_W{1'b0}};
    end else if (pat_start) begin
      mode_q <= pat_mode;
      pair_q <= pat_pair;
      fixed_q <= pat_fixed;
      words_q <= pat_pair ? {pat_trials, 1'b0} : {1'b0, pat_trials};
      fix_pattern_q <= pat_fix_pattern;
      fix_invert_q <= pat_fix_invert;
      beats_q <= beats_eff;
      lane_en_q <= pat_lane_en;
      for (b = 0; b < PGW_BEATS; b = b + 1) begin
        beat_mask_q[b] <= (b < beats_eff);
      end
      for (l = 0; l < PGW_LANES; l = l + 1) begin
        lane_mask_q[l] <= (l < lanes_eff);
        lane_top_q[l]  <= (l[4:0] == lanes_eff - 5'd1);
      end
    end
  end

  // Unroll the beats of one trial
  reg [LFSR_W-1:0] step_state[0:PGW_LANES-1][0:PGW_BEATS];
  reg [PGW_LANES-1:0] walk_beat[0:PGW_BEATS];
  reg [WORD_W-1:0] trial_data;
  reg [LFSR_W-1:0] lfsr_after[0:PGW_LANES-1];
  reg [PGW_LANES-1:0] walk_after;
  reg walk_wrap;
  reg [PGW_BEATS-1:0] fix_byte;
  reg [PGW_LANES-1:0] fix_flip;

  always @(*) begin
    for (l = 0; l < PGW_LANES; l = l + 1) begin
      step_state[l][0] = lfsr_q[l];
      for (b = 0; b < PGW_BEATS; b = b + 1) begin
        step_state[l][b+1] = lfsr_next(step_state[l][b], mode_q);
      end
    end
    walk_beat[0] = walk_q;
    for (b = 0; b < PGW_BEATS; b = b + 1) begin
      walk_wrap = |(walk_beat[b] & lane_top_q);
      walk_beat[b+1] = ((walk_beat[b] << 1) & lane_mask_q) | {{(PGW_LANES - 1) {1'b0}}, walk_wrap};
    end
    fix_byte = made_q[0] ? fix_pattern_q[PGW_BEATS+:PGW_BEATS] : fix_pattern_q[0+:PGW_BEATS];
    fix_flip = {{(PGW_LANES - PGW_DQ_W) {1'b0}}, fix_invert_q};
    for (b = 0; b < PGW_BEATS; b = b + 1) begin
      for (l = 0; l < PGW_LANES; l = l + 1) begin
        if (fixed_q) begin
          trial_data[b*PGW_LANES+l] = (fix_byte[b] ^ fix_flip[l]) & beat_mask_q[b] & lane_mask_q[l];
        end else if (mode_q == PGW_PAT_WALK1) begin
          trial_data[b*PGW_LANES+l] = walk_beat[b][l] & beat_mask_q[b];
        end else begin
          trial_data[b*PGW_LANES+l] = step_state[l][b+1][0] & beat_mask_q[b] & lane_mask_q[l];
        end
      end
    end
    for (l = 0; l < PGW_LANES; l = l + 1) begin
      lfsr_after[l] = step_state[l][PGW_BEATS];
      for (b = 1; b < PGW_BEATS; b = b + 1) begin
        if (beats_q == b[3:0]) lfsr_after[l] = step_state[l][b];
      end
    end
    walk_after = walk_beat[PGW_BEATS];
    for (b = 1; b < PGW_BEATS; b = b + 1) begin
      if (beats_q == b[3:0]) walk_after = walk_beat[b];
    end
  end

  // Generate the next trial into the output buffer
  // The engine sees only the registered buffer count, so gen_ready never
  // reaches the lane registers. A second entry keeps one trial per clock.
  wire make = run_q && (made_q != words_q) && !out_full;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_q <= {PGW_LANES{1'b0}};
      made_q <= {WORDS_W{1'b0}};
      for (l = 0; l < PGW_LANES; l = l + 1) begin
        lfsr_q[l] <= {LFSR_W{1'b0}};
      end
    end else if (pat_clear) begin
      made_q <= {WORDS_W{1'b0}};
    end else if (pat_start) begin
      walk_q <= {{(PGW_LANES - 1) {1'b0}}, 1'b1};
      made_q <= {WORDS_W{1'b0}};
      for (l = 0; l < PGW_LANES; l = l + 1) begin
        lfsr_q[l] <= lfsr_seed(pat_seed, pat_mode, l[LFSR_W-1:0]);
      end
    end else if (make) begin
      walk_q <= walk_after;
      made_q <= made_q + 1'b1;
      for (l = 0; l < PGW_LANES; l = l + 1) begin
        lfsr_q[l] <= lfsr_after[l];
      end
    end
  end

  // Write made trials into the buffer
  integer e;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (e = 0; e < OUT_DEPTH; e = e + 1) begin
        out_data_q[e] <= {WORD_W{1'b0}};
      end
    end else if (make) begin
      out_data_q[out_wr_q] <= trial_data;
    end
  end

  // Track the output buffer
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_wr_q <= 1'b0;
      out_rd_q <= 1'b0;
      out_count_q <= 2'd0;
    end else if (pat_clear || pat_start) begin
      out_wr_q <= 1'b0;
      out_rd_q <= 1'b0;
      out_count_q <= 2'd0;
    end else begin
      if (make) begin
        out_wr_q <= !out_wr_q;
      end
      if (push) begin
        out_rd_q <= !out_rd_q;
      end
      if (make && !push) begin
        out_count_q <= out_count_q + 2'd1;
      end else if (push && !make) begin
        out_count_q <= out_count_q - 2'd1;
      end
    end
  end

  // Offer the oldest buffered trial while the expected FIFO has room
  assign gen_valid = run_q && !out_empty && !fifo_full;
  assign gen_data  = out_data_q[out_rd_q];

  // Keep the handed-off trials in order
  // Push at hand-off rather than at generation, so the buffered trials stay
  // outside the eight expected entries and a clear or start drops them.
  always @(posedge clk) begin
    if (push) begin
      fifo_mem[wr_ptr_q] <= gen_data;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= {PTR_W{1'b0}};
      rd_ptr_q <= {PTR_W{1'b0}};
      fill_q   <= {FILL_W{1'b0}};
    end else if (pat_clear || pat_start) begin
      wr_ptr_q <= {PTR_W{1'b0}};
      rd_ptr_q <= {PTR_W{1'b0}};
      fill_q   <= {FILL_W{1'b0}};
    end else begin
      if (push) begin
        wr_ptr_q <= (wr_ptr_q == PTR_LAST) ? {PTR_W{1'b0}} : wr_ptr_q + 1'b1;
      end
      if (pop) begin
        rd_ptr_q <= (rd_ptr_q == PTR_LAST) ? {PTR_W{1'b0}} : rd_ptr_q + 1'b1;
      end
      if (push && !pop) begin
        fill_q <= fill_q + 1'b1;
      end else if (pop && !push) begin
        fill_q <= fill_q - 1'b1;
      end
    end
  end

  // Compare a returned trial with the oldest entry
  wire [WORD_W-1:0] head_data = fifo_mem[rd_ptr_q];
  reg [WORD_W-1:0] compare_mask;
  reg [PGW_LANES-1:0] lane_pass;
  wire [WORD_W-1:0] miss = head_data ^ cmp_data;

  always @(*) begin
    for (b = 0; b < PGW_BEATS; b = b + 1) begin
      for (l = 0; l < PGW_LANES; l = l + 1) begin
        compare_mask[b*PGW_LANES+l] = beat_mask_q[b] & lane_mask_q[l];
      end
    end
    for (l = 0; l < PGW_LANES; l = l + 1) begin
      lane_pass[l] = lane_mask_q[l];
      for (b = 0; b < PGW_BEATS; b = b + 1) begin
        if (compare_mask[b*PGW_LANES+l] && miss[b*PGW_LANES+l]) begin
          lane_pass[l] = 1'b0;
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_valid_q <= 1'b0;
      pass_q <= {PGW_LANES{1'b0}};
    end else if (pat_clear || pat_start) begin
      pass_valid_q <= 1'b0;
    end else begin
      pass_valid_q <= pop;
      if (pop) begin
        pass_q <= lane_pass;
      end
    end
  end

  // Count passing trials, each at its last word
  wire first_word = pair_q & ~cmp_count_q[0];
  wire [PGW_LANES-1:0] trial_pass = pair_q ? (pass_q & pair_pass_q) : pass_q;
  wire all_pass = &(trial_pass | ~(lane_en_q & lane_mask_q));
  wire last_compare = (cmp_count_q + 1'b1 == words_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= 1'b0;
      zero_run_q <= 1'b0;
      cmp_count_q <= {WORDS_W{1'b0}};
      pair_pass_q <= {PGW_LANES{1'b0}};
      all_count_q <= {PGW_CNT_W{1'b0}};
      res_valid_q <= 1'b0;
      for (l = 0; l < PGW_LANES; l = l + 1) begin
        lane_count_q[l] <= {PGW_CNT_W{1'b0}};
      end
    end else if (pat_clear) begin
      run_q <= 1'b0;
      zero_run_q <= 1'b0;
      cmp_count_q <= {WORDS_W{1'b0}};
      all_count_q <= {PGW_CNT_W{1'b0}};
      res_valid_q <= 1'b0;
      for (l = 0; l < PGW_LANES; l = l + 1) begin
        lane_count_q[l] <= {PGW_CNT_W{1'b0}};
      end
    end else if (pat_start) begin
      run_q <= (pat_trials != {PGW_CNT_W{1'b0}});
      zero_run_q <= (pat_trials == {PGW_CNT_W{1'b0}});
      cmp_count_q <= {WORDS_W{1'b0}};
      all_count_q <= {PGW_CNT_W{1'b0}};
      res_valid_q <= 1'b0;
      for (l = 0; l < PGW_LANES; l = l + 1) begin
        lane_count_q[l] <= {PGW_CNT_W{1'b0}};
      end
    end else begin
      // An empty run returns zero counts at once
      zero_run_q  <= 1'b0;
      res_valid_q <= zero_run_q;
      if (pass_valid_q && run_q) begin
        cmp_count_q <= cmp_count_q + 1'b1;
        pair_pass_q <= pass_q;
        if (all_pass && !first_word) begin
          all_count_q <= all_count_q + 1'b1;
        end
        for (l = 0; l < PGW_LANES; l = l + 1) begin
          if (trial_pass[l] && !first_word) begin
            lane_count_q[l] <= lane_count_q[l] + 1'b1;
          end
        end
        if (last_compare) begin
          run_q <= 1'b0;
          res_valid_q <= 1'b1;
        end
      end
    end
  end

  // Pack the counts
  genvar g;
  generate
    for (g = 0; g < PGW_LANES; g = g + 1) begin : g_count
      assign res_count[g*PGW_CNT_W+:PGW_CNT_W] = lane_count_q[g];
    end
  endgenerate

  assign res_valid = res_valid_q;
  assign res_all_count = all_count_q;

endmodule
