+incdir+rtl/include
-GNUM_CH=2
-GNUM_RANK=1
rtl/pgw_rst_sync.v
rtl/pgw_ram_sp.v
rtl/pgw_dly.v
rtl/pgw_edge_lane.v
rtl/pgw_edge.v
rtl/pgw_pat.v
rtl/pgw_dfi_cmd.v
rtl/pgw_dfi_mux.v
rtl/pgw_dfi.v
rtl/pgw_seq_init.v
rtl/pgw_seq_res.v
rtl/pgw_seq_keep.v
rtl/pgw_seq_ref.v
rtl/pgw_seq_run.v
rtl/pgw_seq_stat.v
rtl/pgw_seq_ctl.v
rtl/pgw_seq.v
rtl/pgw_seq_arb.v
rtl/pgw_seq_clk.v
rtl/pgw_cbt_mode.v
rtl/pgw_cbt.v
rtl/pgw_cbt_sweep.v
rtl/pgw_cbt_probe.v
rtl/pgw_cbt_issue.v
rtl/pgw_wlvl_probe.v
rtl/pgw_wlvl_codes.v
rtl/pgw_wlvl.v
rtl/pgw_dqt_probe.v
rtl/pgw_dqt_sweep.v
rtl/pgw_dqt.v
rtl/pgw_eye_rows.v
rtl/pgw_eye_filt.v
rtl/pgw_eye_argmax.v
rtl/pgw_eye.v
rtl/pgw_trk_calc.v
rtl/pgw_trk_cmd.v
rtl/pgw_trk.v
rtl/pgw_csr_res.v
rtl/pgw_csr_trk.v
rtl/pgw_csr_dec.v
rtl/pgw_csr_table.v
rtl/pgw_csr_stat.v
rtl/pgw_csr.v
rtl/pgw_chan.v
rtl/pgw_top.v
