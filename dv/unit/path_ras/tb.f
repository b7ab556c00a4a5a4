rtl/mnu_pkg.sv
dv/unit/common/tb_util_pkg.sv
rtl/mnu_path_ras.sv
dv/unit/path_ras/tb_path_ras_model_pkg.sv
dv/unit/path_ras/tb_path_ras.sv
