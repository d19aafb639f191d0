[tasks]
pdr
scorr

[options]
mode prove
timeout 900

[engines]
pdr: abc pdr
scorr: abc scorr; pdr

[script]
read_verilog -I . pgw_seq_init.v
read_verilog -I . pgw_seq_res.v
read_verilog -I . pgw_seq.v
read_verilog -I . pgw_seq_mut.v
read_verilog -I . -formal M0017_miter.sv
prep -top tb_m0017_miter
flatten
techmap t:$shiftx
setundef -anyseq
scorr: setundef -zero -init

[files]
M0017_miter.sv
../../../rtl/include/pgw_defs.vh
../../../rtl/include/pgw_table.vh
../../../rtl/pgw_seq_init.v
../../../rtl/pgw_seq_res.v
../../../rtl/pgw_seq.v
$PGW_EQUIV_PLANT/rtl/pgw_seq_mut.v
