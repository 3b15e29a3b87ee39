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
        name="trace_clinical",
        toplevel="fw_trace",
        sources=SOURCES,
        parameters={"VARIANT": 0},
        test_module="test_trace_writer",
    ),
    dict(
        name="trace_total_body",
        toplevel="fw_trace",
        sources=SOURCES,
        parameters={"VARIANT": 1},
        test_module="test_trace_writer",
    ),
]
