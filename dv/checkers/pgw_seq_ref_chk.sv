// Warm-start refresh arbiter assertions

module pgw_seq_ref_chk #(
    parameter integer NUM_RANK = 2,
    parameter integer PHASES = 4,
    parameter integer OP_W = 4,
    parameter [OP_W-1:0] OP_MRR = 2,
    parameter [OP_W-1:0] OP_REFAB = 9,
    parameter [OP_W-1:0] OP_MRW = 1,
    parameter integer TBL_BUS_W = 192 * 24,
    parameter integer TBL_W = 24,
    parameter integer CBT_DESC = 'h40,
    parameter integer WRLEV_DESC = 'h44,
    parameter integer RATE_DESC = 'h49,
    parameter integer PULLIN_I = 'hB3,
    parameter integer QTR_W = 22
) (
    input wire clk,
    input wire rst_n,
    input wire [TBL_BUS_W-1:0] csr_table,
    input wire seq_warm,
    input wire seq_ref_open,
    input wire own_ref_hold,
    input wire own_cmd_valid,
    input wire [OP_W-1:0] own_cmd_op,
    input wire [5:0] own_cmd_addr,
    input wire [7:0] own_cmd_data,
    input wire own_cmd_ready,
    input wire ref_cmd_valid,
    input wire [OP_W-1:0] ref_cmd_op,
    input wire ref_cmd_rank,
    input wire [5:0] ref_cmd_addr,
    input wire eng_cmd_ready,
    input wire eng_rsp_valid,
    input wire own_rsp_valid,
    input wire dfi_cmd_idle,
    input wire edge_prb_req_valid,
    input wire own_prb_req_ready,
    input wire ref_prb_req_valid,
    input wire ref_prb_req_ready,
    input wire [PHASES*NUM_RANK-1:0] phy_dfi_cke,
    input wire phy_dfi_reset_n,
    input wire ref_busy,
    input wire mc_dfi_init_start,
    input wire dfi_init_restart,
    input wire seq_init_accept,
    input wire [15:0] eng_rsp_data,
    input wire [NUM_RANK*10-1:0] count_view,
    input wire [NUM_RANK*10-1:0] count_q,
    input wire [NUM_RANK*10-1:0] count_next,
    input wire [NUM_RANK*3-1:0] weight_q,
    input wire [NUM_RANK-1:0] known_q,
    input wire [NUM_RANK*6-1:0] unread_q,
    input wire [NUM_RANK-1:0] give_back_q,
    input wire [NUM_RANK-1:0] pay_q,
    input wire [8:0] back_x2_q,
    input wire [8:0] back_x3_q,
    input wire [9:0] pull_floor_q,
    input wire hand_fall_q,
    input wire [QTR_W-1:0] timer_q,
    input wire tick,
    input wire grow
);

  reg  busy_d;
  reg  ref_rsp_owed;

  wire ref_take = ref_busy && !busy_d;
  wire ref_hs = ref_busy && ref_cmd_valid && eng_cmd_ready;
  wire rank_cke = phy_dfi_cke[ref_cmd_rank];

  // Decode an owner's write that turns CBT or write-leveling mode on, from the field descriptors
  wire [TBL_W-1:0] cbt_desc = csr_table[CBT_DESC*TBL_W+:TBL_W];
  wire [TBL_W-1:0] wrlev_desc = csr_table[WRLEV_DESC*TBL_W+:TBL_W];
  wire cbt_on = (own_cmd_addr == cbt_desc[5:0]) && own_cmd_data[cbt_desc[10:8]];
  wire wrlev_on = (own_cmd_addr == wrlev_desc[5:0]) && own_cmd_data[wrlev_desc[10:8]];
  wire own_entry = own_cmd_valid && (own_cmd_op == OP_MRW) && (cbt_on || wrlev_on);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_d <= 1'b0;
    end else begin
      busy_d <= ref_busy;
    end
  end

  // Count the arbiter's own response, which the owner must never see
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_rsp_owed <= 1'b0;
    end else if (ref_hs) begin
      ref_rsp_owed <= 1'b1;
    end else if (eng_rsp_valid) begin
      ref_rsp_owed <= 1'b0;
    end
  end

  // Take the port only between commands and probes of a warm run, or ahead of a mode entry
  a_take_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) ref_take |-> $past(
      seq_warm && seq_ref_open && dfi_cmd_idle && ((!own_cmd_valid && !own_ref_hold) || own_entry) &&
      phy_dfi_reset_n
  ))
  else $error("pgw_seq_ref: port taken while the owner or the engine was busy");

  // Never pass a mode entry on while the arbiter holds the port
  a_entry_held :
  assert property (@(posedge clk) disable iff (!rst_n) (ref_busy && own_entry) |-> !own_cmd_ready)
  else $error("pgw_seq_ref: mode entry passed while a refresh command was in flight");

  // Send only REFab and the MR4 read, to a rank with CKE high
  a_ops :
  assert property (@(posedge clk) disable iff (!rst_n)
      ref_hs |-> (ref_cmd_op == OP_REFAB) || (ref_cmd_op == OP_MRR))
  else $error("pgw_seq_ref: command %0d of its own", ref_cmd_op);

  a_cke :
  assert property (@(posedge clk) disable iff (!rst_n) ref_hs |-> rank_cke && phy_dfi_reset_n)
  else $error("pgw_seq_ref: command to rank %0d with CKE low or in reset", ref_cmd_rank);

  // Hold the command until the engine takes it
  a_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ref_busy && ref_cmd_valid && !eng_cmd_ready && !ref_rsp_owed) |=> ref_cmd_valid && $stable(
      {ref_cmd_op, ref_cmd_rank, ref_cmd_addr}
  ))
  else $error("pgw_seq_ref: own command dropped or changed before ready");

  // Keep the owner and the probe requests off while the port is taken
  a_owner_off :
  assert property (@(posedge clk) disable iff (!rst_n) ref_busy |-> !own_cmd_ready)
  else $error("pgw_seq_ref: owner command taken while the arbiter holds the port");

  a_probe_off :
  assert property (@(posedge clk) disable iff (!rst_n)
      ref_busy |-> !ref_prb_req_valid && !ref_prb_req_ready)
  else $error("pgw_seq_ref: probe request passed while the arbiter holds the port");

  // A request hidden while the port is free is hidden for the take
  a_probe_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!ref_busy && ((ref_prb_req_valid != edge_prb_req_valid) ||
      (ref_prb_req_ready != own_prb_req_ready))) |=> ref_busy)
  else $error("pgw_seq_ref: probe request hidden without a take");

  a_rsp_hidden :
  assert property (@(posedge clk) disable iff (!rst_n) (ref_rsp_owed && eng_rsp_valid) |-> !own_rsp_valid)
  else $error("pgw_seq_ref: the owner saw the response of a refresh command");

  a_rsp_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!ref_rsp_owed && !ref_busy) |-> (own_rsp_valid == eng_rsp_valid))
  else $error("pgw_seq_ref: owner response lost while the port is free");

  // Find the falls of mc_dfi_init_start and whether each ends a restart
  reg start_d;
  reg restart_seen;
  reg carry;

  wire fall = start_d && !mc_dfi_init_start;
  wire restart_fall = fall && (restart_seen || dfi_init_restart);
  wire hand_fall = fall && !restart_fall;
  wire runs = seq_warm || carry;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_d <= 1'b0;
      restart_seen <= 1'b0;
      carry <= 1'b0;
    end else begin
      start_d <= mc_dfi_init_start;
      if (fall) restart_seen <= 1'b0;
      else if (dfi_init_restart) restart_seen <= 1'b1;
      if (hand_fall || seq_init_accept) carry <= 1'b0;
      else if (restart_fall || (dfi_init_restart && seq_warm)) carry <= 1'b1;
    end
  end

  // Note the arbiter's command whose response is still owed
  reg [OP_W-1:0] owed_op;
  reg owed_rank;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_op <= OP_REFAB;
      owed_rank <= 1'b0;
    end else if (ref_hs) begin
      owed_op <= ref_cmd_op;
      owed_rank <= ref_cmd_rank;
    end
  end

  // Decode the MR4 refresh rate into a weight
  wire [TBL_W-1:0] rate_desc = csr_table[RATE_DESC*TBL_W+:TBL_W];
  wire [8:0] field_mask = (9'd2 << rate_desc[14:12]) - 9'd1;
  wire [7:0] field = (eng_rsp_data[7:0] >> rate_desc[10:8]) & field_mask[7:0];
  wire [2:0] new_weight = (field[2:0] < 3'd4) ? 3'd1 : ((field[2:0] == 3'd4) ? 3'd2 : 3'd4);
  wire read_back = ref_rsp_owed && eng_rsp_valid && (owed_op == OP_MRR);
  wire signed [11:0] floor_limit = -$signed({6'd0, csr_table[PULLIN_I*TBL_W+:4], 2'd0});

  // Keep the quarter timer at a restart's fall while the count runs
  a_restart_timer :
  assert property (@(posedge clk) disable iff (!rst_n)
      (restart_fall && runs) |=> (timer_q == $past(tick ? {{(QTR_W - 1) {1'b0}}, 1'b1} : timer_q + 1'b1)))
  else $error("pgw_seq_ref: quarter timer not kept at a restart's fall");

  a_fall_timer :
  assert property (@(posedge clk) disable iff (!rst_n)
      (hand_fall || (restart_fall && !runs)) |=> (timer_q == {{(QTR_W - 1) {1'b0}}, 1'b1}))
  else $error("pgw_seq_ref: quarter timer not restarted at a fall");

  // Grow the count in every clock only while it runs
  a_grow_runs :
  assert property (@(posedge clk) disable iff (!rst_n) grow == (tick && runs))
  else $error("pgw_seq_ref: count grows %0d with tick %0d, warm %0d, carry %0d", $sampled(grow), $sampled(tick),
              $sampled(seq_warm), $sampled(carry));

  genvar r;
  generate
    for (r = 0; r < NUM_RANK; r = r + 1) begin : g_count
      reg [2:0] weight;
      reg known;
      reg [5:0] unread;
      reg give;
      reg [8:0] surplus;

      wire read_done = read_back && (owed_rank == r);
      wire refab_sent = ref_hs && (ref_cmd_op == OP_REFAB) && (ref_cmd_rank == r);
      wire tick_unread = tick && runs && !known && (unread != 6'h3F);
      wire [5:0] unread_now = unread + {5'd0, tick_unread};

      // Follow the rank's weight and the surplus of its ticks weighed as 4
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          weight <= 3'd4;
          known <= 1'b0;
          unread <= 6'd0;
          give <= 1'b0;
          surplus <= 9'd0;
        end else begin
          give <= read_done && !hand_fall && phy_dfi_reset_n;
          if (read_done) surplus <= {3'd0, unread_now} * (3'd4 - new_weight);
          if (hand_fall) begin
            weight <= 3'd4;
            known <= 1'b0;
            unread <= 6'd0;
          end else if (read_done) begin
            weight <= new_weight;
            known <= 1'b1;
            unread <= 6'd0;
          end else if (!phy_dfi_reset_n) begin
            unread <= 6'd0;
          end else begin
            unread <= unread_now;
          end
        end
      end

      // Apply the tick, the REFab and the surplus in turn
      wire signed [11:0] view = $signed(count_view[r*10+:10]);
      wire signed [11:0] grown = (tick && runs) ? $signed({9'd0, weight}) : 12'sd0;
      wire signed [11:0] add_step = (view + grown > 12'sd255) ? 12'sd255 : view + grown;
      wire signed [11:0] pay_step = !refab_sent ? add_step :
          ((add_step - 12'sd4 < floor_limit) ? floor_limit : add_step - 12'sd4);
      wire signed [11:0] back = $signed({3'd0, surplus});
      wire signed [11:0] back_step = !give ? pay_step :
          ((pay_step - back < floor_limit) ? floor_limit : pay_step - back);
      wire signed [11:0] view_next = !phy_dfi_reset_n ? 12'sd0 : back_step;

      wire [2:0] weight_q_r = weight_q[r*3+:3];
      wire [5:0] unread_next = (read_done || !phy_dfi_reset_n) ? 6'd0 : unread_q[r*6+:6] + {5'd0, tick_unread};

      // Carry the count, the weight and the surplus state through a restart's fall
      a_restart_count :
      assert property (@(posedge clk) disable iff (!rst_n)
          restart_fall |=> (view == $past(view_next)))
      else $error("pgw_seq_ref: rank %0d count %0d after a restart's fall, expected %0d", r, view, $past(view_next));

      a_restart_weight :
      assert property (@(posedge clk) disable iff (!rst_n)
          restart_fall |=> (weight_q_r == $past(read_done ? new_weight : weight_q_r)))
      else $error("pgw_seq_ref: rank %0d weight not kept at a restart's fall", r);

      a_restart_unread :
      assert property (@(posedge clk) disable iff (!rst_n)
          restart_fall |=> (known_q[r] == $past(known_q[r] || read_done)) &&
          (unread_q[r*6+:6] == $past(unread_next)) && (give_back_q[r] == $past(read_done && phy_dfi_reset_n)))
      else $error("pgw_seq_ref: rank %0d surplus state not kept at a restart's fall", r);

      a_restart_model :
      assert property (@(posedge clk) disable iff (!rst_n)
          restart_fall |=> (weight_q_r == weight) && (known_q[r] == known) && (unread_q[r*6+:6] == unread))
      else $error("pgw_seq_ref: rank %0d weight or surplus state differs from the MR4 reads", r);

      // Start from zero after every other fall
      a_hand_count :
      assert property (@(posedge clk) disable iff (!rst_n)
          hand_fall |=> (view == 12'sd0) && (weight_q_r == 3'd4) && !known_q[r] && (unread_q[r*6+:6] == 6'd0) &&
          !give_back_q[r])
      else $error("pgw_seq_ref: rank %0d count or surplus state not cleared at a hand-over", r);

      // Compare the one-sum update with the in-turn one below the ceiling
      wire signed [11:0] stored = $signed(count_q[r*10+:10]);
      wire signed [11:0] base = hand_fall_q ? 12'sd0 : stored;
      wire lower = pay_q[r] && !hand_fall_q;
      wire [8:0] rtl_surplus = (weight_q_r == 3'd1) ? back_x3_q : ((weight_q_r == 3'd2) ? back_x2_q : 9'd0);
      wire signed [11:0] rtl_floor = $signed(pull_floor_q);
      wire signed [11:0] term_tick = grow ? $signed({9'd0, weight_q_r}) : 12'sd0;
      wire signed [11:0] turn_add = (base + term_tick > 12'sd255) ? 12'sd255 : base + term_tick;
      wire signed [11:0] turn_pay = !lower ? turn_add :
          ((turn_add - 12'sd4 < rtl_floor) ? rtl_floor : turn_add - 12'sd4);
      wire signed [11:0] term_back = $signed({3'd0, rtl_surplus});
      wire signed [11:0] turn_back = !give_back_q[r] ? turn_pay :
          ((turn_pay - term_back < rtl_floor) ? rtl_floor : turn_pay - term_back);

      a_one_sum :
      assert property (@(posedge clk) disable iff (!rst_n)
          (phy_dfi_reset_n && (base < 12'sd251)) |-> ($signed(count_next[r*10+:10]) == turn_back))
      else $error("pgw_seq_ref: rank %0d one-sum count %0d, in turn %0d", r, $signed(count_next[r*10+:10]), turn_back);

      // Keep the count between the pull-in floor and the ceiling
      a_count_bounds :
      assert property (@(posedge clk) disable iff (!rst_n)
          (view >= floor_limit) && (view <= 12'sd255) && (stored >= floor_limit) && (stored <= 12'sd255))
      else $error("pgw_seq_ref: rank %0d count %0d outside %0d to 255", r, view, floor_limit);
    end
  endgenerate

  // Cover refreshes in warm retrains
  c_refab_warm :
  cover property (@(posedge clk) disable iff (!rst_n)
      ref_cmd_valid && (ref_cmd_op == OP_REFAB) && seq_warm);

  c_ref_hold :
  cover property (@(posedge clk) disable iff (!rst_n) own_ref_hold);

  c_entry_pull :
  cover property (@(posedge clk) disable iff (!rst_n) ref_take && own_entry);

  c_restart_fall :
  cover property (@(posedge clk) disable iff (!rst_n) restart_fall && runs && (count_view != '0));

endmodule

bind pgw_seq_ref pgw_seq_ref_chk #(
    .NUM_RANK(NUM_RANK),
    .PHASES(PGW_PHASES),
    .OP_W(PGW_OP_W),
    .OP_MRR(PGW_OP_MRR),
    .OP_REFAB(PGW_OP_REFAB),
    .OP_MRW(PGW_OP_MRW),
    .TBL_BUS_W(PGW_TBL_BUS_W),
    .TBL_W(PGW_TBL_W),
    .CBT_DESC(PGW_TBL_FIELD + PGW_F_CBT),
    .WRLEV_DESC(PGW_TBL_FIELD + PGW_F_WRLEV),
    .RATE_DESC(PGW_TBL_FIELD + PGW_F_REF_RATE),
    .PULLIN_I(PGW_TBL_REF_PULLIN),
    .QTR_W(QTR_W)
) u_seq_ref_chk (
    .clk(clk),
    .rst_n(rst_n),
    .csr_table(csr_table),
    .seq_warm(seq_warm),
    .seq_ref_open(seq_ref_open),
    .own_ref_hold(own_ref_hold),
    .own_cmd_valid(own_cmd_valid),
    .own_cmd_op(own_cmd_op),
    .own_cmd_addr(own_cmd_addr),
    .own_cmd_data(own_cmd_data),
    .own_cmd_ready(own_cmd_ready),
    .ref_cmd_valid(ref_cmd_valid),
    .ref_cmd_op(ref_cmd_op),
    .ref_cmd_rank(ref_cmd_rank),
    .ref_cmd_addr(ref_cmd_addr),
    .eng_cmd_ready(eng_cmd_ready),
    .eng_rsp_valid(eng_rsp_valid),
    .own_rsp_valid(own_rsp_valid),
    .dfi_cmd_idle(dfi_cmd_idle),
    .edge_prb_req_valid(edge_prb_req_valid),
    .own_prb_req_ready(own_prb_req_ready),
    .ref_prb_req_valid(ref_prb_req_valid),
    .ref_prb_req_ready(ref_prb_req_ready),
    .phy_dfi_cke(phy_dfi_cke),
    .phy_dfi_reset_n(phy_dfi_reset_n),
    .ref_busy(ref_busy),
    .mc_dfi_init_start(mc_dfi_init_start),
    .dfi_init_restart(dfi_init_restart),
    .seq_init_accept(seq_init_accept),
    .eng_rsp_data(eng_rsp_data),
    .count_view(count_view),
    .count_q(count_q),
    .count_next(count_next),
    .weight_q(weight_q),
    .known_q(known_q),
    .unread_q(unread_q),
    .give_back_q(give_back_q),
    .pay_q(pay_q),
    .back_x2_q(back_x2_q),
    .back_x3_q(back_x3_q),
    .pull_floor_q(pull_floor_q),
    .hand_fall_q(hand_fall_q),
    .timer_q(timer_q),
    .tick(tick),
    .grow(grow)
);
