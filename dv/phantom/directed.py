"""Frames whose zone takes chosen centers of distribution, for directed tests of the
conditioning arithmetic.

The ring table holds fine rings (z = r for r < 512) and coarse rings (z = 256 (r - 512) for
r < 768), so one fine and one coarse ring give every pos_z from 0 to POS_Z_TOP. The
transaxial table does the same for y around 0. With exactly COUNT prompts in a zone,
cod = 256 sum(pos_z) / COUNT is the plain sum of the positions, so every integer cod from 0 to
COUNT * POS_Z_TOP can be placed exactly, and likewise cod_y.
"""

import numpy as np

from phantom.scan import event_word, time_tag_word

COUNT = 256
FINE = 512
COARSE = 256
COARSE_STEP = 256
COARSE_Y_ZERO = 128
POS_Z_TOP = (COARSE - 1) * COARSE_STEP + FINE - 1
POS_Y_LOW = -COARSE_Y_ZERO * COARSE_STEP - FINE // 2
POS_Y_TOP = (COARSE - 1 - COARSE_Y_ZERO) * COARSE_STEP + FINE // 2 - 1
COD_TOP = COUNT * POS_Z_TOP
COD_Y_LOW = COUNT * POS_Y_LOW
COD_Y_TOP = COUNT * POS_Y_TOP


def ring_table(rings=1024):
    table = []
    for ring in range(rings):
        if ring < FINE:
            table.append(ring)
        elif ring < FINE + COARSE:
            table.append(COARSE_STEP * (ring - FINE))
        else:
            table.append(0)
    return table


def transaxial_words(crystals=1024):
    """[15:0] x = 0, [31:16] y: fine crystals y = c - 256, coarse ones 256 (c - 640)."""
    words = []
    for crystal in range(crystals):
        if crystal < FINE:
            y = crystal - FINE // 2
        elif crystal < FINE + COARSE:
            y = COARSE_STEP * (crystal - FINE - COARSE_Y_ZERO)
        else:
            y = 0
        words.append((y & 0xFFFF) << 16)
    return words


