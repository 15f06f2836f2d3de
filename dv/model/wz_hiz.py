# =============================================================================
# wz_hiz.py : HiZ records, tile test and update rules
# =============================================================================

import numpy as np

import wz_formats as fm

CODE_MAX = 0xFFFF
FULL_RANGE = (0, CODE_MAX)

HIZ_CULLED = "culled"
HIZ_ACCEPTED = "accepted"
HIZ_AMBIGUOUS = "ambiguous"


# =============================================================================
# Codes
# =============================================================================

def record_codes(word):
    return word & 0xFFFF, (word >> 16) & 0xFFFF


def is_poison(codes):
    return codes[0] > codes[1]


def value_codes(low, high, fmt):
    """Record codes of the format values low and high, rounded outward."""
    return fm.hiz_floor(low, fmt), fm.hiz_ceil(high, fmt)


def packet_range(packet, fmt):
    """Conservative range of a tile packet as codes, from the corners and the vertex range."""
    corners = []
    for x in (0, 128):
        for y in (0, 128):
            z = packet.plane_a + packet.plane_b * x + packet.plane_c * y
            corners.append(min(max(z, 0), fm.ZFIX_ONE))
    low = max(packet.z_min, min(corners))
    high = min(packet.z_max, max(corners))
    low_value = int(fm.zfix_to_format(np.array([low]), fmt)[0])
    high_value = int(fm.zfix_to_format(np.array([high]), fmt)[0])
    return value_codes(low_value, high_value, fmt)


def viewport_codes(state, fmt):
    """Viewport range of a draw state as record codes, vlo and vhi.

    For D16 and D24S8 the limits lie one format unit outside the late test's conversion, because a
    clamped shader depth can round to either neighbour of floor(f * 2^n).
    """
    if fmt == fm.FMT_D32FS8:
        return value_codes(state.vp_min, state.vp_max, fmt)
    bits = 16 if fmt == fm.FMT_D16 else 24
    low = max(int(np.floor(fm.bits_to_float(state.vp_min) * (1 << bits))) - 1, 0)
    high = min(int(np.floor(fm.bits_to_float(state.vp_max) * (1 << bits))) + 1, (1 << bits) - 1)
    return value_codes(low, high, fmt)


def union(first, second):
    return min(first[0], second[0]), max(first[1], second[1])


# =============================================================================
# Tile test
# =============================================================================

def classify(func, packet_codes, record):
    """HiZ test table: culled, accepted or ambiguous for one compare function."""
    lo, hi = packet_codes
    tmin, tmax = record
    table = {
        fm.CMP["NEVER"]: (True, False),
        fm.CMP["LESS"]: (lo >= tmax, hi < tmin),
        fm.CMP["LEQUAL"]: (lo > tmax, hi <= tmin),
        fm.CMP["GREATER"]: (hi <= tmin, lo > tmax),
        fm.CMP["GEQUAL"]: (hi < tmin, lo >= tmax),
        fm.CMP["EQUAL"]: (hi < tmin or lo > tmax, False),
        fm.CMP["NOTEQUAL"]: (False, hi < tmin or lo > tmax),
        fm.CMP["ALWAYS"]: (False, True),
    }
    culled, accepted = table[func]
    if culled:
        return HIZ_CULLED
    return HIZ_ACCEPTED if accepted else HIZ_AMBIGUOUS


def hiz_test(state, mode, safe, packet_codes, record):
    """Outcome of the HiZ test for one packet under the mode and stencil rules.

    The bounds test only takes acceptance away here. The specification does not fix how the
    bounds are compared with record codes, so a cull by bounds is allowed but never required.
    """
    if record is None or is_poison(record) or mode == fm.MODE_LATE:
        return HIZ_AMBIGUOUS
    func = fm.effective_depth_func(state.func, state.reverse_z) if state.depth_test else fm.CMP["ALWAYS"]
    outcome = classify(func, packet_codes, record)
    if outcome == HIZ_ACCEPTED and (state.bounds or mode != fm.MODE_EARLY):
        return HIZ_AMBIGUOUS
    if outcome == HIZ_CULLED and not safe:
        return HIZ_AMBIGUOUS
    return outcome


# =============================================================================
# Records of one surface
# =============================================================================

class HizSurface:
    """The loosest record a HiZ that follows the update rules can hold for each tile.

    Range reports and forwarding only tighten a record, so a design holds a record inside
    this one, and every tile this record culls must be culled by the design as well.
    None stands for a record that is not known (full range).
    """

    def __init__(self, surface):
        self.format = surface.format
        self.records = {}

    def install(self, tile, memory_word, cleared, clear_value):
        """First fill of a tile: the memory record, united with the clear value while cleared."""
        codes = record_codes(memory_word)
        if cleared:
            clear_codes = value_codes(clear_value, clear_value, self.format)
            codes = clear_codes if is_poison(codes) else union(codes, clear_codes)
        self.records[tile] = codes

    def record(self, tile):
        return self.records.get(tile)

    def widen(self, tile, codes):
        current = self.records.get(tile)
        if current is not None and not is_poison(current):
            self.records[tile] = union(current, codes)

    def poison(self, tile):
        self.records[tile] = (1, 0)


def written_codes(state, packet_codes, fmt):
    """Depth range a packet can write (rule 1), or None when it writes no depth."""
    if not (state.depth_test and state.depth_write) or state.func == fm.CMP["NEVER"]:
        return None
    if state.writes_depth:
        # shader depth lands anywhere in the viewport, which also covers the conservative side
        return union(viewport_codes(state, fmt), packet_codes)
    return packet_codes
