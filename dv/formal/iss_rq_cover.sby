[options]
mode cover
depth 16
timeout 600
vcd_sim on

[engines]
smtbmc yices

[script]
read_slang -DFV_COVER -I. --top rdq_iss_rq_fv rdq_iss_rq_fv.sv rdq_iss_rq.v
prep -top rdq_iss_rq_fv

[files]
dv/formal/rdq_iss_rq_fv.sv
rtl/include/rdq_defs.vh
rtl/rdq_iss_rq.v
