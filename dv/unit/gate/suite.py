SUITES = [
    dict(
        name="gate",
        toplevel="fw_gate",
        sources=[
            "rtl/pkg/fw_pkg.sv",
            "rtl/pkg/fw_reg_pkg.sv",
            "rtl/common/fw_ram_1r1w.sv",
            "rtl/common/fw_ram_1rw.sv",
            "rtl/common/fw_fifo.sv",
            "rtl/common/fw_reg_slice.sv",
            "rtl/fw_gate_hist.sv",
            "rtl/fw_gate.sv",
        ],
        test_module="test_gate",
    )
]
