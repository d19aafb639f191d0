[tasks]
rules
entry

[options]
rules: mode prove
entry: mode bmc
entry: depth 22

[engines]
rules: abc pdr
entry: smtbmc yices

[script]
rules: read_slang -I . pgw_seq_run.v pgw_seq_keep.v pgw_seq_init.v pgw_seq_res.v pgw_seq_stat.v pgw_seq_ctl.v pgw_seq.v pgw_seq_run_rules_fv.sv pgw_seq_fv.sv --top pgw_seq_fv -G NUM_RANK=1
entry: read_slang -DPGW_FV_ENTRY -I . pgw_seq_run.v pgw_seq_keep.v pgw_seq_init.v pgw_seq_res.v pgw_seq_stat.v pgw_seq_ctl.v pgw_seq.v pgw_seq_run_rules_fv.sv pgw_seq_fv.sv --top pgw_seq_fv -G NUM_RANK=1
prep -top pgw_seq_fv
# Cut the outputs of the command programs, the result store and the code keeper, which become free
cutpoint w:u_dut.u_init.init_busy w:u_dut.u_init.init_cmd_valid w:u_dut.u_init.init_cmd_op w:u_dut.u_init.init_cmd_rank w:u_dut.u_init.init_cmd_addr w:u_dut.u_init.init_cmd_data w:u_dut.u_init.init_cmd_wait_idx
cutpoint w:u_dut.u_res.store_busy w:u_dut.u_res.store_cmd_valid w:u_dut.u_res.store_cmd_op w:u_dut.u_res.store_cmd_rank w:u_dut.u_res.store_cmd_addr w:u_dut.u_res.store_cmd_data w:u_dut.u_res.store_dly_valid w:u_dut.u_res.store_dly_op w:u_dut.u_res.store_dly_rank w:u_dut.u_res.store_dly_group w:u_dut.u_res.store_dly_mask w:u_dut.u_res.store_dly_codes w:u_dut.u_res.seq_dly_rd_rank w:u_dut.u_res.seq_dly_rd_slot w:u_dut.u_res.seq_res_valid w:u_dut.u_res.seq_res_we w:u_dut.u_res.seq_res_addr w:u_dut.u_res.seq_res_wdata
cutpoint w:u_dut.u_keep.back_req w:u_dut.u_keep.back_op w:u_dut.u_keep.back_done w:u_dut.u_keep.back_rank w:u_dut.u_keep.back_codes w:u_dut.u_keep.back_mask w:u_dut.u_keep.back_group w:u_dut.u_keep.seq_ca_trained w:u_dut.u_keep.keep_sp1_all
opt_clean
# The bound selects read x past the table, at offsets that no step id reaches
techmap t:$shiftx
setundef -anyseq

[files]
pgw_seq_fv.sv
pgw_seq_run_rules_fv.sv
../../rtl/include/pgw_defs.vh
../../rtl/include/pgw_table.vh
../../rtl/include/pgw_seq_states.vh
../../rtl/include/pgw_regs.vh
../../rtl/pgw_seq.v
../../rtl/pgw_seq_run.v
../../rtl/pgw_seq_keep.v
../../rtl/pgw_seq_init.v
../../rtl/pgw_seq_res.v
../../rtl/pgw_seq_stat.v
../../rtl/pgw_seq_ctl.v
