import os
import random
import re
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, RisingEdge, SimTimeoutError, with_timeout
from cocotbext.axi import AxiLiteBus, AxiLiteMaster, AxiResp
from cocotbext.axi.axil_channels import (
    AxiLiteARBus,
    AxiLiteAWBus,
    AxiLiteBBus,
    AxiLiteRBus,
    AxiLiteReadBus,
    AxiLiteWBus,
    AxiLiteWriteBus,
)

ROOT = Path(__file__).resolve().parents[2]
HEADER = ROOT / "include" / "fw_ddg_regs.h"
PACKAGE = ROOT / "rtl" / "pkg" / "fw_reg_pkg.sv"
BASE_PACKAGE = ROOT / "rtl" / "pkg" / "fw_pkg.sv"

CLOCK_NS = 10
RESPONSE_CYCLES = 200

# sizes of each variant as the requirements give them
VARIANTS = {
    0: dict(lanes=1, zones=4, rings=256),
    1: dict(lanes=2, zones=16, rings=1024),
}

# package names that describe the hardware rather than the register map, with the reason
HARDWARE_ONLY = {
    "ADDR_W": "width of the register address port",
    "DATA_W": "width of the register data port",
    "COEF_ADDR_W": "address width of the coefficient RAM behind the window",
    "IRQ_W": "interrupt vector width, checked against the interrupt bits of the header",
    "FRAME_OWNERS": "number of units that take a frame commit, invisible to software",
}
HARDWARE_PREFIXES = ("OWNER_",)
CONSTANTS = {"COEF_WORDS_PER_BIN", "COEF_PER_SECTION", "COEF_PAD_WORD"}

# header names with no counterpart in the register package, with the reason
HEADER_ONLY = {
    "COEF_ENTRY": "window entry address, checked against WIN_COEF and COEF_WORDS_PER_BIN",
    "RING_ENTRY": "window entry address, checked against WIN_RING",
    "XTAL_ENTRY": "window entry address, checked against WIN_XTAL",
    "MODEL_ENTRY": "window entry address, checked against WIN_MODEL",
    "VARIANT_CLINICAL": "variant code, checked against the base package",
    "VARIANT_TOTAL_BODY": "variant code, checked against the base package",
}

# value fields (a field named like its register or window) and the package width they carry;
# a struct member of the configuration types or a width of the base package
VALUE_WIDTHS = {
    "FRAME_LEN": "frame_cfg_t.frame_len",
    "AXIAL_LO": "frame_cfg_t.axial_lo",
    "AXIAL_HI": "frame_cfg_t.axial_hi",
    "ZONE_ENABLE": "frame_cfg_t.zone_enable",
    "BASELINE": "frame_cfg_t.baseline_shift",
    "SECTIONS": "frame_cfg_t.sections",
    "POLARITY": "frame_cfg_t.polarity",
    "HYSTERESIS": "frame_cfg_t.hysteresis",
    "AMP_MIN": "frame_cfg_t.amp_min",
    "AMP_MAX": "frame_cfg_t.amp_max",
    "WINDOW_LEN": "frame_cfg_t.window_len",
    "QUIESCENT": "frame_cfg_t.quiescent",
    "THRESHOLD": "frame_cfg_t.threshold",
    "WEIGHT": "frame_cfg_t.weight",
    "ZONE_LO": "frame_cfg_t.zone_lo",
    "ZONE_HI": "frame_cfg_t.zone_hi",
    "RATE_EDGE": "frame_cfg_t.rate_edge",
    "HIST_SHIFT": "frame_cfg_t.hist_shift",
    "ORDER": "model_cfg_t.order",
    "BLOCK_LEN": "model_cfg_t.block_len",
    "SIGMA0": "model_cfg_t.sigma0",
    "HOST_SAMPLE": "model_cfg_t.host_sample",
    "EXT_SOURCE": "model_cfg_t.ext_source",
    "HOST_Y": "SAMPLE_W",
    "HOST_U": "SAMPLE_W",
    "PIVOT_FLAGS": "MAX_ZONES",
    "POL_EFFECTIVE": "MAX_ZONES",
    "POL_DISAGREE": "MAX_ZONES",
    "TIME_HI": "TIME_W - TAG_W",
    "FRAME": "FRAME_W",
    "INLINE_GATE": "GATE_W",
    "RING_COUNT": "RING_W + 1",
    "XTAL_COUNT": "XTAL_W + 1",
    "COEF": "COEF_W",
    "RING": "COORD_W",
}

# header names of the motion trace record layout, which describe memory rather than registers
# and are checked against the specification by the trace writer testbench
RECORD_PREFIX = "TRACE_REC_"

