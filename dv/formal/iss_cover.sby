[options]
mode cover
depth 24
timeout 1800
vcd_sim on

[engines]
smtbmc yices

[script]
read_slang -DFV_CB -DFV_SB -DFV_QUEUE -DFV_COVER -I. --top rdq_iss_fv rdq_iss_fv.sv rdq_iss.v rdq_iss_iq.v rdq_iss_dec.v rdq_iss_is.v rdq_iss_sb.v rdq_iss_slot.v rdq_iss_div.v rdq_iss_ctl.v rdq_iss_cb.v rdq_iss_cm.v rdq_iss_cr.v rdq_iss_rq.v
prep -top rdq_iss_fv

[files]
dv/formal/rdq_iss_fv.sv
rtl/include/rdq_defs.vh
rtl/rdq_iss.v
rtl/rdq_iss_iq.v
rtl/rdq_iss_dec.v
rtl/rdq_iss_is.v
rtl/rdq_iss_sb.v
rtl/rdq_iss_slot.v
rtl/rdq_iss_div.v
rtl/rdq_iss_ctl.v
rtl/rdq_iss_cb.v
rtl/rdq_iss_cm.v
rtl/rdq_iss_cr.v
rtl/rdq_iss_rq.v
