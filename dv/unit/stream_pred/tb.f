rtl/mnu_pkg.sv
dv/unit/common/tb_util_pkg.sv
rtl/mnu_ram_sp.sv
dv/macros/fakeram7_256x256.sv
dv/macros/fakeram7_256x32.sv
dv/macros/fakeram7_2048x39.sv
rtl/mnu_stream_pred.sv
rtl/mnu_pred_train.sv
dv/unit/stream_pred/tb_stream_pred_model.sv
dv/unit/stream_pred/tb_stream_pred.sv
dv/formal/fv_pred_once_check.sv
dv/formal/fv_bind_stream_pred.sv
