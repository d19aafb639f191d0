dv/checkers/pgw_dly_chk.sv
dv/checkers/pgw_edge_chk.sv
dv/checkers/pgw_pat_chk.sv
dv/checkers/pgw_dfi_chk.sv
dv/checkers/pgw_dfi_mux_chk.sv
dv/checkers/pgw_seq_chk.sv
dv/checkers/pgw_seq_arb_chk.sv
dv/checkers/pgw_seq_clk_chk.sv
dv/checkers/pgw_cbt_chk.sv
dv/checkers/pgw_csr_chk.sv
dv/checkers/pgw_eye_chk.sv
dv/checkers/pgw_top_chk.sv
dv/checkers/pgw_trk_chk.sv
dv/checkers/pgw_clk_sp_chk.sv
dv/checkers/pgw_wlvl_chk.sv
dv/checkers/pgw_dqt_chk.sv
dv/checkers/pgw_dqt_probe_chk.sv
dv/checkers/pgw_seq_ref_chk.sv
dv/checkers/pgw_seq_res_chk.sv
