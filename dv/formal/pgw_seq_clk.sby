[tasks]
order
order_large
settle
bound

[options]
order: mode prove
order_large: mode prove
settle: mode prove
bound: mode bmc
bound: depth 40

[engines]
order: abc pdr
order_large: abc pdr
settle: abc pdr
bound: smtbmc yices

[script]
order: read_slang -I . pgw_seq_clk.v pgw_seq_clk_fv.sv --top pgw_seq_clk_fv -G NUM_CH=2
order_large: read_slang -I . pgw_seq_clk.v pgw_seq_clk_fv.sv --top pgw_seq_clk_fv -G NUM_CH=4
settle: read_slang -DPGW_FV_ANY_START -I . pgw_seq_clk.v pgw_seq_clk_fv.sv --top pgw_seq_clk_fv -G NUM_CH=2
bound: read_slang -DPGW_FV_BOUND -DPGW_FV_ANY_START -I . pgw_seq_clk.v pgw_seq_clk_fv.sv --top pgw_seq_clk_fv -G NUM_CH=2
prep -top pgw_seq_clk_fv

[files]
pgw_seq_clk_fv.sv
../../rtl/include/pgw_defs.vh
../../rtl/include/pgw_table.vh
../../rtl/include/pgw_regs.vh
../../rtl/pgw_seq_clk.v
