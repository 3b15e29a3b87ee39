"""Register values of automatic polarity, the transaxial table its scans use, and the
polarity fields of a trace record."""

from model import config
from model.config import POL_HOLD_SHIFT, POL_K_SHIFT, POL_REARM_BIT, POL_REF_SIGN_BIT, POL_RHO2_SHIFT
from model.fw_model import OKAY
from phantom import TransaxialTable

ALL_ZONES = 0xFFFF
LOCK_FOREVER = 0xFFFF
RECORD_POLARITY_BIT = 32
RECORD_DISAGREE_BIT = 33


def pol_ctrl(auto, k=4, rearm=False, ref_sign=0):
    return ((auto & ALL_ZONES) | (int(rearm) << POL_REARM_BIT)
            | ((ref_sign & 1) << POL_REF_SIGN_BIT) | ((k & 0xF) << POL_K_SHIFT))


def pol_lock(length, hold=4, rho2=0):
    return (length & 0xFFFF) | ((hold & 0xFF) << POL_HOLD_SHIFT) | ((rho2 & 0xFF) << POL_RHO2_SHIFT)


def polarity_regs(auto, k=4, length=0, hold=4, rho2=0, floor=0, rearm=False, ref_sign=0):
    return dict(POL_CTRL=pol_ctrl(auto, k, rearm, ref_sign), POL_LOCK=pol_lock(length, hold, rho2),
                POL_FLOOR=floor & 0xFFFF_FFFF)


# every zone tests every valid frame and flips on one wrong frame, all scan long
BUSY = polarity_regs(ALL_ZONES, k=0, length=LOCK_FOREVER, hold=1)

# every zone, a lock phase of 24 frames, then gating as usual
SHORT_LOCK = polarity_regs(ALL_ZONES, k=2, length=24, hold=2)


async def load_transaxial_table(bench, table=None):
    """The transaxial table of the polarity scans (block disabled, total-body only)."""
    table = table or TransaxialTable()
    for crystal, word in enumerate(table.words()):
        await bench.write(config.XTAL_BASE + 4 * crystal, word, expect=OKAY)
    return table


async def arm(bench, regs):
    """Automatic polarity shadows written before a test body, so that the test's own first
    frame commit makes them active. The total-body variant also gets a transaxial table,
    because v_z now steers the polarity."""
    if bench.variant.number == config.VARIANT_TOTAL_BODY:
        await load_transaxial_table(bench)
    await bench.write_many(regs)


def record_polarity(words, zones):
    """(polarity vector, disagreement bits) carried by the zone words of a record."""
    per_zone = 6 if zones == 16 else 3
    vector = disagree = 0
    for zone in range(zones):
        word = words[4 + per_zone * zone + per_zone - 1]
        vector |= ((word >> RECORD_POLARITY_BIT) & 1) << zone
        disagree |= ((word >> RECORD_DISAGREE_BIT) & 1) << zone
    return vector, disagree
