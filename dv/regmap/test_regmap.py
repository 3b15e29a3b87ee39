import os
import random
import re
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, RisingEdge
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

# sizes of each variant as the requirements give them
VARIANTS = {
    0: dict(lanes=1, zones=4, rings=256),
    1: dict(lanes=2, zones=16, rings=1024),
}

# package names that describe the hardware rather than the register map
HARDWARE_ONLY = {"ADDR_W", "DATA_W", "IRQ_W", "COEF_ADDR_W", "FRAME_OWNERS"}
HARDWARE_PREFIXES = ("OWNER_",)
CONSTANTS = {"COEF_WORDS_PER_BIN", "COEF_PER_SECTION", "COEF_PAD_WORD"}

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


def load_package(path):
    """Offsets, fields and constants of the register package, by name."""
    text = re.sub(r"//.*", "", path.read_text())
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
            if name.startswith(PREFIX) and name.endswith("_SHIFT"):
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


def compare_header_package(regmap, offsets, fields, values):
    errors = []

    header_offsets = {"REG_" + r: (regmap.offsets[r] if r in regmap.offsets else regmap.arrays[r](0))
                      for r in regmap.registers()}
    header_offsets.update(regmap.windows)
    for name in sorted(set(offsets) | set(header_offsets)):
        if name not in header_offsets:
            errors.append(f"offset {name} is in the package but not in the header")
        elif name not in offsets:
            errors.append(f"offset {name} is in the header but not in the package")
        elif header_offsets[name] != offsets[name]:
            errors.append(f"offset {name}: header 0x{header_offsets[name]:04x}, "
                          f"package 0x{offsets[name]:04x}")

    header_fields = {}
    for field, (shift, mask) in regmap.fields.items():
        if mask is None:
            errors.append(f"field {field} has a shift but no mask")
        elif not contiguous(mask) or (mask & -mask) != 1 << shift:
            errors.append(f"field {field}: mask 0x{mask:08x} does not start at bit {shift}")
        elif not regmap.value_field(field):
            header_fields[field] = (shift, mask.bit_count())
    for name, value in regmap.macros.items():
        if name.endswith("_MASK") and name[len(PREFIX):-5] not in regmap.fields:
            errors.append(f"mask {name} has no shift")
    for name in sorted(set(fields) | set(header_fields)):
        if name not in header_fields:
            errors.append(f"field {name} is in the package but not in the header")
        elif name not in fields:
            errors.append(f"field {name} is in the header but not in the package")
        elif header_fields[name] != fields[name]:
            errors.append(f"field {name}: header (lsb, width) {header_fields[name]}, "
                          f"package {fields[name]}")

    for name, value in sorted(values.items()):
        header_value = regmap.macros.get(PREFIX + name)
        if header_value != value:
            errors.append(f"constant {name}: header {header_value}, package {value}")

    # every register word is aligned, inside its array and taken once
    seen = {}
    for register in sorted(regmap.registers()):
        if register in regmap.arrays and regmap.entries(register) is None:
            errors.append(f"array {register} has no entry count")
            continue
        for address in regmap.addresses(register):
            if address % 4:
                errors.append(f"{register} at 0x{address:04x} is not word aligned")
            if address in seen:
                errors.append(f"{register} and {seen[address]} share 0x{address:04x}")
            seen[address] = register
    return errors


def port_bus(dut, prefix, bus_class):
    """A channel bus on ports named i_<prefix><signal> or o_<prefix><signal>."""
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


