# =============================================================================
# wz_formats.py : Depth formats, sample positions and compare rules
# =============================================================================

import numpy as np

# =============================================================================
# Encodings
# =============================================================================

FMT_D16 = 0
FMT_D24S8 = 1
FMT_D32FS8 = 2
FORMAT_NAMES = {"D16": FMT_D16, "D24S8": FMT_D24S8, "D32FS8": FMT_D32FS8, "D32F": FMT_D32FS8}

CMP_NAMES = ["NEVER", "LESS", "EQUAL", "LEQUAL", "GREATER", "NOTEQUAL", "GEQUAL", "ALWAYS"]
CMP = {name: code for code, name in enumerate(CMP_NAMES)}

SOP_NAMES = ["KEEP", "ZERO", "REPLACE", "INCR_SAT", "DECR_SAT", "INVERT", "INCR_WRAP", "DECR_WRAP"]
SOP = {name: code for code, name in enumerate(SOP_NAMES)}

CONS_OFF = 0
CONS_GREATER_EQUAL = 1
CONS_LESS_EQUAL = 2
CONS_NAMES = {"off": CONS_OFF, "ge": CONS_GREATER_EQUAL, "le": CONS_LESS_EQUAL}

MODE_EARLY = 0
MODE_EARLY_REJECT = 1
MODE_LATE = 2
MODE_NAMES = ["early", "early_reject", "late"]

TSTATE_CLEARED = 0
TSTATE_C41 = 1
TSTATE_C21 = 2
TSTATE_RAW = 3

ZFIX_ONE = 1 << 32
FLOAT_ONE_BITS = 0x3F800000

# =============================================================================
# Geometry
# =============================================================================

SAMPLE_POSITIONS = {
    1: [(8, 8)],
    2: [(12, 12), (4, 4)],
    4: [(6, 2), (14, 6), (2, 10), (10, 14)],
    8: [(9, 5), (7, 11), (13, 9), (5, 3), (3, 13), (1, 7), (11, 15), (15, 1)],
}


def morton_pixel(px, py):
    p = 0
    for bit in range(3):
        p |= ((px >> bit) & 1) << (2 * bit)
        p |= ((py >> bit) & 1) << (2 * bit + 1)
    return p


# Pixel position of each Morton index
PIXEL_X = np.zeros(64, dtype=np.int64)
PIXEL_Y = np.zeros(64, dtype=np.int64)
for _py in range(8):
    for _px in range(8):
        PIXEL_X[morton_pixel(_px, _py)] = _px
        PIXEL_Y[morton_pixel(_px, _py)] = _py


def sample_offsets(samples):
    """Sample positions in 1/16 pixel from the tile corner, shape [64, samples]."""
    sx = np.array([p[0] for p in SAMPLE_POSITIONS[samples]], dtype=np.int64)
    sy = np.array([p[1] for p in SAMPLE_POSITIONS[samples]], dtype=np.int64)
    return 16 * PIXEL_X[:, None] + sx[None, :], 16 * PIXEL_Y[:, None] + sy[None, :]


def tile_index(tile_x, tile_y, log2_w, log2_h):
    n = min(log2_w, log2_h)
    index = 0
    for bit in range(n):
        index |= ((tile_x >> bit) & 1) << (2 * bit)
        index |= ((tile_y >> bit) & 1) << (2 * bit + 1)
    if log2_w > n:
        index |= (tile_x >> n) << (2 * n)
    elif log2_h > n:
        index |= (tile_y >> n) << (2 * n)
    return index


def bytes_per_sample(fmt):
    return 2 if fmt == FMT_D16 else 4


def raw_tile_bytes(fmt, samples):
    return 64 * samples * bytes_per_sample(fmt)


def has_stencil(fmt):
    return fmt != FMT_D16


# =============================================================================
# Depth conversion
# =============================================================================

def plane_zfix(plane_a, plane_b, plane_c, x, y):
    """Exact plane value clamped to [0, 2^32] (numpy int64 arrays)."""
    z = np.int64(plane_a) + np.int64(plane_b) * x + np.int64(plane_c) * y
    return np.clip(z, 0, ZFIX_ONE)


def zfix_to_format(v, fmt):
    v = np.asarray(v, dtype=np.int64)
    if fmt == FMT_D16:
        return ((v * 65535 + (1 << 31)) >> 32).astype(np.uint32)
    if fmt == FMT_D24S8:
        return ((v * ((1 << 24) - 1) + (1 << 31)) >> 32).astype(np.uint32)
    # v < 2^33 is exact in float64, and the cast to float32 rounds to nearest even
    return (v.astype(np.float64) / float(ZFIX_ONE)).astype(np.float32).view(np.uint32)


def float_bits_to_value(bits):
    with np.errstate(invalid="ignore"):
        return np.asarray(bits, dtype=np.uint32).view(np.float32).astype(np.float64)


