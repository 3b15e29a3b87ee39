BOTH = ((0, "clinical"), (1, "total_body"))

# suites whose tests draw new stimulus at every suite seed, run at these seeds as well
SEEDED = ("stream", "trace", "gating", "counters")
STIMULUS_SEEDS = (2, 3)

# kinds whose tests live in more than one module, all run from the same build
MODULES = {"model": ("test_model", "test_model_blocks"), "trace": ("test_trace", "test_drain"),
           "host_load": ("test_host_load", "test_host_ready")}

KINDS = (
    ("stream", BOTH),
    ("regs", BOTH),
    ("frame", BOTH),
    ("model", BOTH),
    ("trace", BOTH),
    ("gating", BOTH),
    ("geometry", ((1, "total_body"),)),
    ("counters", BOTH),
    ("reconfig", BOTH),
    ("cover_frame", ((0, "clinical"),)),
    ("polarity", ((1, "total_body"),)),
    ("polarity_auto", ((1, "total_body"),)),
    ("polarity_fields", ((0, "clinical"),)),
    ("host_load", BOTH),
)

SUITES = [
    dict(
        name=f"top_{kind}_{label}",
        toplevel="fw_ddg_tb",
        filelists=["rtl/fw_ddg.f"],
        sources=["dv/tb/fw_ddg_tb.sv"],
        parameters={"VARIANT": variant},
        test_module=",".join(MODULES.get(kind, (f"test_{kind}",))),
        seeds=STIMULUS_SEEDS if kind in SEEDED else (),
    )
    for kind, variants in KINDS
    for variant, label in variants
]
