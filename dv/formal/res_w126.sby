[options]
mode bmc
depth 1
timeout 900

[engines]
smtbmc bitwuzla

[script]
read_slang -G WIDTH=126 --top rdq_res_fv rdq_res_fv.sv rdq_res.v
prep -top rdq_res_fv

[files]
dv/formal/rdq_res_fv.sv
rtl/rdq_res.v