def shader_depth_to_format(bits, fmt, vp_min_bits, vp_max_bits):
    """Shader depth bits (uint32 array) to the format value, with clamp and NaN rule.

    Returns (format value, clamped flag, nan flag) arrays.
    """
    bits = np.asarray(bits, dtype=np.uint32)
    value = float_bits_to_value(bits)
    vp_min = float(np.uint32(vp_min_bits).view(np.float32))
    vp_max = float(np.uint32(vp_max_bits).view(np.float32))
    is_nan = np.isnan(value)
    value = np.where(is_nan, vp_min, value)
    value = np.where(value == 0.0, 0.0, value)
    clamped = (~is_nan) & ((value < vp_min) | (value > vp_max))
    value = np.clip(value, vp_min, vp_max)
    if fmt == FMT_D32FS8:
        out = value.astype(np.float32).view(np.uint32)
        out = np.where(out == 0x80000000, 0, out).astype(np.uint32)
    else:
        scale = 65535.0 if fmt == FMT_D16 else float((1 << 24) - 1)
        # the product has at most 48 significant bits, so float64 holds it exactly
        out = np.floor(value * scale + 0.5).astype(np.uint32)
    return out, clamped, is_nan


# =============================================================================
# Compare and stencil
# =============================================================================

REVERSE_SWAP = {CMP["LESS"]: CMP["GREATER"], CMP["GREATER"]: CMP["LESS"],
                CMP["LEQUAL"]: CMP["GEQUAL"], CMP["GEQUAL"]: CMP["LEQUAL"]}


def effective_depth_func(func, reverse_z):
    return REVERSE_SWAP.get(func, func) if reverse_z else func


def compare(func, incoming, stored):
    incoming = np.asarray(incoming, dtype=np.int64)
    stored = np.asarray(stored, dtype=np.int64)
    table = [
        lambda a, b: np.zeros(np.broadcast(a, b).shape, dtype=bool),
        lambda a, b: a < b,
        lambda a, b: a == b,
        lambda a, b: a <= b,
        lambda a, b: a > b,
        lambda a, b: a != b,
        lambda a, b: a >= b,
        lambda a, b: np.ones(np.broadcast(a, b).shape, dtype=bool),
    ]
    return table[func](incoming, stored)


def stencil_op(op, stored, ref):
    s = np.asarray(stored, dtype=np.int64)
    if op == SOP["KEEP"]:
        r = s
    elif op == SOP["ZERO"]:
        r = np.zeros_like(s)
    elif op == SOP["REPLACE"]:
        r = np.full_like(s, ref)
    elif op == SOP["INCR_SAT"]:
        r = np.minimum(s + 1, 255)
    elif op == SOP["DECR_SAT"]:
        r = np.maximum(s - 1, 0)
    elif op == SOP["INVERT"]:
        r = ~s & 0xFF
    elif op == SOP["INCR_WRAP"]:
        r = (s + 1) & 0xFF
    else:
        r = (s - 1) & 0xFF
    return r


# =============================================================================
# HiZ codes
# =============================================================================

def hiz_map(d, fmt):
    d = int(d)
    if fmt == FMT_D16:
        return d, 0
    if fmt == FMT_D24S8:
        return (d >> 8) & 0xFFFF, d & 0xFF
    return (d >> 14) & 0xFFFF, d & 0x3FFF


def hiz_floor(d, fmt):
    code, _ = hiz_map(d, fmt)
    return min(code, 0xFFFE)


def hiz_ceil(d, fmt):
    code, low = hiz_map(d, fmt)
    return min(code + (1 if low else 0), 0xFFFF)


def float_to_bits(value):
    return int(np.float32(value).view(np.uint32))


def bits_to_float(bits):
    return float(np.uint32(bits).view(np.float32))


# =============================================================================
# Worked examples of the specification
# =============================================================================

def self_check():
    """Conversions and the tile index against the examples the specification gives."""
    examples = [(0, 0x0000, 0x000000, 0x00000000), (1, 0x0000, 0x000000, 0x2F800000),
                (1 << 31, 0x8000, 0x800000, 0x3F000000), ((1 << 32) - 1, 0xFFFF, 0xFFFFFF, 0x3F800000),
                (1 << 32, 0xFFFF, 0xFFFFFF, 0x3F800000)]
    problems = []
    for v, d16, d24, d32 in examples:
        seen = [int(zfix_to_format(np.array([v]), fmt)[0]) for fmt in (FMT_D16, FMT_D24S8, FMT_D32FS8)]
        if seen != [d16, d24, d32]:
            problems.append("conversion of %d gives %s" % (v, [hex(x) for x in seen]))
    if tile_index(9, 5, 4, 3) != 99:
        problems.append("tile index of (9, 5) in a 16x8 surface is %d" % tile_index(9, 5, 4, 3))
    return problems
