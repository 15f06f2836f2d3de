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
            if state != fm.TSTATE_RAW:
                problems.append((tx, ty, "tile state %s has no decoder" % STATE_NAMES[state]))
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
