// Eye engine sizes and fields

// Map geometry
localparam integer PGW_EYE_ROWS = 64;
localparam integer PGW_EYE_ROW_W = 6;
localparam integer PGW_EYE_COLS = 128;
localparam integer PGW_EYE_COL_W = 7;
localparam integer PGW_EYE_CELL_W = 4;
localparam integer PGW_EYE_CELLS_PER_WORD = 32;
localparam integer PGW_EYE_CELL_IDX_W = 5;
localparam integer PGW_EYE_WORD_W = PGW_EYE_CELLS_PER_WORD * PGW_EYE_CELL_W;
localparam integer PGW_EYE_WORDS = 256;
localparam integer PGW_EYE_WADDR_W = 8;
localparam integer PGW_EYE_QUARTER_W = 2;

// Row-store entry
localparam integer PGW_EYE_ENTRY_W = 16;
localparam integer PGW_EYE_LEFT_LSB = 0;
localparam integer PGW_EYE_RIGHT_LSB = 7;
localparam integer PGW_EYE_CLIPPED_BIT = 14;
localparam integer PGW_EYE_EMPTY_BIT = 15;
localparam [15:0] PGW_EYE_ENTRY_EMPTY = 16'h8000;

// Filter taps
localparam integer PGW_EYE_TAPS = 5;
localparam integer PGW_EYE_TAP_W = 8;
localparam integer PGW_EYE_TAPS_W = PGW_EYE_TAPS * PGW_EYE_TAP_W;
localparam integer PGW_EYE_FRAC_W = 6;

// Argmax settings
localparam integer PGW_EYE_VMARGIN_W = 4;
localparam integer PGW_EYE_RMARGIN_W = 7;
localparam integer PGW_EYE_RUN_W = 8;

// Debug windows
localparam integer PGW_EYE_MAP_IDX_W = 10;
localparam integer PGW_EYE_RS_IDX_W = 8;