# value fields of the trace registers, which the package does not describe yet
VALUE_HEADER_ONLY = {
    "TRACE_SLOTS": "trace writer not built, the package has no width for it",
    "TRACE_HEAD": "trace writer not built, the package has no width for it",
    "TRACE_TAIL": "trace writer not built, the package has no width for it",
}

# full 32-bit registers without a field, and the package width they carry
WORD_WIDTHS = {
    "MIN_COUNT": "frame_cfg_t.min_count",
    "RESID_LIMIT": "frame_cfg_t.resid_limit",
    "TOF_CTRL": "frame_cfg_t.tof_ctrl",
    "POL_FLOOR": "frame_cfg_t.pol_floor",
    "PIVOT_FLOOR": "model_cfg_t.pivot_floor",
    "THETA0": "model_cfg_t.theta0",
    "TIME_LO": "TAG_W",
}

# register arrays and the packed dimension or constant that sizes them
ENTRY_COUNTS = {
    "THRESHOLD": "frame_cfg_t.threshold#",
    "WEIGHT": "frame_cfg_t.weight#",
    "ZONE_LO": "frame_cfg_t.zone_lo#",
    "ZONE_HI": "frame_cfg_t.zone_hi#",
    "RATE_EDGE": "frame_cfg_t.rate_edge#",
    "TAP": "model_cfg_t.taps#",
    "THETA0": "model_cfg_t.theta0#",
    "GATE_EVENTS": "MAX_GATES",
    "GATE_DWELL": "MAX_GATES",
}

# registers whose reset the header cannot give as one number, checked against the block
VARIANT_RESETS = {"CONFIG", "RING_COUNT"}

# registers and fields of the total-body variant alone; the clinical variant keeps their
# addresses and access types, reads them as 0 and changes nothing on a write
TOTAL_BODY_ONLY = {"POL_EFFECTIVE", "POL_DISAGREE", "CNT_POL_FLIP", "CNT_POL_DISAGREE",
                   "POL_CTRL", "POL_LOCK", "POL_FLOOR"}
TOTAL_BODY_ONLY_FIELDS = {"IRQ_POLARITY"}

PREFIX = "FW_DDG_"
WORD_MASK = 0xFFFF_FFFF


def sv_value(text):
    text = text.strip().replace("_", "")
    match = re.fullmatch(r"(?:\d+)?'([hdb])([0-9a-fA-F]+)", text)
    if match:
        return int(match.group(2), {"h": 16, "d": 10, "b": 2}[match.group(1)])
    if re.fullmatch(r"\d+", text):
        return int(text)
    raise ValueError(f"not a literal: {text}")


def strip_comments(path):
    return re.sub(r"//.*", "", path.read_text())


def load_package(path):
    """Offsets, fields and constants of the register package, by name."""
    text = strip_comments(path)
    offsets, ints, values = {}, {}, {}
    for kind, name, value in re.findall(
            r"localparam\s+(int|logic\s*\[[^\]]*\])\s+(\w+)\s*=\s*([^;]+);", text):
        if kind == "int":
            ints[name] = value
        elif "ADDR_W" in kind:
            offsets[name] = sv_value(value)
        else:
            values[name] = sv_value(value)
    for body in re.findall(r"typedef\s+enum[^{]*\{([^}]*)\}", text):
        for name, value in re.findall(r"(\w+)\s*=\s*([^,]+)", body):
            values[name] = sv_value(value)

    fields = {}
    for name, value in ints.items():
        if name in HARDWARE_ONLY or name.startswith(HARDWARE_PREFIXES):
            continue
        if name in CONSTANTS:
            values[name] = sv_value(value)
        elif name.endswith("_LSB"):
            base = name[:-4]
            width = ints.get(base + "_W")
            fields[base] = (sv_value(value), None if width is None else sv_value(width))
        elif name.endswith("_W") and name[:-2] + "_LSB" in ints:
            continue
        else:
            fields[name] = (sv_value(value), 1)
    return offsets, fields, values


