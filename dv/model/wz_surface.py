# =============================================================================
# wz_surface.py : Surface decoder for memory dumps
# =============================================================================

import numpy as np

import wz_formats as fm

STATE_NAMES = {fm.TSTATE_CLEARED: "cleared", fm.TSTATE_C41: "4:1", fm.TSTATE_C21: "2:1", fm.TSTATE_RAW: "raw"}


class Dump:
    """Memory dump of the testbench: one 32-byte beat per line, beat address then data."""

    def __init__(self, path):
        self.beats = {}
        with open(path) as handle:
            for line in handle:
                words = line.split()
                if len(words) != 2:
                    continue
                self.beats[int(words[0], 16)] = int(words[1], 16).to_bytes(32, "little")

    def read(self, addr, length):
        out = bytearray()
        while length:
            beat = self.beats.get(addr >> 5)
            if beat is None:
                return None
            take = min(length, 32 - (addr & 31))
            out += beat[addr & 31:(addr & 31) + take]
            addr += take
            length -= take
        return bytes(out)


# =============================================================================
# Compressed blocks
# =============================================================================

FIELD_BITS = {fm.FMT_D16: (3, 6), fm.FMT_D24S8: (6, 12), fm.FMT_D32FS8: (6, 12)}
SAMPLES_PER_BEAT = {fm.FMT_D16: (64, 32), fm.FMT_D24S8: (32, 16), fm.FMT_D32FS8: (32, 16)}
VALUE_MAX = {fm.FMT_D16: 0xFFFF, fm.FMT_D24S8: 0xFFFFFF, fm.FMT_D32FS8: fm.FLOAT_ONE_BITS}

# Header fields as (low bit, width) for D16 and for the 32-bit formats
HEADER_D16 = {"code": (0, 2), "base0": (2, 26), "gx0": (28, 18), "gy0": (46, 18),
              "base1": (64, 26), "gx1": (90, 18), "gy1": (108, 18)}
HEADER_32 = {"code": (0, 2), "stencil": (2, 8), "base0": (10, 41), "gx0": (51, 33), "gy0": (84, 33),
             "base1": (117, 41), "gx1": (158, 33), "gy1": (191, 33)}
SIGNED_FIELDS = ("base0", "gx0", "gy0", "base1", "gx1", "gy1")


def signed(value, width):
    return value - (1 << width) if value >> (width - 1) else value


def block_beats(fmt, samples, state):
    raw = (4 if fmt == fm.FMT_D16 else 8) * samples
    return raw // 4 if state == fm.TSTATE_C41 else raw // 2


