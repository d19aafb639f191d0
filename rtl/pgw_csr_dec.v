// APB address decode

module pgw_csr_dec (
    paddr,
    pwrite,
    pwdata,
    pstrb,
    pprot,
    trk_dec_hit,
    trk_dec_idx,
    trk_dec_unit_bad,
    trk_dec_read_only,
    trk_dec_guarded,
    dec_sel,
    dec_idx,
    dec_guarded,
    dec_err
);

  parameter integer NUM_CH = 4;
  parameter integer NUM_RANK = 2;

  `include "pgw_defs.vh"
  `include "pgw_table.vh"
  `include "pgw_regs.vh"
  `include "pgw_csr_sel.vh"

  localparam integer IDX_W = PGW_RES_ADDR_W;
  localparam integer CH_NUM_W = 2;

  // Address fields
  localparam integer WORD_LSB = 2;
  localparam integer WDOG_BLOCK_LSB = 6;
  localparam integer CH_BLOCK_LSB = 8;
  localparam integer CH_STRIDE_LSB = 5;
  localparam integer WINDOW_LSB = 12;
  localparam integer RS_WINDOW_LSB = 10;

  // Limits of the indexed blocks
  localparam [2:0] CH_LIMIT = NUM_CH[2:0];
  localparam [IDX_W-1:0] TBL_LIMIT = PGW_TBL_ENTRIES[IDX_W-1:0];
  localparam [3:0] WDOG_LIMIT = PGW_NUM_WDOG[3:0];

  // Setup cycle of the access
  input wire [PGW_APB_ADDR_W-1:0] paddr;
  input wire pwrite;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the fields that a write can refuse are read here
  input wire [PGW_APB_DATA_W-1:0] pwdata;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [3:0] pstrb;
  input wire [2:0] pprot;

  // Update window and tracking block
  input wire trk_dec_hit;
  input wire [IDX_W-1:0] trk_dec_idx;
  input wire trk_dec_unit_bad;
  input wire trk_dec_read_only;
  input wire trk_dec_guarded;

  // Register select and checks
  output reg [SEL_W-1:0] dec_sel;
  output reg [IDX_W-1:0] dec_idx;
  output reg dec_guarded;
  output wire dec_err;

  // Ignore the byte offset and the protection attributes
  wire unused_apb = &{1'b0, paddr[WORD_LSB-1:0], pprot};

  // Decode the address
  reg dec_unit_bad;
  reg dec_read_only;
  reg dec_trial_bad;
  reg dec_cbt_bad;
  reg dec_dqv_bad;

  wire [2:0] dec_chan = paddr[CH_BLOCK_LSB-1:CH_STRIDE_LSB];
  wire [4:0] dec_chan_ofs = {paddr[CH_STRIDE_LSB-1:WORD_LSB], 2'b00};
  wire [3:0] dec_wdog = paddr[WDOG_BLOCK_LSB-1:WORD_LSB];
  wire [IDX_W-1:0] dec_word = paddr[WINDOW_LSB-1:WORD_LSB];
  wire [PGW_APB_ADDR_W-1:WDOG_BLOCK_LSB] addr_wdog_block = paddr[PGW_APB_ADDR_W-1:WDOG_BLOCK_LSB];
  wire [PGW_APB_ADDR_W-1:CH_BLOCK_LSB] addr_page = paddr[PGW_APB_ADDR_W-1:CH_BLOCK_LSB];
  wire [PGW_APB_ADDR_W-1:WINDOW_LSB] addr_window = paddr[PGW_APB_ADDR_W-1:WINDOW_LSB];
  wire in_wdog_block = addr_wdog_block == PGW_REG_WDOG_BASE[PGW_APB_ADDR_W-1:WDOG_BLOCK_LSB];
  wire in_chan_block = addr_page == PGW_REG_CH_BASE[PGW_APB_ADDR_W-1:CH_BLOCK_LSB];
  wire in_table_window = addr_window == PGW_REG_TABLE_BASE[PGW_APB_ADDR_W-1:WINDOW_LSB];
  wire in_results_window = addr_window == PGW_REG_RESULTS_BASE[PGW_APB_ADDR_W-1:WINDOW_LSB];
  wire in_map_window = addr_window == PGW_REG_EYE_MAP_BASE[PGW_APB_ADDR_W-1:WINDOW_LSB];
  wire in_rows_window = paddr[PGW_APB_ADDR_W-1:RS_WINDOW_LSB] ==
      PGW_REG_EYE_ROWS_BASE[PGW_APB_ADDR_W-1:RS_WINDOW_LSB];
  wire [1:0] dec_rows_chan = paddr[RS_WINDOW_LSB-1-:2];

  always @(*) begin
    dec_sel = SEL_NONE;
    dec_idx = {IDX_W{1'b0}};
    dec_unit_bad = 1'b0;

    if (in_wdog_block) begin
      if (dec_wdog < WDOG_LIMIT) begin
        dec_sel = SEL_WDOG;
        dec_idx = {{(IDX_W - 4) {1'b0}}, dec_wdog};
      end
    end else if (in_chan_block) begin
      dec_idx = {{(IDX_W - 3) {1'b0}}, dec_chan};
      dec_unit_bad = dec_chan >= CH_LIMIT;
      case (dec_chan_ofs)
        PGW_REG_CH_STATE[4:0]: dec_sel = SEL_CH_STATE;
        PGW_REG_CH_STEP_STATUS[4:0]: dec_sel = SEL_CH_STEP_STATUS;
        PGW_REG_CH_BLACKOUT[4:0]: dec_sel = SEL_CH_BLACKOUT;
        PGW_REG_CH_TIME[4:0]: dec_sel = SEL_CH_TIME;
        PGW_REG_CH_EDGE[4:0]: dec_sel = SEL_CH_EDGE;
        PGW_REG_CH_EYE[4:0]: dec_sel = SEL_CH_EYE;
        default: dec_sel = SEL_NONE;
      endcase
    end else if (in_table_window) begin
      if (dec_word < TBL_LIMIT) begin
        dec_sel = SEL_TABLE;
        dec_idx = dec_word;
      end
    end else if (in_results_window) begin
      dec_sel = SEL_RESULTS;
      dec_idx = dec_word;
      dec_unit_bad = ({1'b0, dec_word[IDX_W-1-:CH_NUM_W]} >= CH_LIMIT) ||
          (NUM_RANK == 1 && dec_word[PGW_SLOT_W+1]);
    end else if (in_map_window) begin
      dec_sel = SEL_EYE_MAP;
      dec_idx = dec_word;
    end else if (in_rows_window) begin
      dec_sel = SEL_EYE_ROWS;
      dec_idx = dec_word;
      dec_unit_bad = {1'b0, dec_rows_chan} >= CH_LIMIT;
    end else begin
      case ({
        paddr[PGW_APB_ADDR_W-1:WORD_LSB], 2'b00
      })
        PGW_REG_ID: dec_sel = SEL_ID;
        PGW_REG_BUILD: dec_sel = SEL_BUILD;
        PGW_REG_CTRL: dec_sel = SEL_CTRL;
        PGW_REG_ABORT: dec_sel = SEL_ABORT;
        PGW_REG_IRQ_STATUS: dec_sel = SEL_IRQ_STATUS;
        PGW_REG_IRQ_MASK: dec_sel = SEL_IRQ_MASK;
        PGW_REG_STEP_EN: dec_sel = SEL_STEP_EN;
        PGW_REG_TRIAL_CFG: dec_sel = SEL_TRIAL_CFG;
        PGW_REG_PAT_CFG: dec_sel = SEL_PAT_CFG;
        PGW_REG_RETRY_CFG: dec_sel = SEL_RETRY_CFG;
        PGW_REG_CBT_CFG: dec_sel = SEL_CBT_CFG;
        PGW_REG_VREF_CA_MAP: dec_sel = SEL_VREF_CA_MAP;
        PGW_REG_VREF_DQ_MAP: dec_sel = SEL_VREF_DQ_MAP;
        PGW_REG_HVREF_MAP: dec_sel = SEL_HVREF_MAP;
        PGW_REG_DEFAULT_CODE: dec_sel = SEL_DEFAULT_CODE;
        PGW_REG_BLACKOUT_LIMIT: dec_sel = SEL_BLACKOUT_LIMIT;
        PGW_REG_STEP_LIMIT: dec_sel = SEL_STEP_LIMIT;
        PGW_REG_EYE_ROW_LO: dec_sel = SEL_EYE_ROW_LO;
        PGW_REG_EYE_ROW_HI: dec_sel = SEL_EYE_ROW_HI;
        PGW_REG_EYE_COL_LO: dec_sel = SEL_EYE_COL_LO;
        PGW_REG_EYE_COL_HI: dec_sel = SEL_EYE_COL_HI;
        PGW_REG_EYE_CFG: dec_sel = SEL_EYE_CFG;
        PGW_REG_CLK_STATE: dec_sel = SEL_CLK_STATE;
        PGW_REG_CLK_COUNT: dec_sel = SEL_CLK_COUNT;
        PGW_REG_RDQ_CFG: dec_sel = SEL_RDQ_CFG;
        PGW_REG_RVREF_CFG: dec_sel = SEL_RVREF_CFG;
        PGW_REG_WVREF_CFG: dec_sel = SEL_WVREF_CFG;
        default: dec_sel = SEL_NONE;
      endcase
    end

    // Take the update window and tracking registers from their block
    if (trk_dec_hit) begin
      dec_sel = SEL_TRK;
      dec_idx = trk_dec_idx;
      dec_unit_bad = trk_dec_unit_bad;
    end
  end

  // Classify the access
  always @(*) begin
    dec_read_only = 1'b0;
    dec_guarded   = 1'b0;
    case (dec_sel)
      SEL_ID, SEL_BUILD, SEL_RESULTS, SEL_EYE_MAP, SEL_EYE_ROWS: dec_read_only = 1'b1;
      SEL_CH_STATE, SEL_CH_STEP_STATUS, SEL_CH_BLACKOUT, SEL_CH_TIME, SEL_CH_EDGE, SEL_CH_EYE:
      dec_read_only = 1'b1;
      SEL_CLK_STATE, SEL_CLK_COUNT: dec_read_only = 1'b1;
      SEL_CTRL, SEL_STEP_EN, SEL_TRIAL_CFG, SEL_PAT_CFG, SEL_RETRY_CFG, SEL_CBT_CFG:
      dec_guarded = 1'b1;
      SEL_VREF_CA_MAP, SEL_VREF_DQ_MAP, SEL_HVREF_MAP, SEL_DEFAULT_CODE: dec_guarded = 1'b1;
      SEL_BLACKOUT_LIMIT, SEL_STEP_LIMIT, SEL_WDOG, SEL_TABLE: dec_guarded = 1'b1;
      SEL_EYE_ROW_LO, SEL_EYE_ROW_HI, SEL_EYE_COL_LO, SEL_EYE_COL_HI, SEL_EYE_CFG:
      dec_guarded = 1'b1;
      SEL_RDQ_CFG, SEL_RVREF_CFG, SEL_WVREF_CFG: dec_guarded = 1'b1;
      SEL_TRK: begin
        dec_read_only = trk_dec_read_only;
        dec_guarded   = trk_dec_guarded;
      end
      default: dec_guarded = 1'b0;
    endcase
    dec_trial_bad = (dec_sel == SEL_TRIAL_CFG) &&
        ((pwdata[PGW_TC_TRIALS_LSB+:PGW_CNT_W] == {PGW_CNT_W{1'b0}}) ||
         (pwdata[PGW_TC_THRESH_LSB+:PGW_CNT_W] > pwdata[PGW_TC_TRIALS_LSB+:PGW_CNT_W]));
    dec_cbt_bad = (dec_sel == SEL_CBT_CFG) &&
        (pwdata[PGW_CC_ROW_FIRST_LSB+:PGW_VROW_W] > pwdata[PGW_CC_ROW_LAST_LSB+:PGW_VROW_W]);
    dec_dqv_bad = ((dec_sel == SEL_RVREF_CFG) || (dec_sel == SEL_WVREF_CFG)) &&
        (pwdata[PGW_VC_ROW_FIRST_LSB+:PGW_VROW_W] > pwdata[PGW_VC_ROW_LAST_LSB+:PGW_VROW_W]);
  end

  assign dec_err = (dec_sel == SEL_NONE) || dec_unit_bad ||
      (pwrite && (dec_read_only || (pstrb != 4'hF) || dec_trial_bad || dec_cbt_bad || dec_dqv_bad));

endmodule
