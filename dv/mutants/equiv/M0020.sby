[tasks]
scorr
scorr_rank1

[options]
mode prove
timeout 300

[engines]
abc scorr; pdr

[script]
read_verilog -I . pgw_seq_res.v
read_verilog -I . pgw_seq_res_mut.v
scorr_rank1: chparam -set NUM_RANK 1 pgw_seq_res pgw_seq_res_mut
proc
opt_clean
miter -equiv -flatten -make_assert pgw_seq_res pgw_seq_res_mut tb_m0020_miter
hierarchy -top tb_m0020_miter
techmap t:$shiftx
setundef -anyseq
setundef -zero -init

[files]
../../../rtl/include/pgw_defs.vh
../../../rtl/include/pgw_table.vh
../../../rtl/pgw_seq_res.v
$PGW_EQUIV_PLANT/rtl/pgw_seq_res_mut.v
