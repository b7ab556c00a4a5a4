rtl/mnu_pkg.sv
dv/unit/common/tb_util_pkg.sv
rtl/mnu_thread_ctl.sv
rtl/mnu_fetch_issue.sv
rtl/mnu_fetch_sel.sv
dv/formal/fv_urgent_pick_check.sv
dv/formal/fv_wait_class_check.sv
dv/formal/fv_bind_fetch_sel.sv
dv/formal/fv_bind_thread_ctl.sv
dv/formal/fv_fetch_wait_check.sv
dv/unit/fetch_wait/tb_fetch_wait_trace_pkg.sv
dv/unit/fetch_wait/tb_fetch_wait_lost_pkg.sv
dv/unit/fetch_wait/tb_fetch_wait.sv
