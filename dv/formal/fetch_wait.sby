# Fetch slot wait bound (fetch_sel with thread_ctl)

[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 24
timeout 600

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D FORMAL mnu_pkg.sv mnu_thread_ctl.sv mnu_fetch_issue.sv mnu_fetch_sel.sv fv_fetch_wait_check.sv fv_fetch_wait.sv --top fv_fetch_wait
prep -flatten -top fv_fetch_wait

[files]
rtl/mnu_pkg.sv
rtl/mnu_thread_ctl.sv
rtl/mnu_fetch_issue.sv
rtl/mnu_fetch_sel.sv
dv/formal/fv_fetch_wait_check.sv
dv/formal/fv_fetch_wait.sv
