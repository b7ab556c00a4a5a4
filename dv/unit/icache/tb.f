rtl/mnu_pkg.sv
dv/unit/common/tb_util_pkg.sv
rtl/mnu_ram_sp.sv
rtl/mnu_icache_victim.sv
rtl/mnu_icache_plru.sv
rtl/mnu_icache_wait.sv
rtl/mnu_icache_bank.sv
rtl/mnu_icache_mshr.sv
rtl/mnu_icache.sv
dv/macros/fakeram7_64x256.sv
dv/macros/fakeram7_64x21.sv
dv/macros/fakeram7_64x25.sv
dv/unit/icache/tb_icache_pkg.sv
dv/unit/icache/tb_icache_slave.sv
dv/unit/icache/tb_icache.sv
dv/formal/fv_mshr_line_check.sv
dv/formal/fv_bind_icache_mshr.sv
