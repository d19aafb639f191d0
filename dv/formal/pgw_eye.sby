[tasks]
queue

[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang -DPGW_FV_LEMMAS -I . pgw_ram_sp.v fakeram_256x128.v pgw_eye_rows.v pgw_eye_filt.v pgw_eye_argmax.v pgw_eye.v pgw_eye_fv.sv --top pgw_eye_fv
hierarchy -top pgw_eye_fv
cutpoint -blackbox
cutpoint fakeram_256x128
prep -top pgw_eye_fv

[files]
pgw_eye_fv.sv
../../rtl/include/pgw_defs.vh
../../rtl/include/pgw_eye.vh
../../rtl/model/fakeram_256x128.v
../../rtl/pgw_ram_sp.v
../../rtl/pgw_eye_rows.v
../../rtl/pgw_eye_filt.v
../../rtl/pgw_eye_argmax.v
../../rtl/pgw_eye.v
