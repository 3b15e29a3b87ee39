from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]

SOURCES = [
    "rtl/pkg/fw_pkg.sv",
    "rtl/pkg/fw_reg_pkg.sv",
    "rtl/common/fw_ram_1r1w.sv",
    "rtl/common/fw_fifo.sv",
    "rtl/common/fw_booth_csa.sv",
] + sorted(str(path.relative_to(ROOT)) for path in (ROOT / "rtl").glob("fw_cond*.sv"))

SUITES = [
    dict(
        name=f"cond_{label}",
        toplevel="fw_cond",
        sources=SOURCES,
        parameters={"VARIANT": variant},
        env={"FW_COND_VARIANT": str(variant)},
        test_module="test_cond",
    )
    for variant, label in ((0, "clinical"), (1, "total_body"))
]

# automatic polarity, total-body only
SUITES.append(dict(
    name="cond_polarity",
    toplevel="fw_cond",
    sources=SOURCES,
    parameters={"VARIANT": 1},
    env={"FW_COND_VARIANT": "1"},
    test_module="test_cond_polarity",
))

# two zones, so a scan that fills the longest average runs in seconds
SUITES.append(dict(
    name="cond_polarity_long",
    toplevel="fw_cond",
    sources=SOURCES,
    parameters={"VARIANT": 1, "ZONES": 2},
    env={"FW_COND_VARIANT": "1"},
    test_module="test_cond_polarity_long",
))
