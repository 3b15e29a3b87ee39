"""Packed struct layouts read from the RTL packages, so the testbench follows their field order.

Only the subset of SystemVerilog that the packages use is understood: integer localparams,
enums with a logic base type, and packed structs of logic vectors, packed arrays and other
named types. A field list is MSB first, as in the source.
"""

import re
from pathlib import Path

PARAM = re.compile(r"localparam\s+int\s+(\w+)\s*=\s*([^;]+);")
ENUM = re.compile(r"typedef\s+enum\s+logic\s*(\[[^\]]*\])?\s*\{[^}]*\}\s*(\w+)\s*;", re.S)
STRUCT = re.compile(r"typedef\s+struct\s+packed\s*\{(.*?)\}\s*(\w+)\s*;", re.S)
FIELD = re.compile(r"^\s*(logic|\w+)\s*(signed)?\s*((?:\[[^\]]*\]\s*)*)\s*(\w+)\s*;")


class Layout:
    """Fields of one packed struct as (name, kind, width, count, signed), MSB first. kind is a
    nested Layout for struct fields, else None; count is the packed array length (0 for a
    plain vector)."""

    def __init__(self, name, fields):
        self.name = name
        self.fields = fields

    @property
    def width(self):
        return sum(self._field_width(f) for f in self.fields)

    @staticmethod
    def _field_width(field):
        _, kind, width, count, _ = field
        unit = kind.width if isinstance(kind, Layout) else width
        return unit * max(count, 1)

    def has(self, name):
        return any(f[0] == name for f in self.fields)

    def pack(self, values):
        """values: dict by field name; missing fields are 0, lists fill packed arrays with
        element 0 in the lowest bits, nested dicts fill nested structs."""
        word = 0
        for field in self.fields:
            name, kind, width, count, _ = field
            value = values.get(name, 0)
            word <<= self._field_width(field)
            word |= self._pack_field(kind, width, count, value)
        return word

    def _pack_field(self, kind, width, count, value):
        unit = kind.width if isinstance(kind, Layout) else width
        if count:
            items = list(value) if isinstance(value, (list, tuple)) else [value] * count
            items += [0] * (count - len(items))
            word = 0
            for item in reversed(items[:count]):
                word = (word << unit) | self._pack_one(kind, unit, item)
            return word
        return self._pack_one(kind, unit, value)

    @staticmethod
    def _pack_one(kind, unit, value):
        if isinstance(kind, Layout):
            return kind.pack(value) if isinstance(value, dict) else int(value) & ((1 << unit) - 1)
        return int(value) & ((1 << unit) - 1)

    def unpack(self, word):
        values = {}
        shift = self.width
        for field in self.fields:
            name, kind, width, count, signed = field
            shift -= self._field_width(field)
            raw = (word >> shift) & ((1 << self._field_width(field)) - 1)
            unit = kind.width if isinstance(kind, Layout) else width
            if count:
                values[name] = [self._unpack_one(kind, unit, signed,
                                                 (raw >> (unit * i)) & ((1 << unit) - 1))
                                for i in range(count)]
            else:
                values[name] = self._unpack_one(kind, unit, signed, raw)
        return values

    @staticmethod
    def _unpack_one(kind, unit, signed, raw):
        if isinstance(kind, Layout):
            return kind.unpack(raw)
        if signed and raw >> (unit - 1):
            return raw - (1 << unit)
        return raw


class Packages:
    def __init__(self, *paths):
        self.params = {}
        self.types = {}
        for path in paths:
            self._read(Path(path).read_text())

    def _eval(self, expression):
        expression = expression.replace("$clog2", "clog2")
        names = dict(self.params, clog2=lambda v: (int(v) - 1).bit_length())
        value = eval(expression.replace("/", "//"), {"__builtins__": {}}, names)
        return int(value)

    def _range_width(self, text):
        high, low = text.strip("[] ").split(":")
        return self._eval(high) - self._eval(low) + 1

    def _read(self, text):
        text = re.sub(r"//[^\n]*", "", text)
        text = re.sub(r"function\s+automatic.*?endfunction", "", text, flags=re.S)
        for match in PARAM.finditer(text):
            try:
                self.params[match.group(1)] = self._eval(match.group(2))
            except Exception:
                pass
        for match in ENUM.finditer(text):
            width = self._range_width(match.group(1)) if match.group(1) else 1
            self.types[match.group(2)] = width
        for match in STRUCT.finditer(text):
            fields = []
            for line in match.group(1).split(";"):
                parsed = FIELD.match(line + ";")
                if not parsed:
                    continue
                base, signed, ranges, name = parsed.groups()
                dims = [self._range_width(r) for r in re.findall(r"\[[^\]]*\]", ranges)]
                kind = None
                if base == "logic":
                    width = dims.pop() if dims else 1
                elif isinstance(self.types.get(base), Layout):
                    kind = self.types[base]
                    width = kind.width
                else:
                    width = self.types[base]
                count = dims[0] if dims else 0
                fields.append((name, kind, width, count, bool(signed)))
            self.types[match.group(2)] = Layout(match.group(2), fields)

    def layout(self, name):
        return self.types[name]


def frame_path_packages():
    """fw_pkg and fw_reg_pkg, which hold the port structs of the frame path units."""
    root = Path(__file__).resolve().parents[2]
    return Packages(root / "rtl/pkg/fw_pkg.sv", root / "rtl/pkg/fw_reg_pkg.sv")
