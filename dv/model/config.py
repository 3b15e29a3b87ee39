"""Variant sizes, register map and the frame-group configuration seen by the frame path."""

from dataclasses import dataclass, field

VARIANT_CLINICAL = 0
VARIANT_TOTAL_BODY = 1


@dataclass(frozen=True)
class Variant:
    """Sizes of one build of the block."""

    number: int
    lanes: int
    zones: int
    rings: int
    xtals: int = 1024

    @property
    def width(self):
        return 64 * self.lanes


VARIANTS = {
    VARIANT_CLINICAL: Variant(VARIANT_CLINICAL, lanes=1, zones=4, rings=256),
    VARIANT_TOTAL_BODY: Variant(VARIANT_TOTAL_BODY, lanes=2, zones=16, rings=1024),
}

MAX_ZONES = 16
THRESHOLDS = 15
RATE_BINS = 16
COEF_WORDS = 32
RATE_EDGES = 15
TAPS = 8

ID_VALUE = 0x46574447

# register timing in cycles
ADDRESS_MASK = 0xFFFC
WRITE_RESPONSE_DELAY = 3
READ_VIEW_DELAY = 2
READ_RESPONSE_DELAY = 3
REACH_MIN = 1
REACH_MAX = 4
COMMIT_PROCESSING = 4096

# input hold: frames in process besides the closes of the beat taken
FRAME_LIMIT = 1

# access types
RO = "RO"
RW = "RW"
W1C = "W1C"
CNT = "CNT"
COMMIT = "COMMIT"
FRAME_GROUP = "SH_FRAME"
MODEL_GROUP = "SH_MODEL"

# windows
COEF_BASE = 0x1000
COEF_END = 0x1800
RING_BASE = 0x2000
RING_END = 0x3000
XTAL_BASE = 0x3000
XTAL_END = 0x4000
MODEL_BASE = 0x4000
MODEL_END = 0x6000
MODEL_STRIDE = 0x200

# host sample port
HOST_PUSH_BIT = 31
MODEL_READ_LIMIT = 64
MODEL_SETTLE = 4096

# irq bits
IRQ_FRAME_DONE = 0
IRQ_MALFORMED = 1
IRQ_TAG_GAP = 2
IRQ_STALL = 3
IRQ_COMMIT_DONE = 4
IRQ_PIVOT = 5
IRQ_TRACE_ERROR = 6
IRQ_TRACE_OVERFLOW = 7
IRQ_POLARITY = 8
IRQ_BITS = 9

# status bits
CTRL_ENABLE = 0
CTRL_TRACE_ENABLE = 1

STATUS_ENABLED = 0
STATUS_SCANNING = 1
STATUS_FRAME_PENDING = 2
STATUS_MODEL_PENDING = 3

COMMIT_FRAME = 0
COMMIT_MODEL = 1

COUNTERS = ["KEEP", "TYPE", "RANGE", "GAP", "STALL", "FRAMES", "MARKERS", "LOW_ZONE",
            "REJECT", "PIVOT", "TRACE_OVF", "TRACE_DROP", "ABORT", "POL_FLIP", "POL_DISAGREE"]

# record layout version in CONFIG, with the polarity bits in the total-body record
CONFIG_REC_VERSION_SHIFT = 28
REC_VERSION = {VARIANT_CLINICAL: 0, VARIANT_TOTAL_BODY: 1}

# automatic polarity fields
POL_CTRL_MASK = 0x00F3_FFFF
POL_REARM_BIT = 16
POL_REF_SIGN_BIT = 17
POL_K_SHIFT = 20
POL_HOLD_SHIFT = 16
POL_RHO2_SHIFT = 24


@dataclass(frozen=True)
class Register:
    """One 32-bit register: byte address, access type, writable bits and reset value.

    ``check`` returns True when a written value (already masked) is legal, ``width_zones``
    marks registers whose writable bits are the variant's zone bits, and ``clinical_mask``
    replaces the writable bits in the clinical variant.
    """

    name: str
    address: int
    access: str
    mask: int = 0xFFFF_FFFF
    reset: int = 0
    check: object = None
    width_zones: bool = False
    clinical_mask: int = None

    def writable(self, variant):
        if self.width_zones:
            return (1 << variant.zones) - 1
        if self.clinical_mask is not None and variant.number == VARIANT_CLINICAL:
            return self.clinical_mask
        return self.mask


def _gate_ctrl_legal(value):
    count = value & 0x1F
    reject_en = (value >> 8) & 1
    mode = (value >> 12) & 3
    if count < 2 or count > 16:
        return False
    if reject_en and count == 16:
        return False
    return mode != 3


