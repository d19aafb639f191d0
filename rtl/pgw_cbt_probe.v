// Command bus training probe engine

module pgw_cbt_probe (
    clk,
    rst_n,
    probe_mode,
    probe_enable,
    probe_stop,
    probe_prime,
    probe_prime_done,
    probe_clip_clear,
    probe_clip,
    probe_busy,
    cfg_trials,
    cfg_cs_pattern,
    cfg_fb_lanes,
    cfg_deskew,
    prb_req_valid,
    probe_prb_req_ready,
    prb_req_mask,
    prb_req_codes,
    probe_prb_rsp_valid,
    probe_prb_rsp_count,
    probe_pat_start,
    gen_valid,
    probe_gen_ready,
    gen_data,
    probe_cmp_valid,
    probe_cmp_ca,
    res_valid,
    res_count,
    res_all_count,
    probe_cmd_valid,
    cmd_ready,
    probe_cmd_ca,
    rsp_valid,
    rsp_data,
    phy_dq_sample,
    probe_dly_valid,
    dly_req_ready,
    probe_dly_op,
    probe_dly_group,
    probe_dly_mask,
    probe_dly_codes,
    dly_rsp_valid
);

  `include "pgw_defs.vh"
  `include "pgw_table.vh"

  // Probe modes, every other value probes the lanes' own codes
  localparam [1:0] MODE_CS = 2'd0;
  localparam [1:0] MODE_COLUMN = 2'd2;

  localparam integer FB_LANES_W = PGW_CA_W * PGW_LANE_IDX_W;
  localparam integer DESKEW_W = PGW_CA_W * PGW_TAP_W;
  localparam integer SUM_W = PGW_TAP_W + 1;
  localparam [SUM_W-1:0] OFFSET_ZERO = 8'd64;
  localparam [SUM_W-1:0] OFFSET_TOP = 8'd191;
  localparam [PGW_TAP_W-1:0] CODE_MAX = 7'd127;
  localparam [PGW_CA_W-1:0] LANE_MASK_FIRST = 6'h15;
  localparam [PGW_CA_W-1:0] LANE_MASK_SECOND = 6'h2A;

  input wire clk;
  input wire rst_n;

  // Control from the sweep
  input wire [1:0] probe_mode;
  input wire probe_enable;
  input wire probe_stop;
  input wire probe_prime;
  output wire probe_prime_done;
  input wire probe_clip_clear;
  output wire probe_clip;
  output wire probe_busy;

  // Configuration, stable through a search
  input wire [PGW_CNT_W-1:0] cfg_trials;
  input wire [PGW_CA_W-1:0] cfg_cs_pattern;
  input wire [FB_LANES_W-1:0] cfg_fb_lanes;
  input wire [DESKEW_W-1:0] cfg_deskew;

  // Probe port of the edge search
  input wire prb_req_valid;
  output wire probe_prb_req_ready;
  input wire [PGW_LANES-1:0] prb_req_mask;
  input wire [PGW_LANE_CODES_W-1:0] prb_req_codes;
  output wire probe_prb_rsp_valid;
  output wire [PGW_LANE_CNT_W-1:0] probe_prb_rsp_count;

  // Pattern unit
  output wire probe_pat_start;
  input wire gen_valid;
  output wire probe_gen_ready;
  // A CA trial uses only beat 0 of lanes 0 to 5
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [PGW_BEATS*PGW_LANES-1:0] gen_data;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire probe_cmp_valid;
  output wire [PGW_CA_W-1:0] probe_cmp_ca;
  input wire res_valid;
  input wire [PGW_LANE_CNT_W-1:0] res_count;
  input wire [PGW_CNT_W-1:0] res_all_count;

  // CBT pulses on the command port
  output wire probe_cmd_valid;
  input wire cmd_ready;
  output wire [PGW_CA_W-1:0] probe_cmd_ca;
  input wire rsp_valid;
  input wire [15:0] rsp_data;
  input wire [PGW_DQ_W-1:0] phy_dq_sample;

  // Code writes on the delay register port
  output wire probe_dly_valid;
  input wire dly_req_ready;
  output wire [2:0] probe_dly_op;
  output wire [PGW_GRP_W-1:0] probe_dly_group;
  output wire [PGW_LANES-1:0] probe_dly_mask;
  output wire [PGW_LANE_CODES_W-1:0] probe_dly_codes;
  input wire dly_rsp_valid;

  // Engine states
  localparam integer STATE_W = 3;
  localparam [STATE_W-1:0] P_IDLE = 3'd0;
  localparam [STATE_W-1:0] P_MAP = 3'd1;
  localparam [STATE_W-1:0] P_WRITE = 3'd2;
  localparam [STATE_W-1:0] P_APPLY = 3'd3;
  localparam [STATE_W-1:0] P_PULSE = 3'd4;
  localparam [STATE_W-1:0] P_PRIME = 3'd5;

  integer i;

  reg [STATE_W-1:0] state_q;
  reg act_q;
  reg [PGW_LANES-1:0] mask_q;
  reg [PGW_LANE_CODES_W-1:0] codes_q;
  reg clip_q;

  // CS pulse bookkeeping
  reg [PGW_CA_W-1:0] ref_q;
  reg [PGW_CA_W-1:0] captured_q;
  reg seen_q;
  reg [PGW_CA_W-1:0] lanes_q;
  reg mask_second_q;
  reg [PGW_CNT_W-1:0] sent_q;
  reg [PGW_CNT_W-1:0] recv_q;
  reg [PGW_CNT_W-1:0] pass_q;

  // Ports
  reg cmd_valid_q;
  reg [PGW_CA_W-1:0] cmd_ca_q;
  reg dly_valid_q;
  reg dly_wait_q;
  reg [2:0] dly_op_q;
  reg [PGW_GRP_W-1:0] dly_group_q;
  reg [PGW_LANES-1:0] dly_mask_q;
  reg [PGW_LANE_CODES_W-1:0] dly_codes_q;
  reg rsp_valid_q;
  reg [PGW_LANE_CNT_W-1:0] rsp_count_q;
  reg pat_start_q;
  reg pat_run_q;
  reg cmp_valid_q;
  reg [PGW_CA_W-1:0] cmp_ca_q;
  reg prime_done_q;

  wire cmd_hs = cmd_valid_q && cmd_ready;
  wire dly_hs = dly_valid_q && dly_req_ready;
  wire prb_ready = probe_enable && (state_q == P_IDLE) && !probe_stop;
  wire prb_hs = prb_ready && prb_req_valid;
  wire cs_mode = (probe_mode == MODE_CS);
  wire gen_ready = (state_q == P_PULSE) && !cs_mode && pat_run_q && !cmd_valid_q && !probe_stop;
  wire gen_hs = gen_ready && gen_valid;

  // Map the DQ sample back to CA bits
  reg [PGW_CA_W-1:0] fb_ca;
  always @(*) begin
    for (i = 0; i < PGW_CA_W; i = i + 1) begin
      fb_ca[i] = rsp_data[cfg_fb_lanes[i*PGW_LANE_IDX_W+:PGW_LANE_IDX_W]];
    end
  end

  // Keep the feedback lanes' level
  reg [PGW_CA_W-1:0] lanes_ca;
  always @(*) begin
    for (i = 0; i < PGW_CA_W; i = i + 1) begin
      lanes_ca[i] = phy_dq_sample[cfg_fb_lanes[i*PGW_LANE_IDX_W+:PGW_LANE_IDX_W]];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lanes_q <= {PGW_CA_W{1'b0}};
    end else begin
      lanes_q <= lanes_ca;
    end
  end

  // Pick each CS pulse's pattern away from the lanes' level
  wire [PGW_CA_W-1:0] prime_base = ~cfg_cs_pattern;
  wire [PGW_CA_W-1:0] prime_ca = (prime_base == lanes_q) ? (prime_base ^ LANE_MASK_FIRST) : prime_base;
  wire [PGW_CA_W-1:0] scored_base = ~captured_q;
  wire scored_masked = (scored_base == ref_q);
  wire [PGW_CA_W-1:0] scored_mask = mask_second_q ? LANE_MASK_SECOND : LANE_MASK_FIRST;
  wire [PGW_CA_W-1:0] scored_ca = scored_masked ? (scored_base ^ scored_mask) : scored_base;

  // Turn a column into the six CA codes, each held at the ends
  wire [PGW_TAP_W-1:0] column = codes_q[PGW_TAP_W-1:0];
  reg [PGW_LANE_CODES_W-1:0] column_codes;
  reg column_clip;
  reg [SUM_W-1:0] column_sum;
  always @(*) begin
    column_codes = {PGW_LANE_CODES_W{1'b0}};
    column_clip  = 1'b0;
    column_sum   = {SUM_W{1'b0}};
    for (i = 0; i < PGW_CA_W; i = i + 1) begin
      column_sum = {1'b0, cfg_deskew[i*PGW_TAP_W+:PGW_TAP_W]} + {1'b0, column};
      if (column_sum < OFFSET_ZERO) begin
        column_codes[i*PGW_TAP_W+:PGW_TAP_W] = {PGW_TAP_W{1'b0}};
        column_clip = 1'b1;
      end else if (column_sum > OFFSET_TOP) begin
        column_codes[i*PGW_TAP_W+:PGW_TAP_W] = CODE_MAX;
        column_clip = 1'b1;
      end else begin
        column_codes[i*PGW_TAP_W+:PGW_TAP_W] = column_sum[PGW_TAP_W-1:0] - OFFSET_ZERO[PGW_TAP_W-1:0];
      end
    end
  end

  // Wait for the delay unit's response
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dly_wait_q <= 1'b0;
    end else begin
      dly_wait_q <= (dly_wait_q || dly_hs) && !dly_rsp_valid;
    end
  end
  wire dly_idle = !dly_valid_q && !dly_wait_q;

  // Keep the row's clipped flag
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clip_q <= 1'b0;
    end else if (probe_clip_clear) begin
      clip_q <= 1'b0;
    end else if ((state_q == P_MAP) && (probe_mode == MODE_COLUMN) && column_clip) begin
      clip_q <= 1'b1;
    end
  end

  // Probe sequence
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= P_IDLE;
      act_q <= 1'b0;
      mask_q <= {PGW_LANES{1'b0}};
      codes_q <= {PGW_LANE_CODES_W{1'b0}};
      ref_q <= {PGW_CA_W{1'b0}};
      captured_q <= {PGW_CA_W{1'b0}};
      seen_q <= 1'b0;
      mask_second_q <= 1'b0;
      sent_q <= {PGW_CNT_W{1'b0}};
      recv_q <= {PGW_CNT_W{1'b0}};
      pass_q <= {PGW_CNT_W{1'b0}};
      cmd_valid_q <= 1'b0;
      cmd_ca_q <= {PGW_CA_W{1'b0}};
      dly_valid_q <= 1'b0;
      dly_op_q <= PGW_DLY_WRITE;
      dly_group_q <= PGW_GRP_CA;
      dly_mask_q <= {PGW_LANES{1'b0}};
      dly_codes_q <= {PGW_LANE_CODES_W{1'b0}};
      rsp_valid_q <= 1'b0;
      rsp_count_q <= {PGW_LANE_CNT_W{1'b0}};
      pat_start_q <= 1'b0;
      pat_run_q <= 1'b0;
      cmp_valid_q <= 1'b0;
      cmp_ca_q <= {PGW_CA_W{1'b0}};
      prime_done_q <= 1'b0;
    end else begin
      rsp_valid_q  <= 1'b0;
      pat_start_q  <= 1'b0;
      cmp_valid_q  <= 1'b0;
      prime_done_q <= 1'b0;
      if (cmd_hs) begin
        cmd_valid_q <= 1'b0;
      end
      if (dly_hs) begin
        dly_valid_q <= 1'b0;
      end

      if (probe_stop) begin
        // Start nothing new. A presented pulse or code write stays up until
        // it is taken, because the port may already be serving it.
        state_q   <= P_IDLE;
        act_q     <= 1'b0;
        pat_run_q <= 1'b0;
      end else begin
        case (state_q)
          P_IDLE: begin
            if (probe_prime) begin
              state_q <= P_PRIME;
              act_q   <= 1'b0;
            end else if (prb_hs) begin
              mask_q  <= prb_req_mask;
              codes_q <= prb_req_codes;
              state_q <= P_MAP;
            end
          end

          // Send the priming pulse and keep its feedback as the reference
          P_PRIME: begin
            if (!act_q) begin
              cmd_valid_q <= 1'b1;
              cmd_ca_q <= prime_ca;
              act_q <= 1'b1;
            end else if (rsp_valid) begin
              ref_q <= fb_ca;
              captured_q <= cmd_ca_q;
              seen_q <= 1'b0;
              mask_second_q <= 1'b0;
              prime_done_q <= 1'b1;
              state_q <= P_IDLE;
              act_q <= 1'b0;
            end
          end

          // Pick the group, lanes and codes of the probe
          P_MAP: begin
            dly_valid_q <= 1'b1;
            dly_op_q <= PGW_DLY_WRITE;
            case (probe_mode)
              MODE_CS: begin
                dly_group_q <= PGW_GRP_CS;
                dly_mask_q  <= {{(PGW_LANES - 1) {1'b0}}, 1'b1};
                dly_codes_q <= codes_q;
              end
              MODE_COLUMN: begin
                dly_group_q <= PGW_GRP_CA;
                dly_mask_q  <= {{(PGW_LANES - PGW_CA_W) {1'b0}}, {PGW_CA_W{1'b1}}};
                dly_codes_q <= column_codes;
              end
              default: begin
                dly_group_q <= PGW_GRP_CA;
                dly_mask_q  <= mask_q & {{(PGW_LANES - PGW_CA_W) {1'b0}}, {PGW_CA_W{1'b1}}};
                dly_codes_q <= codes_q;
              end
            endcase
            state_q <= P_WRITE;
          end

          P_WRITE: begin
            if (dly_idle) begin
              dly_valid_q <= 1'b1;
              dly_op_q <= PGW_DLY_APPLY;
              state_q <= P_APPLY;
            end
          end

          P_APPLY: begin
            if (dly_idle) begin
              sent_q <= {PGW_CNT_W{1'b0}};
              recv_q <= {PGW_CNT_W{1'b0}};
              pass_q <= {PGW_CNT_W{1'b0}};
              pat_start_q <= !cs_mode;
              pat_run_q <= !cs_mode;
              state_q <= P_PULSE;
            end
          end

          // Send the trials and collect the counts
          P_PULSE: begin
            if (cs_mode) begin
              // Send each CS pulse once the one before has returned, with the
              // complement of the last captured pattern, so that a capture
              // inverts every feedback bit and a missed pulse changes none.
              // A complement equal to the lanes' level goes out with
              // alternate bits flipped, 0x15 and 0x2A in turn, so that a
              // device that inverts every CA bit still changes the lanes.
              if (!cmd_valid_q && (sent_q != cfg_trials) && (sent_q == recv_q)) begin
                cmd_valid_q <= 1'b1;
                cmd_ca_q <= scored_ca;
                sent_q <= sent_q + 1'b1;
                if (scored_masked) begin
                  mask_second_q <= !mask_second_q;
                end
              end

              // Count a pulse as passed when any lane changed, because a CA
              // bit at the edge of its eye can flip on its own. Until the
              // lanes first change after the priming pulse, take every pulse
              // as captured, so that the patterns alternate even when a missed
              // priming pulse left the lanes at what one of them reproduces.
              if (rsp_valid) begin
                ref_q  <= fb_ca;
                recv_q <= recv_q + 1'b1;
                if (fb_ca != ref_q) begin
                  captured_q <= cmd_ca_q;
                  seen_q <= 1'b1;
                  pass_q <= pass_q + 1'b1;
                end else if (!seen_q) begin
                  captured_q <= cmd_ca_q;
                end
              end
              if ((recv_q == cfg_trials) && (sent_q == cfg_trials)) begin
                rsp_valid_q <= 1'b1;
                rsp_count_q <= {{(PGW_LANE_CNT_W - PGW_CNT_W) {1'b0}}, pass_q};
                state_q <= P_IDLE;
              end
            end else begin
              // Invert every odd trial of the probe, so that a missed
              // capture, which repeats the previous feedback, fails even
              // when the pattern unit sends the same value twice.
              if (gen_hs) begin
                cmd_valid_q <= 1'b1;
                cmd_ca_q <= gen_data[PGW_CA_W-1:0] ^ {PGW_CA_W{sent_q[0]}};
                sent_q <= sent_q + 1'b1;
              end
              if (rsp_valid) begin
                cmp_valid_q <= 1'b1;
                cmp_ca_q <= fb_ca ^ {PGW_CA_W{recv_q[0]}};
                recv_q <= recv_q + 1'b1;
              end
              if (res_valid) begin
                rsp_valid_q <= 1'b1;
                pat_run_q   <= 1'b0;
                if (probe_mode == MODE_COLUMN) begin
                  rsp_count_q <= {{(PGW_LANE_CNT_W - PGW_CNT_W) {1'b0}}, res_all_count};
                end else begin
                  rsp_count_q <= res_count;
                end
                state_q <= P_IDLE;
              end
            end
          end

          default: begin
            state_q <= P_IDLE;
            act_q   <= 1'b0;
          end
        endcase
      end
    end
  end

  assign probe_prime_done = prime_done_q;
  assign probe_clip = clip_q;
  assign probe_busy = (state_q != P_IDLE) || cmd_valid_q || !dly_idle || rsp_valid_q;

  assign probe_prb_req_ready = prb_ready;
  assign probe_prb_rsp_valid = rsp_valid_q;
  assign probe_prb_rsp_count = rsp_count_q;

  assign probe_pat_start = pat_start_q;
  assign probe_gen_ready = gen_ready;
  assign probe_cmp_valid = cmp_valid_q;
  assign probe_cmp_ca = cmp_ca_q;

  assign probe_cmd_valid = cmd_valid_q;
  assign probe_cmd_ca = cmd_ca_q;

  assign probe_dly_valid = dly_valid_q;
  assign probe_dly_op = dly_op_q;
  assign probe_dly_group = dly_group_q;
  assign probe_dly_mask = dly_mask_q;
  assign probe_dly_codes = dly_codes_q;

endmodule
