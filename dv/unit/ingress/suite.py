SOURCES = [
    "rtl/pkg/fw_pkg.sv",
    "rtl/pkg/fw_reg_pkg.sv",
    "rtl/pkg/fw_trace_pkg.sv",
    "rtl/common/fw_reg_slice.sv",
    "rtl/fw_ingress.sv",
]

SUITES = [
    dict(
        name="ingress_clinical",
        toplevel="fw_ingress",
        sources=SOURCES,
        parameters={"VARIANT": 0},
        test_module="test_ingress",
    ),
    dict(
        name="ingress_total_body",
        toplevel="fw_ingress",
        sources=SOURCES,
        parameters={"VARIANT": 1},
        test_module="test_ingress",
    ),
]
