[tasks]
prove default
bmc

[options]
prove: mode prove
prove: depth 4
bmc: mode bmc
bmc: depth 30
timeout 2400

[engines]
smtbmc bitwuzla

[script]
read_slang -I. --top rdq_iss_rq_fv rdq_iss_rq_fv.sv rdq_iss_rq.v
prep -top rdq_iss_rq_fv

[files]
dv/formal/rdq_iss_rq_fv.sv
rtl/include/rdq_defs.vh
rtl/rdq_iss_rq.v
