# M19 changes a localparam branch that the build never takes (FtqParcelW > IcountSumW)
[gold]
read_slang rtl/mnu_pkg.sv rtl/mnu_pred_sel.sv --top mnu_pred_sel
prep -top mnu_pred_sel

[gate]
read_slang rtl/mnu_pkg.sv build/mutants/M19/rtl/mnu_pred_sel.sv --top mnu_pred_sel
prep -top mnu_pred_sel

[strategy simple]
use sat
depth 1
