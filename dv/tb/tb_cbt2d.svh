// Two-dimensional command bus training analysis

typedef struct {
  int sessions;
  int attempts;
  int trials;
  int complete;
  int mismatches;
  int phase;
  int last_row;
  int last_ca[6];
  int last_cs;
  int ca_code[6];
  int cs_code;
  int vref_row;
  int vref_code;
  int eye_col;
  int eye_max;
  int no_eye;
  int flags;
  int slot[64];
  int returns;
} cbt2d_t;

// Reference model over DPI

import "DPI-C" function int pgw_ref_cbt_config(
  input int id,
  input int item,
  input int value
);
import "DPI-C" function int pgw_ref_cbt_start(input int id);
import "DPI-C" function int pgw_ref_cbt_expect(
  input int id,
  input int what
);
import "DPI-C" function int pgw_ref_cbt_pulse(
  input int id,
  input longint codes,
  input int pattern,
  input int vref,
  input int feedback
);
import "DPI-C" function int pgw_ref_cbt_eye(
  input int id,
  input int row,
  input int col,
  input int max,
  input int no_eye
);
import "DPI-C" function int pgw_ref_cbt_way_back(input int id);
import "DPI-C" function int pgw_ref_cbt_lanes(
  input int id,
  input int value
);
import "DPI-C" function int pgw_ref_cbt_result(
  input int id,
  input int what,
  input int index
);
import "DPI-C" function int pgw_ref_eye_reset(input int id);
import "DPI-C" function int pgw_ref_eye_row(
  input int id,
  input int row,
  input int entry
);
import "DPI-C" function int pgw_ref_eye_run(
  input int id,
  input int trials,
  input int r0,
  input int r1,
  input int r2,
  input int r3,
  input int r4,
  input int k0,
  input int k1,
  input int k2,
  input int k3,
  input int k4,
  input int value_margin,
  input int run_margin,
  input int min
);
import "DPI-C" function int pgw_ref_eye_result(
  input int id,
  input int what
);
import "DPI-C" function int pgw_ref_eye_window(
  input int id,
  input int index
);

// Model items
localparam integer CBT2D_CFG_TRIAL = 0;
localparam integer CBT2D_CFG_PAT = 1;
localparam integer CBT2D_CFG_CBT = 2;
localparam integer CBT2D_CFG_VREF_MAP = 3;
localparam integer CBT2D_CFG_START_CA0 = 4;
localparam integer CBT2D_CFG_START_CS = 10;
localparam integer CBT2D_CFG_ENTRY_VREF = 11;
localparam integer CBT2D_EXP_PATTERN = 7;
localparam integer CBT2D_EXP_VREF = 8;
localparam integer CBT2D_EXP_PHASE = 9;
localparam integer CBT2D_EXP_ROW = 10;
localparam integer CBT2D_EXP_PROBE = 11;
localparam integer CBT2D_EXP_TRIAL = 12;
localparam integer CBT2D_EXP_ERROR = 13;
localparam integer CBT2D_EXP_PULSES = 14;
localparam integer CBT2D_EXP_LANES = 16;
localparam integer CBT2D_EXP_MASK = 17;
localparam integer CBT2D_EXP_KIND = 20;
localparam integer CBT2D_KIND_SCORED = 0;
localparam integer CBT2D_KIND_PRIMING = 1;
localparam integer CBT2D_KIND_UNSCORED = 2;
localparam integer CBT2D_KIND_CA = 3;
localparam integer CBT2D_PHASE_PRIME = 0;
localparam integer CBT2D_PHASE_CS = 1;
localparam integer CBT2D_PHASE_DESKEW = 2;
localparam integer CBT2D_PHASE_SWEEP = 3;
localparam integer CBT2D_PHASE_EYE = 4;
localparam integer CBT2D_PHASE_RECENTER = 5;
localparam integer CBT2D_PHASE_DONE = 6;
localparam integer CBT2D_PHASE_FAILED = 7;
localparam integer CBT2D_PHASE_CS_RECENTER = 8;
localparam integer CBT2D_EDGE_STATE = 6;
localparam integer CBT2D_EDGE_ID_BASE = 256;
localparam integer CBT2D_LANES_PER_RANK = 8;
localparam integer CBT2D_MISS_CA = 'h1;
localparam integer CBT2D_MISS_CS = 'h2;
localparam integer CBT2D_MISS_PATTERN = 'h4;
localparam integer CBT2D_MISS_VREF = 'h8;
localparam integer CBT2D_MISS_EXTRA = 'h10;
localparam integer CBT2D_RES_DESKEW = 0;
localparam integer CBT2D_RES_ROW_ENTRY = 1;
localparam integer CBT2D_RES_EYE_ROW = 2;
localparam integer CBT2D_RES_EYE_COL = 3;
localparam integer CBT2D_RES_EYE_MAX = 4;
localparam integer CBT2D_RES_NO_EYE = 5;
localparam integer CBT2D_RES_VREF_CODE = 6;
localparam integer CBT2D_RES_FINAL = 7;
localparam integer CBT2D_RES_SLOT = 8;
localparam integer CBT2D_RES_CH_EDGE = 9;
localparam integer CBT2D_RES_REACHED = 11;
localparam integer CBT2D_RES_ROWS_DONE = 12;


// Printed mismatches per rank
localparam integer CBT2D_PRINT_LIMIT = 12;

// Cycle after every recorded event, the open end of an attempt's window
localparam integer CBT2D_CYC_END = 32'h7FFF_FFFF;

// Step-start codes (CS last) and saved VREF(CA) of each rank, -1 to take them from the pulses
integer cbt2d_entry_vref[MAX_CH][MAX_RANK];
integer cbt2d_start_code[MAX_CH][MAX_RANK][PGW_CA_W+1];

// Set while the replayed pulses come from borrowed steps, whose failed attempts are retried
// inside one CBT entry
bit cbt2d_retry_in_entry = 1'b0;

// Model state kept for the checks after the replay
integer cbt2d_rows[MAX_CH][MAX_RANK][64];
integer cbt2d_ch_edge[MAX_CH][MAX_RANK];
integer cbt2d_deskew[MAX_CH][MAX_RANK][PGW_CA_W];
integer cbt2d_eye_session[MAX_CH][MAX_RANK];

