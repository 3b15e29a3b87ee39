from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]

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
        ] + sorted(str(path.relative_to(ROOT)) for path in (ROOT / "rtl").glob("fw_gate*.sv")),
        test_module="test_gate",
    )
]
