# No two miss registers hold one line (icache with its miss file)

[tasks]
prove
prove_default
cover

[options]
prove: mode prove
prove: depth 6
prove_default: mode prove
prove_default: depth 3
cover: mode cover
cover: depth 12
timeout 600

[engines]
prove: smtbmc bitwuzla
prove_default: smtbmc bitwuzla
cover: smtbmc yices

[script]
~prove_default: read_slang -D FORMAL mnu_pkg.sv mnu_ram_sp.sv mnu_icache_plru.sv mnu_icache_victim.sv mnu_icache_wait.sv mnu_icache_mshr.sv mnu_icache_bank.sv mnu_icache.sv fv_mshr_line_check.sv fv_bind_icache_mshr.sv fv_icache_mshr.sv --top fv_icache_mshr
prove_default: read_slang -D FORMAL -G MshrCount=8 -G CacheSets=64 -G CacheWays=8 mnu_pkg.sv mnu_ram_sp.sv mnu_icache_plru.sv mnu_icache_victim.sv mnu_icache_wait.sv mnu_icache_mshr.sv mnu_icache_bank.sv mnu_icache.sv fv_mshr_line_check.sv fv_bind_icache_mshr.sv fv_icache_mshr.sv --top fv_icache_mshr
prep -flatten -top fv_icache_mshr

[files]
rtl/mnu_pkg.sv
dv/formal/stub/mnu_ram_sp.sv
rtl/mnu_icache_plru.sv
rtl/mnu_icache_victim.sv
rtl/mnu_icache_wait.sv
rtl/mnu_icache_mshr.sv
rtl/mnu_icache_bank.sv
rtl/mnu_icache.sv
dv/formal/fv_mshr_line_check.sv
dv/formal/fv_bind_icache_mshr.sv
dv/formal/fv_icache_mshr.sv
