# One live prediction per thread in P1 to P3 (pred_sel and stream_pred)

[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 8
timeout 600

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D FORMAL mnu_pkg.sv mnu_ram_sp.sv mnu_pred_sel.sv mnu_stream_pred.sv fv_pred_once_check.sv fv_bind_stream_pred.sv fv_pred_pipe.sv --top fv_pred_pipe
prep -flatten -top fv_pred_pipe

[files]
rtl/mnu_pkg.sv
dv/formal/stub/mnu_ram_sp.sv
rtl/mnu_pred_sel.sv
rtl/mnu_stream_pred.sv
dv/formal/fv_pred_once_check.sv
dv/formal/fv_bind_stream_pred.sv
dv/formal/fv_pred_pipe.sv
