`verilator_config

lint_off -rule UNUSEDPARAM -file "*" -match "*'PGW_*"  // shared include files: each module uses only some of their definitions
lint_off -rule UNUSEDSIGNAL -file "*rtl/pgw_ram_sp.v" -match "*'rst_n'*"  // the RAM macro has no reset, so only the flop branch reads rst_n
lint_off -rule UNUSEDSIGNAL -file "*rtl/pgw_chan.v" -match "*'dfi_upd_open'*"  // window-open level, read only by the bound checker
lint_off -rule UNUSEDSIGNAL -file "*rtl/pgw_eye_argmax.v" -match "*'rec_len_m1'*"  // the run middle halves the length, so bit 0 drops
lint_off -rule UNUSEDSIGNAL -file "*rtl/pgw_eye_argmax.v" -match "*'tie_sum'*"  // the chosen row halves the sum, so bit 0 drops
lint_off -rule UNUSEDSIGNAL -file "*rtl/pgw_top.v" -match "*'ch_ca_trained'*"  // trained-code flags, read only by the bound checker
lint_off -rule UNUSEDPARAM -file "*rtl/include/pgw_seq_states.vh" -match "*"  // the sequencer, its step runner and its status unit share the states, and each uses only some. Without the match Verilator waives only the first two files that include it
