rtl/mnu_pkg.sv
dv/unit/common/tb_util_pkg.sv
rtl/mnu_fetch_issue.sv
rtl/mnu_fetch_sel.sv
dv/unit/fetch_sel/tb_fetch_sel.sv
dv/formal/fv_urgent_pick_check.sv
dv/formal/fv_bind_fetch_sel.sv
