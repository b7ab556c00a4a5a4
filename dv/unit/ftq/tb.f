rtl/mnu_pkg.sv
rtl/mnu_ftq_fetch.sv
rtl/mnu_ftq_thread.sv
rtl/mnu_ftq.sv
dv/unit/ftq/tb_ftq_model_pkg.sv
dv/unit/ftq/tb_ftq.sv
dv/formal/fv_ftq_ptr_check.sv
dv/formal/fv_bind_ftq.sv