class Widths:
    """Integer parameters of both packages and the members of their packed structs."""

    def __init__(self, *paths):
        self.params = {}
        self.structs = {}
        for path in paths:
            text = strip_comments(path)
            for name, value in re.findall(r"localparam\s+int\s+(\w+)\s*=\s*([^;]+);", text):
                self.params[name] = self.evaluate(value)
            for body, name in re.findall(r"typedef\s+struct\s+packed\s*\{(.*?)\}\s*(\w+)\s*;",
                                         text, re.S):
                self.structs[name] = self._members(body)

    def evaluate(self, expression):
        expression = re.sub(r"\b(\d+)'d(\d+)\b", r"\2", expression.strip())
        return int(eval(expression.replace("/", "//"), {"__builtins__": {}}, dict(self.params)))

    def _members(self, body):
        members = {}
        for declaration in body.split(";"):
            declaration = declaration.strip()
            if not declaration:
                continue
            name = declaration.split()[-1]
            ranges = [self.evaluate(f"({high}) - ({low}) + 1")
                      for high, low in re.findall(r"\[([^:\]]+):([^\]]+)\]", declaration)]
            kind = declaration.split()[0]
            if kind in self.structs:
                element = sum(width for width, _ in self.structs[kind].values())
                members[name] = (element, ranges[0] if ranges else 1)
            elif ranges:
                # the last range is the element width, an earlier one counts the entries
                members[name] = (ranges[-1], ranges[0] if len(ranges) > 1 else 1)
            else:
                members[name] = (1, 1)
        return members

    def width(self, reference):
        """A struct member width ("type.member"), its entry count ("type.member#") or an
        expression of parameters."""
        if "." in reference:
            struct, member = reference.rstrip("#").split(".")
            width, entries = self.structs[struct][member]
            return entries if reference.endswith("#") else width
        return self.evaluate(reference)


def load_header(path):
    """Every macro of the header, evaluated as C unsigned arithmetic."""
    text = path.read_text().replace("\\\n", " ")
    text = re.sub(r"/\*.*?\*/", "", text, flags=re.S)
    env = {}
    names = []
    for name, params, body in re.findall(r"^#define\s+(\w+)(\([^)]*\))?[ \t]*(.*)$", text, re.M):
        body = re.sub(r"\b(0[xX][0-9a-fA-F]+|\d+)[uU]?[lL]*\b", r"\1", body.strip())
        if not body:
            continue
        if params:
            env[name] = eval(f"lambda {params[1:-1]}: ({body})", env)
        else:
            env[name] = eval(body, env)
        names.append(name)
    return {name: env[name] for name in names}


def contiguous(mask):
    low = mask & -mask
    return mask > 0 and (mask + low) & mask == 0


class RegisterMap:
    """Header contents grouped by register."""

    def __init__(self, macros):
        self.macros = macros
        self.offsets = {}
        self.arrays = {}
        for name, value in macros.items():
            if name.startswith(PREFIX + "REG_"):
                register = name[len(PREFIX) + 4:]
                if callable(value):
                    self.arrays[register] = value
                else:
                    self.offsets[register] = value
        self.windows = {name[len(PREFIX):]: value for name, value in macros.items()
                        if name.startswith(PREFIX + "WIN_")}
        self.fields = {}
        for name, value in macros.items():
            # FW_DDG_REG_HIST_SHIFT is an offset that only looks like a shift
            if (name.startswith(PREFIX) and name.endswith("_SHIFT")
                    and not name.startswith(PREFIX + "REG_")):
                field = name[len(PREFIX):-6]
                mask = macros.get(PREFIX + field + "_MASK")
                self.fields[field] = (value, mask)

    def registers(self):
        return set(self.offsets) | set(self.arrays)

    def entries(self, register):
        return self.macros.get(f"{PREFIX}{register}_ENTRIES")

    def addresses(self, register):
        if register in self.offsets:
            return [self.offsets[register]]
        return [self.arrays[register](i) for i in range(self.entries(register))]

    def value_field(self, field):
        return field in self.registers() or "WIN_" + field in self.windows

    def register_mask(self, register):
        """Implemented bits: the value field, else the named fields, else all 32 bits."""
        if register in self.fields:
            return self.fields[register][1]
        group = "IRQ" if register.startswith("IRQ_") else register
        mask = 0
        for field, (_, field_mask) in self.fields.items():
            if field.startswith(group + "_") and not self.value_field(field):
                mask |= field_mask
        return mask or WORD_MASK

    def reset(self, register):
        return self.macros.get(f"{PREFIX}{register}_RESET")

    def variant_mask(self, register, variant):
        """The register mask less what the variant does not build."""
        if variant == 1:
            return self.register_mask(register)
        if register in TOTAL_BODY_ONLY:
            return 0
        mask = self.register_mask(register)
        for field in TOTAL_BODY_ONLY_FIELDS:
            if field.startswith(register.split("_")[0] + "_"):
                mask &= ~self.fields[field][1]
        return mask


def both_ways(kind, header, package, differ):
    """Names missing on either side, and differ(name, header value, package value) for every
    name whose values disagree."""
    errors = []
    for name in sorted(set(package) | set(header)):
        if name not in header:
            errors.append(f"{kind} {name} is in the package but not in the header")
        elif name not in package:
            errors.append(f"{kind} {name} is in the header but not in the package")
        elif header[name] != package[name]:
            errors.append(differ(name, header[name], package[name]))
    return errors


