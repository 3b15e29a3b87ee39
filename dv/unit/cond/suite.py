from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]


def sources():
    return [
        "rtl/pkg/fw_pkg.sv",
        "rtl/pkg/fw_reg_pkg.sv",
        "rtl/common/fw_ram_1r1w.sv",
        "rtl/common/fw_fifo.sv",
        "rtl/common/fw_booth_csa.sv",
    ] + sorted(str(path.relative_to(ROOT)) for path in (ROOT / "rtl").glob("fw_cond*.sv"))


SUITES = [
    dict(
        name="cond_clinical",
        toplevel="fw_cond",
        sources=sources(),
        parameters={"VARIANT": 0},
        env={"FW_COND_VARIANT": "0"},
        test_module="test_cond",
    ),
    dict(
        name="cond_total_body",
        toplevel="fw_cond",
        sources=sources(),
        parameters={"VARIANT": 1},
        env={"FW_COND_VARIANT": "1"},
        test_module="test_cond",
    ),
]
