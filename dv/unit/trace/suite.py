SOURCES = [
    "rtl/pkg/fw_pkg.sv",
    "rtl/pkg/fw_trace_pkg.sv",
    "rtl/common/fw_ram_1r1w.sv",
    "rtl/common/fw_fifo.sv",
    "rtl/fw_trace_rec.sv",
    "rtl/fw_trace_axi.sv",
    "rtl/fw_trace.sv",
]

SUITES = [
    dict(
        name=f"trace_{label}",
        toplevel="fw_trace",
        sources=SOURCES,
        parameters={"VARIANT": variant},
        test_module="test_trace_writer",
    )
    for variant, label in ((0, "clinical"), (1, "total_body"))
]
