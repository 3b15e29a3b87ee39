SUITES = [
    dict(
        name=f"regmap_{label}",
        toplevel="fw_ddg",
        filelists=["rtl/fw_ddg.f"],
        parameters={"VARIANT": variant},
        test_module="regmap.test_regmap",
        env={"FW_DDG_VARIANT": str(variant)},
    )
    for variant, label in ((0, "clinical"), (1, "total_body"))
]
