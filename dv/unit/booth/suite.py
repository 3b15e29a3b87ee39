# weight widths, an odd multiplier width, the biquad section (feedback taps subtracted, rounding
# half as offset) and a small set narrow enough to sweep every operand and to wrap the result
SHAPES = (
    ("booth_csa_weight", dict(TERMS=1, A_W=24, B_W=16, OUT_W=44, SUBTRACT=0, OFFSET=0)),
    ("booth_csa_odd", dict(TERMS=1, A_W=17, B_W=9, OUT_W=26, SUBTRACT=0, OFFSET=0)),
    ("booth_csa_biquad", dict(TERMS=5, A_W=32, B_W=18, OUT_W=55, SUBTRACT=0b11000, OFFSET=1 << 15)),
    ("booth_csa_small", dict(TERMS=2, A_W=4, B_W=3, OUT_W=6, SUBTRACT=0b10, OFFSET=0x2B)),
)

SUITES = [
    dict(
        name=name,
        toplevel="fw_booth_csa",
        sources=["rtl/common/fw_booth_csa.sv"],
        parameters=shape,
        env={f"FW_BOOTH_{key}": str(value) for key, value in shape.items()},
        test_module="test_booth_csa",
    )
    for name, shape in SHAPES
]
