[options]
mode cover
depth 48
timeout 600
vcd_sim on

[engines]
smtbmc yices

[script]
read_slang -DFV_COVER -I. --top rdq_iss_slot_fv rdq_iss_slot_fv.sv rdq_iss_slot.v
prep -top rdq_iss_slot_fv

[files]
dv/formal/rdq_iss_slot_fv.sv
rtl/include/rdq_defs.vh
rtl/rdq_iss_slot.v
