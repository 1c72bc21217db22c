[options]
mode bmc
depth 1
timeout 300

[engines]
smtbmc bitwuzla

[script]
read_slang --top rdq_res_mul_fv rdq_res_mul_fv.sv rdq_res_mul.v
prep -top rdq_res_mul_fv

[files]
dv/formal/rdq_res_mul_fv.sv
rtl/rdq_res_mul.v