// Model phase, kind and mask of each replayed pulse, by its index in pulses
integer cbt2d_pulse_phase[int];
integer cbt2d_pulse_kind[int];
integer cbt2d_pulse_mask[int];

// Expect every rank to start from the reset codes and the boot VREF(CA), as after a cold start
task automatic cbt2d_expect_cold_start();
  /*verilator no_inline_task*/
  integer c;
  integer r;
  integer b;
  cbt2d_retry_in_entry = 1'b0;
  for (c = 0; c < MAX_CH; c = c + 1) begin
    for (r = 0; r < MAX_RANK; r = r + 1) begin
      cbt2d_entry_vref[c][r] = vca_boot();
      for (b = 0; b <= PGW_CA_W; b = b + 1) cbt2d_start_code[c][r][b] = cfg_default_code;
    end
  end
endtask

// Take each session's step-start codes and saved VREF(CA) from its priming pulse, unchecked
task automatic cbt2d_expect_from_pulses();
  /*verilator no_inline_task*/
  integer c;
  integer r;
  integer b;
  cbt2d_retry_in_entry = 1'b0;
  for (c = 0; c < MAX_CH; c = c + 1) begin
    for (r = 0; r < MAX_RANK; r = r + 1) begin
      cbt2d_entry_vref[c][r] = -1;
      for (b = 0; b <= PGW_CA_W; b = b + 1) cbt2d_start_code[c][r][b] = -1;
    end
  end
endtask

// Expect borrowed steps: every attempt at the target's clock starts from DEFAULT_CODE and
// VREF_CA_MAP.START, and a failed attempt is followed by the next one inside the same entry
task automatic cbt2d_expect_borrowed();
  /*verilator no_inline_task*/
  cbt2d_expect_cold_start();
  cbt2d_retry_in_entry = 1'b1;
endtask

initial begin : cbt2d_init
  integer c;
  integer r;
  cbt2d_expect_from_pulses();
  for (c = 0; c < MAX_CH; c = c + 1) begin
    for (r = 0; r < MAX_RANK; r = r + 1) cbt2d_eye_session[c][r] = -1;
  end
end

function automatic integer cbt2d_id(input integer c, input integer r);
  return c * MAX_RANK + r;
endfunction

// Hand the test configuration to the model and start a run at the priming pulse
task automatic cbt2d_model_start(input integer c, input integer r, input pulse_t pl,
                                 input integer vref, inout integer noted);
  /*verilator no_inline_task*/
  integer id;
  integer entry;
  integer start[PGW_CA_W+1];
  integer b;
  bit taken;
  id = cbt2d_id(c, r);
  taken = 1'b0;
  entry = cbt2d_entry_vref[c][r];
  if (entry < 0) begin
    entry = vref;
    taken = 1'b1;
  end
  for (b = 0; b <= PGW_CA_W; b = b + 1) begin
    start[b] = cbt2d_start_code[c][r][b];
    if (start[b] < 0) begin
      start[b] = (b < PGW_CA_W) ? integer'(pl.codes[b*7+:7]) : integer'(pl.cs_code);
      taken = 1'b1;
    end
  end
  if (taken && noted == 0)
    $display(
        "cbt2d: ch%0d rank%0d: step-start codes and saved VREF(CA) taken from the priming pulse, not checked",
        c,
        r
    );
  if (taken) noted = 1;
  void'(pgw_ref_cbt_config(
      id,
      CBT2D_CFG_TRIAL,
      cfg_trials | (cfg_thresh << 4) | (cfg_coarse << 8) | (cfg_hyst << 12) | (cfg_bound << 16)
  ));
  void'(pgw_ref_cbt_config(id, CBT2D_CFG_PAT, cfg_pat_mode | (cfg_pat_seed << 8)));
  void'(pgw_ref_cbt_config(
      id,
      CBT2D_CFG_CBT,
      cfg_row_first | (cfg_row_last << 8) | (cfg_seed_code << 16) | (cfg_cs_pattern << 24)
  ));
  void'(pgw_ref_cbt_config(id, CBT2D_CFG_VREF_MAP, cfg_vca_start | (cfg_vca_step << 8)));
  for (b = 0; b < PGW_CA_W; b = b + 1)
    void'(pgw_ref_cbt_config(id, CBT2D_CFG_START_CA0 + b, start[b]));
  void'(pgw_ref_cbt_config(id, CBT2D_CFG_START_CS, start[PGW_CA_W]));
  void'(pgw_ref_cbt_config(id, CBT2D_CFG_ENTRY_VREF, entry));
  void'(pgw_ref_cbt_start(id));
  void'(pgw_ref_cbt_lanes(id, cbt2d_feedback(pl.lanes)));
endtask

function automatic string cbt2d_phase_name(input integer phase);
  case (phase)
    CBT2D_PHASE_PRIME: return "priming";
    CBT2D_PHASE_CS: return "CS centering";
    CBT2D_PHASE_DESKEW: return "deskew";
    CBT2D_PHASE_SWEEP: return "sweep";
    CBT2D_PHASE_EYE: return "eye job";
    CBT2D_PHASE_RECENTER: return "re-centering";
    CBT2D_PHASE_CS_RECENTER: return "CS re-centering";
    CBT2D_PHASE_DONE: return "done";
    default: return "failed";
  endcase
endfunction

function automatic string cbt2d_search_name(input integer state);
  case (state)
    0: return "seed";
    1: return "scan";
    2, 5: return "coarse";
    3, 6: return "binary";
    4, 7: return "linear";
    8: return "ended";
    default: return "idle";
  endcase
endfunction

// Name the search phase of the model's running lane 0, or of CS in the CS re-centering
function automatic string cbt2d_leave_text(input integer id);
  integer phase;
  integer lane;
  phase = pgw_ref_cbt_expect(id, CBT2D_EXP_PHASE);
  lane  = (phase == CBT2D_PHASE_CS_RECENTER) ? PGW_CA_W : 0;
  return $sformatf("%0s, %0s search", cbt2d_phase_name(phase), cbt2d_search_name(
                   pgw_ref_edge_result(CBT2D_EDGE_ID_BASE + id * CBT2D_LANES_PER_RANK + lane,
                                       CBT2D_EDGE_STATE)));
