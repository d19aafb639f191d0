[tasks]
pdr
induct

[options]
mode prove
timeout 1200
induct: depth 2

[engines]
pdr: abc pdr
induct: smtbmc yices

[script]
read_slang -I . pgw_seq_init.v pgw_seq_keep.v pgw_seq_res.v pgw_seq_run.v pgw_seq_stat.v pgw_seq_ctl.v pgw_seq.v M0017_read.sv --top pgw_seq
rename pgw_seq pgw_seq_gold
# Read the sequencer again around the planted step order, which keeps its module name
read_slang -I . pgw_seq_init.v pgw_seq_keep.v pgw_seq_res.v pgw_seq_run.v pgw_seq_stat.v plant/pgw_seq_ctl.v pgw_seq.v M0017_read.sv --top pgw_seq
rename pgw_seq pgw_seq_mut
rename pgw_seq_gold pgw_seq
proc
flatten pgw_seq pgw_seq_mut
opt_clean
expose -dff -shared pgw_seq/w:* pgw_seq_mut/w:* %u w:u_ctl.init_stop_q %d
expose -shared w:u_ctl.u_m0017_seq_read.stop_read w:u_init.u_m0017_init_read.stop_read
miter -equiv -flatten -make_assert pgw_seq pgw_seq_mut tb_m0017_miter
hierarchy -top tb_m0017_miter
techmap t:$shiftx
setundef -anyseq
setundef -zero -init

[files]
M0017_read.sv
../../../rtl/include/pgw_defs.vh
../../../rtl/include/pgw_table.vh
../../../rtl/include/pgw_seq_states.vh
../../../rtl/pgw_seq_init.v
../../../rtl/pgw_seq_keep.v
../../../rtl/pgw_seq_res.v
../../../rtl/pgw_seq_run.v
../../../rtl/pgw_seq_stat.v
../../../rtl/pgw_seq_ctl.v
../../../rtl/pgw_seq.v
plant/pgw_seq_ctl.v $PGW_EQUIV_PLANT/rtl/pgw_seq_ctl.v
