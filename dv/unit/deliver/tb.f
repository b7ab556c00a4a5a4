rtl/mnu_pkg.sv
dv/unit/common/tb_util_pkg.sv
rtl/mnu_deliver.sv
dv/unit/deliver/tb_deliver.sv
dv/formal/fv_deliver_hold_check.sv
dv/formal/fv_bind_deliver.sv
