from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]

# the array and any submodules it is split into
ARRAY = sorted(str(path.relative_to(ROOT)) for path in (ROOT / "rtl").glob("fw_qrarr*.sv"))

SUITES = [
    dict(
        name=f"qrarr_{label}",
        toplevel="fw_qrarr_tb",
        sources=["rtl/pkg/fw_pkg.sv", "rtl/pkg/fw_reg_pkg.sv",
                 "rtl/common/fw_ram_1r1w.sv", "rtl/common/fw_ram_1r1w_macro.sv",
                 "rtl/common/fw_ram_1rw.sv", "rtl/common/fw_fifo.sv",
                 "rtl/common/fw_reg_slice.sv"] + ARRAY + ["dv/unit/qrarr/fw_qrarr_tb.sv"],
        parameters={"VARIANT": variant},
        test_module="test_qrarr",
        env={"FW_DDG_VARIANT": str(variant)},
    )
    for variant, label in ((0, "clinical"), (1, "total_body"))
]
