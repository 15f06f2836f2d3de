#!/usr/bin/env python3
# =============================================================================
# wz_codec_model.py : Codec reference model, vectors and result check
# =============================================================================
"""Reference encoder and decoder of the compressed tile formats.

  wz_codec_model.py gen VECTORS SEED [MSAA_MAX]  write the testbench vectors
  wz_codec_model.py check VECTORS RESULTS  check the encoder results
"""

import random
import struct
import sys

# =============================================================================
# Format constants
# =============================================================================

D16, D24S8, D32FS8 = 0, 1, 2
CLEARED, C41, C21, RAW = 0, 1, 2, 3

SAMPLE_POS = {
    1: [(8, 8)],
    2: [(12, 12), (4, 4)],
    4: [(6, 2), (14, 6), (2, 10), (10, 14)],
    8: [(9, 5), (7, 11), (13, 9), (5, 3), (3, 13), (1, 7), (11, 15), (15, 1)],
}

MAX_VALUE = {D16: 0xFFFF, D24S8: 0xFFFFFF, D32FS8: 0x3F800000}

# Per depth class: 4:1 residual bits, 2:1 residual bits, base bits, slope bits, stencil bits
CLASS = {
    D16: dict(r41=3, r21=5, base=26, slope=18, stencil=0),
    D24S8: dict(r41=6, r21=11, base=41, slope=33, stencil=8),
    D32FS8: dict(r41=6, r21=11, base=41, slope=33, stencil=8),
}

FIELD_BITS = 192
CHUNK_BITS = 64
BEAT_BITS = 256

# Plane points: reference pixel, x partner, y partner, slope shift
PLANE_WIDE = ((2, 2), (6, 2), (2, 6), 0)
PLANE_TL = ((0, 0), (2, 0), (0, 2), 1)
PLANE_TR = ((7, 0), (5, 0), (7, 2), 1)
PLANE_BL = ((0, 7), (2, 7), (0, 5), 1)
PLANE_BR = ((7, 7), (5, 7), (7, 5), 1)


def morton(px, py):
    p = 0
    for bit in range(3):
        p |= ((px >> bit) & 1) << (2 * bit)
        p |= ((py >> bit) & 1) << (2 * bit + 1)
    return p


def unmorton(p):
    px = py = 0
    for bit in range(3):
        px |= ((p >> (2 * bit)) & 1) << bit
        py |= ((p >> (2 * bit + 1)) & 1) << bit
    return px, py


def samples_per_beat(fmt):
    return 16 if fmt == D16 else 8


def depth_beats(fmt, samples):
    return 64 * samples // samples_per_beat(fmt)


def stencil_beats(fmt, samples):
    return 2 * samples if fmt == D32FS8 else 0


def block_beats(fmt, samples, state):
    if state == C41:
        return depth_beats(fmt, samples) // 4
    if state == C21:
        return depth_beats(fmt, samples) // 2
    if state == RAW:
        return depth_beats(fmt, samples) + stencil_beats(fmt, samples)
    return 0


def position(p, s, samples):
    px, py = unmorton(p)
    sx, sy = SAMPLE_POS[samples][s]
    return 16 * px + sx, 16 * py + sy


def to_signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def fits_signed(value, bits):
    return -(1 << (bits - 1)) <= value < (1 << (bits - 1))


# =============================================================================
# Tile as sample lists
# =============================================================================


class Tile:
    """Depth values and stencil bytes of one tile, in sample order."""

    def __init__(self, fmt, samples, depth, stencil):
        self.fmt = fmt
        self.samples = samples
        self.depth = depth
        self.stencil = stencil

    def raw_beats(self):
        per_beat = samples_per_beat(self.fmt)
        beats = []
        for b in range(depth_beats(self.fmt, self.samples)):
            word = 0
            for j in range(per_beat):
                n = b * per_beat + j
                if self.fmt == D16:
                    word |= self.depth[n] << (16 * j)
                elif self.fmt == D24S8:
                    word |= ((self.depth[n] << 8) | self.stencil[n]) << (32 * j)
                else:
                    word |= self.depth[n] << (32 * j)
            beats.append(word)
        for b in range(stencil_beats(self.fmt, self.samples)):
            word = 0
            for j in range(32):
                word |= self.stencil[b * 32 + j] << (8 * j)
            beats.append(word)
        return beats


