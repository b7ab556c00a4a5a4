# Fetch slot wait bound (fetch_sel with thread_ctl)

[tasks]
prove
invariants
cover

[options]
prove: mode prove
prove: depth 20
invariants: mode prove
invariants: depth 4
cover: mode cover
cover: depth 24
timeout 840

[engines]
prove: abc pdr
prove: smtbmc yices
invariants: smtbmc yices
cover: smtbmc yices

[script]
read_slang -D FORMAL mnu_pkg.sv mnu_thread_ctl.sv mnu_fetch_issue.sv mnu_fetch_sel.sv fv_wait_class_check.sv fv_urgent_pick_check.sv fv_bind_thread_ctl.sv fv_bind_fetch_sel.sv fv_fetch_wait_check.sv fv_fetch_wait.sv --top fv_fetch_wait
prep -flatten -top fv_fetch_wait
prove: chformal -assert2assume c:*a_wait_tracked* c:*a_wait_step* c:*a_urgent_class* c:*a_aged_class*
prove: chformal -assert2assume c:*a_urgent_picked* c:*a_lead_issued* c:*a_protected_lost*
prove: chformal -assert2assume c:*a_urgent_lost_insists* c:*a_insistent_waits* c:*a_fetch_order* c:*a_restart_order*
invariants: chformal -assert -remove c:*a_wait_bound*

[files]
rtl/mnu_pkg.sv
rtl/mnu_thread_ctl.sv
rtl/mnu_fetch_issue.sv
rtl/mnu_fetch_sel.sv
dv/formal/fv_wait_class_check.sv
dv/formal/fv_urgent_pick_check.sv
dv/formal/fv_bind_thread_ctl.sv
dv/formal/fv_bind_fetch_sel.sv
dv/formal/fv_fetch_wait_check.sv
dv/formal/fv_fetch_wait.sv
