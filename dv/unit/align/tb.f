rtl/mnu_pkg.sv
dv/unit/common/tb_util_pkg.sv
rtl/mnu_align_window.sv
rtl/mnu_align_cut.sv
rtl/mnu_align_queue.sv
rtl/mnu_align_redirect.sv
rtl/mnu_align_thread.sv
rtl/mnu_align_share.sv
rtl/mnu_align.sv
rtl/mnu_rvc_expand.sv
rtl/mnu_predecode.sv
rtl/mnu_pd_end.sv
rtl/mnu_pd_check.sv
dv/unit/align/tb_align.sv