def tile_from_raw(fmt, samples, beats):
    per_beat = samples_per_beat(fmt)
    count = 64 * samples
    depth = []
    stencil = [0] * count
    for b in range(depth_beats(fmt, samples)):
        for j in range(per_beat):
            if fmt == D16:
                depth.append((beats[b] >> (16 * j)) & 0xFFFF)
            else:
                word = (beats[b] >> (32 * j)) & 0xFFFFFFFF
                if fmt == D24S8:
                    depth.append(word >> 8)
                    stencil[len(depth) - 1] = word & 0xFF
                else:
                    depth.append(word)
    if fmt == D32FS8:
        base = depth_beats(fmt, samples)
        for b in range(stencil_beats(fmt, samples)):
            for j in range(32):
                stencil[b * 32 + j] = (beats[base + b] >> (8 * j)) & 0xFF
    return Tile(fmt, samples, depth, stencil)


# =============================================================================
# Encoder
# =============================================================================


def fit_plane(tile, points):
    ref, xpart, ypart, shift = points
    samples = tile.samples
    d_ref = tile.depth[morton(*ref) * samples]
    d_x = tile.depth[morton(*xpart) * samples]
    d_y = tile.depth[morton(*ypart) * samples]
    # The partner farther right or lower is the minuend
    gx = (d_x - d_ref) if xpart[0] > ref[0] else (d_ref - d_x)
    gy = (d_y - d_ref) if ypart[1] > ref[1] else (d_ref - d_y)
    gx <<= shift
    gy <<= shift
    sx, sy = SAMPLE_POS[samples][0]
    base = 64 * d_ref + 32 - gx * (16 * ref[0] + sx) - gy * (16 * ref[1] + sy)
    return base, gx, gy


def plane_usable(fmt, plane):
    cls = CLASS[fmt]
    base, gx, gy = plane
    return fits_signed(base, cls["base"]) and fits_signed(gx, cls["slope"]) and fits_signed(gy, cls["slope"])


def predict(plane, x, y):
    base, gx, gy = plane
    return (base + gx * x + gy * y) >> 6


