// Pattern generator and compare assertions

module pgw_pat_chk #(
    parameter integer FIFO_DEPTH = 8,
    parameter integer WORD_W = 144,
    parameter integer CNT_W = 4,
    parameter integer FILL_W = 4
) (
    input wire clk,
    input wire rst_n,
    input wire pat_start,
    input wire pat_clear,
    input wire [CNT_W-1:0] pat_trials,
    input wire pat_pair,
    input wire gen_valid,
    input wire gen_ready,
    input wire [WORD_W-1:0] gen_data,
    input wire cmp_valid,
    input wire res_valid,
    input wire [FILL_W-1:0] fill_q,
    input wire make,
    input wire [WORD_W-1:0] trial_data,
    input wire [1:0] out_count_q
);

  localparam integer COUNT_W = 8;
  localparam integer OUT_DEPTH = 2;

  // Count the run independently of the unit
  reg [CNT_W:0] trials_seen;
  reg [COUNT_W-1:0] pushes_seen;
  reg [COUNT_W-1:0] compares_seen;
  reg [COUNT_W-1:0] expected_fill;
  reg run_open;

  wire push = gen_valid && gen_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trials_seen <= '0;
      pushes_seen <= '0;
      compares_seen <= '0;
      expected_fill <= '0;
      run_open <= 1'b0;
    end else if (pat_clear) begin
      pushes_seen <= '0;
      compares_seen <= '0;
      expected_fill <= '0;
      run_open <= 1'b0;
    end else if (pat_start) begin
      trials_seen <= pat_pair ? {pat_trials, 1'b0} : {1'b0, pat_trials};
      pushes_seen <= '0;
      compares_seen <= '0;
      expected_fill <= '0;
      run_open <= 1'b1;
    end else begin
      if (push) begin
        pushes_seen <= pushes_seen + 1'b1;
      end
      if (cmp_valid && run_open) begin
        compares_seen <= compares_seen + 1'b1;
      end
      expected_fill <= expected_fill + COUNT_W'(push) - COUNT_W'(cmp_valid && run_open);
      if (res_valid) begin
        run_open <= 1'b0;
      end
    end
  end

  // Mirror the output buffer in the order trials are made
  reg [WORD_W-1:0] made_trial[OUT_DEPTH];
  reg made_wr;
  reg made_rd;
  reg [1:0] made_held;
  wire made_kept = make && !pat_clear && !pat_start;
  wire taken = push && !pat_clear && !pat_start;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      made_wr   <= 1'b0;
      made_rd   <= 1'b0;
      made_held <= '0;
    end else if (pat_clear || pat_start) begin
      made_wr   <= 1'b0;
      made_rd   <= 1'b0;
      made_held <= '0;
    end else begin
      if (made_kept) begin
        made_trial[made_wr] <= trial_data;
        made_wr <= !made_wr;
      end
      if (taken) begin
        made_rd <= !made_rd;
      end
      made_held <= made_held + 2'(made_kept) - 2'(taken);
    end
  end

  // Keep the output buffer within its two entries
  a_out_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) out_count_q <= OUT_DEPTH)
  else $error("pgw_pat: output buffer count %0d above its depth", out_count_q);

  a_out_matches :
  assert property (@(posedge clk) disable iff (!rst_n) out_count_q == made_held)
  else $error("pgw_pat: output buffer count %0d, made minus taken %0d", out_count_q, made_held);

  a_make_room :
  assert property (@(posedge clk) disable iff (!rst_n) make |-> (out_count_q < OUT_DEPTH))
  else $error("pgw_pat: trial made into a full output buffer");

  a_offer_held :
  assert property (@(posedge clk) disable iff (!rst_n) gen_valid |-> (out_count_q != '0))
  else $error("pgw_pat: gen_valid with an empty output buffer");

  // Hand trials off in the order they were made
  a_offer_order :
  assert property (@(posedge clk) disable iff (!rst_n) taken |-> (gen_data == made_trial[made_rd]))
  else $error("pgw_pat: handed-off trial differs from the oldest made trial");

  // Offer one trial per clock while the expected FIFO has room
  a_gen_rate :
  assert property (@(posedge clk) disable iff (!rst_n)
      taken && run_open && (pushes_seen + 1'b1 < COUNT_W'(trials_seen))
      |=> gen_valid || (fill_q == FIFO_DEPTH))
  else $error("pgw_pat: no trial offered in the clock after a hand-off");

  // Discard buffered trials on clear and start
  a_out_discard :
  assert property (@(posedge clk) disable iff (!rst_n) pat_clear || pat_start |=> out_count_q == '0)
  else $error("pgw_pat: output buffer kept %0d trials after clear or start", out_count_q);

  // Keep the expected FIFO within its depth
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> (fill_q < FIFO_DEPTH))
  else $error("pgw_pat: trial pushed into a full expected FIFO");

  a_fill_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) fill_q <= FIFO_DEPTH)
  else $error("pgw_pat: expected FIFO fill %0d above its depth", fill_q);

  a_fill_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      !pat_start && !pat_clear && run_open |-> (COUNT_W'(fill_q) == expected_fill))
  else $error("pgw_pat: FIFO fill %0d, pushes minus compares %0d", fill_q, expected_fill);

  // Compare only against an expected entry
  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      !pat_start && !pat_clear && (cmp_valid && run_open) |-> (fill_q != '0))
  else $error("pgw_pat: compare with an empty expected FIFO");

  // Generate no more than the run's trials
  a_gen_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      !pat_start && !pat_clear && push |-> (pushes_seen < COUNT_W'(trials_seen)))
  else $error("pgw_pat: more than %0d words generated", trials_seen);

  // Report only after the N-th compare
  a_res_after_n :
  assert property (@(posedge clk) disable iff (!rst_n)
      !pat_start && !pat_clear && res_valid |-> (compares_seen == COUNT_W'(trials_seen)))
  else $error("pgw_pat: result after %0d of %0d word compares", compares_seen, trials_seen);

  a_res_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      !pat_start && !pat_clear && res_valid |=> !res_valid)
  else $error("pgw_pat: result reported twice");

  // Hold a generated trial until it is taken
  a_gen_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      !pat_start && !pat_clear && (gen_valid && !gen_ready) |=> gen_valid)
  else $error("pgw_pat: gen_valid dropped before gen_ready");

  a_gen_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      !pat_start && !pat_clear && (gen_valid && !gen_ready) |=> $stable(
      gen_data
  ))
  else $error("pgw_pat: gen_data changed while waiting for gen_ready");

endmodule

bind pgw_pat pgw_pat_chk #(
    .FIFO_DEPTH(FIFO_DEPTH),
    .WORD_W(PGW_BEATS * PGW_LANES),
    .CNT_W(PGW_CNT_W),
    .FILL_W(FILL_W)
) u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .pat_start(pat_start),
    .pat_clear(pat_clear),
    .pat_trials(pat_trials),
    .pat_pair(pat_pair),
    .gen_valid(gen_valid),
    .gen_ready(gen_ready),
    .gen_data(gen_data),
    .cmp_valid(cmp_valid),
    .res_valid(res_valid),
    .fill_q(fill_q),
    .make(make),
    .trial_data(trial_data),
    .out_count_q(out_count_q)
);
