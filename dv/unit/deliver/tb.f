rtl/mnu_pkg.sv
rtl/mnu_deliver.sv
dv/unit/deliver/tb_deliver.sv
