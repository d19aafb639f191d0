// APB master and register model

`timescale 1ns / 1ps

module tb_apb #(
    parameter integer NUM_CH   = 4,
    parameter integer NUM_RANK = 2
) (
    input  wire        clk,
    output reg  [15:0] paddr,
    output reg         psel,
    output reg         penable,
    output reg         pwrite,
    output reg  [31:0] pwdata,
    output reg  [ 3:0] pstrb,
    output reg  [ 2:0] pprot,
    input  wire [31:0] prdata,
    input  wire        pready,
    input  wire        pslverr
);

  `include "pgw_defs.vh"
  `include "pgw_table.vh"
  `include "pgw_regs.vh"

  localparam integer KIND_NONE = 0;
  localparam integer KIND_RO = 1;
  localparam integer KIND_RW = 2;
  localparam integer KIND_WO = 3;
  localparam integer KIND_W1C = 4;
  localparam integer READY_TIMEOUT = 200;

  // Eye engine windows
  localparam integer EYE_MAP_WORDS = 1024;
  localparam integer EYE_ROWS_PER_CH = 64;

  integer errors;
  integer last_waits;
  integer transfers;

  initial begin
    errors = 0;
    last_waits = 0;
    transfers = 0;
    paddr = 16'h0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    pwdata = 32'h0;
    pstrb = 4'h0;
    pprot = 3'h0;
  end

  // Run one transfer, setup and then access until pready
  task automatic xfer(input bit write, input [15:0] addr, input [31:0] data, input [3:0] strb,
                      output [31:0] rdata, output bit err);
    integer waits;
    @(posedge clk);
    paddr <= addr;
    pwrite <= write;
    pwdata <= write ? data : $urandom;
    pstrb <= write ? strb : 4'h0;
    pprot <= 3'($urandom);
    psel <= 1'b1;
    penable <= 1'b0;
    @(posedge clk);
    penable <= 1'b1;
    waits = 0;
    forever begin
      @(negedge clk);
      if (pready === 1'b1) break;
      if (pready !== 1'b0) begin
        $display("ERROR apb: pready is %b at %0t", pready, $time);
        errors = errors + 1;
      end
      waits = waits + 1;
      if (waits > READY_TIMEOUT) begin
        $display("ERROR apb: no pready within %0d cycles, address 0x%04h at %0t", READY_TIMEOUT,
                 addr, $time);
        errors = errors + 1;
        break;
      end
      @(posedge clk);
    end
    rdata = prdata;
    err   = (pslverr === 1'b1);
    if (pslverr !== 1'b0 && pslverr !== 1'b1) begin
      $display("ERROR apb: pslverr is %b at %0t", pslverr, $time);
      errors = errors + 1;
    end
    last_waits = waits;
    transfers  = transfers + 1;
    @(posedge clk);
    psel <= 1'b0;
    penable <= 1'b0;
    pwrite <= 1'b0;
    pstrb <= 4'h0;
  endtask

  task automatic write(input [15:0] addr, input [31:0] data, output bit err);
    bit [31:0] unused;
    xfer(1'b1, addr, data, 4'hF, unused, err);
  endtask

  task automatic write_strb(input [15:0] addr, input [31:0] data, input [3:0] strb, output bit err);
    bit [31:0] unused;
    xfer(1'b1, addr, data, strb, unused, err);
  endtask

  task automatic read(input [15:0] addr, output [31:0] data, output bit err);
    xfer(1'b0, addr, 32'h0, 4'h0, data, err);
  endtask

  // Register model

  function automatic [31:0] group_mask();
    bit [31:0] m;
    m = 32'((1 << NUM_CH) - 1);
    return m | (m << PGW_IRQ_FAIL_LSB) | (m << PGW_IRQ_RETRAIN_LSB) | (m << PGW_IRQ_PROTO_LSB);
  endfunction

  // Return the access kind of an address, KIND_NONE when it is not mapped for this build
  function automatic integer kind(input [15:0] addr_in);
    bit [15:0] addr;
    integer ch;
    integer ofs;
    addr = addr_in & 16'hFFFC;
    if (addr <= PGW_REG_EYE_CFG) begin
      case (addr)
        PGW_REG_ID, PGW_REG_BUILD: return KIND_RO;
        PGW_REG_ABORT: return KIND_WO;
        PGW_REG_IRQ_STATUS: return KIND_W1C;
        default: return KIND_RW;
      endcase
    end
    if (addr == PGW_REG_CLK_STATE || addr == PGW_REG_CLK_COUNT) return KIND_RO;
    if (addr >= PGW_REG_RDQ_CFG && addr <= PGW_REG_WVREF_CFG) return KIND_RW;
    if (addr >= PGW_REG_WDOG_BASE && addr < PGW_REG_WDOG_BASE + 4 * PGW_NUM_WDOG) return KIND_RW;
    if (addr >= PGW_REG_UPD_CFG && addr <= PGW_REG_TRK_GAIN || addr == PGW_REG_TRK_MR4)
      return KIND_RW;
    if (addr >= PGW_REG_CH_BASE && addr < PGW_REG_CH_BASE + 4 * PGW_REG_CH_STRIDE) begin
      ch  = (addr - PGW_REG_CH_BASE) / PGW_REG_CH_STRIDE;
      ofs = (addr - PGW_REG_CH_BASE) % PGW_REG_CH_STRIDE;
      if (ch >= NUM_CH) return KIND_NONE;
      if (ofs > PGW_REG_CH_EYE && ofs != PGW_REG_CH_TRK && ofs != PGW_REG_CH_UPD) return KIND_NONE;
      return KIND_RO;
    end
    if (addr >= PGW_REG_TABLE_BASE && addr < PGW_REG_TABLE_BASE + 4 * PGW_TBL_ENTRIES)
      return KIND_RW;
    if (addr >= PGW_REG_RESULTS_BASE && addr < PGW_REG_RESULTS_BASE + 4 * (1 << PGW_RES_ADDR_W)) begin
      ch = (addr - PGW_REG_RESULTS_BASE) >> 10;
      if (ch >= NUM_CH) return KIND_NONE;
      return KIND_RO;
    end
    if (addr >= PGW_REG_EYE_MAP_BASE && addr < PGW_REG_EYE_MAP_BASE + 4 * EYE_MAP_WORDS)
      return KIND_RO;
    if (addr >= PGW_REG_EYE_ROWS_BASE && addr < PGW_REG_EYE_ROWS_BASE + 4 * EYE_ROWS_PER_CH * NUM_CH)
      return KIND_RO;
    return KIND_NONE;
  endfunction

  // Return the bits that hold fields
  function automatic [31:0] field_mask(input [15:0] addr_in);
    bit [15:0] addr;
    addr = addr_in & 16'hFFFC;
    case (addr)
      PGW_REG_ID, PGW_REG_BUILD: return 32'hFFFF_FFFF;
      PGW_REG_CTRL: return 32'h0000_0007;
      PGW_REG_ABORT: return 32'((1 << NUM_CH) - 1);
      PGW_REG_IRQ_STATUS, PGW_REG_IRQ_MASK: return group_mask();
      PGW_REG_STEP_EN: return 32'(PGW_STEPS_BUILT);
      PGW_REG_TRIAL_CFG: return 32'h00FF_7FFF;
      PGW_REG_PAT_CFG: return 32'h7FFF_FF03;
      PGW_REG_RETRY_CFG: return 32'h0000_000F;
      PGW_REG_CBT_CFG: return 32'h3F7F_3F3F;
      PGW_REG_EYE_ROW_LO, PGW_REG_EYE_COL_LO: return 32'hFFFF_FFFF;
      PGW_REG_EYE_ROW_HI, PGW_REG_EYE_COL_HI: return 32'h0000_00FF;
      PGW_REG_EYE_CFG: return 32'h000F_7F0F;
      PGW_REG_VREF_CA_MAP, PGW_REG_VREF_DQ_MAP, PGW_REG_HVREF_MAP: return 32'h007F_037F;
      PGW_REG_DEFAULT_CODE: return 32'h0000_007F;
      PGW_REG_BLACKOUT_LIMIT: return 32'h0000_00FF;
      PGW_REG_STEP_LIMIT: return 32'h0000_000F;
      PGW_REG_UPD_CFG, PGW_REG_TRK_GAIN, PGW_REG_TRK_MR4: return 32'h0000_FFFF;
      PGW_REG_TRK_CTRL: return 32'h00FF_FF31;
      PGW_REG_TRK_PERIOD: return 32'hFFFF_FFFF;
      PGW_REG_RDQ_CFG: return 32'hFFFF_FFFF;
      PGW_REG_RVREF_CFG, PGW_REG_WVREF_CFG: return 32'h007F_3F3F;
      default: begin
        if (addr >= PGW_REG_WDOG_BASE && addr < PGW_REG_WDOG_BASE + 4 * PGW_NUM_WDOG)
          return 32'h00FF_FFFF;
        if (addr >= PGW_REG_TABLE_BASE && addr < PGW_REG_TABLE_BASE + 4 * PGW_TBL_ENTRIES)
          return 32'h00FF_FFFF;
        if (addr >= PGW_REG_RESULTS_BASE && addr < PGW_REG_EYE_MAP_BASE) return 32'h0000_FFFF;
        if (addr >= PGW_REG_EYE_ROWS_BASE) return 32'h0000_FFFF;
        return 32'hFFFF_FFFF;
      end
    endcase
  endfunction

  // Return the value after reset
  function automatic [31:0] reset_value(input [15:0] addr_in);
    bit [15:0] addr;
    addr = addr_in & 16'hFFFC;
    case (addr)
      PGW_REG_ID: return PGW_ID_VALUE;
      PGW_REG_BUILD: return 32'(NUM_CH) | (32'(NUM_RANK) << 4) | (32'(PGW_TBL_ENTRIES) << 8);
      // Steps that the release does not build read as zero
      PGW_REG_STEP_EN: return PGW_RST_STEP_EN & 32'(PGW_STEPS_BUILT);
      PGW_REG_TRIAL_CFG: return PGW_RST_TRIAL_CFG;
      PGW_REG_PAT_CFG: return PGW_RST_PAT_CFG;
      PGW_REG_RETRY_CFG: return PGW_RST_RETRY_CFG;
      PGW_REG_CBT_CFG: return PGW_RST_CBT_CFG;
      PGW_REG_VREF_CA_MAP, PGW_REG_VREF_DQ_MAP, PGW_REG_HVREF_MAP: return PGW_RST_VREF_MAP;
      PGW_REG_DEFAULT_CODE: return PGW_RST_DEFAULT_CODE;
      PGW_REG_BLACKOUT_LIMIT: return PGW_RST_BLACKOUT_LIMIT;
      PGW_REG_STEP_LIMIT: return PGW_RST_STEP_LIMIT;
      PGW_REG_EYE_ROW_LO, PGW_REG_EYE_COL_LO: return PGW_RST_EYE_TAPS_LO;
      PGW_REG_EYE_ROW_HI, PGW_REG_EYE_COL_HI: return PGW_RST_EYE_TAPS_HI;
      PGW_REG_EYE_CFG: return PGW_RST_EYE_CFG;
      PGW_REG_UPD_CFG: return PGW_RST_UPD_CFG;
      PGW_REG_TRK_CTRL: return PGW_RST_TRK_CTRL;
      PGW_REG_TRK_PERIOD: return PGW_RST_TRK_PERIOD;
      PGW_REG_TRK_GAIN: return PGW_RST_TRK_GAIN;
      PGW_REG_TRK_MR4: return PGW_RST_TRK_MR4;
      PGW_REG_RDQ_CFG: return PGW_RST_RDQ_CFG;
      PGW_REG_RVREF_CFG, PGW_REG_WVREF_CFG: return PGW_RST_DQ_VREF_CFG;
      default: begin
        if (addr >= PGW_REG_WDOG_BASE && addr < PGW_REG_WDOG_BASE + 4 * PGW_NUM_WDOG)
          return PGW_RST_WDOG;
        if (addr >= PGW_REG_EYE_ROWS_BASE && addr < PGW_REG_EYE_ROWS_BASE + 4 * EYE_ROWS_PER_CH * NUM_CH)
          return 32'h0000_8000;
        return 32'h0;
      end
    endcase
  endfunction

  // Return 1 for the registers that refuse writes while a channel is busy
  function automatic bit busy_locked(input [15:0] addr_in);
    bit [15:0] addr;
    addr = addr_in & 16'hFFFC;
    if (addr == PGW_REG_CTRL) return 1'b1;
    if (addr >= PGW_REG_STEP_EN && addr <= PGW_REG_EYE_CFG) return 1'b1;
    if (addr >= PGW_REG_RDQ_CFG && addr <= PGW_REG_WVREF_CFG) return 1'b1;
    if (addr >= PGW_REG_TRK_CTRL && addr <= PGW_REG_TRK_GAIN || addr == PGW_REG_TRK_MR4)
      return 1'b1;
    if (addr >= PGW_REG_WDOG_BASE && addr < PGW_REG_WDOG_BASE + 4 * PGW_NUM_WDOG) return 1'b1;
    if (addr >= PGW_REG_TABLE_BASE && addr < PGW_REG_TABLE_BASE + 4 * PGW_TBL_ENTRIES) return 1'b1;
    return 1'b0;
  endfunction

  // Return 1 when the specification refuses this write
  function automatic bit write_refused(input [15:0] addr_in, input [31:0] data, input [3:0] strb,
                                       input bit busy);
    bit [15:0] addr;
    integer k;
    addr = addr_in & 16'hFFFC;
    k = kind(addr);
    if (k == KIND_NONE || k == KIND_RO) return 1'b1;
    if (strb != 4'hF) return 1'b1;
    if (busy && busy_locked(addr)) return 1'b1;
    if (addr == PGW_REG_TRIAL_CFG) begin
      if (data[3:0] == 4'd0) return 1'b1;
      if (data[7:4] > data[3:0]) return 1'b1;
    end
    if (addr == PGW_REG_CBT_CFG && data[5:0] > data[13:8]) return 1'b1;
    if ((addr == PGW_REG_RVREF_CFG || addr == PGW_REG_WVREF_CFG) && data[5:0] > data[13:8])
      return 1'b1;
    return 1'b0;
  endfunction

  // Return the read value of a plain RW register after a write of data
  function automatic [31:0] rw_readback(input [15:0] addr, input [31:0] data);
    return data & field_mask(addr);
  endfunction

endmodule
