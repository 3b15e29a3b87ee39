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
