"""Breathing model: block QR-RLS contexts with CORDIC Givens rotations, bit-exact.

Context is the integer model of one context, written from the specification's Breathing model
and Prediction sections. FloatContext replays the same rows with exact Givens rotations in
float64, and block_system() builds the augmented least-squares system of one block so that an
estimate can be compared with numpy.linalg.lstsq.
"""

from dataclasses import dataclass, field

import numpy as np

from model.fixed import divide_toward_zero, saturate, wrap

MAX_ORDER = 8
HISTORY = 32
ARRAY_W = 40
ARRAY_FRAC = 8
THETA_W = 32
THETA_FRAC = 24
SAMPLE_W = 24
PHI_W = SAMPLE_W + 1
SIGMA0_W = 24
FORGET_FRAC = 16

CORDIC_ITER = 24
CORDIC_GUARD = 6
CORDIC_W = 48
CORDIC_KINV = 10188014
CORDIC_COMP_SHIFT = 30

RB_ELEMENTS = MAX_ORDER * (MAX_ORDER + 3) // 2
WINDOW_BASE = 0x4000
WINDOW_STRIDE = 0x200
WINDOW_THETA = 0x180
WINDOW_STATUS = 0x1A0


def fits(value, bits):
    return -(1 << (bits - 1)) <= value < (1 << (bits - 1))


class RangeError(AssertionError):
    pass


# _check bounds at CORDIC_W, tested inline in the iteration loops
CORDIC_LOW = -(1 << (CORDIC_W - 1))
CORDIC_HIGH = 1 << (CORDIC_W - 1)


def _check(value, bits=CORDIC_W):
    if not fits(value, bits):
        raise RangeError(f"CORDIC intermediate {value} exceeds {bits} bits")
    return value


# cordic

def compensate(value):
    return saturate((value * CORDIC_KINV + (1 << 29)) >> CORDIC_COMP_SHIFT, ARRAY_W)


@dataclass(frozen=True)
class Direction:
    """Direction record of one vectoring: pre-rotation p and d_0 .. d_23."""

    p: int
    d: tuple

    def bits(self):
        return self.p | sum(bit << (k + 1) for k, bit in enumerate(self.d))


def vectoring(a, x):
    """Rotate (a, x) onto the a axis. Returns the compensated a and the direction record."""
    a = _check(a << CORDIC_GUARD)
    x = _check(x << CORDIC_GUARD)
    p = int(a < 0)
    if p:
        a, x = -a, -x
    directions = []
    for k in range(CORDIC_ITER):
        d = int(x >= 0)
        directions.append(d)
        if d:
            a, x = a + (x >> k), x - (a >> k)
        else:
            a, x = a - (x >> k), x + (a >> k)
        if not (CORDIC_LOW <= a < CORDIC_HIGH and CORDIC_LOW <= x < CORDIC_HIGH):
            _check(a)
            _check(x)
    return compensate(a), Direction(p, tuple(directions))


def rotation(r, v, direction):
    """Apply a direction record to (r, v). Returns the compensated pair."""
    r = _check(r << CORDIC_GUARD)
    v = _check(v << CORDIC_GUARD)
    if direction.p:
        r, v = -r, -v
    for k, d in enumerate(direction.d):
        if d:
            r, v = r + (v >> k), v - (r >> k)
        else:
            r, v = r - (v >> k), v + (r >> k)
        if not (CORDIC_LOW <= r < CORDIC_HIGH and CORDIC_LOW <= v < CORDIC_HIGH):
            _check(r)
            _check(v)
    return compensate(r), compensate(v)


def scale(value, forget):
    return (value * forget + (1 << 15)) >> FORGET_FRAC


# configuration

@dataclass(frozen=True)
class Tap:
    lag: int = 1
    src_u: bool = False
    negate: bool = False

    @classmethod
    def decode(cls, value):
        return cls(lag=value & 0x3F, src_u=bool((value >> 8) & 1), negate=bool((value >> 9) & 1))

    def encode(self):
        return (self.lag & 0x3F) | (int(self.src_u) << 8) | (int(self.negate) << 9)


