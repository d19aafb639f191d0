[tasks]
pdr
bmc

[options]
pdr: mode prove
bmc: mode bmc
bmc: depth 20

[engines]
pdr: abc pdr
bmc: smtbmc bitwuzla

[script]
read_verilog -I . pgw_edge_lane.v
read_verilog -I . pgw_edge_lane_mut.v
read_verilog -I . -formal M0007_miter.sv
prep -top tb_m0007_miter

[files]
M0007_miter.sv
../../../rtl/include/pgw_defs.vh
../../../rtl/pgw_edge_lane.v
$PGW_EQUIV_PLANT/rtl/pgw_edge_lane_mut.v