def _tap_legal(value):
    lag = value & 0x3F
    return 1 <= lag <= 32


def build_register_map(variant):
    """All registers of a variant keyed by byte address (windows excluded)."""
    irq_mask = (1 << IRQ_BITS) - 1
    clinical_irq = (1 << IRQ_POLARITY) - 1
    regs = [
        Register("ID", 0x000, RO, reset=ID_VALUE),
        Register("CONFIG", 0x004, RO,
                 reset=variant.number | (variant.lanes << 4) | (variant.zones << 8)
                 | (variant.rings << 16)
                 | (REC_VERSION[variant.number] << CONFIG_REC_VERSION_SHIFT)),
        Register("CTRL", 0x008, RW, mask=0x3),
        Register("COMMIT", 0x00C, COMMIT, mask=0x3),
        Register("STATUS", 0x010, RO),
        Register("IRQ_STATUS", 0x014, W1C, mask=irq_mask, clinical_mask=clinical_irq),
        Register("IRQ_ENABLE", 0x018, RW, mask=irq_mask, clinical_mask=clinical_irq),
        Register("TIME_LO", 0x01C, RO),
        Register("TIME_HI", 0x020, RO, mask=0xFFFF),
        Register("FRAME", 0x024, RO, mask=0xFFFF),
        Register("RING_COUNT", 0x028, RW, mask=0x7FF, reset=variant.rings,
                 check=lambda v, r=variant.rings: v <= r),
        Register("XTAL_COUNT", 0x02C, RW, mask=0x7FF, reset=variant.xtals,
                 check=lambda v, x=variant.xtals: v <= x),
        Register("INLINE_GATE", 0x030, RO, mask=0xF),
        Register("POL_EFFECTIVE", 0x034, RO, mask=0xFFFF),
        Register("POL_DISAGREE", 0x038, W1C, mask=0xFFFF, clinical_mask=0),
    ]
    for i, name in enumerate(COUNTERS):
        regs.append(Register("CNT_" + name, 0x040 + 4 * i, CNT))
    for g in range(16):
        regs.append(Register(f"GATE_EVENTS{g}", 0x080 + 4 * g, CNT))
        regs.append(Register(f"GATE_DWELL{g}", 0x0C0 + 4 * g, CNT))

    frame = [
        Register("FRAME_LEN", 0x100, FRAME_GROUP, 0xFFFF, 1, check=lambda v: v != 0),
        Register("AXIAL_LO", 0x104, FRAME_GROUP, 0x1FFFF),
        Register("AXIAL_HI", 0x108, FRAME_GROUP, 0x1FFFF),
        Register("ZONE_ENABLE", 0x10C, FRAME_GROUP, width_zones=True),
        Register("MIN_COUNT", 0x110, FRAME_GROUP),
        Register("BASELINE", 0x114, FRAME_GROUP, 0xF),
        Register("SECTIONS", 0x118, FRAME_GROUP, 0x7, check=lambda v: v <= 4),
        Register("POLARITY", 0x11C, FRAME_GROUP, width_zones=True),
        Register("GATE_CTRL", 0x120, FRAME_GROUP, 0x7331F, 2, check=_gate_ctrl_legal),
        Register("HYSTERESIS", 0x124, FRAME_GROUP, 0xFFFF),
        Register("AMP_MIN", 0x128, FRAME_GROUP, 0xFFFF, 0x8000),
        Register("AMP_MAX", 0x12C, FRAME_GROUP, 0xFFFF, 0x7FFF),
        Register("WINDOW_LEN", 0x130, FRAME_GROUP, 0x7FF),
        Register("QUIESCENT", 0x134, FRAME_GROUP, 0xFFFF),
        Register("RESID_LIMIT", 0x138, FRAME_GROUP),
        Register("RATE_CTRL", 0x13C, FRAME_GROUP, 0xFFFFF),
        Register("HIST_SHIFT", 0x1C0, FRAME_GROUP, 0xF),
        Register("TOF_CTRL", 0x1C4, FRAME_GROUP, 0xFFFF),
        Register("POL_CTRL", 0x1C8, FRAME_GROUP, POL_CTRL_MASK, clinical_mask=0),
        Register("POL_LOCK", 0x1CC, FRAME_GROUP, clinical_mask=0),
        Register("POL_FLOOR", 0x1D0, FRAME_GROUP, clinical_mask=0),
    ]
    frame += [Register(f"THRESHOLD{i}", 0x140 + 4 * i, FRAME_GROUP, 0xFFFF)
              for i in range(THRESHOLDS)]
    frame += [Register(f"WEIGHT{z}", 0x180 + 4 * z, FRAME_GROUP, 0xFFFF)
              for z in range(MAX_ZONES)]
    for z in range(MAX_ZONES):
        frame.append(Register(f"ZONE_LO{z}", 0x200 + 8 * z, FRAME_GROUP, 0x1FFFF))
        frame.append(Register(f"ZONE_HI{z}", 0x204 + 8 * z, FRAME_GROUP, 0x1FFFF))
    frame += [Register(f"RATE_EDGE{i}", 0x280 + 4 * i, FRAME_GROUP, 0xFFFF)
              for i in range(RATE_EDGES)]
    regs += frame

    model = [
        Register("ORDER", 0x300, MODEL_GROUP, 0xF, 4, check=lambda v: 1 <= v <= 8),
        Register("BLOCK_LEN", 0x304, MODEL_GROUP, 0x7FF, 16, check=lambda v: 4 <= v <= 1024),
        Register("FORGET", 0x308, MODEL_GROUP, 0x1FFFF),
        Register("SIGMA0", 0x30C, MODEL_GROUP, 0xFF_FFFF, 0x0100),
        Register("PIVOT_FLOOR", 0x310, MODEL_GROUP),
        Register("HOST_SAMPLE", 0x314, MODEL_GROUP, 0xFFFF),
        Register("EXT_SOURCE", 0x318, MODEL_GROUP, 0xFFFF),
    ]
    model += [Register(f"TAP{i}", 0x320 + 4 * i, MODEL_GROUP, 0x33F, check=_tap_legal)
              for i in range(TAPS)]
    model += [Register(f"THETA0_{i}", 0x340 + 4 * i, MODEL_GROUP) for i in range(TAPS)]
    regs += model

    regs += [
        Register("HOST_Y", 0x380, RW, mask=0xFF_FFFF),
        Register("HOST_U", 0x384, RW, mask=0xFF_FFFF),
        Register("HOST_PUSH", 0x388, RW, mask=0x8000_000F),
        Register("PIVOT_FLAGS", 0x38C, W1C, mask=0xFFFF),
    ]

    regs += [
        Register("TRACE_BASE_LO", 0x500, RW),
        Register("TRACE_BASE_HI", 0x504, RW),
        Register("TRACE_SLOTS", 0x508, RW, mask=0xFFFF),
        Register("TRACE_HEAD", 0x50C, RO, mask=0xFFFF),
        Register("TRACE_TAIL", 0x510, RW, mask=0xFFFF),
    ]
    return {reg.address: reg for reg in regs}