class Harness:

    def __init__(self, dut):
        self.dut = dut
        self.variant = int(os.environ["FW_DDG_VARIANT"])
        prefix = "s_axil_" if hasattr(dut, "i_s_axil_awaddr") else ""
        bus = AxiLiteBus(
            AxiLiteWriteBus(port_bus(dut, prefix, AxiLiteAWBus), port_bus(dut, prefix, AxiLiteWBus),
                            port_bus(dut, prefix, AxiLiteBBus)),
            AxiLiteReadBus(port_bus(dut, prefix, AxiLiteARBus), port_bus(dut, prefix, AxiLiteRBus)))
        self.axil = AxiLiteMaster(bus, dut.i_clk, dut.i_rst_n, reset_active_level=False)

    async def reset(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.i_clk, 10, unit="ns").start())
        for name in ("i_s_axis_tvalid", "i_m_axi_awready", "i_m_axi_wready", "i_m_axi_bvalid"):
            if hasattr(dut, name):
                getattr(dut, name).value = 0
        if hasattr(dut, "i_m_axis_tready"):
            dut.i_m_axis_tready.value = 1
        for name in ("i_frame_taken", "i_ingress_stats", "i_last_time", "i_open_frame",
                     "i_scanning", "i_low_zone", "i_frame_reject", "i_marker_sent",
                     "i_gate_stats", "i_inline_gate"):
            if hasattr(dut, name):
                getattr(dut, name).value = 0
        dut.i_rst_n.value = 0
        await ClockCycles(dut.i_clk, 5)
        dut.i_rst_n.value = 1
        await ClockCycles(dut.i_clk, 2)
        await RisingEdge(dut.i_clk)

    async def read(self, address):
        response = await self.axil.read(address, 4)
        assert response.resp == AxiResp.OKAY, f"read 0x{address:04x}: {response.resp}"
        return int.from_bytes(response.data, "little")

    async def write(self, address, value):
        response = await self.axil.write(address, (value & WORD_MASK).to_bytes(4, "little"))
        assert response.resp == AxiResp.OKAY, f"write 0x{address:04x}: {response.resp}"


@cocotb.test()
async def test_header_against_package(dut):
    """Offsets, field positions and constants agree by name."""
    offsets, fields, values = load_package(PACKAGE)
    regmap = RegisterMap(load_header(HEADER))
    assert len(offsets) > 50 and len(fields) > 20, "package parse found too little"
    errors = compare_header_package(regmap, offsets, fields, values)
    for error in errors:
        dut._log.error(error)
    assert not errors, f"{len(errors)} mismatches between header and package"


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


@cocotb.test()
async def test_identity_and_reset(dut):
    """ID, CONFIG and every reset value at the header's offsets."""
    harness = Harness(dut)
    regmap = RegisterMap(load_header(HEADER))
    sizes = VARIANTS[harness.variant]
    await harness.reset()

    assert await harness.read(regmap.offsets["ID"]) == regmap.macros[PREFIX + "ID_VALUE"]

    config = await harness.read(regmap.offsets["CONFIG"])
    expected = {"VARIANT": harness.variant, "LANES": sizes["lanes"], "ZONES": sizes["zones"],
                "RINGS": sizes["rings"]}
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


@cocotb.test()
async def test_shadow_readback(dut):
    """Every read-write register keeps exactly its header mask of what was written."""
    harness = Harness(dut)
    regmap = RegisterMap(load_header(HEADER))
    sizes = VARIANTS[harness.variant]
    await harness.reset()

    frame_group = range(regmap.offsets["FRAME_LEN"], regmap.offsets["ORDER"])
    model_group = range(regmap.offsets["ORDER"], regmap.offsets["TRACE_BASE_LO"])
    others = {"IRQ_ENABLE", "RING_COUNT", "XTAL_COUNT", "TRACE_BASE_LO", "TRACE_BASE_HI",
              "TRACE_SLOTS", "TRACE_TAIL"}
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
            mask = regmap.register_mask(register)
            if register in ("ZONE_ENABLE", "POLARITY"):
                mask &= zone_mask
            await harness.write(address, value)
            expected[address] = (register, value & mask)
        for address, (register, value) in expected.items():
            read = await harness.read(address)
            assert read == value, (f"{pattern}: {register} at 0x{address:04x} reads "
                                   f"0x{read:08x}, expected 0x{value:08x}")