endfunction

// Ways back counted by model phase and search state of the running lane
integer cbt2d_leaves[9][9];

initial begin : cbt2d_leaves_init
  integer i;
  integer j;
  for (i = 0; i < 9; i = i + 1) for (j = 0; j < 9; j = j + 1) cbt2d_leaves[i][j] = 0;
end

function automatic integer cbt2d_leave_state(input integer id);
  integer phase;
  phase = pgw_ref_cbt_expect(id, CBT2D_EXP_PHASE);
  return pgw_ref_edge_result(
      CBT2D_EDGE_ID_BASE + id * CBT2D_LANES_PER_RANK + ((phase == CBT2D_PHASE_CS_RECENTER) ? PGW_CA_W : 0),
      CBT2D_EDGE_STATE);
endfunction

// Print the ways back by phase and search state, and fail when a CS or a CA search has not been
// left in its coarse, binary and linear parts
task automatic cbt2d_check_leave_cover();
  /*verilator no_inline_task*/
  integer phase;
  integer part;
  integer cs[3];
  integer ca[3];
  for (part = 0; part < 3; part = part + 1) begin
    cs[part] = 0;
    ca[part] = 0;
  end
  for (phase = 0; phase < 9; phase = phase + 1) begin
    for (part = 2; part < 8; part = part + 1) begin
      if (cbt2d_leaves[phase][part] == 0) continue;
      $display("cbt2d: %0d ways back in %0s, %0s search", cbt2d_leaves[phase][part],
               cbt2d_phase_name(phase), cbt2d_search_name(part));
      if (phase == CBT2D_PHASE_CS || phase == CBT2D_PHASE_CS_RECENTER)
        cs[(part - 2) % 3] = cs[(part - 2) % 3] + cbt2d_leaves[phase][part];
      else ca[(part - 2) % 3] = ca[(part - 2) % 3] + cbt2d_leaves[phase][part];
    end
  end
  for (part = 0; part < 3; part = part + 1) begin
    if (cs[part] == 0) fail($sformatf("no way back inside the %0s part of a CS search",
                                      cbt2d_search_name(part + 2)));
    if (ca[part] == 0) fail($sformatf("no way back inside the %0s part of a CA search",
                                      cbt2d_search_name(part + 2)));
  end
endtask

// Phase numbering of cbt2d_t
function automatic integer cbt2d_phase_index(input integer phase);
  case (phase)
    CBT2D_PHASE_PRIME, CBT2D_PHASE_CS: return 0;
    CBT2D_PHASE_DESKEW: return 1;
    CBT2D_PHASE_SWEEP: return 2;
    CBT2D_PHASE_RECENTER, CBT2D_PHASE_CS_RECENTER: return 3;
    default: return -1;
  endcase
endfunction

// Feedback of one pulse on the CA feedback lanes
function automatic integer cbt2d_feedback(input logic [15:0] sample);
  integer i;
  integer value;
  value = 0;
  for (i = 0; i < PGW_CA_W; i = i + 1)
  value = value | (integer'(sample[table_entry(PGW_TBL_LANE_CAFB+i)&15]) << i);
  return value;
endfunction

// Run the eye job on the model's row store with the eye registers of the test
task automatic cbt2d_eye_job(input integer c, input integer r, output integer row,
                             output integer col, output integer max, output integer no_eye);
  /*verilator no_inline_task*/
  integer id;
  integer i;
  id = cbt2d_id(c, r);
  void'(pgw_ref_eye_reset(id));
  for (i = 0; i < 64; i = i + 1)
    void'(pgw_ref_eye_row(id, i, pgw_ref_cbt_result(id, CBT2D_RES_ROW_ENTRY, i)));
  void'(pgw_ref_eye_run(
      id,
      cfg_trials,
      cfg_eye[0] & 'hFF,
      (cfg_eye[0] >> 8) & 'hFF,
      (cfg_eye[0] >> 16) & 'hFF,
      (cfg_eye[0] >> 24) & 'hFF,
      cfg_eye[1] & 'hFF,
      cfg_eye[2] & 'hFF,
      (cfg_eye[2] >> 8) & 'hFF,
      (cfg_eye[2] >> 16) & 'hFF,
      (cfg_eye[2] >> 24) & 'hFF,
      cfg_eye[3] & 'hFF,
      cfg_eye[4] & 'hF,
      (cfg_eye[4] >> 8) & 'h7F,
      (cfg_eye[4] >> 16) & 'hF
  ));
  row = pgw_ref_eye_result(id, 0);
  col = pgw_ref_eye_result(id, 1);
  max = pgw_ref_eye_result(id, 2);
  no_eye = pgw_ref_eye_result(id, 3);
  $display("cbt2d: ch%0d rank%0d eye job in the model: row %0d column %0d max %0d no eye %0d", c,
           r, row, col, max, no_eye);
endtask

// Describe the expected next pulse
function automatic string cbt2d_expected_text(input integer id);
  string  text;
  integer i;
  text = $sformatf(
      "%0s probe %0d trial %0d",
      cbt2d_phase_name(
          pgw_ref_cbt_expect(id, CBT2D_EXP_PHASE)
      ),
      pgw_ref_cbt_expect(
          id, CBT2D_EXP_PROBE
      ),
      pgw_ref_cbt_expect(
          id, CBT2D_EXP_TRIAL
      )
  );
  if (pgw_ref_cbt_expect(id, CBT2D_EXP_PHASE) == CBT2D_PHASE_SWEEP)
    text = {text, $sformatf(" row %0d", pgw_ref_cbt_expect(id, CBT2D_EXP_ROW))};
  text = {text, ", CA"};
  for (i = 0; i < PGW_CA_W; i = i + 1) text = {text, $sformatf(" %0d", pgw_ref_cbt_expect(id, i))};
  text = {
    text,
    $sformatf(
        " CS %0d pattern %b (lanes %b, mask %b) VREF(CA) %0d",
        pgw_ref_cbt_expect(
            id, PGW_CA_W
        ),
        6'(pgw_ref_cbt_expect(
            id, CBT2D_EXP_PATTERN
        )),
        6'(pgw_ref_cbt_expect(
            id, CBT2D_EXP_LANES
        )),
        6'(pgw_ref_cbt_expect(
            id, CBT2D_EXP_MASK
        )),
        pgw_ref_cbt_expect(
            id, CBT2D_EXP_VREF
        )
    )
  };
  return text;
