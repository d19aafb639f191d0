// Two-dimensional command bus training analysis

typedef struct {
  int sessions;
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
} cbt2d_t;

// Replay one rank's recorded run through the reference model
task automatic cbt2d_analyse(input integer c, input integer r, output cbt2d_t res);
  res = '{default: 0};
  fail($sformatf("ch%0d rank%0d: the 2-D CBT analysis is not written yet", c, r));
endtask
