[gold]
read_slang -DSYNTHESIS {rtl}/pkg/fw_pkg.sv {rtl}/pkg/fw_reg_pkg.sv {gold}/fw_pred_step.sv --top fw_pred_step -G ZONES=4
prep -top fw_pred_step

[gate]
read_slang -DSYNTHESIS {rtl}/pkg/fw_pkg.sv {rtl}/pkg/fw_reg_pkg.sv {gate}/fw_pred_step.sv --top fw_pred_step -G ZONES=4
prep -top fw_pred_step

[strategy simple]
use sat
depth 10