def compare_header_package(regmap, offsets, fields, values, widths):
    """Every header name is matched in the packages or listed in HEADER_ONLY, and every
    package name in the header, with offsets, field positions, widths and values equal."""
    errors = []
    macros = regmap.macros
    accounted = set()

    def claim(*names):
        accounted.update(PREFIX + name for name in names)

    # offsets of registers and windows, both ways
    header_offsets = {}
    for register in regmap.registers():
        array = regmap.arrays.get(register)
        header_offsets["REG_" + register] = array(0) if array else regmap.offsets[register]
    header_offsets.update(regmap.windows)
    claim(*header_offsets)
    errors += both_ways("offset", header_offsets, offsets,
                        lambda name, header, package: f"offset {name}: header 0x{header:04x}, "
                                                      f"package 0x{package:04x}")

    # bit fields, both ways; value fields against the width the package gives them
    header_fields = {}
    for field, (shift, mask) in regmap.fields.items():
        claim(field + "_SHIFT", field + "_MASK")
        if mask is None:
            errors.append(f"field {field} has a shift but no mask")
        elif not contiguous(mask) or (mask & -mask) != 1 << shift:
            errors.append(f"field {field}: mask 0x{mask:08x} does not start at bit {shift}")
        elif not regmap.value_field(field) or field in fields:
            header_fields[field] = (shift, mask.bit_count())
        elif field in VALUE_WIDTHS:
            width = widths.width(VALUE_WIDTHS[field])
            if (shift, mask.bit_count()) != (0, width):
                errors.append(f"value field {field}: header (lsb, width) "
                              f"{(shift, mask.bit_count())}, package {VALUE_WIDTHS[field]} "
                              f"gives {width} bits at 0")
        elif field not in VALUE_HEADER_ONLY:
            errors.append(f"value field {field} has no package width")
    for name in macros:
        if name.endswith("_MASK") and name[len(PREFIX):-5] not in regmap.fields:
            errors.append(f"mask {name} has no shift")
    errors += both_ways("field", header_fields, fields,
                        lambda name, header, package: f"field {name}: header (lsb, width) "
                                                      f"{header}, package {package}")
    for name in VALUE_WIDTHS:
        if name not in regmap.fields:
            errors.append(f"value field {name} is listed but not in the header")

    # whole-word registers
    for register, reference in WORD_WIDTHS.items():
        if register not in regmap.registers() or register in regmap.fields:
            errors.append(f"{register} must be a register without a value field")
        elif widths.width(reference) != 32:
            errors.append(f"{register}: package {reference} is {widths.width(reference)} bits")
    irq_bits = [f for f in header_fields if f.startswith("IRQ_")]
    if len(irq_bits) != widths.params["IRQ_W"]:
        errors.append(f"{len(irq_bits)} interrupt bits in the header, IRQ_W is "
                      f"{widths.params['IRQ_W']}")

    # constants, both ways
    for name, value in sorted(values.items()):
        claim(name)
        header_value = macros.get(PREFIX + name)
        if header_value != value:
            errors.append(f"constant {name}: header {header_value}, package {value}")

    # array entry counts
    for register in sorted(regmap.arrays):
        claim(register + "_ENTRIES")
        count = regmap.entries(register)
        if count is None:
            errors.append(f"array {register} has no entry count")
        elif register not in ENTRY_COUNTS:
            errors.append(f"array {register} has no package size")
        elif count != widths.width(ENTRY_COUNTS[register]):
            errors.append(f"array {register}: header {count} entries, package "
                          f"{ENTRY_COUNTS[register]} gives {widths.width(ENTRY_COUNTS[register])}")

    # reset values belong to registers, and every register has one or is checked on the block
    for name in macros:
        if name.endswith("_RESET"):
            register = name[len(PREFIX):-6]
            claim(register + "_RESET")
            if register not in regmap.registers():
                errors.append(f"reset value {name} names no register")
    for register in sorted(regmap.registers()):
        has_reset = regmap.reset(register) is not None
        if register in VARIANT_RESETS and has_reset:
            errors.append(f"{register} resets to a variant size but the header gives "
                          f"{regmap.reset(register):#x}")
        elif register not in VARIANT_RESETS and register != "ID" and not has_reset:
            errors.append(f"register {register} has no reset value in the header")

    # header-only names, each checked where the packages allow it
    claim(*HEADER_ONLY)
    words = values["COEF_WORDS_PER_BIN"]
    for rate_bin, word in ((0, 0), (3, 7), (15, 31)):
        expected = offsets["WIN_COEF"] + 4 * (rate_bin * words + word)
        if macros[PREFIX + "COEF_ENTRY"](rate_bin, word) != expected:
            errors.append(f"COEF_ENTRY({rate_bin}, {word}) is not 0x{expected:04x}")
    for name, window in (("RING_ENTRY", "WIN_RING"), ("XTAL_ENTRY", "WIN_XTAL")):
        for index in (0, 1, 1023):
            if macros[PREFIX + name](index) != offsets[window] + 4 * index:
                errors.append(f"{name}({index}) is not {window} + {4 * index}")
    for context, offset in ((0, 0), (3, 0x1A0), (15, 0x1FC)):
        expected = offsets["WIN_MODEL"] + 0x200 * context + offset
        if macros[PREFIX + "MODEL_ENTRY"](context, offset) != expected:
            errors.append(f"MODEL_ENTRY({context}, 0x{offset:x}) is not 0x{expected:04x}")
    for name in ("VARIANT_CLINICAL", "VARIANT_TOTAL_BODY"):
        if macros.get(PREFIX + name) != widths.params[name]:
            errors.append(f"constant {name}: header {macros.get(PREFIX + name)}, base package "
                          f"{widths.params[name]}")

    claim(*(name[len(PREFIX):] for name in macros if name.startswith(PREFIX + RECORD_PREFIX)))
    for name in sorted(set(macros) - accounted):
        errors.append(f"header name {name} is matched nowhere in the packages")

    # every register word is aligned, inside its array and taken once
    seen = {}
    for register in sorted(regmap.registers()):
        if register in regmap.arrays and regmap.entries(register) is None:
            continue
        for address in regmap.addresses(register):
            if address % 4:
                errors.append(f"{register} at 0x{address:04x} is not word aligned")
            if address in seen:
                errors.append(f"{register} and {seen[address]} share 0x{address:04x}")
            seen[address] = register
    return errors


