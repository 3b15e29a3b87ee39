SOURCES = [
    "rtl/pkg/fw_pkg.sv",
    "rtl/pkg/fw_reg_pkg.sv",
    "rtl/common/fw_ram_1r1w.sv",
    "rtl/common/fw_fifo.sv",
    "rtl/fw_div.sv",
    "rtl/fw_qr_scale.sv",
    "rtl/fw_qr_comp.sv",
    "rtl/fw_qr_cordic.sv",
    "rtl/fw_qr_sched.sv",
    "rtl/fw_qr_taps.sv",
    "rtl/fw_qr_ctx.sv",
    "rtl/fw_qrarr.sv",
    "rtl/fw_pred_solve.sv",
    "dv/unit/qrarr_smoke/qrarr_smoke_top.sv",
]

SUITES = [
    dict(
        name=f"qrarr_smoke{suffix}",
        toplevel="qrarr_smoke_top",
        sources=SOURCES,
        parameters={"VARIANT": variant},
        test_module="test_qrarr_smoke",
    )
    for variant, suffix in ((0, ""), (1, "_total_body"))
]
