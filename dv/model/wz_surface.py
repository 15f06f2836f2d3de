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
