SUITES = []

for kind in ("stream", "regs", "frame", "model"):
    for variant, label in ((0, "clinical"), (1, "total_body")):
        SUITES.append(dict(
            name=f"top_{kind}_{label}",
            toplevel="fw_ddg_tb",
            filelists=["rtl/fw_ddg.f"],
            sources=["dv/tb/fw_ddg_tb.sv"],
            parameters={"VARIANT": variant},
            test_module=f"test_{kind}",
        ))

for kind in ("trace", "gating"):
    for variant, label in ((0, "clinical"), (1, "total_body")):
        SUITES.append(dict(
            name=f"top_{kind}_{label}",
            toplevel="fw_ddg_tb",
            filelists=["rtl/fw_ddg.f"],
            sources=["dv/tb/fw_ddg_tb.sv"],
            parameters={"VARIANT": variant},
            test_module=f"test_{kind}",
        ))

for kind, variants in (("geometry", ((1, "total_body"),)),
                       ("counters", ((0, "clinical"), (1, "total_body"))),
                       ("reconfig", ((0, "clinical"), (1, "total_body")))):
    for variant, label in variants:
        SUITES.append(dict(
            name=f"top_{kind}_{label}",
            toplevel="fw_ddg_tb",
            filelists=["rtl/fw_ddg.f"],
            sources=["dv/tb/fw_ddg_tb.sv"],
            parameters={"VARIANT": variant},
            test_module=f"test_{kind}",
        ))
