[tasks]
clk
seq

[options]
mode prove
timeout 1800

[engines]
clk: abc scorr; pdr
seq: abc scorr; pdr

[script]
clk: read_verilog -I . pgw_seq_clk.v
clk: read_verilog -I . pgw_seq_clk_mut.v
clk: read_verilog -I . -formal M0102_clk_miter.sv
clk: prep -top tb_m0102_clk_miter
seq: read_verilog -I . pgw_seq_init.v
seq: read_verilog -I . pgw_seq_keep.v
seq: read_verilog -I . pgw_seq_res.v
seq: read_verilog -I . pgw_seq_run.v
seq: read_verilog -I . pgw_seq_stat.v
seq: read_verilog -I . pgw_seq_ctl.v
seq: read_verilog -I . pgw_seq.v
seq: read_verilog -I . -formal M0102_seq_miter.sv
seq: prep -top tb_m0102_seq_miter
flatten
techmap t:$shiftx
setundef -anyseq
setundef -zero -init

[files]
M0102_clk_miter.sv
M0102_seq_miter.sv
../../../rtl/include/pgw_defs.vh
../../../rtl/include/pgw_table.vh
../../../rtl/include/pgw_regs.vh
../../../rtl/include/pgw_seq_states.vh
../../../rtl/pgw_seq_clk.v
../../../rtl/pgw_seq_init.v
../../../rtl/pgw_seq_keep.v
../../../rtl/pgw_seq_res.v
../../../rtl/pgw_seq_run.v
../../../rtl/pgw_seq_stat.v
../../../rtl/pgw_seq_ctl.v
../../../rtl/pgw_seq.v
$PGW_EQUIV_PLANT/rtl/pgw_seq_clk_mut.v
