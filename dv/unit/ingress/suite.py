SOURCES = [
    "rtl/pkg/fw_pkg.sv",
    "rtl/pkg/fw_reg_pkg.sv",
    "rtl/pkg/fw_trace_pkg.sv",
    "rtl/common/fw_reg_slice.sv",
    "rtl/fw_ingress.sv",
]

SUITES = [
    dict(
        name=f"ingress_{label}",
        toplevel="fw_ingress",
        sources=SOURCES,
        parameters={"VARIANT": variant},
        test_module="test_ingress",
    )
    for variant, label in ((0, "clinical"), (1, "total_body"))
]
