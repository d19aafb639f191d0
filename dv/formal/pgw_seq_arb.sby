[tasks]
small
large

[options]
mode prove

[engines]
abc pdr

[script]
small: read_slang -I . pgw_seq_arb.v pgw_seq_arb_fv.sv --top pgw_seq_arb_fv -G NUM_CH=2
large: read_slang -I . pgw_seq_arb.v pgw_seq_arb_fv.sv --top pgw_seq_arb_fv -G NUM_CH=4
prep -top pgw_seq_arb_fv

[files]
pgw_seq_arb_fv.sv
../../rtl/include/pgw_defs.vh
../../rtl/pgw_seq_arb.v
