[tasks]
scorr
pdr
pdr_long
cut cutmiter
cut_rank1 cutmiter

[options]
mode prove
scorr: timeout 600
pdr: timeout 600
pdr_long: timeout 2400
cut: timeout 1200
cut_rank1: timeout 1200

[engines]
scorr: abc scorr; pdr
pdr: abc pdr
pdr_long: abc pdr
cut: abc pdr
cut_rank1: abc pdr

[script]
~cutmiter: read_verilog -I . pgw_dfi_cmd.v
~cutmiter: read_verilog -I . pgw_dfi_mux.v
cutmiter: read_verilog -I . -lib pgw_dfi_cmd.v
cutmiter: read_verilog -I . -lib pgw_dfi_mux.v
read_verilog -I . pgw_dfi.v
read_verilog -I . pgw_dfi_mut.v
cut_rank1: chparam -set NUM_RANK 1 pgw_dfi pgw_dfi_mut
cutmiter: hierarchy -check
proc
opt_clean
# Cut both submodules out of each copy, so that their inputs are compared and their outputs shared
cutmiter: expose -evert pgw_dfi/t:pgw_dfi_cmd* pgw_dfi/t:pgw_dfi_mux* pgw_dfi_mut/t:pgw_dfi_cmd* pgw_dfi_mut/t:pgw_dfi_mux*
miter -equiv -flatten -make_assert pgw_dfi pgw_dfi_mut tb_m0094_miter
hierarchy -top tb_m0094_miter
techmap t:$shiftx
setundef -anyseq
setundef -zero -init

[files]
../../../rtl/include/pgw_defs.vh
../../../rtl/include/pgw_table.vh
../../../rtl/pgw_dfi_cmd.v
../../../rtl/pgw_dfi_mux.v
../../../rtl/pgw_dfi.v
$PGW_EQUIV_PLANT/rtl/pgw_dfi_mut.v
