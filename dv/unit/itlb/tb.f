rtl/mnu_pkg.sv
rtl/mnu_itlb.sv
dv/unit/itlb/tb_itlb.sv
