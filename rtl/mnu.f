rtl/mnu_pkg.sv
rtl/mnu_ram_sp.sv
rtl/mnu_thread_ctl.sv
rtl/mnu_pred_sel.sv
rtl/mnu_stream_pred.sv
rtl/mnu_path_ras.sv
rtl/mnu_pred_train.sv
rtl/mnu_ftq_fetch.sv
rtl/mnu_ftq_thread.sv
rtl/mnu_ftq.sv
rtl/mnu_fetch_issue.sv
rtl/mnu_fetch_sel.sv
rtl/mnu_itlb.sv
rtl/mnu_icache_plru.sv
rtl/mnu_icache_victim.sv
rtl/mnu_icache_wait.sv
rtl/mnu_icache_mshr.sv
rtl/mnu_icache_bank.sv
rtl/mnu_icache.sv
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
rtl/mnu_deliver.sv
rtl/mnu_top.sv