def decode_block(data, fmt, samples, state):
    """Depth values [64, samples] and the stencil of a 4:1 or 2:1 block, or a reason to reject it."""
    c21 = state == fm.TSTATE_C21
    beats = [int.from_bytes(data[32 * b:32 * b + 32], "little") for b in range(len(data) // 32)]
    header = 0
    for index, beat in enumerate(beats):
        header |= (beat >> 192) << (64 * index)
    layout = HEADER_D16 if fmt == fm.FMT_D16 else HEADER_32
    fields = {}
    used = 0
    for name, (low, width) in layout.items():
        if name in ("base1", "gx1", "gy1") and not c21:
            continue
        value = (header >> low) & ((1 << width) - 1)
        fields[name] = signed(value, width) if name in SIGNED_FIELDS else value
        used |= ((1 << width) - 1) << low
    code = fields["code"]
    if code in (0, 3) or (code == 2 and not c21):
        return None, None, "header code %d" % code
    if header & ~used:
        return None, None, "header bits set outside the fields"
    if c21 and code == 1 and (fields["base1"] or fields["gx1"] or fields["gy1"]):
        return None, None, "second plane set in a one-plane block"

    field_bits = FIELD_BITS[fmt][int(c21)]
    per_beat = SAMPLES_PER_BEAT[fmt][int(c21)]
    residual_bits = field_bits - 1 if c21 else field_bits
    off_x, off_y = fm.sample_offsets(samples)
    values = np.zeros((64, samples), dtype=np.int64)
    for pixel in range(64):
        for sample in range(samples):
            n = pixel * samples + sample
            raw = (beats[n // per_beat] >> (field_bits * (n % per_beat))) & ((1 << field_bits) - 1)
            plane = raw & 1 if c21 else 0
            residual = signed(raw >> 1 if c21 else raw, residual_bits)
            if residual == -(1 << (residual_bits - 1)):
                return None, None, "reserved residual at pixel %d sample %d" % (pixel, sample)
            if plane and code == 1:
                return None, None, "plane 1 selected in a one-plane block"
            x = int(off_x[pixel, sample])
            y = int(off_y[pixel, sample])
            # floor division toward minus infinity, as Python's // does
            value = (fields["base%d" % plane] + fields["gx%d" % plane] * x + fields["gy%d" % plane] * y) // 64
            values[pixel, sample] = value + residual
    if values.min() < 0 or values.max() > VALUE_MAX[fmt]:
        return None, None, "decoded value outside the format"
    return values.astype(np.uint32), fields.get("stencil", 0), None


def decode_region(dump, surface, clear_depth, clear_stencil):
    """Depth, stencil and tile states of a surface; unreadable tiles are listed in problems."""
    samples = surface.samples
    shape = (surface.tiles_h, surface.tiles_w, 64, samples)
    depth = np.zeros(shape, dtype=np.uint32)
    stencil = np.zeros(shape, dtype=np.uint8)
    states = np.full(shape[:2], -1, dtype=np.int64)
    problems = []
    tile_bytes = fm.raw_tile_bytes(surface.format, samples)
    for ty in range(surface.tiles_h):
        for tx in range(surface.tiles_w):
            index = fm.tile_index(tx, ty, surface.log2_w, surface.log2_h)
            state_byte = dump.read(surface.tstate_base + index // 4, 1)
            if state_byte is None:
                problems.append((tx, ty, "tile state not in memory"))
                continue
            state = (state_byte[0] >> (2 * (index % 4))) & 3
            states[ty, tx] = state
            if state == fm.TSTATE_CLEARED:
                depth[ty, tx] = clear_depth
                stencil[ty, tx] = clear_stencil
                continue
            if state in (fm.TSTATE_C41, fm.TSTATE_C21):
                size = 32 * block_beats(surface.format, samples, state)
                data = dump.read(surface.depth_base + index * tile_bytes, size)
                if data is None:
                    problems.append((tx, ty, "compressed block not in memory"))
                    continue
                values, block_stencil, reason = decode_block(data, surface.format, samples, state)
                if reason:
                    problems.append((tx, ty, "%s block rejected: %s" % (STATE_NAMES[state], reason)))
                    continue
                depth[ty, tx] = values
                stencil[ty, tx] = block_stencil if fm.has_stencil(surface.format) else clear_stencil
                continue
            data = dump.read(surface.depth_base + index * tile_bytes, tile_bytes)
            if data is None:
                problems.append((tx, ty, "raw tile data not in memory"))
                continue
            if surface.format == fm.FMT_D16:
                words = np.frombuffer(data, dtype="<u2").astype(np.uint32).reshape(64, samples)
                depth[ty, tx] = words
                stencil[ty, tx] = clear_stencil
            elif surface.format == fm.FMT_D24S8:
                words = np.frombuffer(data, dtype="<u4").reshape(64, samples)
                depth[ty, tx] = words >> 8
                stencil[ty, tx] = (words & 0xFF).astype(np.uint8)
            else:
                depth[ty, tx] = np.frombuffer(data, dtype="<u4").reshape(64, samples)
                plane = dump.read(surface.stencil_base + index * 64 * samples, 64 * samples)
                if plane is None:
                    problems.append((tx, ty, "stencil plane not in memory"))
                    continue
                stencil[ty, tx] = np.frombuffer(plane, dtype=np.uint8).reshape(64, samples)
    return depth, stencil, states, problems


def compare_region(label, expected_depth, expected_stencil, depth, stencil, states, problems, surface, limit=20):
    """Sample-by-sample comparison; returns report lines (empty when equal)."""
    lines = []
    bad_tiles = set()
    for tx, ty, text in problems:
        lines.append("%s tile (%d, %d): %s" % (label, tx, ty, text))
        bad_tiles.add((tx, ty))
    check_stencil = fm.has_stencil(surface.format)
    mismatch = expected_depth != depth
    if check_stencil:
        mismatch |= expected_stencil != stencil
    for tx, ty in bad_tiles:
        mismatch[ty, tx] = False
    total = int(mismatch.sum())
    for ty, tx, pixel, sample in np.argwhere(mismatch)[:limit]:
        px = tx * 8 + int(fm.PIXEL_X[pixel])
        py = ty * 8 + int(fm.PIXEL_Y[pixel])
        lines.append("%s tile (%d, %d) state %s pixel (%d, %d) sample %d: expected depth %08x stencil %02x,"
                     " seen depth %08x stencil %02x" % (
                         label, tx, ty, STATE_NAMES.get(int(states[ty, tx]), "?"), px, py, sample,
                         expected_depth[ty, tx, pixel, sample], expected_stencil[ty, tx, pixel, sample],
                         depth[ty, tx, pixel, sample], stencil[ty, tx, pixel, sample]))
    if total > limit:
        lines.append("%s: %d mismatching samples in all" % (label, total))
    return lines


def block_self_check():
    """A hand-packed 2:1 D24S8 block at 4x decodes to its planes plus residuals."""
    rng = np.random.default_rng(5)
    samples = 4
    fields = {"code": 2, "stencil": 0x5A, "base0": 64 * 0x400000 + 32, "gx0": 640, "gy0": -320,
              "base1": 64 * 0x200000, "gx1": -128, "gy1": 900}
    header = 0
    for name, (low, width) in HEADER_32.items():
        header |= (fields[name] & ((1 << width) - 1)) << low
    off_x, off_y = fm.sample_offsets(samples)
    planes = rng.integers(0, 2, (64, samples))
    residuals = rng.integers(-1023, 1024, (64, samples))
    beats = [0] * 16
    expected = np.zeros((64, samples), dtype=np.int64)
    for pixel in range(64):
        for sample in range(samples):
            n = pixel * samples + sample
            k = int(planes[pixel, sample])
            field = (int(residuals[pixel, sample]) & 0x7FF) << 1 | k
            beats[n // 16] |= field << (12 * (n % 16))
            plane = (fields["base%d" % k] + fields["gx%d" % k] * int(off_x[pixel, sample])
                     + fields["gy%d" % k] * int(off_y[pixel, sample]))
            expected[pixel, sample] = int(np.floor(plane / 64.0)) + int(residuals[pixel, sample])
    for index in range(16):
        beats[index] |= ((header >> (64 * index)) & ((1 << 64) - 1)) << 192
    data = b"".join(beat.to_bytes(32, "little") for beat in beats)
    values, stencil, reason = decode_block(data, fm.FMT_D24S8, samples, fm.TSTATE_C21)
    if reason or stencil != 0x5A or not np.array_equal(values.astype(np.int64), expected):
        return ["2:1 block decode: %s" % (reason or "values or stencil differ")]
    return []


# =============================================================================
# Block encoder
# =============================================================================

# Fitted planes as (reference, x partner, y partner, scale), pixels as (column, row)
PLANES = {
    "W": ((2, 2), (6, 2), (2, 6), 1),
    "TL": ((0, 0), (2, 0), (0, 2), 2),
    "BR": ((7, 7), (5, 7), (7, 5), 2),
    "TR": ((7, 0), (5, 0), (7, 2), 2),
    "BL": ((0, 7), (2, 7), (0, 5), 2),
}


def fits(value, width):
    return -(1 << (width - 1)) <= value < (1 << (width - 1))


def fit_plane(depth, samples, name, fmt):
    """Base and slopes of one fitted plane, or None when they do not fit the header."""
    (rx, ry), (xx, xy), (yx, yy), scale = PLANES[name]

    def d(px, py):
        return int(depth[fm.morton_pixel(px, py), 0])

    left, right = sorted([(rx, ry), (xx, xy)])
    upper, lower = sorted([(rx, ry), (yx, yy)], key=lambda p: p[1])
    gx = scale * (d(*right) - d(*left))
    gy = scale * (d(*lower) - d(*upper))
    sx, sy = fm.SAMPLE_POSITIONS[samples][0]
    base = 64 * d(rx, ry) + 32 - gx * (16 * rx + sx) - gy * (16 * ry + sy)
    layout = HEADER_D16 if fmt == fm.FMT_D16 else HEADER_32
    if not (fits(base, layout["base0"][1]) and fits(gx, layout["gx0"][1]) and fits(gy, layout["gy0"][1])):
        return None
    return base, gx, gy


def plane_residuals(plane, samples):
    base, gx, gy = plane
    off_x, off_y = fm.sample_offsets(samples)
    return (base + gx * off_x.astype(object) + gy * off_y.astype(object)) // 64


def encode_block(depth, stencil, fmt, samples, compress=True):
    """State and bytes of a tile by the encoder rules, or (RAW, None)."""
    if not compress:
        return fm.TSTATE_RAW, None
    if fm.has_stencil(fmt) and len(np.unique(stencil)) != 1:
        return fm.TSTATE_RAW, None
    values = depth.astype(object)
    stencil_value = int(stencil.reshape(-1)[0]) if fm.has_stencil(fmt) else 0

    def held(plane, residual_bits):
        limit = (1 << (residual_bits - 1)) - 1
        residual = values - plane_residuals(plane, samples)
        return residual, np.vectorize(lambda r: abs(r) <= limit)(residual).astype(bool)

    field_c41, field_c21 = FIELD_BITS[fmt]
    plane_w = fit_plane(depth, samples, "W", fmt)
    if plane_w is not None:
        residual, ok = held(plane_w, field_c41)
        if ok.all():
            return fm.TSTATE_C41, pack_block(fmt, samples, fm.TSTATE_C41, 1, stencil_value, [plane_w],
                                             residual, np.zeros(residual.shape, dtype=int))
    for first, second in (("TL", "BR"), ("TR", "BL")):
        plane_0 = fit_plane(depth, samples, first, fmt)
        plane_1 = fit_plane(depth, samples, second, fmt)
        if plane_0 is None or plane_1 is None:
            continue
        residual_0, ok_0 = held(plane_0, field_c21 - 1)
        residual_1, ok_1 = held(plane_1, field_c21 - 1)
        if (ok_0 | ok_1).all():
            select = np.where(ok_0, 0, 1)
            residual = np.where(ok_0, residual_0, residual_1)
            return fm.TSTATE_C21, pack_block(fmt, samples, fm.TSTATE_C21, 2, stencil_value, [plane_0, plane_1],
                                             residual, select)
    return fm.TSTATE_RAW, None


def pack_block(fmt, samples, state, code, stencil_value, planes, residual, select):
    """Block bytes from header fields and per-sample residuals and selectors."""
    c21 = state == fm.TSTATE_C21
    layout = HEADER_D16 if fmt == fm.FMT_D16 else HEADER_32
    fields = {"code": code}
    if fm.has_stencil(fmt):
        fields["stencil"] = stencil_value
    for k, (base, gx, gy) in enumerate(planes):
        fields.update({"base%d" % k: base, "gx%d" % k: gx, "gy%d" % k: gy})
    header = 0
    for name, value in fields.items():
        low, width = layout[name]
        header |= (int(value) & ((1 << width) - 1)) << low
    field_bits = FIELD_BITS[fmt][int(c21)]
    per_beat = SAMPLES_PER_BEAT[fmt][int(c21)]
    residual_bits = field_bits - 1 if c21 else field_bits
    beats = [0] * block_beats(fmt, samples, state)
    for pixel in range(64):
        for sample in range(samples):
            n = pixel * samples + sample
            value = int(residual[pixel, sample]) & ((1 << residual_bits) - 1)
            field = (value << 1 | int(select[pixel, sample])) if c21 else value
            beats[n // per_beat] |= field << (field_bits * (n % per_beat))
    for index in range(len(beats)):
        beats[index] |= ((header >> (64 * index)) & ((1 << 64) - 1)) << 192
    return b"".join(beat.to_bytes(32, "little") for beat in beats)


# Breaks of the decoder's rules, one for each kind of ill-formed block
def break_block(data, fmt, samples, state, rule):
    beats = [int.from_bytes(data[32 * b:32 * b + 32], "little") for b in range(len(data) // 32)]
    c21 = state == fm.TSTATE_C21
    field_bits = FIELD_BITS[fmt][int(c21)]
    if rule == "code":
        beats[0] &= ~(3 << 192)
    elif rule == "header":
        # the last header bit of the last beat lies outside every field
        beats[-1] |= 1 << 255
    elif rule == "residual":
        residual_bits = field_bits - 1 if c21 else field_bits
        reserved = 1 << (residual_bits - 1)
        field = (reserved << 1) if c21 else reserved
        beats[0] = (beats[0] & ~((1 << field_bits) - 1)) | field
    elif rule == "range":
        # plane 0 moved far above the largest value of the format
        layout = HEADER_D16 if fmt == fm.FMT_D16 else HEADER_32
        low, width = layout["base0"]
        header_beat, bit = divmod(low + width - 2, 64)
        beats[header_beat] |= 1 << (192 + bit)
    else:
        raise ValueError("unknown block fault %r" % rule)
    return b"".join(beat.to_bytes(32, "little") for beat in beats)


def encoder_self_check():
    """Planar and two-plane tiles encode to the expected state and decode back exactly."""
    problems = []
    rng = np.random.default_rng(11)
    for fmt in (fm.FMT_D16, fm.FMT_D24S8, fm.FMT_D32FS8):
        for samples in (1, 2, 4, 8):
            off_x, off_y = fm.sample_offsets(samples)
            for kind in ("planar", "split"):
                zfix = np.zeros((64, samples), dtype=np.int64)
                for part in (0, 1):
                    a = int(rng.integers(1 << 31, 3 << 30))
                    b = int(rng.integers(-(1 << 18), 1 << 18))
                    c = int(rng.integers(-(1 << 18), 1 << 18))
                    plane = fm.plane_zfix(a, b, c, off_x, off_y)
                    if part == 0:
                        zfix = plane
                    else:
                        second = (fm.PIXEL_X + fm.PIXEL_Y)[:, None] >= 7
                        zfix = np.where(second, plane, zfix)
                    if kind == "planar":
                        break
                depth = fm.zfix_to_format(zfix, fmt)
                stencil = np.full((64, samples), 0x3C, dtype=np.uint8)
                state, data = encode_block(depth, stencil, fmt, samples)
                want = fm.TSTATE_C41 if kind == "planar" else fm.TSTATE_C21
                label = "%s %s %dx" % (kind, {0: "D16", 1: "D24S8", 2: "D32F"}[fmt], samples)
                if state != want:
                    # D32F planes that cross an exponent are not linear in the float bits
                    if fmt != fm.FMT_D32FS8:
                        problems.append("%s tile encodes as state %d" % (label, state))
                    continue
                values, block_stencil, reason = decode_block(data, fmt, samples, state)
                if reason or not np.array_equal(values, depth) or (
                        fm.has_stencil(fmt) and block_stencil != 0x3C):
                    problems.append("%s block does not decode to its tile (%s)" % (label, reason))
                    continue
                for rule in ("code", "header", "residual", "range"):
                    _, _, reason = decode_block(break_block(data, fmt, samples, state, rule), fmt, samples, state)
                    if reason is None:
                        problems.append("%s block with a bad %s is not rejected" % (label, rule))
    return problems
