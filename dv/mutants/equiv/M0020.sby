[tasks]
pdr
pdr_rank1

[options]
mode prove

[engines]
abc pdr

[script]
read_verilog -I . pgw_seq_res.v
read_verilog -I . pgw_seq_res_mut.v
read_verilog -I . -formal M0020_miter.sv
pdr: hierarchy -top tb_m0020_miter
pdr_rank1: hierarchy -top tb_m0020_miter -chparam NUM_RANK 1
prep -top tb_m0020_miter

[files]
M0020_miter.sv
../../../rtl/include/pgw_defs.vh
../../../rtl/include/pgw_table.vh
../../../rtl/pgw_seq_res.v
$PGW_EQUIV_PLANT/rtl/pgw_seq_res_mut.v
