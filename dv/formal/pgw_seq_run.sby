[tasks]
induct
induct_rank2
small

[options]
mode prove
induct: depth 8
induct_rank2: depth 8

[engines]
induct: smtbmc yices
induct_rank2: smtbmc yices
small: abc pdr

[script]
induct: read_slang -DPGW_FV_LEMMAS -I . pgw_seq_run.v pgw_seq_run_rules_fv.sv pgw_step_time_fv.sv pgw_seq_run_fv.sv --top pgw_seq_run_fv -G NUM_RANK=1
induct_rank2: read_slang -DPGW_FV_LEMMAS -I . pgw_seq_run.v pgw_seq_run_rules_fv.sv pgw_step_time_fv.sv pgw_seq_run_fv.sv --top pgw_seq_run_fv -G NUM_RANK=2
small: read_slang -DPGW_FV_WDOG_W=2 -I . pgw_seq_run.v pgw_seq_run_rules_fv.sv pgw_step_time_fv.sv pgw_seq_run_fv.sv --top pgw_seq_run_fv -G NUM_RANK=1
prep -top pgw_seq_run_fv
# The bound selects read x past the table, at offsets that no step id reaches
techmap t:$shiftx
setundef -anyseq

[files]
pgw_seq_run_fv.sv
pgw_seq_run_rules_fv.sv
pgw_step_time_fv.sv
../../rtl/include/pgw_defs.vh
../../rtl/include/pgw_seq_states.vh
../../rtl/pgw_seq_run.v
