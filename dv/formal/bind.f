dv/formal/fv_pred_once_check.sv
dv/formal/fv_fetch_wait_check.sv
dv/formal/fv_urgent_pick_check.sv
dv/formal/fv_wait_class_check.sv
dv/formal/fv_mshr_line_check.sv
dv/formal/fv_ftq_ptr_check.sv
dv/formal/fv_deliver_hold_check.sv
dv/formal/fv_bind_stream_pred.sv
dv/formal/fv_bind_top.sv
dv/formal/fv_bind_fetch_sel.sv
dv/formal/fv_bind_thread_ctl.sv
dv/formal/fv_bind_icache_mshr.sv
dv/formal/fv_bind_ftq.sv
dv/formal/fv_bind_deliver.sv