def _split(position, low):
    """(fine index, coarse index) of a position, fine offset from low."""
    coarse = min((position - low) // COARSE_STEP, COARSE - 1)
    return position - low - COARSE_STEP * coarse, coarse


def _positions(total, low, high):
    """COUNT integer positions in [low, high] that sum to total."""
    base, extra = divmod(total, COUNT)
    if not (low <= base and base + (extra > 0) <= high):
        raise ValueError(f"sum {total} out of reach")
    return [base + 1] * extra + [base] * (COUNT - extra)


def _prompt(pos_z, pos_y, rng):
    """A prompt at axial position pos_z and lateral position pos_y, its two rings and its two
    crystals each in random order."""
    fine, coarse = _split(pos_z, 0)
    lateral_fine, lateral_coarse = _split(pos_y, POS_Y_LOW)
    rings = (fine, FINE + coarse)
    crystals = (lateral_fine, FINE + lateral_coarse)
    if rng.random() < 0.5:
        rings = rings[::-1]
    if rng.random() < 0.5:
        crystals = crystals[::-1]
    return event_word(rings[0], crystals[0], rings[1], crystals[1],
                      tof=rng.randrange(-128, 128), gate=rng.randrange(16),
                      reserved=rng.randrange(512))


def zone_events(cod, cod_y, rng):
    """COUNT prompt event words that give the zone cod and cod_y exactly (TOF shift off)."""
    axial = _positions(cod, 0, POS_Z_TOP)
    lateral = _positions(cod_y, POS_Y_LOW, POS_Y_TOP)
    order = list(range(COUNT))
    rng.shuffle(order)
    words = []
    for i, position in enumerate(axial):
        words.append(_prompt(position, lateral[order[i]], rng))
    return words


def plain_events(pos_z, pos_y, count, rng):
    """count prompts at one position, so cod = 256 pos_z and cod_y = 256 pos_y."""
    return [_prompt(pos_z, pos_y, rng) for _ in range(count)]


def frame_words(frames, start_tag=0):
    """Word stream of frames given as lists of event words: an opening tag, then each frame's
    events and its closing tag."""
    words = [time_tag_word(start_tag)]
    for index, events in enumerate(frames):
        words += events
        words.append(time_tag_word(start_tag + index + 1))
    return words


class SignPlan:
    """Positions of one zone, frame by frame, that give the sign of Sav asked for in each
    frame at K = 0 with BASELINE 0, where d = cod(k) - cod of the last valid frame.

    Symbols: "f" first valid frame (or any frame that only sets the position), "+", "-" and
    "0" the sign of Sav after the update, "b" below threshold (no event), and "P" and "N" a
    clear by a commit stamped on the frame followed by an update that gives Sav > 0 or < 0.
    The plan runs the correlation rule itself to pick each position from a few candidates."""

    def __init__(self, correlation, center_z, center_y=0, step=300, reach=4):
        self.state = correlation
        self.center = (center_z, center_y)
        self.step = step
        self.reach = reach
        self.previous = None
        self.last_delta = (0, 0)
        self.positions = []

    def _candidates(self, axis):
        """Positions near the centre and near the previous one, nearest the centre first."""
        middle = self.center[axis]
        options = {middle + self.step * j for j in range(-self.reach, self.reach + 1)}
        if self.previous is not None:
            options |= {self.previous[axis] + self.step * j for j in (-1, 1)}
            options.add(self.previous[axis] + self.last_delta[axis])
        return sorted(options, key=lambda value: (abs(value - middle), value))

    def add(self, symbol):
        if symbol == "b":
            self.positions.append(None)
            return
        if symbol == "f" or self.previous is None:
            self.state.clear()
            self.previous = self.center
            self.last_delta = (0, 0)
            self.positions.append(self.center)
            return
        if symbol in "PN":
            self.state.clear()
            symbol = "+" if symbol == "P" else "-"
        for x in self._candidates(0):
            for y in self._candidates(1):
                delta = (x - self.previous[0], y - self.previous[1])
                trial = _copy(self.state)
                trial.update(256 * delta[0], 256 * delta[1], 0)
                sign = (trial.cross > 0) - (trial.cross < 0)
                if sign == {"+": 1, "-": -1, "0": 0}[symbol]:
                    if sign != 0 and (trial.square_a == 0 or trial.square_v == 0):
                        continue
                    self.state = trial
                    self.previous = (x, y)
                    self.last_delta = delta
                    self.positions.append((x, y))
                    return
        raise ValueError(f"no position gives {symbol!r}")


def _copy(state):
    return type(state)(**vars(state))


def two_updates(correlation, a1, v1, a2, v2, k=1):
    """The correlation state after a clear and two updates."""
    state = correlation()
    state.update(a1, v1, k)
    state.update(a2, v2, k)
    return state


def _moments(state, shift):
    return state.square_a >> shift, state.square_v >> shift, state.cross >> shift


def solve_moments(correlation, shift_of, target, shift=23, a1=7_000_000, k=1, reach=40):
    """(a1, v1, a2, v2) whose two updates at K = k give (Saa, Svv, Sav) >> shift equal to
    target = (pa, pv, c) with shift as the common shift. correlation is the state class and
    shift_of the common shift rule of the model. The axial side is found by bisection, the
    transaxial side from the continuous solution and a search around it."""
    pa, pv, c = target
    for first in range(a1, a1 + 64):
        half = first >> 1

        def square_a(e):
            return two_updates(correlation, first, 0, e + half, 0, k).square_a >> shift

        low, high = 0, (1 << 23) - 1
        while low < high:
            middle = (low + high) // 2
            if square_a(-middle) < pa:
                low = middle + 1
            else:
                high = middle
        if square_a(-low) != pa:
            continue
        second = -low + half

        # u = (v1 / 2, ev2 / sqrt 2) against w = (a1 / 2, ea2 / sqrt 2)
        w = np.array([first / 2.0, -low / np.sqrt(2.0)])
        size = np.sqrt((pv + 0.5) * 2.0 ** shift)
        cosine = (c + 0.5) * 2.0 ** shift / (size * np.linalg.norm(w))
        angle = np.arccos(np.clip(cosine, -1.0, 1.0))
        base = np.arctan2(w[1], w[0])
        for sign in (1, -1):
            direction = base + sign * angle
            v1_guess = int(round(2 * size * np.cos(direction)))
            e2_guess = int(round(np.sqrt(2.0) * size * np.sin(direction)))
            for dv1 in range(-reach, reach + 1):
                for de2 in range(-reach, reach + 1):
                    v1 = v1_guess + dv1
                    v2 = e2_guess + de2 + (v1 >> 1)
                    state = two_updates(correlation, first, v1, second, v2, k)
                    terms = (state.cross, state.square_a, state.square_v)
                    if _moments(state, shift) == (pa, pv, c) and shift_of(terms) == shift:
                        return first, v1, second, v2
    raise ValueError(f"no values for {target}")


def cods(deltas, low, high):
    """Centers of distribution of consecutive frames with the given differences, centred in
    [low, high]."""
    values = [0]
    for delta in deltas:
        values.append(values[-1] + delta)
    offset = (low + high) // 2 - (min(values) + max(values)) // 2
    values = [value + offset for value in values]
    if min(values) < low or max(values) > high:
        raise ValueError(f"differences {deltas} do not fit in [{low}, {high}]")
    return values