def port_bus(dut, bus_class, prefix="s_axil_"):
    """A channel bus on the register ports, named i_<prefix><signal> or o_<prefix><signal>."""
    def mapping(signals):
        found = {}
        for signal in signals:
            for direction in ("i_", "o_"):
                if hasattr(dut, f"{direction}{prefix}{signal}"):
                    found[signal] = f"{direction}{prefix}{signal}"
        return found

    renamed = type(bus_class.__name__, (bus_class,), {
        "_signals": mapping(bus_class._signals),
        "_optional_signals": mapping(bus_class._optional_signals),
    })
    return renamed(dut, None)


def axil_master(dut, prefix="s_axil_"):
    bus = AxiLiteBus(
        AxiLiteWriteBus(port_bus(dut, AxiLiteAWBus, prefix), port_bus(dut, AxiLiteWBus, prefix),
                        port_bus(dut, AxiLiteBBus, prefix)),
        AxiLiteReadBus(port_bus(dut, AxiLiteARBus, prefix), port_bus(dut, AxiLiteRBus, prefix)))
    return AxiLiteMaster(bus, dut.i_clk, dut.i_rst_n, reset_active_level=False)


async def clock_and_reset(dut, rest):
    """Starts the clock and holds the reset for 5 cycles with the inputs at rest, then waits 3."""
    cocotb.start_soon(Clock(dut.i_clk, CLOCK_NS, unit="ns").start(start_high=False))
    for name, value in rest.items():
        getattr(dut, name).value = value
    dut.i_rst_n.value = 0
    await ClockCycles(dut.i_clk, 5)
    dut.i_rst_n.value = 1
    await ClockCycles(dut.i_clk, 3)


async def respond(access, what):
    # a missing response fails the access instead of hanging the test
    try:
        return await with_timeout(access, RESPONSE_CYCLES * CLOCK_NS, "ns")
    except SimTimeoutError:
        raise AssertionError(f"{what}: no response within {RESPONSE_CYCLES} cycles") from None


