rtl/mnu_pkg.sv
+incdir+dv/unit/common
dv/unit/common/tb_util_pkg.sv
rtl/mnu_fetch_issue.sv
rtl/mnu_fetch_sel.sv
dv/unit/fetch_bound/tb_fetch_bound.sv
dv/unit/fetch_bound_late/tb_fetch_bound_late.sv
