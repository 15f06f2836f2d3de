# =============================================================================
# wz_shader.py : Shader program outputs as a pure hash function
# =============================================================================

import numpy as np

MASK32 = 0xFFFFFFFF

SALT_DISCARD = 0x0000D15C
SALT_DEPTH = 0x0000DE97
SALT_SPECIAL = 0x00005FEC

# Values outside the viewport range, NaNs, signed zero, infinities, denormals
SPECIAL_DEPTHS = [
    0x7FC00000, 0x7F800001, 0xFFC00000, 0x80000000,
    0x00000000, 0x3F800000, 0x3F800001, 0x40000000,
    0x7F800000, 0xFF800000, 0xBF800000, 0x00000001,
    0x007FFFFF, 0x3F7FFFFF, 0x3E800000, 0x3F000000,
]


def mix32(x):
    """lowbias32 finalizer on uint32 numpy arrays or ints."""
    x = np.asarray(x, dtype=np.uint64) & MASK32
    x ^= x >> 16
    x = (x * 0x7FEB352D) & MASK32
    x ^= x >> 15
    x = (x * 0x846CA68B) & MASK32
    x ^= x >> 16
    return x


def pixel_hash(seed, draw_idx, salt, px, py):
    h = mix32(np.uint64((seed ^ (draw_idx << 16) ^ salt) & MASK32))
    h = mix32(h ^ (np.asarray(px, dtype=np.uint64) & MASK32))
    return mix32(h ^ (np.asarray(py, dtype=np.uint64) & MASK32))


class Program:
    """One shader program: discard rate, depth range and rate of special depths."""

    def __init__(self, discard=0, has_depth=0, depth_lo=0, depth_hi=0, special=0):
        self.discard = discard
        self.has_depth = has_depth
        self.depth_lo = depth_lo
        self.depth_hi = depth_hi
        self.special = special

    def outputs(self, seed, draw_idx, px, py):
        """Discard flag and depth bits for absolute pixel positions (numpy arrays)."""
        h_discard = pixel_hash(seed, draw_idx, SALT_DISCARD, px, py)
        discard = (h_discard & 0xFF) < self.discard
        h_depth = pixel_hash(seed, draw_idx, SALT_DEPTH, px, py)
        if not self.has_depth:
            # a program that writes no depth still returns arbitrary bits
            return discard, h_depth.astype(np.uint32)
        span = np.uint64(self.depth_hi - self.depth_lo + 1)
        depth = np.uint64(self.depth_lo) + h_depth % span
        h_special = pixel_hash(seed, draw_idx, SALT_SPECIAL, px, py)
        special = (h_special & 0xFF) < self.special
        table = np.array(SPECIAL_DEPTHS, dtype=np.uint64)
        depth = np.where(special, table[(h_special >> 8) & 0xF], depth)
        return discard, (depth & MASK32).astype(np.uint32)

    def line(self, draw_idx):
        return "%d %d %d %08x %08x %d" % (draw_idx, self.discard, self.has_depth, self.depth_lo, self.depth_hi,
                                          self.special)