@dataclass(frozen=True)
class ModelGroup:
    """Model-group registers as the contexts use them. theta0 holds signed 32-bit values."""

    order: int = 4
    block_len: int = 16
    forget_enable: bool = False
    forget: int = 0
    sigma0: int = 0x100
    pivot_floor: int = 0
    host_sample: int = 0
    ext_source: int = 0
    taps: tuple = tuple(Tap(lag=0) for _ in range(MAX_ORDER))
    theta0: tuple = (0,) * MAX_ORDER

    @classmethod
    def from_registers(cls, get):
        """get(name) returns the 32-bit value of a model-group register (TAP0, THETA0_0 ...)."""
        forget = get("FORGET")
        return cls(
            order=get("ORDER") & 0xF,
            block_len=get("BLOCK_LEN") & 0x7FF,
            forget_enable=bool((forget >> 16) & 1),
            forget=forget & 0xFFFF,
            sigma0=get("SIGMA0") & 0xFF_FFFF,
            pivot_floor=get("PIVOT_FLOOR") & 0xFFFF_FFFF,
            host_sample=get("HOST_SAMPLE") & 0xFFFF,
            ext_source=get("EXT_SOURCE") & 0xFFFF,
            taps=tuple(Tap.decode(get(f"TAP{i}")) for i in range(MAX_ORDER)),
            theta0=tuple(wrap(get(f"THETA0_{i}"), THETA_W) for i in range(MAX_ORDER)),
        )

    def registers(self):
        """Register values that program this group, by name."""
        values = {
            "ORDER": self.order,
            "BLOCK_LEN": self.block_len,
            "FORGET": (int(self.forget_enable) << 16) | (self.forget & 0xFFFF),
            "SIGMA0": self.sigma0,
            "PIVOT_FLOOR": self.pivot_floor,
            "HOST_SAMPLE": self.host_sample,
            "EXT_SOURCE": self.ext_source,
        }
        for i in range(MAX_ORDER):
            values[f"TAP{i}"] = self.taps[i].encode()
            values[f"THETA0_{i}"] = self.theta0[i] & 0xFFFF_FFFF
        return values

    def structure(self, context):
        """The fields whose change forces a full reset of a running context."""
        return (self.order, tuple(self.taps[:self.order]), (self.host_sample >> context) & 1,
                (self.ext_source >> context) & 1)


def theta_fixed(values):
    return [saturate(int(round(v * (1 << THETA_FRAC))), THETA_W) for v in values]


def theta_float(values):
    return np.array(values, dtype=np.float64) / (1 << THETA_FRAC)


# one context

@dataclass
class UpdateRecord:
    """One rotated-in row: the row, the squared norms of the stored part as rotated (after any
    scaling) and of [R | b] after the update, and the residual left in the b column of the
    row after its last level, all in [R | b] LSB.

    The rotations keep the norm of every pair, so in exact arithmetic the squared norm of
    [R | b] grows by the squared norm of the row less the squared residual, which leaves the
    array with the row."""

    row: list
    stored_norm2: int
    row_norm2: int
    after_norm2: int
    order: int
    residual: int = 0

    def bound(self):
        """Allowed deviation of after_norm2 from the exact figure."""
        exact = self.stored_norm2 + self.row_norm2
        n = self.order
        return exact / (1 << 20) + 2 * (n + 1) * (n + 2) * np.sqrt(exact)

    def error(self, residual=None):
        residual = self.residual if residual is None else residual
        return self.after_norm2 + residual * residual - (self.stored_norm2 + self.row_norm2)


@dataclass
class BlockRecord:
    """One finished block: what the augmented system needs and what the solve gave."""

    context: int
    order: int
    sigma0: int
    forget: int
    theta_prev: list
    floor: int = 0
    rows: list = field(default_factory=list)
    pairs: list = None
    pivot_low: bool = False
    theta: list = None


