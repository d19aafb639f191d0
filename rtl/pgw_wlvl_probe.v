// Leveling and gate probe engine

module pgw_wlvl_probe (
    clk,
    rst_n,
    cfg_gate,
    cfg_trials,
    cfg_wlo,
    cfg_fb_lanes,
    cfg_rd_operand,
    probe_stop,
    probe_busy,
    probe_reads_idle,
    req_valid,
    probe_req_ready,
    req_mask,
    req_coarse_en,
    req_coarse,
    req_fine,
    probe_rsp_valid,
    probe_rsp_high,
    probe_cmd_valid,
    cmd_ready,
    probe_cmd_data,
    rsp_valid,
    probe_dly_valid,
    dly_req_ready,
    probe_dly_op,
    probe_dly_group,
    probe_dly_mask,
    probe_dly_codes,
    dly_rsp_valid,
    probe_dqs,
    phy_dq_sample,
    phy_gate_dqs,
    phy_trk_valid
);

  `include "pgw_defs.vh"
  `include "pgw_table.vh"

  localparam integer FB_LANES_W = PGW_BYTES * PGW_LANE_IDX_W;
  localparam integer BYTE_CNT_W = PGW_BYTES * PGW_CNT_W;
  localparam integer BYTE_COARSE_W = PGW_BYTES * PGW_COARSE_W;
  localparam integer BYTE_CODES_W = PGW_BYTES * PGW_TAP_W;
  localparam integer WAIT_W = 8;
  localparam integer READS_W = 5;

  input wire clk;
  input wire rst_n;

  // Configuration, stable through a step
  input wire cfg_gate;
  input wire [PGW_CNT_W-1:0] cfg_trials;
  input wire [WAIT_W-1:0] cfg_wlo;
  input wire [FB_LANES_W-1:0] cfg_fb_lanes;
  input wire [6:0] cfg_rd_operand;

  // Control
  input wire probe_stop;
  output wire probe_busy;
  output wire probe_reads_idle;

  // Probe requests, one byte per lane
  input wire req_valid;
  output wire probe_req_ready;
  input wire [PGW_BYTES-1:0] req_mask;
  input wire req_coarse_en;
  input wire [BYTE_COARSE_W-1:0] req_coarse;
  input wire [BYTE_CODES_W-1:0] req_fine;
  output wire probe_rsp_valid;
  output wire [BYTE_CNT_W-1:0] probe_rsp_high;

  // Read bursts on the command port
  output wire probe_cmd_valid;
  input wire cmd_ready;
  output wire [7:0] probe_cmd_data;
  input wire rsp_valid;

  // Code writes on the delay register port
  output wire probe_dly_valid;
  input wire dly_req_ready;
  output wire [2:0] probe_dly_op;
  output wire [PGW_GRP_W-1:0] probe_dly_group;
  output wire [PGW_LANES-1:0] probe_dly_mask;
  output wire [PGW_LANE_CODES_W-1:0] probe_dly_codes;
  input wire dly_rsp_valid;

  // Training sideband
  output wire [PGW_BYTES-1:0] probe_dqs;
  input wire [PGW_DQ_W-1:0] phy_dq_sample;
  input wire [PGW_BYTES-1:0] phy_gate_dqs;
  input wire phy_trk_valid;

  // Engine states
  localparam integer STATE_W = 3;
  localparam [STATE_W-1:0] P_IDLE = 3'd0;
  localparam [STATE_W-1:0] P_FINE = 3'd1;
  localparam [STATE_W-1:0] P_APPLY = 3'd2;
  localparam [STATE_W-1:0] P_START = 3'd3;
  localparam [STATE_W-1:0] P_TRIAL = 3'd4;

  integer y;

  reg [STATE_W-1:0] state_q;
  reg [PGW_BYTES-1:0] mask_q;
  reg [BYTE_CODES_W-1:0] fine_q;

  // Trial bookkeeping
  reg [PGW_CNT_W-1:0] sent_q;
  reg [PGW_CNT_W-1:0] taken_q;
  reg [PGW_CNT_W-1:0] answered_q;
  reg [BYTE_CNT_W-1:0] high_q;
  reg pulse_wait_q;
  reg [WAIT_W-1:0] timer_q;
  reg [READS_W-1:0] reads_q;

  // Ports
  reg cmd_valid_q;
  reg dly_valid_q;
  reg dly_wait_q;
  reg [2:0] dly_op_q;
  reg [PGW_GRP_W-1:0] dly_group_q;
  reg [PGW_LANES-1:0] dly_mask_q;
  reg [PGW_LANE_CODES_W-1:0] dly_codes_q;
  reg [PGW_BYTES-1:0] dqs_q;
  reg rsp_valid_q;
  reg [BYTE_CNT_W-1:0] rsp_high_q;

  wire cmd_hs = cmd_valid_q && cmd_ready;
  wire dly_hs = dly_valid_q && dly_req_ready;
  wire dly_idle = !dly_valid_q && !dly_wait_q;
  wire req_ready = (state_q == P_IDLE) && !probe_stop;
  wire req_hs = req_ready && req_valid;
  wire read_take = phy_trk_valid && (reads_q != {READS_W{1'b0}});
  wire [WAIT_W-1:0] wlo_eff = (cfg_wlo == {WAIT_W{1'b0}}) ? {{(WAIT_W - 1) {1'b0}}, 1'b1} : cfg_wlo;
  wire trials_done = (taken_q == cfg_trials) && (!cfg_gate || (answered_q == cfg_trials));

  // Pick the feedback level of each byte
  reg [PGW_BYTES-1:0] fb_level;
  always @(*) begin
    for (y = 0; y < PGW_BYTES; y = y + 1) begin
      fb_level[y] = phy_dq_sample[cfg_fb_lanes[y*PGW_LANE_IDX_W+:PGW_LANE_IDX_W]];
    end
  end

  // Spread the byte codes over the lanes of a delay write
  reg [PGW_LANE_CODES_W-1:0] coarse_lanes;
  reg [PGW_LANE_CODES_W-1:0] fine_lanes;
  always @(*) begin
    coarse_lanes = {PGW_LANE_CODES_W{1'b0}};
    fine_lanes   = {PGW_LANE_CODES_W{1'b0}};
    for (y = 0; y < PGW_BYTES; y = y + 1) begin
      coarse_lanes[y*PGW_TAP_W+:PGW_TAP_W] = {
        {(PGW_TAP_W - PGW_COARSE_W) {1'b0}}, req_coarse[y*PGW_COARSE_W+:PGW_COARSE_W]
      };
      fine_lanes[y*PGW_TAP_W+:PGW_TAP_W] = fine_q[y*PGW_TAP_W+:PGW_TAP_W];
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

  // Count the bursts whose samples are still to come. The count also runs
  // after a stop, so that a late sample never lands in a later probe.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_q <= {READS_W{1'b0}};
    end else if (cmd_hs && !read_take) begin
      reads_q <= reads_q + 1'b1;
    end else if (!cmd_hs && read_take) begin
      reads_q <= reads_q - 1'b1;
    end
  end

  // Probe sequence
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= P_IDLE;
      mask_q <= {PGW_BYTES{1'b0}};
      fine_q <= {BYTE_CODES_W{1'b0}};
      sent_q <= {PGW_CNT_W{1'b0}};
      taken_q <= {PGW_CNT_W{1'b0}};
      answered_q <= {PGW_CNT_W{1'b0}};
      high_q <= {BYTE_CNT_W{1'b0}};
      pulse_wait_q <= 1'b0;
      timer_q <= {WAIT_W{1'b0}};
      cmd_valid_q <= 1'b0;
      dly_valid_q <= 1'b0;
      dly_op_q <= PGW_DLY_WRITE;
      dly_group_q <= PGW_GRP_WDQS;
      dly_mask_q <= {PGW_LANES{1'b0}};
      dly_codes_q <= {PGW_LANE_CODES_W{1'b0}};
      dqs_q <= {PGW_BYTES{1'b0}};
      rsp_valid_q <= 1'b0;
      rsp_high_q <= {BYTE_CNT_W{1'b0}};
    end else begin
      rsp_valid_q <= 1'b0;
      dqs_q <= {PGW_BYTES{1'b0}};
      if (cmd_hs) begin
        cmd_valid_q <= 1'b0;
      end
      if (dly_hs) begin
        dly_valid_q <= 1'b0;
      end

      // Follow the request while idle, so that a stop stays off the code path
      if (state_q == P_IDLE) begin
        mask_q <= req_mask;
        fine_q <= req_fine;
      end

      if (probe_stop) begin
        // Start nothing new. A presented burst or code write stays up until
        // it is taken, because the port may already be serving it.
        state_q <= P_IDLE;
        pulse_wait_q <= 1'b0;
      end else begin
        case (state_q)
          // Take the request and write the coarse fields first
          P_IDLE: begin
            if (req_hs) begin
              if (req_coarse_en) begin
                dly_valid_q <= 1'b1;
                dly_op_q <= PGW_DLY_WRITE;
                dly_group_q <= PGW_GRP_GATE_COARSE;
                dly_mask_q <= {{(PGW_LANES - PGW_BYTES) {1'b0}}, req_mask};
                dly_codes_q <= coarse_lanes;
              end
              state_q <= P_FINE;
            end
          end

          P_FINE: begin
            if (dly_idle) begin
              dly_valid_q <= 1'b1;
              dly_op_q <= PGW_DLY_WRITE;
              dly_group_q <= cfg_gate ? PGW_GRP_GATE : PGW_GRP_WDQS;
              dly_mask_q <= {{(PGW_LANES - PGW_BYTES) {1'b0}}, mask_q};
              dly_codes_q <= fine_lanes;
              state_q <= P_APPLY;
            end
          end

          P_APPLY: begin
            if (dly_idle) begin
              dly_valid_q <= 1'b1;
              dly_op_q <= PGW_DLY_APPLY;
              state_q <= P_START;
            end
          end

          P_START: begin
            if (dly_idle) begin
              sent_q <= {PGW_CNT_W{1'b0}};
              taken_q <= {PGW_CNT_W{1'b0}};
              answered_q <= {PGW_CNT_W{1'b0}};
              high_q <= {BYTE_CNT_W{1'b0}};
              pulse_wait_q <= 1'b0;
              state_q <= P_TRIAL;
            end
          end

          // Send the trials and count the high samples
          P_TRIAL: begin
            if (cfg_gate) begin
              if (!cmd_valid_q && (sent_q != cfg_trials)) begin
                cmd_valid_q <= 1'b1;
              end
              if (cmd_hs) begin
                sent_q <= sent_q + 1'b1;
              end
              if (rsp_valid) begin
                answered_q <= answered_q + 1'b1;
              end
              if (read_take) begin
                taken_q <= taken_q + 1'b1;
                for (y = 0; y < PGW_BYTES; y = y + 1) begin
                  if (phy_gate_dqs[y]) begin
                    high_q[y*PGW_CNT_W+:PGW_CNT_W] <= high_q[y*PGW_CNT_W+:PGW_CNT_W] + 1'b1;
                  end
                end
              end
            end else begin
              if (!pulse_wait_q && (sent_q != cfg_trials)) begin
                dqs_q <= mask_q;
                timer_q <= wlo_eff;
                pulse_wait_q <= 1'b1;
                sent_q <= sent_q + 1'b1;
              end
              if (pulse_wait_q) begin
                if (timer_q == {WAIT_W{1'b0}}) begin
                  pulse_wait_q <= 1'b0;
                  taken_q <= taken_q + 1'b1;
                  for (y = 0; y < PGW_BYTES; y = y + 1) begin
                    if (fb_level[y]) begin
                      high_q[y*PGW_CNT_W+:PGW_CNT_W] <= high_q[y*PGW_CNT_W+:PGW_CNT_W] + 1'b1;
                    end
                  end
                end else begin
                  timer_q <= timer_q - 1'b1;
                end
              end
            end
            if (trials_done && !cmd_valid_q && !pulse_wait_q) begin
              rsp_valid_q <= 1'b1;
              rsp_high_q <= high_q;
              state_q <= P_IDLE;
            end
          end

          default: begin
            state_q <= P_IDLE;
          end
        endcase
      end
    end
  end

  assign probe_busy = (state_q != P_IDLE) || cmd_valid_q || !dly_idle || rsp_valid_q;
  assign probe_reads_idle = (reads_q == {READS_W{1'b0}});

  assign probe_req_ready = req_ready;
  assign probe_rsp_valid = rsp_valid_q;
  assign probe_rsp_high = rsp_high_q;

  assign probe_cmd_valid = cmd_valid_q;
  assign probe_cmd_data = {1'b0, cfg_rd_operand};

  assign probe_dly_valid = dly_valid_q;
  assign probe_dly_op = dly_op_q;
  assign probe_dly_group = dly_group_q;
  assign probe_dly_mask = dly_mask_q;
  assign probe_dly_codes = dly_codes_q;

  assign probe_dqs = dqs_q;

endmodule
