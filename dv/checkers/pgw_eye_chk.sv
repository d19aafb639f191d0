// Eye engine checks

module pgw_eye_chk #(
    parameter int NUM_CH = 4
) (
    clk,
    rst_n,
    chan_eye_row_we,
    chan_eye_row_addr,
    chan_eye_row_data,
    chan_eye_row_clear,
    chan_eye_req,
    chan_eye_cancel,
    eye_row_lock,
    eye_done,
    eye_res_row,
    eye_res_col,
    eye_res_max,
    eye_res_no_eye,
    csr_eye_min,
    csr_eye_map_req,
    csr_eye_map_addr,
    eye_map_ack,
    csr_eye_rs_addr,
    eye_rs_rdata,
    job_run,
    fill_run,
    job_chan,
    fill_idx,
    fill_entry,
    grant_wr,
    grant_rd,
    grant_dbg,
    grant_fill,
    filt_wr_req,
    read_lands,
    stage_valid
);

  localparam int ROWS = 64;
  localparam int MAX_CH = 4;
  localparam logic [15:0] ENTRY_EMPTY = 16'h8000;

  // An idle engine finishes a job in about 19,000 clocks, so a channel waits at most one job per
  // channel plus the map clear after reset.
  localparam int JOB_CLOCKS_MAX = 19500;
  localparam int LOCK_CLOCKS_MAX = NUM_CH * JOB_CLOCKS_MAX + 300;
  localparam int MAP_WAIT_MAX = 300;

  input logic clk;
  input logic rst_n;
  input logic [NUM_CH-1:0] chan_eye_row_we;
  input logic [NUM_CH*6-1:0] chan_eye_row_addr;
  input logic [NUM_CH*16-1:0] chan_eye_row_data;
  input logic [NUM_CH-1:0] chan_eye_row_clear;
  input logic [NUM_CH-1:0] chan_eye_req;
  input logic [NUM_CH-1:0] chan_eye_cancel;
  input logic [NUM_CH-1:0] eye_row_lock;
  input logic [NUM_CH-1:0] eye_done;
  input logic [5:0] eye_res_row;
  input logic [6:0] eye_res_col;
  input logic [3:0] eye_res_max;
  input logic eye_res_no_eye;
  input logic [3:0] csr_eye_min;  // as the argmax sampled it
  input logic csr_eye_map_req;
  input logic [9:0] csr_eye_map_addr;
  input logic eye_map_ack;
  input logic [7:0] csr_eye_rs_addr;
  input logic [15:0] eye_rs_rdata;
  input logic job_run;
  input logic fill_run;
  input logic [1:0] job_chan;
  input logic [7:0] fill_idx;
  input logic [15:0] fill_entry;
  input logic grant_wr;
  input logic grant_rd;
  input logic grant_dbg;
  input logic grant_fill;
  input logic filt_wr_req;
  input logic read_lands;
  input logic stage_valid;

  // Row stores as the interface defines them
  // Sized for the largest build, so that two-bit channel numbers index it in every build
  logic [15:0] store_q[MAX_CH][ROWS];
  wire [MAX_CH-1:0] lock_all = MAX_CH'(eye_row_lock);
  logic [15:0] rs_expect_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < MAX_CH; c++) begin
        for (int r = 0; r < ROWS; r++) store_q[c][r] <= ENTRY_EMPTY;
      end
      rs_expect_q <= '0;
    end else begin
      // Write after the clear, so that a write wins over a clear in the same clock
      for (int c = 0; c < NUM_CH; c++) begin
        if (!eye_row_lock[c]) begin
          if (chan_eye_row_clear[c]) begin
            for (int r = 0; r < ROWS; r++) store_q[c][r] <= ENTRY_EMPTY;
          end
          if (chan_eye_row_we[c]) begin
            store_q[c][chan_eye_row_addr[c*6+:6]] <= chan_eye_row_data[c*16+:16];
          end
        end
      end
      rs_expect_q <= (int'(csr_eye_rs_addr[7:6]) < NUM_CH) ?
          store_q[csr_eye_rs_addr[7:6]][csr_eye_rs_addr[5:0]] : '0;
    end
  end

  // The fill reads the store that the channel left before its request
  a_fill_reads_store :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_run && grant_fill |-> fill_entry == store_q[job_chan][fill_idx[7:2]]);
  a_debug_reads_store :
  assert property (@(posedge clk) disable iff (!rst_n) eye_rs_rdata == rs_expect_q);

  // One map RAM access per clock
  a_one_ram_access :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {grant_wr, grant_rd, grant_dbg, grant_fill}
  ));
  a_write_taken_at_once :
  assert property (@(posedge clk) disable iff (!rst_n) filt_wr_req |-> grant_wr);
  a_write_one_clock :
  assert property (@(posedge clk) disable iff (!rst_n) filt_wr_req |=> !filt_wr_req);
  a_read_lands_on_free_stage :
  assert property (@(posedge clk) disable iff (!rst_n) read_lands |-> !stage_valid);

  // One job at a time, for a locked channel
  a_job_channel_locked :
  assert property (@(posedge clk) disable iff (!rst_n) job_run |-> lock_all[job_chan]);
  a_one_done :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(eye_done));

  // Results change only with a done pulse and hold the no-eye rule
  a_results_stable :
  assert property (@(posedge clk) disable iff (!rst_n) eye_done == '0 |-> $stable(
      {eye_res_row, eye_res_col, eye_res_max, eye_res_no_eye}
  ));
  a_no_eye_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      (|eye_done) && eye_res_no_eye |-> eye_res_row == '0 && eye_res_col == '0);
  a_eye_above_min :
  assert property (@(posedge clk) disable iff (!rst_n)
      (|eye_done) && !eye_res_no_eye |-> eye_res_max != '0 && eye_res_max >= csr_eye_min);

  // Map debug reads answer two clocks after they take the RAM, within a bound
  int unsigned map_wait_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) map_wait_q <= 0;
    else if (csr_eye_map_req && !eye_map_ack) map_wait_q <= map_wait_q + 1;
    else map_wait_q <= 0;
  end

  a_map_ack_after_grant :
  assert property (@(posedge clk) disable iff (!rst_n) grant_dbg |-> ##2 eye_map_ack);
  a_map_ack_needs_grant :
  assert property (@(posedge clk) disable iff (!rst_n) eye_map_ack |-> $past(grant_dbg, 2));

  // The requester may drop the request in the clock of the acknowledge
  a_map_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      csr_eye_map_req && !eye_map_ack |=> eye_map_ack || (csr_eye_map_req && $stable(
      csr_eye_map_addr
  )));

  a_map_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n) map_wait_q <= MAP_WAIT_MAX);

  generate
    for (genvar c = 0; c < NUM_CH; c++) begin : g_chan
      // Cancelled since the last accepted request
      logic cancelled_q;
      int unsigned lock_age_q;
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          cancelled_q <= 1'b0;
          lock_age_q  <= 0;
        end else begin
          if (chan_eye_cancel[c] && eye_row_lock[c]) cancelled_q <= 1'b1;
          else if (chan_eye_req[c] && !eye_row_lock[c] && !chan_eye_cancel[c]) cancelled_q <= 1'b0;
          lock_age_q <= eye_row_lock[c] ? lock_age_q + 1 : 0;
        end
      end

      // The lock rises only on a request and falls only with done or a cancel
      a_lock_rise :
      assert property (@(posedge clk) disable iff (!rst_n) $rose(
          eye_row_lock[c]
      ) |-> $past(
          chan_eye_req[c] && !chan_eye_cancel[c]
      ));
      a_lock_on_request :
      assert property (@(posedge clk) disable iff (!rst_n)
          chan_eye_req[c] && !eye_row_lock[c] && !chan_eye_cancel[c] |=> eye_row_lock[c]);
      a_lock_fall :
      assert property (@(posedge clk) disable iff (!rst_n) $fell(
          eye_row_lock[c]
      ) |-> eye_done[c] || $past(
          chan_eye_cancel[c]
      ));
      a_cancel_drops_lock :
      assert property (@(posedge clk) disable iff (!rst_n)
          chan_eye_cancel[c] && eye_row_lock[c] |=> !eye_row_lock[c]);

      // Done only for a requested job that nobody cancelled
      a_done_requested :
      assert property (@(posedge clk) disable iff (!rst_n) eye_done[c] |-> $past(eye_row_lock[c]));
      a_done_uncancelled :
      assert property (@(posedge clk) disable iff (!rst_n) eye_done[c] |-> !cancelled_q && !$past(
          chan_eye_cancel[c]
      ));
      a_done_unlocks :
      assert property (@(posedge clk) disable iff (!rst_n) eye_done[c] |-> !eye_row_lock[c]);

      // Every job ends within its share of the queue
      a_lock_bound :
      assert property (@(posedge clk) disable iff (!rst_n) lock_age_q <= LOCK_CLOCKS_MAX);
    end
  endgenerate


  // Cover job results, queueing and cancels
  wire [NUM_CH-1:0] running_mask = job_run ? (NUM_CH'(1) << job_chan) : '0;

  c_eye_found :
  cover property (@(posedge clk) disable iff (!rst_n) (|eye_done) && !eye_res_no_eye);

  c_eye_no_eye :
  cover property (@(posedge clk) disable iff (!rst_n) (|eye_done) && eye_res_no_eye);

  c_eye_queued :
  cover property (@(posedge clk) disable iff (!rst_n) job_run && (|(eye_row_lock & ~running_mask)));

  c_eye_cancel_queued :
  cover property (@(posedge clk) disable iff (!rst_n)
      |(chan_eye_cancel & eye_row_lock & ~running_mask));

  c_eye_cancel_running :
  cover property (@(posedge clk) disable iff (!rst_n) |(chan_eye_cancel & running_mask));

endmodule

bind pgw_eye pgw_eye_chk #(
    .NUM_CH(NUM_CH)
) u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .chan_eye_row_we(chan_eye_row_we),
    .chan_eye_row_addr(chan_eye_row_addr),
    .chan_eye_row_data(chan_eye_row_data),
    .chan_eye_row_clear(chan_eye_row_clear),
    .chan_eye_req(chan_eye_req),
    .chan_eye_cancel(chan_eye_cancel),
    .eye_row_lock(eye_row_lock),
    .eye_done(eye_done),
    .eye_res_row(eye_res_row),
    .eye_res_col(eye_res_col),
    .eye_res_max(eye_res_max),
    .eye_res_no_eye(eye_res_no_eye),
    .csr_eye_min(u_argmax.min_q),
    .csr_eye_map_req(csr_eye_map_req),
    .csr_eye_map_addr(csr_eye_map_addr),
    .eye_map_ack(eye_map_ack),
    .csr_eye_rs_addr(csr_eye_rs_addr),
    .eye_rs_rdata(eye_rs_rdata),
    .job_run(job_run),
    .fill_run(fill_run),
    .job_chan(job_chan_q),
    .fill_idx(fill_idx_q),
    .fill_entry(fill_entry),
    .grant_wr(grant_wr),
    .grant_rd(grant_rd),
    .grant_dbg(grant_dbg),
    .grant_fill(grant_fill),
    .filt_wr_req(filt_wr_req),
    .read_lands(rd_pipe_q[1]),
    .stage_valid(stage_valid_q)
);
