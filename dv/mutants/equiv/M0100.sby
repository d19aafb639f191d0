[tasks]
scorr
pdr

[options]
mode prove
timeout 600

[engines]
scorr: abc scorr; pdr
pdr: abc pdr

[script]
read_verilog -I . pgw_seq_clk.v
read_verilog -I . pgw_seq_clk_mut.v
proc
opt_clean
miter -equiv -flatten -make_assert pgw_seq_clk pgw_seq_clk_mut tb_m0100_miter
hierarchy -top tb_m0100_miter
setundef -anyseq
setundef -zero -init

[files]
../../../rtl/include/pgw_defs.vh
../../../rtl/include/pgw_table.vh
../../../rtl/include/pgw_regs.vh
../../../rtl/pgw_seq_clk.v
$PGW_EQUIV_PLANT/rtl/pgw_seq_clk_mut.v
