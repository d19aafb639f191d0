// Result set write assertions

module pgw_seq_res_chk #(
    parameter integer NUM_RANK = 2,
    parameter integer SLOT_W = 6,
    parameter integer STATE_W = 4,
    parameter [15:0] VALID_MARK = 16'hA5C3
) (
    input wire clk,
    input wire rst_n,
    input wire [STATE_W-1:0] state_q,
    input wire store_go_write,
    input wire store_sp,
    input wire seq_res_valid,
    input wire res_ready,
    input wire seq_res_we,
    input wire [7:0] seq_res_addr,
    input wire [15:0] seq_res_wdata
);

  localparam [STATE_W-1:0] ST_IDLE = 0;
  localparam integer SLOTS = 1 << SLOT_W;
  localparam integer WORDS = SLOTS * NUM_RANK;

  wire word_fire = seq_res_valid && res_ready && seq_res_we;
  wire write_go = (state_q == ST_IDLE) && store_go_write;

  // Count the words of the write in progress
  reg writing_q;
  reg sp_q;
  reg [SLOT_W+1:0] words_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writing_q <= 1'b0;
      sp_q <= 1'b0;
      words_q <= '0;
    end else if (write_go) begin
      writing_q <= 1'b1;
      sp_q <= store_sp;
      words_q <= '0;
    end else if (writing_q) begin
      if (word_fire) words_q <= words_q + 1'b1;
      if (state_q == ST_IDLE) writing_q <= 1'b0;
    end
  end

  wire [SLOT_W-1:0] slot_due = words_q[SLOT_W-1:0];
  wire rank_due = (NUM_RANK > 1) ? words_q[SLOT_W] : 1'b0;

  // Write every slot of every rank in order, the valid mark last in each rank
  a_write_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      (writing_q && word_fire) |-> (seq_res_addr == {rank_due, sp_q, slot_due}))
  else $error("pgw_seq_res: result word out of order");

  a_valid_mark :
  assert property (@(posedge clk) disable iff (!rst_n)
      (writing_q && word_fire && (slot_due == SLOTS - 1)) |-> (seq_res_wdata == VALID_MARK))
  else $error("pgw_seq_res: last slot of a rank is not the valid mark");

  // Run a started write to its last word, whatever else happens
  a_write_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
      (writing_q && (state_q == ST_IDLE)) |-> (words_q == WORDS))
  else $error("pgw_seq_res: result set write ended after %0d of %0d words", words_q, WORDS);

  a_no_restore_in_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      (writing_q && (state_q != ST_IDLE)) |-> !seq_res_valid || seq_res_we)
  else $error("pgw_seq_res: a read of the store during a result set write");

endmodule

bind pgw_seq_res pgw_seq_res_chk #(
    .NUM_RANK(NUM_RANK),
    .SLOT_W(PGW_SLOT_W),
    .STATE_W(ST_W),
    .VALID_MARK(PGW_SLOT_VALID_MARK)
) u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .state_q(state_q),
    .store_go_write(store_go_write),
    .store_sp(store_sp),
    .seq_res_valid(seq_res_valid),
    .res_ready(res_ready),
    .seq_res_we(seq_res_we),
    .seq_res_addr(seq_res_addr),
    .seq_res_wdata(seq_res_wdata)
);
