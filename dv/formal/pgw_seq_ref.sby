[tasks]
carry
carry_ceiling
step
step_pullin
bounds
one_sum

# k-induction depths, each proof closes at its depth, and the bounded
# search of carry_ceiling to 76 clocks
[options]
carry: mode prove
carry_ceiling: mode bmc
step: mode prove
step_pullin: mode prove
bounds: mode prove
one_sum: mode prove
carry: depth 2
carry_ceiling: depth 76
step_pullin: depth 3
bounds: depth 2
one_sum: depth 1

[engines]
carry: smtbmc yices
carry_ceiling: smtbmc yices
step: abc pdr
step_pullin: smtbmc yices
bounds: smtbmc yices
one_sum: smtbmc yices

[script]
carry: read_slang -DPGW_FV_CARRY -DPGW_FV_LEMMAS -I . pgw_seq_ref.v pgw_seq_ref_fv.sv --top pgw_seq_ref_fv -G NUM_RANK=2
carry_ceiling: read_slang -DPGW_FV_CARRY -DPGW_FV_CARRY_FULL -DPGW_FV_CEILING_PATH -I . pgw_seq_ref.v pgw_seq_ref_fv.sv --top pgw_seq_ref_fv -G NUM_RANK=2
step: read_slang -DPGW_FV_STEP -I . pgw_seq_ref.v pgw_seq_ref_fv.sv --top pgw_seq_ref_fv -G NUM_RANK=2
step_pullin: read_slang -DPGW_FV_STEP -DPGW_FV_PULLIN -DPGW_FV_LEMMAS -I . pgw_seq_ref.v pgw_seq_ref_fv.sv --top pgw_seq_ref_fv -G NUM_RANK=2
bounds: read_slang -DPGW_FV_BOUNDS -DPGW_FV_LEMMAS -I . pgw_seq_ref.v pgw_seq_ref_fv.sv --top pgw_seq_ref_fv -G NUM_RANK=2
one_sum: read_slang -DPGW_FV_ONE_SUM -I . pgw_seq_ref.v pgw_seq_ref_fv.sv --top pgw_seq_ref_fv -G NUM_RANK=2
prep -top pgw_seq_ref_fv

[files]
pgw_seq_ref_fv.sv
../../rtl/include/pgw_defs.vh
../../rtl/include/pgw_table.vh
../../rtl/pgw_seq_ref.v
