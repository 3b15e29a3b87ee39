# The extra iteration only writes past the last tap of stage e, which does not depend on the
# zone count, so two zones are enough and keep the operand banks small.
[gold]
read_slang -DSYNTHESIS {rtl}/pkg/fw_pkg.sv {rtl}/pkg/fw_reg_pkg.sv {gold}/fw_pred_step.sv --top fw_pred_step -G ZONES=2
prep -top fw_pred_step
memory_map
opt_clean

[gate]
read_slang -DSYNTHESIS {rtl}/pkg/fw_pkg.sv {rtl}/pkg/fw_reg_pkg.sv {gate}/fw_pred_step.sv --top fw_pred_step -G ZONES=2
prep -top fw_pred_step
memory_map
opt_clean

# one partition per register, not per bit
[collect *]
join *

# The sat strategy passes a stage e register that is never written, so stage e goes to sby,
# which fails on that fault.
[strategy stage_e]
use sby
pin fw_pred_step.e_prod_r.0
pin fw_pred_step.e_prod_r.1
pin fw_pred_step.e_prod_r.2
pin fw_pred_step.e_prod_r.3
pin fw_pred_step.e_prod_r.4
pin fw_pred_step.e_prod_r.5
pin fw_pred_step.e_prod_r.6
pin fw_pred_step.e_prod_r.7
noapply *
depth 2
engine smtbmc bitwuzla

[strategy simple]
use sat
depth 10

# The sat strategy stalls on the operand bank partition (millions of variables), so that
# partition goes to bitwuzla.
[strategy banks]
use sby
pin fw_pred_step.bank_r
noapply *
depth 2
engine smtbmc bitwuzla
