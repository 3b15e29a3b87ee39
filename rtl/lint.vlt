`verilator_config

// package constants also name register fields for the C header and for units outside this build
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*"

// abort is a field name only, Verilator mangles it in the generated model
lint_off -rule SYMRSVDWORD -file "*rtl/pkg/fw_pkg.sv" -match "*'abort'*"

// trace write master inputs have no consumer until the trace writer is built
lint_off -rule UNUSEDSIGNAL -file "*rtl/fw_ddg.sv" -match "*'i_m_axi_*"

// model outputs that feed the prediction unit, and model window answers for the register block
lint_off -rule UNUSEDSIGNAL -file "*rtl/fw_ddg.sv" -match "*'operand*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/fw_ddg.sv" -match "*'mframe*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/fw_ddg.sv" -match "*'model_taken*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/fw_ddg.sv" -match "*'host_taken*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/fw_ddg.sv" -match "*'pivot_*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/fw_ddg.sv" -match "*'theta_rd*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/fw_ddg.sv" -match "*'model_rd_*"
