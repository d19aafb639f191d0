[tasks]
scorr

[options]
mode prove
timeout 900

[engines]
abc scorr; pdr

[script]
read_verilog -I . pgw_trk_calc.v
read_verilog -I . pgw_trk_cmd.v
read_verilog -I . pgw_trk.v
read_verilog -I . pgw_trk_mut.v
read_verilog -I . -formal trk_miter.sv
prep -top tb_trk_miter
flatten
techmap t:$shiftx
setundef -anyseq
setundef -zero -init

[files]
trk_miter.sv
../../../rtl/include/pgw_defs.vh
../../../rtl/include/pgw_table.vh
../../../rtl/pgw_trk_calc.v
../../../rtl/pgw_trk_cmd.v
../../../rtl/pgw_trk.v
$PGW_EQUIV_PLANT/rtl/pgw_trk_mut.v
