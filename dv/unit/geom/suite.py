SUITES = [
    dict(
        name="geom_shift",
        toplevel="fw_geom_shift",
        sources=[
            "rtl/pkg/fw_pkg.sv",
            "rtl/fw_geom_mul.sv",
            "rtl/fw_geom_rsqrt_seed.sv",
            "rtl/fw_geom_rsqrt.sv",
            "rtl/fw_geom_shift.sv",
        ],
        test_module="test_geom_shift",
    )
]

for variant, name in ((0, "geom_clinical"), (1, "geom_total_body")):
    SUITES.append(dict(
        name=name,
        toplevel="fw_geom",
        sources=[
            "rtl/pkg/fw_pkg.sv",
            "rtl/pkg/fw_reg_pkg.sv",
            "rtl/common/fw_ram_1r1w.sv",
            "rtl/fw_geom_mul.sv",
            "rtl/fw_geom_rsqrt_seed.sv",
            "rtl/fw_geom_rsqrt.sv",
            "rtl/fw_geom_shift.sv",
            "rtl/fw_geom_table.sv",
            "rtl/fw_geom.sv",
        ],
        parameters={"VARIANT": variant},
        env={"FW_GEOM_VARIANT": str(variant)},
        test_module="test_geom",
    ))
