[tasks]
scorr
pdr
scorr_rank1

[options]
mode prove
timeout 1200

[engines]
scorr: abc scorr; pdr
pdr: abc pdr
scorr_rank1: abc scorr; pdr

[script]
read_verilog -I . pgw_dqt_sweep.v
read_verilog -I . pgw_dqt.v
read_verilog -I . pgw_dqt_mut.v
read_verilog -I . -formal M0110_miter.sv
scorr_rank1: chparam -set NUM_RANK 1 pgw_dqt pgw_dqt_mut
prep -top tb_m0110_miter
flatten
# Narrow the table reads first, which turns the mapping of the miter from minutes into seconds
opt -fast
wreduce
peepopt
opt_clean
techmap t:$shiftx
setundef -anyseq
setundef -zero -init

[files]
M0110_miter.sv
../../../rtl/include/pgw_defs.vh
../../../rtl/include/pgw_table.vh
../../../rtl/include/pgw_regs.vh
../../../rtl/pgw_dqt_sweep.v
../../../rtl/pgw_dqt.v
$PGW_EQUIV_PLANT/rtl/pgw_dqt_mut.v
