rtl/mnu_pkg.sv
rtl/mnu_pred_sel.sv
dv/unit/pred_sel/tb_pred_sel.sv