class Context:
    """Bit-exact model of one context.

    take(y, u) rotates in one sample and, at a block end, solves and resets. It returns the
    BlockRecord of a block that ended with the sample, else None. predict(horizon) gives
    yhat(k+1) .. yhat(k+H) after the latest sample. Every value is a Python int.
    """

    def __init__(self, index, group=None):
        self.index = index
        self.group = group or ModelGroup()
        self.pending = None
        self.blocks = []
        self.updates = []
        self.pivot_events = 0
        self.record_updates = True
        self.journal = []
        self.full_reset(self.group)

    # state

    @property
    def order(self):
        return self.group.order

    def note(self, event):
        """Journal of resets, block ends and commits. Block.tag() adds the frame number."""
        self.journal.append([None, event])
        del self.journal[:-64]

    def full_reset_for(self, reason, group=None):
        self.full_reset(group)
        self.note(f"full reset ({reason}, order {self.group.order})")

    def full_reset(self, group=None):
        if group is not None:
            self.group = group
        self.theta = list(self.group.theta0)
        self.history_y = [0] * HISTORY
        self.history_u = [0] * HISTORY
        self.fresh = False
        self.block_reset()

    def block_reset(self):
        n = self.order
        sigma0 = self.group.sigma0
        self.r = [[0] * MAX_ORDER for _ in range(MAX_ORDER)]
        self.b = [0] * MAX_ORDER
        for i in range(n):
            self.r[i][i] = sigma0
            self.b[i] = (sigma0 * self.theta[i] + (1 << 23)) >> 24
        self.count = 0
        self.current = BlockRecord(self.index, n, sigma0,
                                   self.group.forget if self.group.forget_enable else None,
                                   list(self.theta), self.group.pivot_floor)

    @property
    def idle_host(self):
        """A host-sample context is idle until it takes a sample after a reset."""
        return self.count == 0

    def source(self, tap, history_y, history_u):
        values = history_u if tap.src_u else history_y
        value = values[-tap.lag] if 1 <= tap.lag <= HISTORY else 0
        return -value if tap.negate else value

    def regressor(self):
        return [self.source(self.group.taps[i], self.history_y, self.history_u)
                for i in range(self.order)]

    # update

    def take(self, y, u=0):
        y = wrap(y, SAMPLE_W)
        u = wrap(u, SAMPLE_W)
        n = self.order
        phi = self.regressor()
        self.history_y = self.history_y[1:] + [y]
        self.history_u = self.history_u[1:] + [u]
        self.fresh = True
        self.current.rows.append((list(phi), y))
        self._update([value << ARRAY_FRAC for value in phi] + [y << ARRAY_FRAC])
        self.count += 1
        if self.count < self.group.block_len:
            return None
        return self._block_end()

    def _update(self, x):
        n = self.order
        if self.group.forget_enable:
            f = self.group.forget
            for i in range(n):
                for j in range(i, n):
                    self.r[i][j] = scale(self.r[i][j], f)
                self.b[i] = scale(self.b[i], f)
        stored = self.norm2()
        row = list(x)
        for level in range(n):
            self.r[level][level], direction = vectoring(self.r[level][level], x[level])
            for j in range(level + 1, n):
                self.r[level][j], x[j] = rotation(self.r[level][j], x[j], direction)
            self.b[level], x[n] = rotation(self.b[level], x[n], direction)
        if self.record_updates:
            self.updates.append(UpdateRecord(row, stored, sum(v * v for v in row),
                                             self.norm2(), n, x[n]))

    def norm2(self):
        n = self.order
        return sum(self.r[i][j] ** 2 for i in range(n) for j in range(i, n)) + \
            sum(self.b[i] ** 2 for i in range(n))

    # solve

    def solve_pairs(self):
        """(rhs_k, pivot_k) for k = 1 .. n, as index 0 .. n-1, from the second triangle."""
        n = self.order
        s = [[0] * (n + 1) for _ in range(n)]
        pairs = [None] * n
        for k in range(n, 0, -1):
            m = n + 1 - k
            x = [0] * (n + 1)
            for j in range(k, n + 1):
                x[n - j] = self.r[k - 1][j - 1]
            x[n] = self.b[k - 1]
            for level in range(m - 1):
                s[level][level], direction = vectoring(s[level][level], x[level])
                for j in range(level + 1, m):
                    s[level][j], x[j] = rotation(s[level][j], x[j], direction)
                s[level][n], x[n] = rotation(s[level][n], x[n], direction)
            pivot, rhs = x[m - 1], x[n]
            s[m - 1][m - 1] = pivot
            s[m - 1][n] = rhs
            for j in range(m, n):
                s[m - 1][j] = 0
            pairs[k - 1] = (rhs, pivot)
        return pairs

    @staticmethod
    def quotient(rhs, pivot):
        return saturate(divide_toward_zero(rhs << THETA_FRAC, pivot), THETA_W)

    def pivot_below(self, pivot):
        return abs(pivot) < max(self.group.pivot_floor, 1)

    def _block_end(self):
        record = self.current
        pairs = self.solve_pairs()
        record.pairs = pairs
        record.pivot_low = any(self.pivot_below(pivot) for _, pivot in pairs)
        if record.pivot_low:
            self.pivot_events += 1
        else:
            for i, (rhs, pivot) in enumerate(pairs):
                self.theta[i] = self.quotient(rhs, pivot)
        record.theta = list(self.theta)
        self.blocks.append(record)
        self.note("block end, pivot low" if record.pivot_low else "block end")
        if self.pending is not None:
            group, self.pending = self.pending, None
            self._take_group(group)
        else:
            self.block_reset()
        return record

    # model group

    def _take_group(self, group):
        if group.structure(self.index) != self.group.structure(self.index):
            self.full_reset_for("group taken at the block end", group)
        else:
            self.group = group
            self.block_reset()
            self.note("group taken at the block end")

    def commit(self, group, idle):
        """A model commit. An idle context takes it now with a full reset and returns True,
        a running one at its next block end."""
        if idle:
            self.pending = None
            self.full_reset_for("idle at the commit", group)
            return True
        self.pending = group
        self.note(f"owes the group (order {group.order})")
        return False

    def take_pending(self, reason, host=False):
        """An owing context that turns idle takes the group now, with a full reset after the
        samples it has taken. Only host-sample contexts take it with host set."""
        if self.pending is None or bool((self.group.host_sample >> self.index) & 1) != host:
            return False
        group, self.pending = self.pending, None
        self.full_reset_for(reason, group)
        return True

    @property
    def committing(self):
        return self.pending is not None

    # prediction

    def predict(self, horizon):
        """yhat(k+1) .. yhat(k+H) after the latest sample k, or zeros before the first one."""
        if not self.fresh:
            return [0] * horizon
        predictions = []
        for h in range(1, horizon + 1):
            total = 0
            for i, phi in enumerate(self.prediction_regressor(h, predictions)):
                total += self.theta[i] * phi
            predictions.append(saturate((total + (1 << 23)) >> 24, SAMPLE_W))
        return predictions

    def prediction_regressor(self, step, predictions):
        phi = []
        for i in range(self.order):
            tap = self.group.taps[i]
            back = tap.lag - step
            if back >= 0:
                value = self.history_u[-1 - back] if tap.src_u else self.history_y[-1 - back]
            elif tap.src_u:
                value = self.history_u[-1]
            else:
                value = predictions[-back - 1]
            phi.append(-value if tap.negate else value)
        return phi

    def operands(self, horizon):
        """Prediction operands of steps 1 .. H, one dict per tap and step, as the tap unit
        hands them over: either the signed value or a reference to an earlier step."""
        result = []
        for step in range(1, horizon + 1):
            for i in range(self.order):
                tap = self.group.taps[i]
                back = tap.lag - step
                entry = dict(ctx=self.index, tap=i, step=step - 1, use_pred=False, src_step=0,
                             negate=tap.negate, value=0)
                if back >= 0 or tap.src_u:
                    if back >= 0:
                        value = self.history_u[-1 - back] if tap.src_u else \
                            self.history_y[-1 - back]
                    else:
                        value = self.history_u[-1]
                    entry["value"] = -value if tap.negate else value
                else:
                    entry["use_pred"] = True
                    entry["src_step"] = -back - 1
                result.append(entry)
        return result

    # read-back

    def rb_elements(self):
        """The 44 elements of [R | b] in read-back order; None where not defined."""
        n = self.order
        elements = []
        for i in range(MAX_ORDER):
            for j in range(i, MAX_ORDER):
                elements.append(self.r[i][j] if i < n and j < n else None)
            elements.append(self.b[i] if i < n else None)
        return elements

    def rb_matrix(self):
        """[R | b] of the current order as an n x (n + 1) integer array."""
        n = self.order
        out = np.zeros((n, n + 1), dtype=object)
        for i in range(n):
            for j in range(i, n):
                out[i, j] = self.r[i][j]
            out[i, n] = self.b[i]
        return out

    def window(self, offset, idle=None):
        """Value of the read-back window at a byte offset, None where not defined."""
        if offset < 8 * RB_ELEMENTS:
            element = self.rb_elements()[offset // 8]
            if element is None:
                return None
            if offset % 8 == 0:
                return element & 0xFFFF_FFFF
            return wrap(element >> 32, 8) & 0xFFFF_FFFF
        if offset < WINDOW_THETA:
            return 0
        if offset < WINDOW_STATUS:
            return self.theta[(offset - WINDOW_THETA) // 4] & 0xFFFF_FFFF
        if offset == WINDOW_STATUS:
            if idle is None:
                idle = self.idle_host
            return (self.count & 0x7FF) | (int(bool(idle)) << 16)
        return 0


def element_offset(row, column):
    """Byte offset of [R | b] element (row, column) in the window; column 8 is b."""
    start = 9 * row - row * (row - 1) // 2
    index = start + (column - row if column < MAX_ORDER else MAX_ORDER - row)
    return 8 * index


def join_element(low, high):
    return wrap(((high & 0xFF) << 32) | (low & 0xFFFF_FFFF), ARRAY_W)


class Block:
    """Every context of one variant with the model-group commit rule."""

    def __init__(self, zones, group=None):
        self.zones = zones
        self.group = group or ModelGroup()
        self.contexts = [Context(c, self.group) for c in range(zones)]
        self.host_samples = [0] * zones

    def commit(self, group, idle):
        """idle(c) tells whether context c is idle. Returns True if every context took it."""
        self.group = group
        for context in self.contexts:
            context.commit(group, idle(context.index))
        return not self.pending()

    def scan_ended(self):
        for context in self.contexts:
            context.take_pending("idle at the end of the scan")

    def tag(self, label):
        """Label the journal entries since the last tag, with a frame number or a commit."""
        for context in self.contexts:
            for entry in reversed(context.journal):
                if entry[0] is not None:
                    break
                entry[0] = label

    def timeline(self, context, entries=24):
        journal = self.contexts[context].journal[-entries:]
        return ", ".join(f"{label}: {event}" for label, event in journal)

    def pending(self):
        return any(context.committing for context in self.contexts)

    def host_push(self, context, y, u):
        if context >= self.zones or not (self.contexts[context].group.host_sample >> context) & 1:
            return None
        self.host_samples[context] += 1
        return self.contexts[context].take(y, u)


# floating-point twin

class FloatContext:
    """Exact Givens QR in float64 on the rows that a Context took, in plant units.

    Each block starts from sigma0 I and sigma0 theta_prev, with theta_prev taken from the float
    solve of the previous block, so it follows the reference algorithm without fixed-point
    effects. unit is the sample scale (sample LSB per plant unit).
    """

    def __init__(self, order, sigma0, unit=1.0, theta0=None, forget=None):
        self.order = order
        self.sigma0 = sigma0
        self.unit = unit
        self.forget = forget
        self.theta = np.zeros(order) if theta0 is None else np.array(theta0, dtype=np.float64)
        self.estimates = []
        self.reset()

    def reset(self):
        n = self.order
        self.r = np.eye(n) * self.sigma0
        self.b = self.sigma0 * self.theta.copy()

    def update(self, phi, y):
        n = self.order
        if self.forget is not None:
            self.r *= self.forget
            self.b *= self.forget
        x = np.array(phi, dtype=np.float64) / self.unit
        xb = y / self.unit
        for level in range(n):
            a = self.r[level, level]
            radius = np.hypot(a, x[level])
            if radius == 0.0:
                continue
            c, s = a / radius, x[level] / radius
            rows = self.r[level, level:].copy()
            self.r[level, level:] = c * rows + s * x[level:]
            x[level:] = -s * rows + c * x[level:]
            bl = self.b[level]
            self.b[level] = c * bl + s * xb
            xb = -s * bl + c * xb
            x[level] = 0.0

    def end_block(self):
        self.theta = np.linalg.solve(self.r, self.b)
        self.estimates.append(self.theta.copy())
        self.reset()
        return self.theta


def block_system(record, unit=1.0):
    """Augmented system of one block in plant units: [sigma0 I ; Phi] theta = [sigma0
    theta_prev ; Y], rows weighted by the forgetting scale where it is enabled."""
    n = record.order
    sigma0 = record.sigma0 / (1 << ARRAY_FRAC) / unit
    theta_prev = theta_float(record.theta_prev[:n])
    phi = np.array([row for row, _ in record.rows], dtype=np.float64) / unit
    y = np.array([value for _, value in record.rows], dtype=np.float64) / unit
    top = sigma0 * np.eye(n)
    top_rhs = sigma0 * theta_prev
    if record.forget is not None:
        lam = record.forget / (1 << FORGET_FRAC)
        count = len(record.rows)
        top = top * lam ** count
        top_rhs = top_rhs * lam ** count
        weights = lam ** np.arange(count - 1, -1, -1)
        phi = phi * weights[:, None]
        y = y * weights
    return np.vstack([top, phi]), np.concatenate([top_rhs, y])


def lstsq_theta(record, unit=1.0):
    matrix, rhs = block_system(record, unit)
    return np.linalg.lstsq(matrix, rhs, rcond=None)[0]


def relative_error(estimate, reference):
    reference = np.asarray(reference, dtype=np.float64)
    return float(np.linalg.norm(np.asarray(estimate, dtype=np.float64) - reference)
                 / max(np.linalg.norm(reference), 1e-300))


# reference plant

PLANT_THETA = (-1.5, 0.75, -0.125, 1.3)
PLANT_TAPS = (Tap(1, False, True), Tap(2, False, True), Tap(3, False, True), Tap(1, True, False))
PLANT_FREQUENCIES = (3 * np.pi / 10, 3 * np.pi / 5, 3 * np.pi / 2, 9 * np.pi / 5)


def plant_input(count):
    t = np.arange(count, dtype=np.float64)
    return sum(np.sin(w * t) for w in PLANT_FREQUENCIES)


def plant_samples(count, unit, noise_variance=0.0, rng=None):
    """Measured (y, u) of the fourth-order plant, quantized to sample LSB (unit per plant
    unit). With noise, independent zero-mean Gaussian noise is added to measured y and u."""
    u = plant_input(count)
    y = np.zeros(count)
    for t in range(count):
        past = [y[t - k] if t - k >= 0 else 0.0 for k in (1, 2, 3)]
        drive = u[t - 1] if t >= 1 else 0.0
        y[t] = 1.5 * past[0] - 0.75 * past[1] + 0.125 * past[2] + 1.3 * drive
    if noise_variance:
        rng = rng or np.random.default_rng(1)
        sd = np.sqrt(noise_variance)
        y = y + rng.normal(0.0, sd, count)
        u = u + rng.normal(0.0, sd, count)
    limit = (1 << (SAMPLE_W - 1)) - 1
    ys = [int(np.clip(np.rint(v * unit), -limit, limit)) for v in y]
    us = [int(np.clip(np.rint(v * unit), -limit, limit)) for v in u]
    return ys, us


def plant_group(block_len, sigma0=1.0, unit=1.0, **changes):
    values = dict(order=4, block_len=block_len, sigma0=int(round(sigma0 * unit * 256)),
                  taps=PLANT_TAPS + (Tap(lag=1),) * 4, theta0=(0,) * MAX_ORDER,
                  host_sample=0xFFFF)
    values.update(changes)
    return ModelGroup(**values)
