SOURCES = [
    "rtl/pkg/fw_pkg.sv",
    "rtl/pkg/fw_reg_pkg.sv",
    "rtl/common/fw_fifo.sv",
    "rtl/fw_div.sv",
]

# enough credits to cover the round trip when both ports share the pipe
SLOTS = {"COD_RES_SLOTS": 48, "SOLVE_RES_SLOTS": 40}

SUITES = [
    dict(
        name="div",
        toplevel="fw_div",
        sources=SOURCES,
        parameters=dict(SLOTS),
        test_module="test_div",
    ),
    dict(
        name="div_total_body",
        toplevel="fw_div",
        sources=SOURCES,
        parameters={"VARIANT": 1, **SLOTS},
        env={"FW_DIV_VARIANT": "1"},
        test_module="test_div",
    ),
]
