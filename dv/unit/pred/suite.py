SUITES = [
    dict(
        name="pred_step",
        toplevel="fw_pred_step",
        sources=[
            "rtl/pkg/fw_pkg.sv",
            "rtl/common/fw_ram_1r1w.sv",
            "rtl/common/fw_booth_csa.sv",
            "rtl/fw_pred_step.sv",
        ],
        parameters={"ZONES": 16},
        test_module="test_pred_step",
    ),
    dict(
        name="pred_solve",
        toplevel="fw_pred_solve",
        sources=[
            "rtl/pkg/fw_pkg.sv",
            "rtl/common/fw_ram_1r1w.sv",
            "rtl/common/fw_ram_1r1w_macro.sv",
            "rtl/common/fw_fifo.sv",
            "rtl/fw_pred_solve.sv",
        ],
        parameters={"VARIANT": 0},
        test_module="test_pred_solve",
    ),
] + [
    dict(
        name=f"pred_{label}",
        toplevel="fw_pred",
        sources=[
            "rtl/pkg/fw_pkg.sv",
            "rtl/pkg/fw_reg_pkg.sv",
            "rtl/common/fw_ram_1r1w.sv",
            "rtl/common/fw_ram_1r1w_macro.sv",
            "rtl/common/fw_fifo.sv",
            "rtl/common/fw_booth_csa.sv",
            "rtl/fw_pred_solve.sv",
            "rtl/fw_pred_rate.sv",
            "rtl/fw_pred_step.sv",
            "rtl/fw_pred.sv",
        ],
        parameters={"VARIANT": variant},
        test_module="test_pred_frame",
    )
    for variant, label in ((0, "clinical"), (1, "total_body"))
]
