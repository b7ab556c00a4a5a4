rtl/mnu_pkg.sv
dv/unit/common/tb_util_pkg.sv
rtl/mnu_rvc_expand.sv
rtl/mnu_predecode.sv
rtl/mnu_pd_end.sv
rtl/mnu_pd_check.sv
dv/unit/predecode/tb_predecode_rvc_pkg.sv
dv/unit/predecode/tb_predecode_ref_pkg.sv
dv/unit/predecode/tb_predecode.sv
