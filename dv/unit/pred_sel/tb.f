rtl/mnu_pkg.sv
dv/unit/common/tb_util_pkg.sv
rtl/mnu_pred_sel.sv
dv/unit/pred_sel/tb_pred_sel.sv