class Harness:

    def __init__(self, dut):
        self.dut = dut
        self.variant = int(os.environ["FW_DDG_VARIANT"])
        self.axil = axil_master(dut)

    async def reset(self):
        await clock_and_reset(self.dut, {"i_s_axis_tvalid": 0, "i_m_axis_tready": 1,
                                         "i_m_axi_awready": 0, "i_m_axi_wready": 0,
                                         "i_m_axi_bvalid": 0})

    async def read(self, address):
        response = await respond(self.axil.read(address, 4), f"read 0x{address:04x}")
        assert response.resp == AxiResp.OKAY, f"read 0x{address:04x}: {response.resp}"
        return int.from_bytes(response.data, "little")

    async def write_resp(self, address, value):
        response = await respond(
            self.axil.write(address, (value & WORD_MASK).to_bytes(4, "little")),
            f"write 0x{address:04x}")
        return response.resp

    async def write(self, address, value):
        resp = await self.write_resp(address, value)
        assert resp == AxiResp.OKAY, f"write 0x{address:04x}: {resp}"

    async def read_resp(self, address):
        response = await respond(self.axil.read(address, 4), f"read 0x{address:04x}")
        return response.resp, int.from_bytes(response.data, "little")


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_header_against_package(dut):
    """Every name of the header matched in the packages and back, and RING_COUNT's reset."""
    offsets, fields, values = load_package(PACKAGE)
    widths = Widths(BASE_PACKAGE, PACKAGE)
    regmap = RegisterMap(load_header(HEADER))
    assert len(offsets) > 50 and len(fields) > 20, "package parse found too little"
    assert {"frame_cfg_t", "model_cfg_t", "tap_t"} <= set(widths.structs), "struct parse failed"
    errors = compare_header_package(regmap, offsets, fields, values, widths)
    for error in errors:
        dut._log.error(error)
    assert not errors, f"{len(errors)} mismatches between header and package, first: {errors[0]}"

    # RING_COUNT has no fixed reset in the header, so the block must reset it to RINGS
    harness = Harness(dut)
    await harness.reset()
    rings = VARIANTS[harness.variant]["rings"]
    config = await harness.read(regmap.offsets["CONFIG"])
    shift, mask = regmap.fields["CONFIG_RINGS"]
    assert (config & mask) >> shift == rings, f"CONFIG.RINGS = {(config & mask) >> shift}"
    ring_count = await harness.read(regmap.offsets["RING_COUNT"])
    assert ring_count == rings, f"RING_COUNT resets to {ring_count}, expected RINGS = {rings}"
    assert ring_count <= regmap.fields["RING_COUNT"][1], "RING_COUNT field cannot hold RINGS"