_ADDRESSES = {}


def register_address(name):
    """Byte address of a register by name (same in both variants)."""
    if not _ADDRESSES:
        for reg in build_register_map(VARIANTS[VARIANT_TOTAL_BODY]).values():
            _ADDRESSES[reg.name] = reg.address
    return _ADDRESSES[name]


def sext(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


@dataclass
class FrameConfig:
    """Active frame-group configuration applied to one frame.

    Every field is named after its register in lower case. Signed registers (amp_min, amp_max,
    threshold, weight, coef) hold Python signed ints, the others unsigned ints. ``coef`` is the
    active coefficient bank, 16 rate bins of 32 words (b0 b1 b2 a1 a2 of section s at word 5 s + c,
    the padding delay in word 20), and ``ring_z`` the ring coordinate table. ``zones`` is the variant's zone count.
    """

    frame_len: int = 1
    axial_lo: int = 0
    axial_hi: int = 0
    zone_enable: int = 0
    min_count: int = 0
    baseline: int = 0
    sections: int = 0
    polarity: int = 0
    gate_count: int = 2
    reject_en: int = 0
    pred_en: int = 0
    gate_mode: int = 0
    delay: int = 0
    hysteresis: int = 0
    amp_min: int = -0x8000
    amp_max: int = 0x7FFF
    window_len: int = 0
    quiescent: int = 0
    resid_limit: int = 0
    rate_hyst: int = 0
    rate_smooth: int = 0
    hist_shift: int = 0
    tof_width: int = 0
    pol_auto: int = 0
    pol_rearm: int = 0
    pol_ref_sign: int = 0
    pol_k: int = 0
    pol_lock_len: int = 0
    pol_hold: int = 0
    pol_rho2: int = 0
    pol_floor: int = 0
    threshold: list = field(default_factory=lambda: [0] * THRESHOLDS)
    weight: list = field(default_factory=lambda: [0] * MAX_ZONES)
    zone_lo: list = field(default_factory=lambda: [0] * MAX_ZONES)
    zone_hi: list = field(default_factory=lambda: [0] * MAX_ZONES)
    rate_edge: list = field(default_factory=lambda: [0] * RATE_EDGES)
    coef: list = field(default_factory=lambda: [[0] * COEF_WORDS for _ in range(RATE_BINS)])
    ring_z: list = field(default_factory=list)
    xtal_xy: list = field(default_factory=list)
    zones: int = 4


def decode_frame_config(regs, coef_bank, ring_table, zones=None, xtal_table=None):
    """Build a FrameConfig from active register values.

    regs: mapping from byte address to the 32-bit active value of every frame-group register.
    coef_bank: 16 x 32 raw words of the active coefficient bank (18-bit fields, sign-extended here).
    ring_table: RINGS unsigned 16-bit ring coordinates.
    xtal_table: 32-bit transaxial table words ([15:0] x, [31:16] y), total-body only.
    zones: zone count of the variant (default: 4 for 256 rings, else 16).
    """
    if zones is None:
        zones = 4 if len(ring_table) <= 256 else 16
    zone_mask = (1 << zones) - 1

    def get(name):
        return regs.get(register_address(name), 0) & 0xFFFF_FFFF

    gate_ctrl = get("GATE_CTRL")
    pol_ctrl = get("POL_CTRL")
    pol_lock = get("POL_LOCK")
    return FrameConfig(
        frame_len=get("FRAME_LEN") & 0xFFFF,
        axial_lo=get("AXIAL_LO") & 0x1FFFF,
        axial_hi=get("AXIAL_HI") & 0x1FFFF,
        zone_enable=get("ZONE_ENABLE") & zone_mask,
        min_count=get("MIN_COUNT"),
        baseline=get("BASELINE") & 0xF,
        sections=get("SECTIONS") & 0x7,
        polarity=get("POLARITY") & zone_mask,
        gate_count=gate_ctrl & 0x1F,
        reject_en=(gate_ctrl >> 8) & 1,
        pred_en=(gate_ctrl >> 9) & 1,
        gate_mode=(gate_ctrl >> 12) & 3,
        delay=(gate_ctrl >> 16) & 7,
        hysteresis=get("HYSTERESIS") & 0xFFFF,
        amp_min=sext(get("AMP_MIN"), 16),
        amp_max=sext(get("AMP_MAX"), 16),
        window_len=get("WINDOW_LEN") & 0x7FF,
        quiescent=get("QUIESCENT") & 0xFFFF,
        resid_limit=get("RESID_LIMIT"),
        rate_hyst=get("RATE_CTRL") & 0xFFFF,
        rate_smooth=(get("RATE_CTRL") >> 16) & 0xF,
        hist_shift=get("HIST_SHIFT") & 0xF,
        tof_width=get("TOF_CTRL") & 0xFFFF if register_address("TOF_CTRL") in regs else 0,
        pol_auto=pol_ctrl & zone_mask,
        pol_rearm=(pol_ctrl >> POL_REARM_BIT) & 1,
        pol_ref_sign=(pol_ctrl >> POL_REF_SIGN_BIT) & 1,
        pol_k=(pol_ctrl >> POL_K_SHIFT) & 0xF,
        pol_lock_len=pol_lock & 0xFFFF,
        pol_hold=(pol_lock >> POL_HOLD_SHIFT) & 0xFF,
        pol_rho2=(pol_lock >> POL_RHO2_SHIFT) & 0xFF,
        pol_floor=get("POL_FLOOR"),
        threshold=[sext(get(f"THRESHOLD{i}"), 16) for i in range(THRESHOLDS)],
        weight=[sext(get(f"WEIGHT{z}"), 16) for z in range(MAX_ZONES)],
        zone_lo=[get(f"ZONE_LO{z}") & 0x1FFFF for z in range(MAX_ZONES)],
        zone_hi=[get(f"ZONE_HI{z}") & 0x1FFFF for z in range(MAX_ZONES)],
        rate_edge=[get(f"RATE_EDGE{i}") & 0xFFFF for i in range(RATE_EDGES)],
        coef=[[sext(word, 18) for word in coef_bank[b]] for b in range(RATE_BINS)],
        ring_z=[value & 0xFFFF for value in ring_table],
        xtal_xy=[(sext(word, 16), sext(word >> 16, 16)) for word in xtal_table or []],
        zones=zones,
    )
