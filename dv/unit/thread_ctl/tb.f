rtl/mnu_pkg.sv
dv/unit/common/tb_util_pkg.sv
rtl/mnu_thread_ctl.sv
dv/unit/thread_ctl/tb_thread_ctl.sv
dv/formal/fv_wait_class_check.sv
dv/formal/fv_bind_thread_ctl.sv