def legal(regmap, register, value, sizes):
    """Turn a pattern into a value the specification accepts for the register."""
    def field(name):
        shift, mask = regmap.fields[name]
        return shift, mask, (value & mask) >> shift

    def put(name, number):
        nonlocal value
        shift, mask, _ = field(name)
        value = (value & ~mask) | ((number << shift) & mask)

    if register == "FRAME_LEN":
        if field("FRAME_LEN")[2] == 0:
            put("FRAME_LEN", 1)
    elif register == "SECTIONS":
        put("SECTIONS", min(field("SECTIONS")[2], 4))
    elif register == "GATE_CTRL":
        count = 2 + field("GATE_CTRL_COUNT")[2] % 15
        put("GATE_CTRL_COUNT", count)
        if count == 16:
            put("GATE_CTRL_REJECT_EN", 0)
        if field("GATE_CTRL_MODE")[2] == 3:
            put("GATE_CTRL_MODE", 2)
    elif register == "ORDER":
        put("ORDER", 1 + field("ORDER")[2] % 8)
    elif register == "BLOCK_LEN":
        put("BLOCK_LEN", 4 + field("BLOCK_LEN")[2] % 1021)
    elif register == "TAP":
        put("TAP_LAG", 1 + field("TAP_LAG")[2] % 32)
    elif register == "RING_COUNT":
        put("RING_COUNT", min(field("RING_COUNT")[2], sizes["rings"]))
    elif register == "XTAL_COUNT":
        put("XTAL_COUNT", min(field("XTAL_COUNT")[2], 1024))
    return value & WORD_MASK


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_identity_and_reset(dut):
    """ID, CONFIG and every reset value at the header's offsets."""
    harness = Harness(dut)
    regmap = RegisterMap(load_header(HEADER))
    sizes = VARIANTS[harness.variant]
    await harness.reset()

    assert await harness.read(regmap.offsets["ID"]) == regmap.macros[PREFIX + "ID_VALUE"]

    config = await harness.read(regmap.offsets["CONFIG"])
    expected = {"VARIANT": harness.variant, "LANES": sizes["lanes"], "ZONES": sizes["zones"],
                "RINGS": sizes["rings"],
                "REC_VERSION": regmap.macros[PREFIX + "TRACE_REC_VERSION_" +
                                             ("TOTAL_BODY" if harness.variant else "CLINICAL")]}
    for name, number in expected.items():
        shift, mask = regmap.fields["CONFIG_" + name]
        assert (config & mask) >> shift == number, f"CONFIG.{name} = {(config & mask) >> shift}"

    assert await harness.read(regmap.offsets["RING_COUNT"]) == sizes["rings"]

    checked = 0
    for register in sorted(regmap.registers()):
        reset = regmap.reset(register)
        if reset is None:
            continue
        for address in regmap.addresses(register):
            value = await harness.read(address)
            assert value == reset, f"{register} at 0x{address:04x} resets to 0x{value:08x}"
            checked += 1
    assert checked > 100, f"only {checked} reset values checked"


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_shadow_readback(dut):
    """Every read-write register keeps exactly its header mask of what was written."""
    harness = Harness(dut)
    regmap = RegisterMap(load_header(HEADER))
    sizes = VARIANTS[harness.variant]
    await harness.reset()

    frame_group = range(regmap.offsets["FRAME_LEN"], regmap.offsets["ORDER"])
    model_group = range(regmap.offsets["ORDER"], regmap.offsets["HOST_Y"])
    others = {"IRQ_ENABLE", "RING_COUNT", "XTAL_COUNT", "TRACE_BASE_LO", "TRACE_BASE_HI",
              "TRACE_SLOTS", "TRACE_TAIL", "HOST_Y", "HOST_U"}
    registers = sorted(r for r in regmap.registers()
                       if regmap.addresses(r)[0] in frame_group
                       or regmap.addresses(r)[0] in model_group or r in others)
    zone_mask = (1 << sizes["zones"]) - 1
    random_source = random.Random(harness.variant)

    targets = [(r, a) for r in registers for a in regmap.addresses(r)]
    assert len(targets) > 100, f"only {len(targets)} registers to write"

    patterns = ["ones", "zeros", "random", "random"]
    for pattern in patterns:
        expected = {}
        for register, address in targets:
            raw = {"ones": WORD_MASK, "zeros": 0}.get(pattern, random_source.getrandbits(32))
            value = legal(regmap, register, raw, sizes)
            mask = regmap.variant_mask(register, harness.variant)
            if register in ("ZONE_ENABLE", "POLARITY"):
                mask &= zone_mask
            await harness.write(address, value)
            expected[address] = (register, value & mask)
        for address, (register, value) in expected.items():
            read = await harness.read(address)
            assert read == value, (f"{pattern}: {register} at 0x{address:04x} reads "
                                   f"0x{read:08x}, expected 0x{value:08x}")


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_ports_outside_groups(dut):
    """Host sample registers, pivot flags, the model window, the transaxial window and the
    trace registers locked by CTRL.TRACE_ENABLE, at the header's addresses."""
    harness = Harness(dut)
    regmap = RegisterMap(load_header(HEADER))
    macros = regmap.macros
    await harness.reset()

    def field(name, value):
        shift, mask = regmap.fields[name]
        return (value << shift) & mask

    # the context field is kept, PUSH is not stored
    host_push = regmap.offsets["HOST_PUSH"]
    await harness.write(host_push, field("HOST_PUSH_CONTEXT", 5))
    value = await harness.read(host_push)
    assert value == field("HOST_PUSH_CONTEXT", 5), f"HOST_PUSH reads 0x{value:08x}"

    # pivot flags clear on 1 and are never set without a solve
    pivot_flags = regmap.offsets["PIVOT_FLAGS"]
    await harness.write(pivot_flags, WORD_MASK)
    assert await harness.read(pivot_flags) == 0

    # model window: reads answer OKAY, writes are refused
    for context, offset in ((0, 0), (1, 0x180), (15, 0x1A0)):
        address = macros[PREFIX + "MODEL_ENTRY"](context, offset)
        resp, _ = await harness.read_resp(address)
        assert resp == AxiResp.OKAY, f"model window read 0x{address:04x}: {resp}"
        resp = await harness.write_resp(address, 1)
        assert resp == AxiResp.SLVERR, f"model window write 0x{address:04x}: {resp}"

    # transaxial window: total-body only, and only while disabled
    ctrl = regmap.offsets["CTRL"]
    enable = regmap.fields["CTRL_ENABLE"][1]
    trace_enable = regmap.fields["CTRL_TRACE_ENABLE"][1]
    crystal = macros[PREFIX + "XTAL_ENTRY"](7)
    expected = AxiResp.OKAY if harness.variant == 1 else AxiResp.SLVERR
    resp = await harness.write_resp(crystal, 0x1234_5678)
    assert resp == expected, f"transaxial write while disabled: {resp}"
    await harness.write(ctrl, enable)
    resp = await harness.write_resp(crystal, 0x1234_5678)
    assert resp == AxiResp.SLVERR, f"transaxial write while enabled: {resp}"
    await harness.write(ctrl, 0)

    # base and slots are refused while the trace writer is enabled, the tail is not
    locked = {"TRACE_BASE_LO": 0x0000_3000, "TRACE_BASE_HI": 0x0000_0012, "TRACE_SLOTS": 64}
    for name, value in locked.items():
        await harness.write(regmap.offsets[name], value)
    await harness.write(ctrl, trace_enable)
    for name, value in locked.items():
        resp = await harness.write_resp(regmap.offsets[name], value + 1)
        assert resp == AxiResp.SLVERR, f"{name} written while the trace writer is enabled: {resp}"
        assert await harness.read(regmap.offsets[name]) == value, f"{name} changed"
    await harness.write(regmap.offsets["TRACE_TAIL"], 9)
    assert await harness.read(regmap.offsets["TRACE_TAIL"]) == 9
    await harness.write(ctrl, 0)
    await harness.write(regmap.offsets["TRACE_SLOTS"], 65)
    assert await harness.read(regmap.offsets["TRACE_SLOTS"]) == 65


