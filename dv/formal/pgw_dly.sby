[tasks]
window
limit_dq0
limit_dq1
limit_dq2
limit_dq3
limit_dq4
limit_dq5
limit_dq6
limit_dq7
limit_dq8
limit_dq9
limit_dq10
limit_dq11
limit_dq12
limit_dq13
limit_dq14
limit_dq15
limit_dbi0
limit_dbi1
total_dq0
total_dbi1
port

[options]
mode prove

[engines]
abc pdr

[script]
window: read_slang -DPGW_FV_WINDOW -I . pgw_dly.v pgw_dly_fv.sv --top pgw_dly_fv
limit_dq0: read_slang -DPGW_FV_LIMIT -I . pgw_dly.v pgw_dly_fv.sv --top pgw_dly_fv -G LIMIT_LANE=0
limit_dq1: read_slang -DPGW_FV_LIMIT -I . pgw_dly.v pgw_dly_fv.sv --top pgw_dly_fv -G LIMIT_LANE=1
limit_dq2: read_slang -DPGW_FV_LIMIT -I . pgw_dly.v pgw_dly_fv.sv --top pgw_dly_fv -G LIMIT_LANE=2
limit_dq3: read_slang -DPGW_FV_LIMIT -I . pgw_dly.v pgw_dly_fv.sv --top pgw_dly_fv -G LIMIT_LANE=3
limit_dq4: read_slang -DPGW_FV_LIMIT -I . pgw_dly.v pgw_dly_fv.sv --top pgw_dly_fv -G LIMIT_LANE=4
limit_dq5: read_slang -DPGW_FV_LIMIT -I . pgw_dly.v pgw_dly_fv.sv --top pgw_dly_fv -G LIMIT_LANE=5
limit_dq6: read_slang -DPGW_FV_LIMIT -I . pgw_dly.v pgw_dly_fv.sv --top pgw_dly_fv -G LIMIT_LANE=6
limit_dq7: read_slang -DPGW_FV_LIMIT -I . pgw_dly.v pgw_dly_fv.sv --top pgw_dly_fv -G LIMIT_LANE=7
limit_dq8: read_slang -DPGW_FV_LIMIT -I . pgw_dly.v pgw_dly_fv.sv --top pgw_dly_fv -G LIMIT_LANE=8
limit_dq9: read_slang -DPGW_FV_LIMIT -I . pgw_dly.v pgw_dly_fv.sv --top pgw_dly_fv -G LIMIT_LANE=9
limit_dq10: read_slang -DPGW_FV_LIMIT -I . pgw_dly.v pgw_dly_fv.sv --top pgw_dly_fv -G LIMIT_LANE=10
limit_dq11: read_slang -DPGW_FV_LIMIT -I . pgw_dly.v pgw_dly_fv.sv --top pgw_dly_fv -G LIMIT_LANE=11
limit_dq12: read_slang -DPGW_FV_LIMIT -I . pgw_dly.v pgw_dly_fv.sv --top pgw_dly_fv -G LIMIT_LANE=12
limit_dq13: read_slang -DPGW_FV_LIMIT -I . pgw_dly.v pgw_dly_fv.sv --top pgw_dly_fv -G LIMIT_LANE=13
limit_dq14: read_slang -DPGW_FV_LIMIT -I . pgw_dly.v pgw_dly_fv.sv --top pgw_dly_fv -G LIMIT_LANE=14
limit_dq15: read_slang -DPGW_FV_LIMIT -I . pgw_dly.v pgw_dly_fv.sv --top pgw_dly_fv -G LIMIT_LANE=15
limit_dbi0: read_slang -DPGW_FV_LIMIT -I . pgw_dly.v pgw_dly_fv.sv --top pgw_dly_fv -G LIMIT_LANE=16
limit_dbi1: read_slang -DPGW_FV_LIMIT -I . pgw_dly.v pgw_dly_fv.sv --top pgw_dly_fv -G LIMIT_LANE=17
total_dq0: read_slang -DPGW_FV_LIMIT_TOTAL -I . pgw_dly.v pgw_dly_fv.sv --top pgw_dly_fv -G LIMIT_LANE=0
total_dbi1: read_slang -DPGW_FV_LIMIT_TOTAL -I . pgw_dly.v pgw_dly_fv.sv --top pgw_dly_fv -G LIMIT_LANE=17
port: read_slang -DPGW_FV_PORT -I . pgw_dly.v pgw_dly_fv.sv --top pgw_dly_fv
prep -top pgw_dly_fv

[files]
pgw_dly_fv.sv
../../rtl/include/pgw_defs.vh
../../rtl/include/pgw_regs.vh
../../rtl/pgw_dly.v
