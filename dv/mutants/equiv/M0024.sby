[tasks]
scorr

[options]
mode prove

[engines]
abc scorr; pdr

[script]
read_verilog -I . pgw_dfi_cmd.v
read_verilog -I . pgw_dfi_cmd_mut.v
read_verilog -I . -formal M0024_miter.sv
prep -top tb_m0024_miter
flatten
techmap t:$shiftx
setundef -anyseq
setundef -zero -init

[files]
M0024_miter.sv
../../../rtl/include/pgw_defs.vh
../../../rtl/include/pgw_table.vh
../../../rtl/pgw_dfi_cmd.v
$PGW_EQUIV_PLANT/rtl/pgw_dfi_cmd_mut.v
