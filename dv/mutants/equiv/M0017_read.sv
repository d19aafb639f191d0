// Reads of the initialization stop

module tb_m0017_seq_read (
    state_q,
    after_q,
    init_go_q,
    init_stop_q,
    stop_read
);

  `include "pgw_seq_states.vh"

  input wire [ST_W-1:0] state_q;
  input wire [ST_W-1:0] after_q;
  input wire init_go_q;
  input wire init_stop_q;
  (* keep *) output wire stop_read;

  wire init_state = (state_q == ST_INIT_DFLT) || (state_q == ST_INIT) || (state_q == ST_INIT_DRAIN);
  wire init_after = (after_q == ST_INIT_DFLT) || (after_q == ST_INIT) || (after_q == ST_INIT_DRAIN);

  // Show the stop where the sequencer reads it or starts a program. The return
  // state counts too, because the program and delay states go on to it.
  assign stop_read = init_stop_q && (init_state || init_after || init_go_q);

endmodule

module tb_m0017_init_read (
    phase_q,
    init_stop,
    stop_read
);

  input wire [4:0] phase_q;
  input wire init_stop;
  (* keep *) output wire stop_read;

  // Show the stop while a program runs, phase 0 being the idle phase
  assign stop_read = init_stop && (phase_q != 5'd0);

endmodule

bind pgw_seq_ctl tb_m0017_seq_read u_m0017_seq_read (
    .state_q(state_q),
    .after_q(after_q),
    .init_go_q(init_go_q),
    .init_stop_q(init_stop_q),
    .stop_read()
);

bind pgw_seq_init tb_m0017_init_read u_m0017_init_read (
    .phase_q(phase_q),
    .init_stop(init_stop),
    .stop_read()
);
