rtl/mnu_pkg.sv
dv/unit/common/tb_util_pkg.sv
rtl/mnu_itlb.sv
dv/unit/itlb/tb_itlb.sv
