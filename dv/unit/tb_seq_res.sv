// Result store sequencer unit test

`timescale 1ns / 1ps

module tb_seq_res #(
    parameter integer NUM_CH   = 4,
    parameter integer NUM_RANK = 2
);

  `include "pgw_defs.vh"
  `include "pgw_table.vh"

  localparam integer ROUNDS = 12;
  localparam integer RECORD_W = 9 * 16;
  localparam integer MAX_PRINTED_ERRORS = 30;
  localparam integer WAIT_LIMIT = 20000;

  reg clk;
  reg rst_n;
  int errors;
  longint cyc;
  int unsigned rng_state;

  `include "tb_unit_rng.svh"

  // Stimulus of the unit
  reg [PGW_TBL_BUS_W-1:0] table_bus;
  reg go_write;
  reg go_restore;
  reg store_sp;
  reg store_stop;
  reg record_we;
  reg record_rank;
  reg [RECORD_W-1:0] record_data;
  reg cmd_ready;
  reg dly_ready;
  reg dly_rsp;
  reg [PGW_TAP_W-1:0] dly_rd_data;
  reg res_ready;
  reg res_rvalid;
  reg [15:0] res_rdata;

  // Outputs of the unit
  wire busy;
  wire lead_done;
  wire cmd_valid;
  wire [PGW_OP_W-1:0] cmd_op;
  wire cmd_rank;
  wire [5:0] cmd_addr;
  wire [7:0] cmd_data;
  wire commit_ca;
  wire commit_dq;
  wire commit_rank;
  wire [PGW_VCODE_W-1:0] commit_code;
  wire dly_valid;
  wire [PGW_DLY_OP_W-1:0] dly_op;
  wire dly_rank;
  wire [PGW_GRP_W-1:0] dly_group;
  wire [PGW_LANES-1:0] dly_mask;
  wire [PGW_LANE_CODES_W-1:0] dly_codes;
  wire rd_rank;
  wire [PGW_SLOT_W-1:0] rd_slot;
  wire res_valid;
  wire res_we;
  wire [7:0] res_addr;
  wire [15:0] res_wdata;

  pgw_seq_res #(
      .NUM_RANK(NUM_RANK)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .csr_table(table_bus),
      .store_go_write(go_write),
      .store_go_restore(go_restore),
      .store_sp(store_sp),
      .store_stop(store_stop),
      .store_lead_done(lead_done),
      .record_we(record_we),
      .record_rank(record_rank),
      .record_data(record_data),
      .store_busy(busy),
      .store_cmd_valid(cmd_valid),
      .cmd_ready(cmd_ready),
      .store_cmd_op(cmd_op),
      .store_cmd_rank(cmd_rank),
      .store_cmd_addr(cmd_addr),
      .store_cmd_data(cmd_data),
      .store_commit_ca(commit_ca),
      .store_commit_dq(commit_dq),
      .store_commit_rank(commit_rank),
      .store_commit_code(commit_code),
      .store_dly_valid(dly_valid),
      .dly_req_ready(dly_ready),
      .store_dly_op(dly_op),
      .store_dly_rank(dly_rank),
      .store_dly_group(dly_group),
      .store_dly_mask(dly_mask),
      .store_dly_codes(dly_codes),
      .dly_rsp_valid(dly_rsp),
      .seq_dly_rd_rank(rd_rank),
      .seq_dly_rd_slot(rd_slot),
      .dly_rd_data(dly_rd_data),
      .seq_res_valid(res_valid),
      .res_ready(res_ready),
      .seq_res_we(res_we),
      .seq_res_addr(res_addr),
      .seq_res_wdata(res_wdata),
      .res_rvalid(res_rvalid),
      .res_rdata(res_rdata)
  );

  // Results memory and the logs of what the unit sent
  reg [15:0] store[256];
  int cmd_log_addr[$];
  int cmd_log_data[$];
  int cmd_log_rank[$];
  int cmd_log_cyc[$];
  int commit_log[$];
  int commit_log_cyc[$];
  int dly_log[$];
  int dly_mask_log[$];
  int read_log[$];
  int lead_log[$];

  // Training record that the unit should hold, per rank and set point
  reg [RECORD_W-1:0] record[2][2];
  int rsp_wait;
  int rd_wait;
  int rd_addr;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  task automatic fail(input string what);
    errors = errors + 1;
    if (errors <= MAX_PRINTED_ERRORS) $display("ERROR %0s (cycle %0d)", what, cyc);
  endtask

  // Code that the delay registers return for a rank and slot
  function automatic int code_of(input int rank, input int slot);
    return (rank * 37 + slot * 11 + 5) % 128;
  endfunction

  // Field write as the table describes it
  function automatic int field_write(input int field, input int sp, input int value);
    int entry;
    int lowest;
    int width;
    int base;
    int mask;
    entry = int'(table_bus[(PGW_TBL_FIELD+field)*PGW_TBL_W+:PGW_TBL_W]);
    lowest = (entry >> PGW_FD_OFS_LSB) & 7;
    width = ((entry >> PGW_FD_WID_LSB) & 7) + 1;
    base = int'(table_bus[((sp != 0 ? PGW_TBL_FIELD_BASE_SP1 : PGW_TBL_FIELD_BASE_SP0) + field) *
                          PGW_TBL_W+:8]);
    mask = (((1 << width) - 1) << lowest) & 8'hFF;
    return (base & ~mask & 8'hFF) | ((value << lowest) & mask);
  endfunction

  function automatic int field_addr(input int field);
    return int'(table_bus[(PGW_TBL_FIELD+field)*PGW_TBL_W+:PGW_FD_MA_W]);
  endfunction

  // Answer the ports with random delays
  always @(posedge clk) begin
    if (!rst_n) begin
      cyc <= 0;
      res_rvalid <= 1'b0;
      dly_rsp <= 1'b0;
      rsp_wait <= 0;
      rd_wait <= 0;
    end else begin
      cyc <= cyc + 1;
      res_rvalid <= 1'b0;
      dly_rsp <= 1'b0;
      dly_rd_data <= PGW_TAP_W'(code_of(int'(rd_rank), int'(rd_slot)));
      if (cmd_valid && cmd_ready) begin
        if (cmd_op != PGW_OP_MRW) fail($sformatf("command op %0d is not MRW", cmd_op));
        cmd_log_addr.push_back(int'(cmd_addr));
        cmd_log_data.push_back(int'(cmd_data));
        cmd_log_rank.push_back(int'(cmd_rank));
        cmd_log_cyc.push_back(cyc);
      end
      if (commit_ca && commit_dq) fail("VREF(CA) and VREF(DQ) committed in one clock");
      if (lead_done) lead_log.push_back(dly_log.size());
      if (commit_ca || commit_dq) begin
        commit_log.push_back((int'(commit_dq) << 16) | (int'(commit_rank) << 8) | int'(commit_code));
        commit_log_cyc.push_back(cyc);
      end
      if (dly_valid && dly_ready) begin
        dly_log.push_back(
            (int'(dly_op) << 24) | (int'(dly_rank) << 20) | (int'(dly_group) << 16) |
                          (int'(dly_mask[0]) << 8) | int'(dly_codes[PGW_TAP_W-1:0]));
        dly_mask_log.push_back(int'(dly_mask));
        rsp_wait <= between(1, 3);
      end else if (rsp_wait > 0) begin
        rsp_wait <= rsp_wait - 1;
        if (rsp_wait == 1) dly_rsp <= 1'b1;
      end
      if (res_valid && res_ready) begin
        if (res_we) begin
          store[res_addr] <= res_wdata;
        end else begin
          rd_addr <= int'(res_addr);
          rd_wait <= between(1, 3);
        end
      end else if (rd_wait > 0) begin
        rd_wait <= rd_wait - 1;
        if (rd_wait == 1) begin
          res_rvalid <= 1'b1;
          res_rdata  <= store[rd_addr];
          read_log.push_back(rd_addr);
        end
      end
      cmd_ready <= below(3) != 0;
      dly_ready <= below(3) != 0;
      res_ready <= below(3) != 0;
    end
  end

  // Draw field descriptors and base entries for the three fields used
  task automatic draw_table();
    int field;
    int lowest;
    int width;
    for (int i = 0; i < PGW_TBL_BUS_W; i = i + 1) table_bus[i] = 1'(below(2));
    for (field = 0; field < PGW_FIELD_ENTRIES; field = field + 1) begin
      width = between(1, 7);
      lowest = below(9 - width);
      table_bus[(PGW_TBL_FIELD+field)*PGW_TBL_W+:PGW_TBL_W] =
          PGW_TBL_W'(below(64) | (lowest << PGW_FD_OFS_LSB) | ((width - 1) << PGW_FD_WID_LSB));
    end
  endtask

  task automatic wait_idle(input string what);
    int n;
    n = 0;
    @(posedge clk);
    while (busy && n < WAIT_LIMIT) begin
      @(posedge clk);
      n = n + 1;
    end
    if (busy) fail($sformatf("%0s did not end", what));
    repeat (4) @(posedge clk);
  endtask

  task automatic pulse(input bit write, input bit restore, input int sp);
    @(negedge clk);
    store_sp   = 1'(sp);
    go_write   = write;
    go_restore = restore;
    @(negedge clk);
    go_write   = 1'b0;
    go_restore = 1'b0;
  endtask

  // Start the logs of a new request
  task automatic clear_logs();
    cmd_log_addr.delete();
    cmd_log_data.delete();
    cmd_log_rank.delete();
    cmd_log_cyc.delete();
    commit_log.delete();
    commit_log_cyc.delete();
    dly_log.delete();
    dly_mask_log.delete();
    read_log.delete();
    lead_log.delete();
  endtask

  // Check that a VREF field write commits its code in its issue clock
  task automatic check_commit(input int index, input int mrw, input int dq, input int rank,
                              input int code);
    int expected;
    expected = (dq << 16) | (rank << 8) | code;
    if (index >= commit_log.size()) begin
      fail($sformatf("rank %0d: no commit for the %0s field write", rank, dq ? "VREF(DQ)" :
                                                                        "VREF(CA)"));
    end else if (commit_log[index] != expected || commit_log_cyc[index] != cmd_log_cyc[mrw] + 1) begin
      fail($sformatf(
           "rank %0d: commit %05h at cycle %0d, expected %05h at cycle %0d",
           rank,
           commit_log[index],
           commit_log_cyc[index],
           expected,
           cmd_log_cyc[mrw] + 1
           ));
    end
  endtask

  // Write the stored VREF fields of a set point into its FSP copy
  task automatic check_vref_copy(input int sp);
    int r;
    int ca;
    int dq;
    int k;
    clear_logs();
    for (r = 0; r < 2; r = r + 1) begin
      store[{1'(r), 1'(sp), 6'(PGW_SLOT_VREF_CA)}] = 16'(below(128) | (below(512) << 7));
      store[{1'(r), 1'(sp), 6'(PGW_SLOT_VREF_DQ)}] = 16'(below(128) | (below(512) << 7));
    end
    pulse(1'b1, 1'b1, sp);
    wait_idle("VREF copy write");
    if (commit_log.size() != 2 * NUM_RANK) begin
      fail($sformatf("set point %0d: %0d commits, expected %0d", sp, commit_log.size(),
                     2 * NUM_RANK));
    end
    if (cmd_log_addr.size() != 4 * NUM_RANK || dly_log.size() != 3 * NUM_RANK) begin
      fail($sformatf(
           "set point %0d: %0d MRW and %0d delay requests, expected %0d and %0d",
           sp,
           cmd_log_addr.size(),
           dly_log.size(),
           4 * NUM_RANK,
           3 * NUM_RANK
           ));
      return;
    end
    for (r = 0; r < NUM_RANK; r = r + 1) begin
      ca = store[{1'(r), 1'(sp), 6'(PGW_SLOT_VREF_CA)}] & 16'h7F;
      dq = store[{1'(r), 1'(sp), 6'(PGW_SLOT_VREF_DQ)}] & 16'h7F;
      k  = 4 * r;
      check_commit(2 * r, k + 1, 0, r, ca);
      check_commit(2 * r + 1, k + 2, 1, r, dq);
      if (cmd_log_addr[k] != field_addr(
              PGW_F_FSP_WR
          ) || cmd_log_data[k] != field_write(
              PGW_F_FSP_WR, 0, sp
          ))
        fail($sformatf(
             "rank %0d: first MRW %0d:%02h, expected FSP-WR %0d:%02h",
             r,
             cmd_log_addr[k],
             cmd_log_data[k],
             field_addr(
                 PGW_F_FSP_WR
             ),
             field_write(
                 PGW_F_FSP_WR, 0, sp
             )
             ));
      if (cmd_log_addr[k+1] != field_addr(
              PGW_F_VREF_CA
          ) || cmd_log_data[k+1] != field_write(
              PGW_F_VREF_CA, sp, ca
          ))
        fail($sformatf(
             "rank %0d: VREF(CA) MRW %0d:%02h, expected %0d:%02h",
             r,
             cmd_log_addr[k+1],
             cmd_log_data[k+1],
             field_addr(
                 PGW_F_VREF_CA
             ),
             field_write(
                 PGW_F_VREF_CA, sp, ca
             )
             ));
      if (cmd_log_addr[k+2] != field_addr(
              PGW_F_VREF_DQ
          ) || cmd_log_data[k+2] != field_write(
              PGW_F_VREF_DQ, sp, dq
          ))
        fail($sformatf(
             "rank %0d: VREF(DQ) MRW %0d:%02h, expected %0d:%02h",
             r,
             cmd_log_addr[k+2],
             cmd_log_data[k+2],
             field_addr(
                 PGW_F_VREF_DQ
             ),
             field_write(
                 PGW_F_VREF_DQ, sp, dq
             )
             ));
      if (cmd_log_addr[k+3] != field_addr(
              PGW_F_FSP_WR
          ) || cmd_log_data[k+3] != field_write(
              PGW_F_FSP_WR, 0, 0
          ))
        fail($sformatf(
             "rank %0d: last MRW %0d:%02h, expected FSP-WR 0 %0d:%02h",
             r,
             cmd_log_addr[k+3],
             cmd_log_data[k+3],
             field_addr(
                 PGW_F_FSP_WR
             ),
             field_write(
                 PGW_F_FSP_WR, 0, 0
             )
             ));
      for (int m = 0; m < 4; m = m + 1)
      if (cmd_log_rank[k+m] != r)
        fail($sformatf("rank %0d: MRW %0d sent to rank %0d", r, m, cmd_log_rank[k+m]));
      if (dly_log[3*r] != ((int'(PGW_DLY_WRITE) << 24) | (r << 20) |
                           (int'(PGW_GRP_VREF_CA) << 16) | (1 << 8) | ca))
        fail($sformatf("rank %0d: first delay request %08h", r, dly_log[3*r]));
      if (dly_log[3*r+1] != ((int'(PGW_DLY_WRITE) << 24) | (r << 20) |
                             (int'(PGW_GRP_VREF_DQ) << 16) | (1 << 8) | dq))
        fail($sformatf("rank %0d: second delay request %08h", r, dly_log[3*r+1]));
      if ((dly_log[3*r+2] >> 24) != int'(PGW_DLY_APPLY))
        fail($sformatf("rank %0d: third delay request %08h is not an apply", r, dly_log[3*r+2]));
    end
    $display("tb_seq_res: VREF copy write of set point %0d checked, %0d MRW", sp,
             cmd_log_addr.size());
  endtask

  // Group and lane of a delay slot
  function automatic int slot_group(input int slot, output int lane);
    int bases[11] = '{
        PGW_SLOT_CA,
        PGW_SLOT_CS,
        PGW_SLOT_WDQS,
        PGW_SLOT_GATE,
        PGW_SLOT_GATE_COARSE,
        PGW_SLOT_TRK,
        PGW_SLOT_RDQ,
        PGW_SLOT_WDQ,
        PGW_SLOT_VREF_CA,
        PGW_SLOT_VREF_DQ,
        PGW_SLOT_HVREF
    };
    int groups[11] = '{
        PGW_GRP_CA,
        PGW_GRP_CS,
        PGW_GRP_WDQS,
        PGW_GRP_GATE,
        PGW_GRP_GATE_COARSE,
        PGW_GRP_TRK,
        PGW_GRP_RDQ,
        PGW_GRP_WDQ,
        PGW_GRP_VREF_CA,
        PGW_GRP_VREF_DQ,
        PGW_GRP_HVREF
    };
    for (int g = 10; g >= 0; g = g - 1) begin
      if (slot >= bases[g]) begin
        lane = slot - bases[g];
        return groups[g];
      end
    end
    lane = 0;
    return -1;
  endfunction

  // Index of a slot's write in the delay log of a restore. The CA and CS slots
  // of every rank come first with one apply, then the other slots and the apply
  // of each rank in turn.
  localparam integer LEAD_SLOTS = PGW_SLOT_WDQS;
  localparam integer REST_SLOTS = PGW_NUM_DLY_SLOTS - LEAD_SLOTS;

  function automatic int restore_index(input int rank, input int slot);
    if (slot < LEAD_SLOTS) return rank * LEAD_SLOTS + slot;
    return NUM_RANK * LEAD_SLOTS + 1 + rank * (REST_SLOTS + 1) + slot - LEAD_SLOTS;
  endfunction

  // Restore a stored set and compare every code write and the VREF field writes
  task automatic check_restore(input int sp);
    int r;
    int slot;
    int lane;
    int group;
    int k;
    int code;
    clear_logs();
    pulse(1'b0, 1'b1, sp);
    wait_idle("restore");
    if (commit_log.size() != 2 * NUM_RANK) begin
      fail($sformatf("restore of set point %0d: %0d commits, expected %0d", sp,
                     commit_log.size(), 2 * NUM_RANK));
    end
    if (dly_log.size() != (PGW_NUM_DLY_SLOTS + 1) * NUM_RANK + 1 ||
        cmd_log_addr.size() != 2 * NUM_RANK) begin
      fail($sformatf(
           "restore of set point %0d: %0d delay requests and %0d MRW",
           sp,
           dly_log.size(),
           cmd_log_addr.size()
           ));
      return;
    end
    for (r = 0; r < NUM_RANK; r = r + 1) begin
      for (slot = 0; slot < PGW_NUM_DLY_SLOTS; slot = slot + 1) begin
        k = restore_index(r, slot);
        group = slot_group(slot, lane);
        code = store[{1'(r), 1'(sp), 6'(slot)}] & 16'h7F;
        if (dly_log[k] != ((int'(PGW_DLY_WRITE) << 24) | (r << 20) | (group << 16) |
                           ((lane == 0 ? 1 : 0) << 8) | code) || dly_mask_log[k] != (1 << lane))
          fail($sformatf(
               "restore rank %0d slot %0d: request %08h mask %05h, expected group %0d lane %0d code %0d",
               r,
               slot,
               dly_log[k],
               dly_mask_log[k],
               group,
               lane,
               code
               ));
      end
      check_commit(2 * r, 2 * r, 0, r, store[{1'(r), 1'(sp), 6'(PGW_SLOT_VREF_CA)}] & 16'h7F);
      check_commit(2 * r + 1, 2 * r + 1, 1, r, store[{1'(r), 1'(sp), 6'(PGW_SLOT_VREF_DQ)}] & 16'h7F);
      if ((dly_log[restore_index(r, PGW_NUM_DLY_SLOTS)] >> 24) != int'(PGW_DLY_APPLY))
        fail($sformatf("restore rank %0d: no apply after the codes", r));
      if (cmd_log_data[2*r] != field_write(
              PGW_F_VREF_CA, sp, store[{1'(r), 1'(sp), 6'(PGW_SLOT_VREF_CA)}] & 16'h7F
          ) || cmd_log_data[2*r+1] != field_write(
              PGW_F_VREF_DQ, sp, store[{1'(r), 1'(sp), 6'(PGW_SLOT_VREF_DQ)}] & 16'h7F
          ))
        fail($sformatf(
             "restore rank %0d: VREF field writes %02h %02h",
             r,
             cmd_log_data[2*r],
             cmd_log_data[2*r+1]
             ));

      // A restore reloads the record of the set point from the store
      for (slot = PGW_NUM_DLY_SLOTS; slot < 63; slot = slot + 1)
      record[r][sp][(slot-PGW_NUM_DLY_SLOTS)*16+:16] = store[{1'(r), 1'(sp), 6'(slot)}];
    end
    if ((dly_log[NUM_RANK*LEAD_SLOTS] >> 24) != int'(PGW_DLY_APPLY))
      fail("restore: no apply after the CA and CS codes of every rank");
    if (lead_log.size() != 1 || lead_log[0] != NUM_RANK * LEAD_SLOTS + 1)
      fail($sformatf("restore: %0d marks of the applied CA and CS codes, the first after %0d requests",
                     lead_log.size(), lead_log.size() > 0 ? lead_log[0] : -1));
    $display("tb_seq_res: restore of set point %0d checked, %0d code writes", sp, dly_log.size());
  endtask

  // Stop a restore at a random clock. A request or command that is already
  // presented may still be taken, but none may be presented after the stop.
  task automatic check_restore_stop(input int sp);
    int after;
    int n;
    int slot;
    int dly_taken;
    int cmd_taken;
    bit dly_open;
    bit cmd_open;
    clear_logs();
    after = between(1, 600 * NUM_RANK);
    pulse(1'b0, 1'b1, sp);
    n = 0;
    if (below(2) == 0) begin
      // Aim at the few clocks from the apply of a rank to its VREF field writes
      while (busy && !(dly_valid && dly_ready && dly_op == PGW_DLY_APPLY) && n < WAIT_LIMIT) begin
        @(posedge clk);
        n = n + 1;
      end
      after = n + below(8);
    end
    while (busy && n < after) begin
      @(posedge clk);
      n = n + 1;
    end
    @(negedge clk);
    store_stop = 1'b1;
    @(posedge clk);
    dly_open = dly_valid;
    cmd_open = cmd_valid;
    dly_taken = dly_log.size();
    cmd_taken = cmd_log_addr.size();
    wait_idle("stopped restore");
    if (dly_log.size() > dly_taken + (dly_open ? 1 : 0) ||
        cmd_log_addr.size() > cmd_taken + (cmd_open ? 1 : 0))
      fail($sformatf(
           "restore of set point %0d stopped after %0d clocks: %0d delay requests and %0d MRW after the stop, %0d and %0d were presented",
           sp,
           n,
           dly_log.size() - dly_taken,
           cmd_log_addr.size() - cmd_taken,
           dly_open,
           cmd_open
           ));
    if (commit_log.size() != cmd_log_addr.size())
      fail($sformatf("stopped restore: %0d commits for %0d VREF field writes", commit_log.size(),
                     cmd_log_addr.size()));
    $display("tb_seq_res: restore of set point %0d stopped after %0d clocks, %0d delay requests, %0d MRW",
             sp, n, dly_log.size(), cmd_log_addr.size());

    // Follow the record words that the stopped restore read back
    foreach (read_log[i]) begin
      slot = read_log[i] & 63;
      if (slot >= PGW_NUM_DLY_SLOTS && slot < 63)
        record[(read_log[i]>>7)&1][sp][(slot-PGW_NUM_DLY_SLOTS)*16+:16] = store[read_log[i]];
    end
    @(negedge clk);
    store_stop = 1'b0;
  endtask

  // Write a result set and compare every slot
  task automatic check_write(input int sp);
    int r;
    int slot;
    int expected;
    clear_logs();
    pulse(1'b1, 1'b0, sp);
    wait_idle("result set write");
    if (commit_log.size() != 0) fail($sformatf("result set write: %0d commits", commit_log.size()));
    for (r = 0; r < NUM_RANK; r = r + 1) begin
      for (slot = 0; slot < 64; slot = slot + 1) begin
        if (slot < PGW_NUM_DLY_SLOTS) expected = code_of(r, slot);
        else if (slot < 63) expected = int'(record[r][sp][(slot-PGW_NUM_DLY_SLOTS)*16+:16]);
        else expected = int'(PGW_SLOT_VALID_MARK);
        if (int'(store[{1'(r), 1'(sp), 6'(slot)}]) != expected)
          fail($sformatf(
               "set point %0d rank %0d slot %0d: %04h, expected %04h",
               sp,
               r,
               slot,
               store[{
                 1'(r), 1'(sp), 6'(slot)
               }],
               expected
               ));
      end
    end
    $display("tb_seq_res: result set of set point %0d checked", sp);
  endtask

  initial begin
    int seed;
    int round;
    int sp;
    int r;
    errors = 0;
    seed   = 1;
    void'($value$plusargs("seed=%d", seed));
    rng_state = 32'h9E3779B9 ^ (seed * 32'h01000193);
    if (rng_state == 0) rng_state = 1;
    $display("tb_seq_res: seed %0d, NUM_RANK=%0d", seed, NUM_RANK);
    foreach (store[i]) store[i] = 16'(draw());
    draw_table();
    rst_n = 1'b0;
    go_write = 1'b0;
    go_restore = 1'b0;
    store_sp = 1'b0;
    store_stop = 1'b0;
    record_we = 1'b0;
    record_rank = 1'b0;
    record_data = '0;
    cmd_ready = 1'b0;
    dly_ready = 1'b0;
    res_ready = 1'b0;
    dly_rd_data = '0;
    for (r = 0; r < 2; r = r + 1) begin
      record[r][0] = '0;
      record[r][1] = '0;
    end
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(posedge clk);

    for (round = 0; round < ROUNDS; round = round + 1) begin
      sp = below(2);

      // Replace the record of one rank at one set point, as a finished training does
      r  = below(NUM_RANK);
      @(negedge clk);
      store_sp = 1'(sp);
      record_rank = 1'(r);
      for (int w = 0; w < RECORD_W / 16; w = w + 1) record_data[w*16+:16] = 16'(draw());
      record_we = 1'b1;
      record[r][sp] = record_data;
      @(negedge clk);
      record_we = 1'b0;
      $display("tb_seq_res: round %0d, record of rank %0d at set point %0d replaced", round, r, sp);

      // The other set point's set must keep its own record
      check_write(below(2));
      check_vref_copy(below(2));
      check_restore(below(2));
      check_restore_stop(below(2));
    end

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("tb_seq_res: %0d errors", errors);
      $display("TEST FAILED");
      $fatal(1);
    end
    $finish;
  end

endmodule
