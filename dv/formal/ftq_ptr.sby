# FTQ pointer discipline

[tasks]
prove
prove_default
cover

[options]
prove: mode prove
prove: depth 8
prove_default: mode prove
prove_default: depth 4
cover: mode cover
cover: depth 16
timeout 600

[engines]
prove: smtbmc bitwuzla
prove_default: smtbmc bitwuzla
cover: smtbmc yices

[script]
~prove_default: read_slang -D FORMAL mnu_pkg.sv mnu_ftq_fetch.sv mnu_ftq_thread.sv mnu_ftq.sv fv_ftq_ptr_check.sv fv_ftq.sv --top fv_ftq
prove_default: read_slang -D FORMAL -G QueueDepth=16 mnu_pkg.sv mnu_ftq_fetch.sv mnu_ftq_thread.sv mnu_ftq.sv fv_ftq_ptr_check.sv fv_ftq.sv --top fv_ftq
prep -flatten -top fv_ftq

[files]
rtl/mnu_pkg.sv
rtl/mnu_ftq_fetch.sv
rtl/mnu_ftq_thread.sv
rtl/mnu_ftq.sv
dv/formal/fv_ftq_ptr_check.sv
dv/formal/fv_ftq.sv
