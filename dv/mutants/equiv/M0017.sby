[tasks]
scorr

[options]
mode prove
timeout 600

[engines]
abc scorr; pdr

[script]
read_verilog -I . pgw_seq_init.v
read_verilog -I . pgw_seq_keep.v
read_verilog -I . pgw_seq_res.v
read_verilog -I . pgw_seq_run.v
read_verilog -I . pgw_seq.v
read_verilog -I . pgw_seq_mut.v
proc
opt_clean
miter -equiv -flatten -make_assert pgw_seq pgw_seq_mut tb_m0017_miter
hierarchy -top tb_m0017_miter
techmap t:$shiftx
setundef -anyseq
setundef -zero -init

[files]
../../../rtl/include/pgw_defs.vh
../../../rtl/include/pgw_table.vh
../../../rtl/include/pgw_seq_states.vh
../../../rtl/pgw_seq_init.v
../../../rtl/pgw_seq_keep.v
../../../rtl/pgw_seq_res.v
../../../rtl/pgw_seq_run.v
../../../rtl/pgw_seq.v
$PGW_EQUIV_PLANT/rtl/pgw_seq_mut.v