async def send_time_tag(harness, tag):
    """One beat with a time tag in lane 0, held until it is accepted."""
    dut = harness.dut
    dut.i_s_axis_tdata.value = (1 << 62) | tag
    dut.i_s_axis_tkeep.value = 0xFF
    dut.i_s_axis_tlast.value = 0
    dut.i_s_axis_tvalid.value = 1
    for _ in range(RESPONSE_CYCLES):
        await RisingEdge(dut.i_clk)
        if dut.o_s_axis_tready.value == 1:
            break
    else:
        raise AssertionError("time tag not accepted")
    dut.i_s_axis_tvalid.value = 0


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_polarity_registers(dut):
    """The registers of automatic polarity at the header's addresses: the shadows keep their
    mask in the total-body variant and nothing in the clinical one, with OKAY in both; the
    status registers read 0 after reset, POL_DISAGREE and the counters accept writes, and
    POL_EFFECTIVE refuses them. With a scan running and the frame commit pending, every write
    of the three shadows is refused in both variants and changes nothing."""
    harness = Harness(dut)
    regmap = RegisterMap(load_header(HEADER))
    await harness.reset()
    rng = random.Random(harness.variant + 10)
    shadows = ("POL_CTRL", "POL_LOCK", "POL_FLOOR")

    written = {}
    for register in shadows:
        value = rng.getrandbits(32)
        await harness.write(regmap.offsets[register], value)
        written[register] = value & regmap.variant_mask(register, harness.variant)
    for register, value in written.items():
        read = await harness.read(regmap.offsets[register])
        assert read == value, f"{register} reads 0x{read:08x}, expected 0x{value:08x}"

    for register in ("POL_EFFECTIVE", "POL_DISAGREE", "CNT_POL_FLIP", "CNT_POL_DISAGREE"):
        assert await harness.read(regmap.offsets[register]) == 0, f"{register} after reset"
    for register in ("POL_DISAGREE", "CNT_POL_FLIP", "CNT_POL_DISAGREE"):
        assert await harness.write_resp(regmap.offsets[register], WORD_MASK) == AxiResp.OKAY
        assert await harness.read(regmap.offsets[register]) == 0, f"{register} after a write"
    resp = await harness.write_resp(regmap.offsets["POL_EFFECTIVE"], WORD_MASK)
    assert resp == AxiResp.SLVERR, f"POL_EFFECTIVE write: {resp}"
    assert await harness.read(regmap.offsets["POL_EFFECTIVE"]) == 0

    # one tag starts a scan, and the frame commit waits for a close that never comes
    await harness.write(regmap.offsets["CTRL"], regmap.fields["CTRL_ENABLE"][1])
    await send_time_tag(harness, 100)
    status = await harness.read(regmap.offsets["STATUS"])
    assert status & regmap.fields["STATUS_SCANNING"][1], f"STATUS 0x{status:x}, no scan"
    commit = regmap.offsets["COMMIT"]
    await harness.write(commit, regmap.fields["COMMIT_FRAME"][1])
    await ClockCycles(dut.i_clk, 20)
    assert await harness.read(commit) == regmap.fields["COMMIT_FRAME"][1], "commit not pending"
    for register in shadows:
        resp = await harness.write_resp(regmap.offsets[register], ~written[register])
        assert resp == AxiResp.SLVERR, f"{register} written while the commit is pending: {resp}"
    for register, value in written.items():
        read = await harness.read(regmap.offsets[register])
        assert read == value, f"{register} changed to 0x{read:08x} while pending"

    # the disable completes the commit, and the shadows take writes again
    await harness.write(regmap.offsets["CTRL"], 0)
    for _ in range(100):
        if await harness.read(commit) == 0:
            break
    else:
        raise AssertionError("frame commit still pending after the disable")
    for register in shadows:
        await harness.write(regmap.offsets[register], 0)
        assert await harness.read(regmap.offsets[register]) == 0
