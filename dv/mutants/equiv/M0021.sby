[tasks]
pdr
scorr
scorr_zero

[options]
mode prove
timeout 900

[engines]
pdr: abc pdr
scorr: abc scorr; pdr
scorr_zero: abc scorr; pdr

[script]
read_verilog -I . pgw_dly.v
read_verilog -I . pgw_edge_lane.v
read_verilog -I . pgw_edge.v
read_verilog -I . pgw_pat.v
read_verilog -I . pgw_dfi_cmd.v
read_verilog -I . pgw_dfi_mux.v
read_verilog -I . pgw_dfi.v
read_verilog -I . pgw_seq_init.v
read_verilog -I . pgw_seq_res.v
read_verilog -I . pgw_seq.v
read_verilog -I . pgw_cbt.v
read_verilog -I . pgw_chan.v
read_verilog -I . pgw_chan_mut.v
read_verilog -I . -formal M0021_miter.sv
prep -top tb_m0021_miter
flatten
techmap t:$shiftx
~scorr_zero: setundef -anyseq
scorr_zero: setundef -zero
memory_map
setundef -zero -init

[files]
M0021_miter.sv
../../../rtl/include/pgw_defs.vh
../../../rtl/include/pgw_table.vh
../../../rtl/include/pgw_regs.vh
../../../rtl/pgw_dly.v
../../../rtl/pgw_edge_lane.v
../../../rtl/pgw_edge.v
../../../rtl/pgw_pat.v
../../../rtl/pgw_dfi_cmd.v
../../../rtl/pgw_dfi_mux.v
../../../rtl/pgw_dfi.v
../../../rtl/pgw_seq_init.v
../../../rtl/pgw_seq_res.v
../../../rtl/pgw_seq.v
../../../rtl/pgw_cbt.v
../../../rtl/pgw_chan.v
$PGW_EQUIV_PLANT/rtl/pgw_chan_mut.v