def residuals(tile, plane):
    out = []
    for n, d in enumerate(tile.depth):
        x, y = position(n // tile.samples, n % tile.samples, tile.samples)
        out.append(d - predict(plane, x, y))
    return out


def encode(tile, compress_en=True):
    """Returns (state, beats) as the encoder must choose them."""
    cls = CLASS[tile.fmt]
    uniform = tile.fmt == D16 or all(s == tile.stencil[0] for s in tile.stencil)
    if not compress_en or not uniform:
        return RAW, tile.raw_beats()
    limit41 = (1 << (cls["r41"] - 1)) - 1
    limit21 = (1 << (cls["r21"] - 1)) - 1
    wide = fit_plane(tile, PLANE_WIDE)
    if plane_usable(tile.fmt, wide) and all(abs(r) <= limit41 for r in residuals(tile, wide)):
        return C41, pack(tile, C41, 1, [wide], residuals(tile, wide), None)
    for pair in ((PLANE_TL, PLANE_BR), (PLANE_TR, PLANE_BL)):
        planes = [fit_plane(tile, points) for points in pair]
        if not all(plane_usable(tile.fmt, plane) for plane in planes):
            continue
        res0 = residuals(tile, planes[0])
        res1 = residuals(tile, planes[1])
        if all(abs(a) <= limit21 or abs(b) <= limit21 for a, b in zip(res0, res1)):
            select = [0 if abs(a) <= limit21 else 1 for a in res0]
            res = [a if sel == 0 else b for a, b, sel in zip(res0, res1, select)]
            return C21, pack(tile, C21, 2, planes, res, select)
    return RAW, tile.raw_beats()


def header_fields(fmt, code, stencil, planes):
    cls = CLASS[fmt]
    fields = [(code, 2)]
    if cls["stencil"]:
        fields.append((stencil, cls["stencil"]))
    for base, gx, gy in planes:
        fields += [(base, cls["base"]), (gx, cls["slope"]), (gy, cls["slope"])]
    return fields


def header_capacity(fmt, state):
    """Header bits that the format defines (the rest of the header region is zero)."""
    cls = CLASS[fmt]
    planes = 1 if state == C41 else 2
    return 2 + cls["stencil"] + planes * (cls["base"] + 2 * cls["slope"])


def pack_bits(fields):
    value = 0
    pos = 0
    for field, width in fields:
        value |= (field & ((1 << width) - 1)) << pos
        pos += width
    return value, pos


def field_layout(fmt, state):
    """Samples per block beat and bits per sample field."""
    cls = CLASS[fmt]
    if state == C41:
        return 4 * samples_per_beat(fmt), cls["r41"]
    return 2 * samples_per_beat(fmt), cls["r21"] + 1


def pack(tile, state, code, planes, res, select):
    header, _ = pack_bits(header_fields(tile.fmt, code, tile.stencil[0], planes))
    per_beat, width = field_layout(tile.fmt, state)
    beats = []
    for c in range(block_beats(tile.fmt, tile.samples, state)):
        word = 0
        for j in range(per_beat):
            n = c * per_beat + j
            if state == C41:
                field = res[n] & ((1 << width) - 1)
            else:
                field = ((res[n] & ((1 << (width - 1)) - 1)) << 1) | select[n]
            word |= field << (width * j)
        word |= ((header >> (CHUNK_BITS * c)) & ((1 << CHUNK_BITS) - 1)) << FIELD_BITS
        beats.append(word)
    return beats


# =============================================================================
# Decoder with block checker
# =============================================================================


def decode(fmt, samples, state, beats):
    """Returns (reject, raw beats or None)."""
    if state == RAW:
        if len(beats) != block_beats(fmt, samples, RAW):
            return True, None
        return False, list(beats)
    if state not in (C41, C21) or len(beats) != block_beats(fmt, samples, state):
        return True, None
    cls = CLASS[fmt]
    header = 0
    for c, word in enumerate(beats):
        header |= (word >> FIELD_BITS) << (CHUNK_BITS * c)
    pos = 0
    code = header & 3
    pos = 2
    stencil = 0
    if cls["stencil"]:
        stencil = (header >> pos) & 0xFF
        pos += 8
    nplanes = 1 if state == C41 else 2
    planes = []
    for _ in range(nplanes):
        base = to_signed(header >> pos, cls["base"])
        pos += cls["base"]
        gx = to_signed(header >> pos, cls["slope"])
        pos += cls["slope"]
        gy = to_signed(header >> pos, cls["slope"])
        pos += cls["slope"]
        planes.append((base, gx, gy))
    reject = False
    if state == C41 and code != 1:
        reject = True
    if state == C21 and code not in (1, 2):
        reject = True
    if header >> pos:
        reject = True
    if state == C21 and code == 1 and (planes[1] != (0, 0, 0)):
        reject = True
    per_beat, width = field_layout(fmt, state)
    rbits = width if state == C41 else width - 1
    depth = []
    for n in range(64 * samples):
        word = beats[n // per_beat]
        field = (word >> (width * (n % per_beat))) & ((1 << width) - 1)
        if state == C41:
            select, code_r = 0, field
        else:
            select, code_r = field & 1, field >> 1
        if code_r == 1 << (rbits - 1):
            reject = True
        if state == C21 and code == 1 and select:
            reject = True
        x, y = position(n // samples, n % samples, samples)
        value = predict(planes[select], x, y) + to_signed(code_r, rbits)
        if value < 0 or value > MAX_VALUE[fmt]:
            reject = True
        depth.append(value & 0xFFFFFFFF)
    if reject:
        return True, None
    tile = Tile(fmt, samples, depth, [stencil] * (64 * samples))
    return False, tile.raw_beats()


# =============================================================================
# HiZ range codes of a tile
# =============================================================================


def range_codes(tile):
    def code_low(d):
        if tile.fmt == D16:
            return d & 0xFFFF, 0
        if tile.fmt == D24S8:
            return (d >> 8) & 0xFFFF, d & 0xFF
        return (d >> 14) & 0xFFFF, d & 0x3FFF

    code, _ = code_low(min(tile.depth))
    low_code = min(code, 0xFFFE)
    code, low = code_low(max(tile.depth))
    high_code = min(code + (1 if low else 0), 0xFFFF)
    return low_code, high_code


# =============================================================================
# Tile generators
# =============================================================================


def convert(fmt, v):
    if fmt == D16:
        return (v * 65535 + (1 << 31)) >> 32
    if fmt == D24S8:
        return (v * ((1 << 24) - 1) + (1 << 31)) >> 32
    return struct.unpack("<I", struct.pack("<f", v / 2.0 ** 32))[0]


def zfix(a, b, c, x, y):
    return min(max(a + b * x + c * y, 0), 1 << 32)


def random_plane(rng, steep=False):
    span = 1 << (26 if steep else 23)
    b = rng.randrange(-span, span)
    c = rng.randrange(-span, span)
    a = rng.randrange(1 << 30, 3 << 30)
    return a, b, c


def planar_tile(rng, fmt, samples, planes, edge=None, stencil=None):
    """Depths of one or two planes, split by edge (ex, ey, e0) > 0 for the second."""
    count = 64 * samples
    depth = []
    for n in range(count):
        x, y = position(n // samples, n % samples, samples)
        which = 0
        if edge is not None and edge[0] * x + edge[1] * y + edge[2] > 0:
            which = 1
        depth.append(convert(fmt, zfix(*planes[which], x, y)))
    st = rng.randrange(256) if stencil is None else stencil
    return Tile(fmt, samples, depth, [st] * count)


def random_edge(rng):
    while True:
        ex = rng.randrange(-64, 65)
        ey = rng.randrange(-64, 65)
        if ex or ey:
            break
    cx = rng.randrange(16, 112)
    cy = rng.randrange(16, 112)
    return ex, ey, -(ex * cx + ey * cy)


def random_tile(rng, fmt, samples):
    count = 64 * samples
    depth = [rng.randrange(MAX_VALUE[fmt] + 1) for _ in range(count)]
    return Tile(fmt, samples, depth, [rng.randrange(256) for _ in range(count)])


def flat_tile(fmt, samples, value, stencil):
    count = 64 * samples
    return Tile(fmt, samples, [value] * count, [stencil] * count)


# Sample (pixel 3, 5, sample 0) is not a plane point, so its residual is free
LIMIT_PIXEL = morton(3, 5)


def limit_tiles(fmt, samples):
    """Flat tiles with one residual at each limit and one past it."""
    cls = CLASS[fmt]
    limit41 = (1 << (cls["r41"] - 1)) - 1
    limit21 = (1 << (cls["r21"] - 1)) - 1
    middle = 0x8000 if fmt == D16 else 0x400000 if fmt == D24S8 else 0x3E000000
    cases = []
    for offset, expect in ((limit41, C41), (-limit41, C41), (limit41 + 1, C21), (-limit41 - 1, C21),
                           (limit21, C21), (-limit21, C21), (limit21 + 1, RAW), (-limit21 - 1, RAW)):
        tile = flat_tile(fmt, samples, middle, 0x5A)
        tile.depth[LIMIT_PIXEL * samples] = middle + offset
        cases.append((tile, expect, f"limit{offset:+d}"))
    return cases


# =============================================================================
# Malformed blocks
# =============================================================================


def malformed(rng, fmt, samples, state, beats):
    """Variants of a valid block that the checker must reject, with a name."""
    cls = CLASS[fmt]
    per_beat, width = field_layout(fmt, state)
    rbits = width if state == C41 else width - 1
    out = []

    # Reserved header codes
    for code in (0, 3) if state == C21 else (0, 2, 3):
        copy = with_header_bit_from(beats, 0, code & 1)
        out.append(("code%d" % code, with_header_bit_from(copy, 1, code >> 1)))
    # A reserved header bit
    capacity = header_capacity(fmt, state)
    region = CHUNK_BITS * len(beats)
    if capacity < region:
        out.append(("header_rsvd", with_header_bit_from(beats, rng.randrange(capacity, region), 1)))
    # Reserved residual code
    n = rng.randrange(64 * samples)
    reserved = 1 << (rbits - 1)
    field = reserved if state == C41 else (reserved << 1) | 0
    copy = list(beats)
    c, j = divmod(n, per_beat)
    mask = ((1 << width) - 1) << (width * j)
    copy[c] = (copy[c] & ~mask) | (field << (width * j))
    out.append(("residual_rsvd", copy))
    # Selector of an absent plane: a two-plane block relabelled as one plane
    if state == C21:
        copy = with_header_bit_from(beats, 0, 1)
        copy = with_header_bit_from(copy, 1, 0)
        # Clear plane 1 so that only the selectors are wrong
        start = 2 + cls["stencil"] + cls["base"] + 2 * cls["slope"]
        for bit in range(start, start + cls["base"] + 2 * cls["slope"]):
            copy = with_header_bit_from(copy, bit, 0)
        copy = with_field_from(copy, fmt, state, n, 1)
        out.append(("selector_range", copy))
    # Reconstructed value outside the format: the largest base
    base_pos = 2 + cls["stencil"]
    copy = list(beats)
    for bit in range(base_pos, base_pos + cls["base"] - 1):
        copy = with_header_bit_from(copy, bit, 1)
    copy = with_header_bit_from(copy, base_pos + cls["base"] - 1, 0)
    out.append(("value_high", copy))
    # Lengths that disagree with the state
    if len(beats) > 1:
        out.append(("short", beats[:-1]))
    out.append(("long", beats + [beats[-1]]))
    return out


def with_header_bit_from(beats, bit, value):
    copy = list(beats)
    c, pos = divmod(bit, CHUNK_BITS)
    mask = 1 << (FIELD_BITS + pos)
    copy[c] = (copy[c] & ~mask) | (mask if value else 0)
    return copy


def with_field_from(beats, fmt, state, n, select):
    per_beat, width = field_layout(fmt, state)
    copy = list(beats)
    c, j = divmod(n, per_beat)
    mask = 1 << (width * j)
    copy[c] = (copy[c] & ~mask) | (mask if select else 0)
    return copy


# =============================================================================
# Vector file
# =============================================================================


def gen(path, seed, msaa_max=8):
    rng = random.Random(seed)
    sample_counts = [s for s in (1, 2, 4, 8) if s <= msaa_max]
    lines = []
    encoder_cases = []

    def add_encoder(tile, name, compress_en=True, expect=None):
        state, _ = encode(tile, compress_en)
        if expect is not None and state != expect:
            raise SystemExit(f"generator: {name} encodes as state {state}, intended {expect}")
        encoder_cases.append((tile, compress_en, name))

    for fmt in (D16, D24S8, D32FS8):
        for samples in sample_counts:
            tag = f"f{fmt}s{samples}"
            for i in range(3):
                add_encoder(planar_tile(rng, fmt, samples, [random_plane(rng)]), f"planar1_{tag}_{i}")
            for i in range(4):
                planes = [random_plane(rng), random_plane(rng)]
                add_encoder(planar_tile(rng, fmt, samples, planes, random_edge(rng)), f"planar2_{tag}_{i}")
            # Cleared background beside a triangle
            flat = (rng.randrange(1 << 31, 1 << 32), 0, 0)
            add_encoder(planar_tile(rng, fmt, samples, [flat, random_plane(rng)], random_edge(rng)),
                        f"planar2_clear_{tag}")
            # Fast-cleared tile covered beyond its anti-diagonal and then evicted: the clear value
            # and the triangle's plane are pair A, so the tile must be written 2:1
            cover = None
            for _ in range(50):
                cand = planar_tile(rng, fmt, samples, [flat, random_plane(rng)], (1, 1, -128))
                if encode(cand)[0] == C21:
                    cover = cand
                    break
            if cover is None:
                raise SystemExit(f"generator: no partly covered cleared tile of {tag} compresses")
            add_encoder(cover, f"clear_cover_{tag}", expect=C21)
            add_encoder(random_tile(rng, fmt, samples), f"random_{tag}", expect=RAW)
            if fmt == D32FS8 and samples == 1:
                # Float bits above 1.0 at the three points of plane BR give it slopes that fit and a
                # base that does not, so pair A, which would hold every sample, must be refused
                tile = flat_tile(fmt, samples, 0x10000000, 7)
                tile.depth[morton(7, 7)] = 0x83215600
                tile.depth[morton(5, 7)] = 0xFFB00000
                tile.depth[morton(7, 5)] = 0xFFB00000
                add_encoder(tile, f"base_limit_{tag}", expect=RAW)
            add_encoder(planar_tile(rng, fmt, samples, [random_plane(rng)]), f"disabled_{tag}",
                        compress_en=False, expect=RAW)
            if fmt != D16:
                tile = planar_tile(rng, fmt, samples, [random_plane(rng)])
                tile.stencil[rng.randrange(1, 64 * samples)] ^= 1
                add_encoder(tile, f"stencil_mixed_{tag}", expect=RAW)
            for tile, expect, name in limit_tiles(fmt, samples):
                add_encoder(tile, f"{name}_{tag}", expect=expect)

    for tile, compress_en, name in encoder_cases:
        beats = tile.raw_beats()
        lines.append(f"E {name} {tile.fmt} {tile.samples.bit_length() - 1} {int(compress_en)} {len(beats)}")
        lines += [f"{b:064x}" for b in beats]

    # Decoder: valid blocks of every state, then malformed ones
    decoder_cases = []
    for fmt in (D16, D24S8, D32FS8):
        for samples in sample_counts:
            tag = f"f{fmt}s{samples}"
            one = planar_tile(rng, fmt, samples, [random_plane(rng)])
            two = None
            for _ in range(50):
                cand = planar_tile(rng, fmt, samples, [random_plane(rng), random_plane(rng)], random_edge(rng))
                if encode(cand)[0] == C21:
                    two = cand
                    break
            if two is None:
                raise SystemExit(f"generator: no two-plane tile of {tag} compresses")
            for tile, name in ((one, "c41"), (two, "c21"), (random_tile(rng, fmt, samples), "raw")):
                state, beats = encode(tile)
                decoder_cases.append((f"dec_{name}_{tag}", fmt, samples, state, beats))
                if state in (C41, C21):
                    for bad, blk in malformed(rng, fmt, samples, state, beats):
                        decoder_cases.append((f"bad_{bad}_{name}_{tag}", fmt, samples, state, blk))
            # A block whose state says cleared, and a raw tile of the wrong length
            decoder_cases.append((f"bad_cleared_{tag}", fmt, samples, CLEARED, encode(one)[1]))
            raw = random_tile(rng, fmt, samples).raw_beats()
            decoder_cases.append((f"bad_rawshort_{tag}", fmt, samples, RAW, raw[:-1]))

    # A well-formed block above the build's sample ceiling does not fit its buffer
    if msaa_max < 8:
        over = planar_tile(rng, D24S8, 2 * msaa_max, [random_plane(rng)])
        state, beats = encode(over)
        decoder_cases.append((f"bad_samples_{state}", D24S8, 2 * msaa_max, state, beats))

    for name, fmt, samples, state, beats in decoder_cases:
        reject, out = decode(fmt, samples, state, beats)
        if name.startswith("bad_samples"):
            reject, out = True, None
        out_beats = depth_beats(fmt, samples) + stencil_beats(fmt, samples)
        lines.append(f"D {name} {fmt} {samples.bit_length() - 1} {state} {len(beats)} {int(reject)} {out_beats}")
        lines += [f"{b:064x}" for b in beats]
        lines += [f"{b:064x}" for b in (out if out else [0] * out_beats)]
    lines.append("X")
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    print(f"{len(encoder_cases)} encoder tiles, {len(decoder_cases)} decoder blocks")


def check(vectors, results):
    with open(vectors) as handle:
        vec = handle.read().split()
    tiles = {}
    pos = 0
    while vec[pos] != "X":
        if vec[pos] == "E":
            name, fmt, slog2, comp, count = vec[pos + 1], *map(int, vec[pos + 2:pos + 6])
            beats = [int(w, 16) for w in vec[pos + 6:pos + 6 + count]]
            tiles[name] = (tile_from_raw(fmt, 1 << slog2, beats), bool(comp))
            pos += 6 + count
        else:
            count_in, count_out = int(vec[pos + 5]), int(vec[pos + 7])
            pos += 8 + count_in + count_out
    with open(results) as handle:
        res = handle.read().split()
    passed = failed = 0
    raw_bytes = {}
    packed_bytes = {}
    seen = set()
    pos = 0
    while pos < len(res):
        assert res[pos] == "E", f"results: unexpected token {res[pos]}"
        name, state, count, low, high, error = res[pos + 1], *map(int, res[pos + 2:pos + 4]), \
            int(res[pos + 4], 16), int(res[pos + 5], 16), int(res[pos + 6])
        beats = [int(w, 16) for w in res[pos + 7:pos + 7 + count]]
        pos += 7 + count
        repeat = name in seen
        seen.add(name)
        tile, comp = tiles[name]
        exp_state, exp_beats = encode(tile, comp)
        problems = []
        if state != exp_state:
            problems.append(f"state {state}, expected {exp_state}")
        elif beats != exp_beats:
            first = next(i for i, (a, b) in enumerate(zip(beats + [None] * len(exp_beats), exp_beats)) if a != b)
            problems.append(f"beat {first} differs")
        if (low, high) != range_codes(tile):
            problems.append(f"range {low:04x}-{high:04x}, expected {range_codes(tile)}")
        if error:
            problems.append("buffer error reported")
        reject, out = decode(tile.fmt, tile.samples, state, beats)
        if reject or out != tile.raw_beats():
            problems.append("block does not decode to the tile")
        if problems:
            failed += 1
            print(f"FAIL {name}: " + ", ".join(problems))
        else:
            passed += 1
        if name.startswith("planar") and not repeat:
            key = name.split("_")[0] if "clear" not in name else "planar2_clear"
            raw = 32 * len(tile.raw_beats())
            raw_bytes[key] = raw_bytes.get(key, 0) + raw
            packed_bytes[key] = packed_bytes.get(key, 0) + 32 * count
    missing = set(tiles) - seen
    for name in sorted(missing):
        failed += 1
        print(f"FAIL {name}: no result")
    for key in sorted(raw_bytes):
        print(f"ratio {key}: {packed_bytes[key]} of {raw_bytes[key]} bytes, "
              f"{100.0 * packed_bytes[key] / raw_bytes[key]:.1f}%")
    total_raw = sum(raw_bytes.values())
    total_packed = sum(packed_bytes.values())
    print(f"ratio planar: {total_packed} of {total_raw} bytes, {100.0 * total_packed / total_raw:.1f}%")
    print(f"{passed} passed, {failed} failed")
    return failed == 0


def main():
    if len(sys.argv) in (4, 5) and sys.argv[1] == "gen":
        gen(sys.argv[2], int(sys.argv[3]), int(sys.argv[4]) if len(sys.argv) == 5 else 8)
    elif len(sys.argv) == 4 and sys.argv[1] == "check":
        sys.exit(0 if check(sys.argv[2], sys.argv[3]) else 1)
    else:
        sys.exit(__doc__)


if __name__ == "__main__":
    main()
