rtl/mnu_pkg.sv
dv/unit/common/tb_util_pkg.sv
rtl/mnu_ram_sp.sv
dv/macros/fakeram7_64x256.sv
dv/macros/fakeram7_64x21.sv
dv/macros/fakeram7_64x25.sv
dv/macros/fakeram7_256x256.sv
dv/macros/fakeram7_256x32.sv
dv/macros/fakeram7_2048x39.sv
dv/unit/ram_sp/tb_ram_sp_shape.sv
dv/unit/ram_sp/tb_ram_sp.sv
