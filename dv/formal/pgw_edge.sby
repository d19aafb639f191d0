[tasks]
bound

[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang -DPGW_FV_LEMMAS -I . pgw_edge_lane.v pgw_edge.v pgw_edge_fv.sv --top pgw_edge_fv -G NUM_LANES=2
prep -top pgw_edge_fv

[files]
pgw_edge_fv.sv
../../rtl/include/pgw_defs.vh
../../rtl/pgw_edge_lane.v
../../rtl/pgw_edge.v
