[tasks]
scorr

[options]
mode prove

[engines]
abc scorr; pdr

[script]
read_verilog -I . pgw_cbt.v
read_verilog -I . pgw_cbt_mut.v
read_verilog -I . -formal cbt_miter.sv
prep -top tb_cbt_miter
setundef -zero -init

[files]
cbt_miter.sv
../../../rtl/include/pgw_defs.vh
../../../rtl/include/pgw_table.vh
../../../rtl/pgw_cbt.v
$PGW_EQUIV_PLANT/rtl/pgw_cbt_mut.v