endfunction

function automatic string cbt2d_seen_text(input pulse_t pl, input integer vref);
  string  text;
  integer i;
  text = "CA";
  for (i = 0; i < PGW_CA_W; i = i + 1) text = {text, $sformatf(" %0d", integer'(pl.codes[i*7+:7]))};
  return {
    text, $sformatf(" CS %0d pattern %b VREF(CA) %0d", integer'(pl.cs_code), pl.pattern, vref)
  };
endfunction

// Name what differs in a pulse
function automatic string cbt2d_miss_text(input integer rc);
  string text;
  text = "";
  if ((rc & CBT2D_MISS_CA) != 0) text = {text, " CA codes"};
  if ((rc & CBT2D_MISS_CS) != 0) text = {text, " CS code"};
  if ((rc & CBT2D_MISS_PATTERN) != 0) text = {text, " pattern"};
  if ((rc & CBT2D_MISS_VREF) != 0) text = {text, " VREF(CA)"};
  if ((rc & CBT2D_MISS_EXTRA) != 0) text = {text, " extra pulse"};
  return {"differs in", text};
endfunction

// Take the model's results of a finished session
task automatic cbt2d_collect(input integer c, input integer r, inout cbt2d_t res);
  /*verilator no_inline_task*/
  integer id;
  integer i;
  id = cbt2d_id(c, r);
  for (i = 0; i < PGW_CA_W; i = i + 1) begin
    res.ca_code[i] = pgw_ref_cbt_result(id, CBT2D_RES_FINAL, i);
    cbt2d_deskew[c][r][i] = pgw_ref_cbt_result(id, CBT2D_RES_DESKEW, i);
  end
  res.cs_code   = pgw_ref_cbt_result(id, CBT2D_RES_FINAL, PGW_CA_W);
  res.vref_row  = pgw_ref_cbt_result(id, CBT2D_RES_EYE_ROW, 0);
  res.vref_code = pgw_ref_cbt_result(id, CBT2D_RES_VREF_CODE, 0);
  res.eye_col   = pgw_ref_cbt_result(id, CBT2D_RES_EYE_COL, 0);
  res.eye_max   = pgw_ref_cbt_result(id, CBT2D_RES_EYE_MAX, 0);
  res.no_eye    = pgw_ref_cbt_result(id, CBT2D_RES_NO_EYE, 0);
  for (i = 0; i < 64; i = i + 1) begin
    if (pgw_ref_cbt_result(id, CBT2D_RES_REACHED, 0) >= CBT2D_PHASE_SWEEP)
      cbt2d_rows[c][r][i] = pgw_ref_cbt_result(id, CBT2D_RES_ROW_ENTRY, i);
    else cbt2d_rows[c][r][i] = -1;
    res.slot[i] = pgw_ref_cbt_result(id, CBT2D_RES_SLOT, i);
  end
  cbt2d_ch_edge[c][r] = pgw_ref_cbt_result(id, CBT2D_RES_CH_EDGE, 0);
endtask

// Check one attempt's row-store writes, eye request and eye result against the model. The
// attempt holds the session's eye events from cycle from_cyc up to but not including to_cyc.
task automatic cbt2d_check_eye_traffic(input integer c, input integer r, input integer session_num,
                                       input integer from_cyc, input integer to_cyc,
                                       inout cbt2d_t res);
  /*verilator no_inline_task*/
  integer  id;
  integer  i;
  integer  reached;
  integer  rows_done;
  integer  clears;
  integer  writes;
  integer  requests;
  integer  dones;
  integer  next_row;
  eye_ev_t ev;
  id = cbt2d_id(c, r);
  reached = pgw_ref_cbt_result(id, CBT2D_RES_REACHED, 0);
  rows_done = pgw_ref_cbt_result(id, CBT2D_RES_ROWS_DONE, 0);
  clears = 0;
  writes = 0;
  requests = 0;
  dones = 0;
  next_row = cfg_row_first;
  for (i = 0; i < eye_events.size(); i = i + 1) begin
    ev = eye_events[i];
    if (integer'(ev.ch) != c || integer'(ev.rank) != r || integer'(ev.session) != session_num)
      continue;
    if (integer'(ev.cyc) < from_cyc || integer'(ev.cyc) >= to_cyc) continue;
    if (ev.locked && integer'(ev.kind) != EYE_EV_DONE && integer'(ev.kind) != EYE_EV_CANCEL)
      fail($sformatf(
           "ch%0d rank%0d session %0d: %0s while the row store is locked at cycle %0d",
           c,
           r,
           session_num,
           integer'(ev.kind) == EYE_EV_WRITE ? "row write" :
                     integer'(ev.kind) == EYE_EV_CLEAR ? "row store clear" : "eye request",
           integer'(ev.cyc)
           ));
    case (integer'(ev.kind))
      EYE_EV_CLEAR: begin
        clears = clears + 1;
        if (writes != 0)
          fail($sformatf(
               "ch%0d rank%0d session %0d: row store cleared after %0d row writes",
               c,
               r,
               session_num,
               writes
               ));
      end
      EYE_EV_WRITE: begin
        writes = writes + 1;
        if (next_row > cfg_row_last)
          fail($sformatf(
               "ch%0d rank%0d session %0d: row store write to row %0d after the last row %0d",
               c,
               r,
               session_num,
               integer'(ev.addr),
               cfg_row_last
               ));
        else if (integer'(ev.addr) != next_row)
          fail($sformatf(
               "ch%0d rank%0d session %0d: row store write to row %0d, model row %0d",
               c,
               r,
               session_num,
               integer'(ev.addr),
               next_row
               ));
        else if (integer'(ev.data) != cbt2d_rows[c][r][next_row]) begin
          fail($sformatf(
               "ch%0d rank%0d session %0d: row %0d entry 0x%04h, model 0x%04h",
               c,
               r,
               session_num,
               next_row,
               integer'(ev.data),
               cbt2d_rows[c][r][next_row]
               ));
          res.mismatches = res.mismatches + 1;
        end
        next_row = next_row + 1;
      end
      EYE_EV_REQUEST: begin
        requests = requests + 1;
        check_eq($sformatf("ch%0d rank%0d session %0d eye job trials", c, r, session_num),
                 ev.trials, cfg_trials);
      end
      EYE_EV_DONE: begin
        dones = dones + 1;
        if (reached < CBT2D_PHASE_EYE) begin
          fail($sformatf(
               "ch%0d rank%0d session %0d: eye job done before the model's sweep ended",
               c,
               r,
               session_num
               ));
        end else if (integer'(ev.no_eye) != res.no_eye || integer'(ev.max) != res.eye_max ||
                     (!res.no_eye && (integer'(ev.row) != res.vref_row ||
                                      integer'(ev.col) != res.eye_col))) begin
          fail($sformatf(
               "ch%0d rank%0d session %0d: eye job row %0d column %0d max %0d no eye %0d, model row %0d column %0d max %0d no eye %0d",
               c,
               r,
               session_num,
               integer'(ev.row),
               integer'(ev.col),
               integer'(ev.max),
               integer'(ev.no_eye),
               res.vref_row,
               res.eye_col,
               res.eye_max,
               res.no_eye
               ));
          res.mismatches = res.mismatches + 1;
        end
      end
      default: begin
      end
    endcase
  end

  // Compare the counts with the phases the model reached
  if (reached >= CBT2D_PHASE_SWEEP && clears != 1)
    fail($sformatf(
         "ch%0d rank%0d session %0d: %0d row store clears, expected 1", c, r, session_num, clears));
  if (reached < CBT2D_PHASE_SWEEP && (clears != 0 || writes != 0))
    fail($sformatf(
         "ch%0d rank%0d session %0d: %0d clears and %0d row writes before the sweep",
         c,
         r,
         session_num,
         clears,
         writes
         ));
  if (writes != rows_done && !(reached < CBT2D_PHASE_RECENTER && writes == rows_done - 1))
    fail($sformatf(
         "ch%0d rank%0d session %0d: %0d row writes, the model closed %0d rows",
         c,
         r,
         session_num,
         writes,
         rows_done
         ));
  if (requests > 1 || (reached >= CBT2D_PHASE_RECENTER && requests != 1) ||
      (reached < CBT2D_PHASE_EYE && requests != 0))
    fail($sformatf(
         "ch%0d rank%0d session %0d: %0d eye requests, model reached %0s",
         c,
         r,
         session_num,
         requests,
         cbt2d_phase_name(
             reached
         )
         ));
  if (dones > requests || (reached >= CBT2D_PHASE_RECENTER && dones != 1))
    fail($sformatf(
         "ch%0d rank%0d session %0d: %0d eye results for %0d requests, model reached %0s",
         c,
         r,
         session_num,
         dones,
         requests,
         cbt2d_phase_name(
             reached
         )
         ));
endtask

// Run the eye job in the model and hand its result on
task automatic cbt2d_model_eye(input integer c, input integer r, input integer session_num);
  /*verilator no_inline_task*/
  integer row;
  integer col;
  integer max;
  integer no_eye;
  cbt2d_eye_job(c, r, row, col, max, no_eye);
  cbt2d_eye_session[c][r] = session_num;
  void'(pgw_ref_cbt_eye(cbt2d_id(c, r), row, col, max, no_eye));
endtask

// Tell whether the design's eye job of an attempt ended with a done pulse
function automatic bit cbt2d_session_done(input integer c, input integer r,
                                          input integer session_num, input integer from_cyc,
                                          input integer to_cyc);
  integer i;
  for (i = 0; i < eye_events.size(); i = i + 1) begin
    if (integer'(eye_events[i].ch) == c && integer'(eye_events[i].rank) == r &&
        integer'(eye_events[i].session) == session_num &&
        integer'(eye_events[i].kind) == EYE_EV_DONE && integer'(eye_events[i].cyc) >= from_cyc &&
        integer'(eye_events[i].cyc) < to_cyc)
      return 1'b1;
  end
  return 1'b0;
endfunction

// Close one attempt of a session: take the model's results and check the attempt's eye traffic.
// An attempt whose eye job was cancelled (abort, watchdog, reset) leaves the model in the eye
// phase.
task automatic cbt2d_end_session(input integer c, input integer r, input integer session_num,
                                 input integer from_cyc, input integer to_cyc, inout cbt2d_t res);
  /*verilator no_inline_task*/
  integer id;
  id = cbt2d_id(c, r);
  if (pgw_ref_cbt_expect(
          id, CBT2D_EXP_PHASE
      ) == CBT2D_PHASE_EYE && cbt2d_session_done(
          c, r, session_num, from_cyc, to_cyc
      ))
    cbt2d_model_eye(c, r, session_num);
  cbt2d_collect(c, r, res);
  cbt2d_check_eye_traffic(c, r, session_num, from_cyc, to_cyc, res);
  $display("cbt2d: ch%0d rank%0d session %0d attempt %0d ended in %0s after %0d pulses", c, r,
           session_num, res.attempts, cbt2d_phase_name(pgw_ref_cbt_expect(id, CBT2D_EXP_PHASE)),
           pgw_ref_cbt_expect(id, CBT2D_EXP_PULSES));
endtask

// Replay one rank's recorded run through the reference model
task automatic cbt2d_analyse(input integer c, input integer r, output cbt2d_t res);
  /*verilator no_inline_task*/
  integer idx[$];
  integer tix[$];
  integer rix[$];
  integer rp;
  bit returned;
  integer i;
  integer k;
  integer n;
  integer id;
  integer session_now;
  integer vref;
  integer feedback;
  integer rc;
  integer printed;
  integer phase;
  integer noted;
  integer attempt_from;
  integer kind;
  longint codes;
  pulse_t pl;
  tb_pkg::cbt_trial_t trial;
  res = '{default: 0};
  res.phase = -1;
  res.last_row = -1;
  res.flags = 0;
  for (i = 0; i < 64; i = i + 1) res.slot[i] = -1;
  id = cbt2d_id(c, r);
  printed = 0;
  noted = 0;

  // Gather the rank's pulses and device trials
  for (i = 0; i < pulses.size(); i = i + 1) begin
    if (integer'(pulses[i].ch) == c && integer'(pulses[i].rank) == r) idx.push_back(i);
  end
  for (i = 0; i < tb_pkg::cbt_trials.size(); i = i + 1) begin
    if (integer'(tb_pkg::cbt_trials[i].ch) == c && integer'(tb_pkg::cbt_trials[i].rank) == r)
      tix.push_back(i);
  end
  if (idx.size() != tix.size())
    fail($sformatf(
         "ch%0d rank%0d: %0d CBT pulses at the PHY outputs, %0d pulses seen by the device",
         c,
         r,
         idx.size(),
         tix.size()
         ));
  for (i = 0; i < cbt_return_log.size(); i = i + 1) begin
    if (integer'(cbt_return_log[i] >> 32) == c * MAX_RANK + r)
      rix.push_back(integer'(cbt_return_log[i][31:0]));
  end
  rp = 0;
  n = (idx.size() < tix.size()) ? idx.size() : tix.size();
  if (n > 0 && idx[n-1] >= pulse_fb.size()) begin
    fail($sformatf("ch%0d rank%0d: the feedback of the last pulses was not taken", c, r));
    while (n > 0 && idx[n-1] >= pulse_fb.size()) n = n - 1;
  end
  res.trials = n;
  session_now = -1;
  phase = -1;
  attempt_from = 0;

  for (k = 0; k < n; k = k + 1) begin
    pl = pulses[idx[k]];
    trial = tb_pkg::cbt_trials[tix[k]];
    vref = trial.vref;

    // Mark the first pulse after a return to CBT that continued the session
    returned = 1'b0;
    while (rp < rix.size() && rix[rp] <= integer'(pl.cyc)) begin
      returned = 1'b1;
      rp = rp + 1;
    end

    // Start the model at every CBT entry
    if (integer'(pl.session) != session_now) begin
      if (session_now >= 0) cbt2d_end_session(c, r, session_now, attempt_from, CBT2D_CYC_END, res);
      session_now  = integer'(pl.session);
      res.sessions = res.sessions + 1;
      res.attempts = res.attempts + 1;
      attempt_from = 0;
      cbt2d_model_start(c, r, pl, vref, noted);
    end else if (cbt2d_retry_in_entry) begin
      // Start the next attempt of a borrowed step once the model's attempt has failed
      if (pgw_ref_cbt_expect(id, CBT2D_EXP_PHASE) == CBT2D_PHASE_EYE)
        cbt2d_model_eye(c, r, session_now);
      if (pgw_ref_cbt_expect(id, CBT2D_EXP_PHASE) == CBT2D_PHASE_FAILED) begin
        cbt2d_end_session(c, r, session_now, attempt_from, integer'(pl.cyc), res);
        $display(
            "cbt2d: ch%0d rank%0d session %0d attempt %0d starts inside the entry at cycle %0d", c,
            r, session_now, res.attempts + 1, integer'(pl.cyc));
        res.attempts = res.attempts + 1;
        attempt_from = integer'(pl.cyc);
        cbt2d_model_start(c, r, pl, vref, noted);
      end
    end else if (returned) begin
      // Replay an entry after a REFab as a new session when the model's attempt had already
      // failed, because that entry is the retry that follows a cleanup and not a way back
      if (pgw_ref_cbt_expect(id, CBT2D_EXP_PHASE) == CBT2D_PHASE_EYE)
        cbt2d_model_eye(c, r, session_now);
      if (pgw_ref_cbt_expect(id, CBT2D_EXP_PHASE) == CBT2D_PHASE_FAILED) begin
        cbt2d_end_session(c, r, session_now, attempt_from, integer'(pl.cyc), res);
        $display(
            "cbt2d: ch%0d rank%0d: the entry before cycle %0d follows a failed attempt, replayed as a retry",
            c, r, integer'(pl.cyc));
        res.sessions = res.sessions + 1;
        res.attempts = res.attempts + 1;
        attempt_from = integer'(pl.cyc);
        cbt2d_model_start(c, r, pl, vref, noted);
      end
    end

    // Check the device's view against the PHY outputs
    codes = longint'(pl.codes) | (longint'(pl.cs_code) << 42);
    feedback = cbt2d_feedback(pulse_fb[idx[k]]);
    for (i = 0; i < PGW_CA_W; i = i + 1) begin
      if (trial.codes[i] != integer'(pl.codes[i*7+:7])) begin
        fail($sformatf(
             "ch%0d rank%0d pulse %0d: device saw CA%0d code %0d, phy_ca_code %0d",
             c,
             r,
             k,
             i,
             trial.codes[i],
             integer'(pl.codes[i*7+:7])
             ));
        res.mismatches = res.mismatches + 1;
      end
    end
    if (trial.cs_code != integer'(pl.cs_code) || trial.pattern != integer'(pl.pattern)) begin
      fail($sformatf(
           "ch%0d rank%0d pulse %0d: device saw CS code %0d pattern %b, PHY %0d %b",
           c,
           r,
           k,
           trial.cs_code,
           6'(trial.pattern),
           integer'(pl.cs_code),
           pl.pattern
           ));
      res.mismatches = res.mismatches + 1;
    end
    if (trial.captured != feedback) begin
      fail($sformatf(
           "ch%0d rank%0d pulse %0d: feedback %b, device drives %b",
           c,
           r,
           k,
           6'(feedback),
           6'(trial.captured)
           ));
      res.mismatches = res.mismatches + 1;
    end

    // Run the model's eye job once a pulse shows that the design's job has ended
    if (pgw_ref_cbt_expect(id, CBT2D_EXP_PHASE) == CBT2D_PHASE_EYE)
      cbt2d_model_eye(c, r, session_now);

    // Tell the model of a way back, whose first pulse is the unscored one
    if (returned && integer'(pl.session) == session_now && attempt_from != integer'(pl.cyc)) begin
      $display("cbt2d: ch%0d rank%0d back in CBT at cycle %0d in %0s", c, r, integer'(pl.cyc),
               cbt2d_leave_text(id));
      if (pgw_ref_cbt_expect(id, CBT2D_EXP_PHASE) < 9 && cbt2d_leave_state(id) >= 0 &&
          cbt2d_leave_state(id) < 9)
        cbt2d_leaves[pgw_ref_cbt_expect(id, CBT2D_EXP_PHASE)][cbt2d_leave_state(id)] =
            cbt2d_leaves[pgw_ref_cbt_expect(id, CBT2D_EXP_PHASE)][cbt2d_leave_state(id)] + 1;
      if (pgw_ref_cbt_way_back(id) != 0) begin
        fail($sformatf("ch%0d rank%0d: way back at cycle %0d inside a probe or after the run ended",
                       c, r, integer'(pl.cyc)));
        res.mismatches = res.mismatches + 1;
      end
      void'(pgw_ref_cbt_lanes(id, cbt2d_feedback(pl.lanes)));
      res.returns = res.returns + 1;
    end

    // Check that the lanes before a CS pulse hold the feedback of the pulse before it
    phase = pgw_ref_cbt_expect(id, CBT2D_EXP_PHASE);
    kind  = pgw_ref_cbt_expect(id, CBT2D_EXP_KIND);
    if (kind != CBT2D_KIND_CA &&
        pgw_ref_cbt_expect(id, CBT2D_EXP_LANES) != cbt2d_feedback(pl.lanes)) begin
      fail($sformatf(
           "ch%0d rank%0d pulse %0d at cycle %0d: the lanes read %b before the pulse, the model holds %b",
           c,
           r,
           k,
           integer'(pl.cyc),
           6'(cbt2d_feedback(
               pl.lanes
           )),
           6'(pgw_ref_cbt_expect(
               id, CBT2D_EXP_LANES
           ))
           ));
      res.mismatches = res.mismatches + 1;
    end

    // Compare the pulse with the model's expectation and feed it
    cbt2d_pulse_phase[idx[k]] = phase;
    cbt2d_pulse_kind[idx[k]] = kind;
    cbt2d_pulse_mask[idx[k]] = pgw_ref_cbt_expect(id, CBT2D_EXP_MASK);
    if (printed < CBT2D_PRINT_LIMIT) begin
      string expected;
      expected = cbt2d_expected_text(id);
      rc = pgw_ref_cbt_pulse(id, codes, integer'(pl.pattern), vref, feedback);
      if ((rc & 'hFF) != 0) begin
        fail($sformatf(
             "ch%0d rank%0d session %0d pulse %0d at cycle %0d (%0s): seen %0s, model expected %0s",
             c,
             r,
             res.sessions,
             k,
             integer'(pl.cyc),
             cbt2d_miss_text(
                 rc
             ),
             cbt2d_seen_text(
                 pl, vref
             ),
             ((rc & CBT2D_MISS_EXTRA) != 0) ? "no pulse (the run had ended)" : expected
             ));
        printed = printed + 1;
      end
    end else begin
      rc = pgw_ref_cbt_pulse(id, codes, integer'(pl.pattern), vref, feedback);
    end
    if ((rc & 'hFF) != 0) res.mismatches = res.mismatches + 1;

    // Keep the last pulse
    res.phase = cbt2d_phase_index(phase);
    for (i = 0; i < PGW_CA_W; i = i + 1) res.last_ca[i] = integer'(pl.codes[i*7+:7]);
    res.last_cs = integer'(pl.cs_code);
    if (cfg_vca_step > 0 && vref >= cfg_vca_start && (vref - cfg_vca_start) % cfg_vca_step == 0)
      res.last_row = (vref - cfg_vca_start) / cfg_vca_step;
    else res.last_row = -1;
  end

  // Report the model's verdict on the last session
  if (res.sessions > 0) begin
    cbt2d_end_session(c, r, session_now, attempt_from, CBT2D_CYC_END, res);
    phase = pgw_ref_cbt_expect(id, CBT2D_EXP_PHASE);
    res.complete = (phase == CBT2D_PHASE_DONE) ? 1 : 0;
    res.flags = (phase == CBT2D_PHASE_FAILED) ? pgw_ref_cbt_expect(id, CBT2D_EXP_ERROR) : 0;
    $display(
        "cbt2d: ch%0d rank%0d: %0d pulses in %0d sessions and %0d attempts, %0d mismatches, last session %0s%0s",
        c, r, res.trials, res.sessions, res.attempts, res.mismatches, cbt2d_phase_name(phase),
        (phase == CBT2D_PHASE_FAILED) ? $sformatf(" with error %0d", res.flags) : "");
    if (res.complete)
      $display(
          "cbt2d: ch%0d rank%0d: model CA %0d %0d %0d %0d %0d %0d CS %0d, row %0d (VREF(CA) %0d) column %0d max %0d, deskew %0d %0d %0d %0d %0d %0d",
          c,
          r,
          res.ca_code[0],
          res.ca_code[1],
          res.ca_code[2],
          res.ca_code[3],
          res.ca_code[4],
          res.ca_code[5],
          res.cs_code,
          res.vref_row,
          res.vref_code,
          res.eye_col,
          res.eye_max,
          cbt2d_deskew[c][r][0],
          cbt2d_deskew[c][r][1],
          cbt2d_deskew[c][r][2],
          cbt2d_deskew[c][r][3],
          cbt2d_deskew[c][r][4],
          cbt2d_deskew[c][r][5]
      );
  end
endtask

// Check the rank's PHY codes against the model's trained codes
task automatic cbt2d_check_codes(input integer c, input integer r, input cbt2d_t res);
  /*verilator no_inline_task*/
  integer i;
  integer k;
  if (!res.complete) begin
    fail($sformatf("ch%0d rank%0d: no complete 2-D CBT run to check the PHY codes against", c, r));
    return;
  end
  k = c * NUM_RANK + r;
  for (i = 0; i < PGW_CA_W; i = i + 1)
    check_eq($sformatf("ch%0d rank%0d phy_ca_code bit %0d", c, r, i), phy_ca_code[(k*6+i)*7+:7],
             res.ca_code[i]);
  check_eq($sformatf("ch%0d rank%0d phy_cs_code", c, r), phy_cs_code[k*7+:7], res.cs_code);
endtask

// Check the results store slots that the 2-D CBT fills
task automatic cbt2d_check_results(input integer c, input integer r, input integer sp,
                                   input cbt2d_t res);
  /*verilator no_inline_task*/
  integer slot;
  reg [31:0] v;
  if (!res.complete) begin
    fail($sformatf("ch%0d rank%0d: no complete 2-D CBT run to check the results against", c, r));
    return;
  end
  for (slot = 0; slot < 64; slot = slot + 1) begin
    if (res.slot[slot] < 0) continue;
    reg_read(results_addr(c, r, sp, slot), v);
    check_eq($sformatf("ch%0d rank%0d sp%0d results slot %0d", c, r, sp, slot), v, res.slot[slot]);
  end
endtask

// Check the channel's row store window against the model's sweep of one rank
task automatic cbt2d_check_rows(input integer c, input integer r);
  /*verilator no_inline_task*/
  integer row;
  reg [31:0] v;
  if (cbt2d_rows[c][r][0] < 0) begin
    fail($sformatf("ch%0d rank%0d: the last session did not sweep, no row store to check", c, r));
    return;
  end
  for (row = 0; row < 64; row = row + 1) begin
    reg_read(PGW_REG_EYE_ROWS_BASE + 16'(4 * (c * 64 + row)), v);
    check_eq($sformatf("ch%0d row store row %0d (rank %0d sweep)", c, row, r), v,
             cbt2d_rows[c][r][row]);
  end
endtask

// Check the eye map window against the model's filtered map of one rank's last eye job
task automatic cbt2d_check_map(input integer c, input integer r);
  /*verilator no_inline_task*/
  integer i;
  integer bad;
  reg [31:0] v;
  bad = 0;
  for (i = 0; i < 1024; i = i + 1) begin
    reg_read(PGW_REG_EYE_MAP_BASE + 16'(4 * i), v);
    if (v != 32'(pgw_ref_eye_window(cbt2d_id(c, r), i)) && bad < CBT2D_PRINT_LIMIT) begin
      fail($sformatf(
           "eye map window %0d (row %0d, columns %0d to %0d): seen 0x%08h, model 0x%08h",
           i,
           i / 16,
           8 * (i % 16),
           8 * (i % 16) + 7,
           v,
           pgw_ref_eye_window(
               cbt2d_id(c, r), i
           )
           ));
      bad = bad + 1;
    end
  end
  $display("cbt2d: eye map window checked against ch%0d rank%0d's job, %0d words differ%0s", c, r,
           bad, bad == CBT2D_PRINT_LIMIT ? " or more" : "");
endtask

// Check the eye map window against the model's map of the engine's last finished job, which
// cbt2d_analyse of that job's channel and rank must have replayed
task automatic cbt2d_check_last_map();
  /*verilator no_inline_task*/
  integer i;
  integer c;
  integer r;
  integer session_num;
  c = -1;
  for (i = eye_events.size() - 1; i >= 0 && c < 0; i = i - 1) begin
    if (integer'(eye_events[i].kind) == EYE_EV_DONE) begin
      c = integer'(eye_events[i].ch);
      r = integer'(eye_events[i].rank);
      session_num = integer'(eye_events[i].session);
    end
  end
  if (c < 0) begin
    fail("eye map: no eye job has ended, nothing to check");
    return;
  end
  if (r >= NUM_RANK || cbt2d_eye_session[c][r] != session_num) begin
    fail($sformatf(
         "eye map: the last job (ch%0d rank%0d CBT entry %0d) was not replayed in the model",
         c,
         r,
         session_num
         ));
    return;
  end
  cbt2d_check_map(c, r);
endtask

// Check CH_EYE and CH_EDGE against the model's last run of one rank
task automatic cbt2d_check_status(input integer c, input integer r, input cbt2d_t res);
  /*verilator no_inline_task*/
  reg [31:0] v;
  reg_read(ch_reg(c, PGW_REG_CH_EYE), v);
  if (res.no_eye)
    check_eq($sformatf("ch%0d CH_EYE", c), v, res.eye_max << 16 | (1 << 24) | (1 << 31));
  else
    check_eq($sformatf("ch%0d CH_EYE", c), v,
             res.vref_row | (res.eye_col << 8) | (res.eye_max << 16) | (1 << 31));
  reg_read(ch_reg(c, PGW_REG_CH_EDGE), v);
  check_eq($sformatf("ch%0d CH_EDGE", c), v, cbt2d_ch_edge[c][r]);
endtask

// Measure the trained codes against the device model's true centres and print every miss
task automatic cbt2d_accuracy(input integer c, input integer r, input cbt2d_t res,
                              output integer hits, output integer total);
  /*verilator no_inline_task*/
  tb_pkg::tb_dev_state dev;
  integer b;
  integer centre;
  integer true_row;
  integer offset;
  hits  = 0;
  total = 0;
  dev   = tb_pkg::dev_get(c, r);
  if (!res.complete) begin
    fail($sformatf("ch%0d rank%0d: no complete 2-D CBT run to measure", c, r));
    return;
  end

  // Compare each CA bit and CS within 2 taps
  for (b = 0; b <= PGW_CA_W; b = b + 1) begin
    centre = dev.true_centre(b);
    offset = ((b < PGW_CA_W) ? res.ca_code[b] : res.cs_code) - centre;
    total  = total + 1;
    if (offset <= 2 && offset >= -2) hits = hits + 1;
    else
      $display(
          "accuracy miss: ch%0d rank%0d %0s trained %0d, true centre %0d (%0d taps)",
          c,
          r,
          (b < PGW_CA_W) ? $sformatf(
              "CA%0d", b
          ) : "CS",
          (b < PGW_CA_W) ? res.ca_code[b] : res.cs_code,
          centre,
          offset
      );
  end

  // Compare the VREF(CA) row within one step
  true_row = dev.true_vref_row(cfg_vca_start, cfg_vca_step, cfg_row_first, cfg_row_last);
  offset = res.vref_row - true_row;
  total = total + 1;
  if (true_row >= 0 && offset <= 1 && offset >= -1) hits = hits + 1;
  else
    $display(
        "accuracy miss: ch%0d rank%0d VREF(CA) row %0d (code %0d), true row %0d (%0d rows)",
        c,
        r,
        res.vref_row,
        res.vref_code,
        true_row,
        offset
    );
endtask
