SUITES = [
    dict(
        name=f"regmap_{label}",
        toplevel="fw_ddg",
        filelists=["rtl/fw_ddg.f"],
        parameters={"VARIANT": variant},
        test_module="regmap.test_regmap",
        env={"FW_DDG_VARIANT": str(variant)},
    )
    for variant, label in ((0, "clinical"), (1, "total_body"))
] + [
    dict(
        name=f"csr_ports_{label}",
        toplevel="fw_csr",
        sources=[
            "rtl/pkg/fw_pkg.sv",
            "rtl/pkg/fw_reg_pkg.sv",
            "rtl/pkg/fw_csr_pkg.sv",
            "rtl/pkg/fw_trace_pkg.sv",
            "rtl/fw_csr_axil.sv",
            "rtl/fw_csr_decode.sv",
            "rtl/fw_csr_counters.sv",
            "rtl/fw_csr_host.sv",
            "rtl/fw_csr.sv",
        ],
        parameters={"VARIANT": variant},
        test_module="regmap.test_csr_ports",
        env={"FW_DDG_VARIANT": str(variant)},
    )
    for variant, label in ((0, "clinical"), (1, "total_body"))
]
