# =============================================================================
# wz_refmodel.py : Transaction-level reference model of the block
# =============================================================================

import copy

import numpy as np

import wz_formats as fm
import wz_hiz as wh
import wz_inject
import wz_surface as ws
from wz_scene import SceneError
from wz_shader import Program
from wz_zbuffer import ZBuffer

# =============================================================================
# Register map and event codes
# =============================================================================

REG_FENCE = 0x018
REG_FAULT_COUNT = 0x020
FAULT_BAD_RETURN = 10
FAULT_WATCHDOG = 9
FAULT_ECC_TTAB = 3
FAULT_FIFO_DEPTH = 16
REG_QUERY_STATUS = 0x03C
REG_CNT_BASE = 0x040
REG_QUERY_BASE = 0x080
REG_DRAW_BASE = 0x400
REG_SURF_BASE = 0x800
ENTRY_STRIDE = 64

EVT_DRAW_COMMIT = 1
EVT_SURF_COMMIT = 2
EVT_QUERY_BEGIN = 3
EVT_QUERY_END = 4
EVT_FAST_CLEAR = 5
EVT_FENCE = 6

RESET_FENCE = 0x5EA5E000

# Counters the model predicts; busy cycles, tile fills and write-backs depend on timing and
# the cache, and the byte counters are checked against the memory model by the testbench
COUNTER_NAMES = {3: "issued", 4: "passed", 5: "killed", 6: "clamped", 7: "nan"}
COUNTERS_UNPREDICTED = (9, 10, 11, 12, 13)
CNT_CULLED_TILES = 0
CNT_CULLED_SAMPLES = 1
CNT_ACCEPTED_TILES = 2
CNT_TILES_FILLED = 10
CNT_DIRTY_PARITY = 14
COUNTERS = ("issued", "passed", "killed", "clamped", "nan")
HIZ_COUNTERS = ("culled", "culled_samples", "accepted")

# The Interface Specification's release status: while HiZ is not built, no tile may be culled or
# accepted. A scene with "option hiz=built" is checked against the HiZ rules ahead of the release.
HIZ_BUILT_IN_RELEASE = True

# HiZ lines of the smallest build, beyond which the model no longer knows which lines are resident
HIZ_LINES_RESIDENT = 128

# The Interface Specification's release status: while the codec is not built, a fill of a 4:1 or 2:1
# tile is a rejected block, however well formed the block is.
CODEC_BUILT_IN_RELEASE = True

FAULT_CODEC_REJECT = 6
FAULT_AXI_SLVERR = 4
FAULT_AXI_DECERR = 5

# Records allowed at one flush for a surface whose every HiZ write fails: four writes of each line of
# the largest HiZ cache, and as many again for lines written by eviction
HIZ_EVERY_RECORDS = 2 * 4 * 512

# The same for tile-table writes: four writes of each of the 128 tile-table lines, and as many again
TTAB_EVERY_RECORDS = 2 * 4 * 128

# Smallest depth cache of the parameter range. While the tiles drawn since the last flush fit in it,
# no tile needs to be evicted, so a dirty tile is written back only by the flush.
DCACHE_MIN_BYTES = 16 * 1024
DCACHE_UNIT_BYTES = 512
FULL_RANGE_RECORD = 0xFFFF0000


def draw_state_words(state):
    def face_words(face):
        return [face.ref | (face.read_mask << 8) | (face.write_mask << 16),
                face.func | (face.fail_op << 3) | (face.depth_fail_op << 6) | (face.pass_op << 9)]

    word0 = (state.surface | (state.depth_test << 2) | (state.depth_write << 3) | (state.func << 4)
             | (state.reverse_z << 7) | (state.stencil << 8) | (state.bounds << 9) | (state.cons_depth << 10)
             | (state.writes_depth << 12) | (state.discards << 13) | (state.writes_storage << 14)
             | (state.early_override << 15))
    return ([word0] + face_words(state.front) + face_words(state.back)
            + [state.bounds_min, state.bounds_max, state.vp_min, state.vp_max])


def surface_words(surface):
    words = []
    for base in (surface.depth_base, surface.stencil_base, surface.hiz_base, surface.tstate_base):
        words += [base & 0xFFFFF000, (base >> 32) & 0xFF]
    samples_log2 = surface.samples.bit_length() - 1
    words.append(surface.format | (samples_log2 << 2) | (surface.log2_w << 4) | (surface.log2_h << 8)
                 | (surface.compress << 12))
    words.append(surface.clear_depth if surface.clear_depth is not None else surface.clear_value())
    words.append(surface.clear_stencil)
    words.append(surface.clear_x0 | (surface.clear_y0 << 16))
    words.append(surface.clear_x1 | (surface.clear_y1 << 16))
    return words


def quad_bits(coverage, quad):
    """32-bit quad coverage from a [64, 8] tile coverage array."""
    rows = coverage[4 * quad:4 * quad + 4].reshape(-1)
    value = 0
    for bit in np.flatnonzero(rows):
        value |= 1 << int(bit)
    return value


# =============================================================================
# Memory image
# =============================================================================

class MemoryImage:
    """Byte-addressed sparse memory, stored as 32-byte beats."""

    def __init__(self):
        self.beats = {}

    def write(self, addr, data):
        for offset, byte in enumerate(data):
            a = addr + offset
            beat = self.beats.setdefault(a >> 5, bytearray(32))
            beat[a & 31] = byte

    def read(self, addr, length):
        out = bytearray(length)
        for offset in range(length):
            a = addr + offset
            beat = self.beats.get(a >> 5)
            if beat is None:
                raise KeyError(a)
            out[offset] = beat[a & 31]
        return out

    def lines(self):
        for beat in sorted(self.beats):
            yield "%010x %s" % (beat, bytes(reversed(self.beats[beat])).hex())


def spec_lines(beat, surface):
    """Tile-state lines of a surface held in the 32-byte beat at the given address."""
    first = (beat - surface.tstate_base) // 16
    count = -(-surface.tiles_w * surface.tiles_h // wz_inject.TSTATE_LINE_TILES)
    return [line for line in (first, first + 1) if 0 <= line < count]


def hiz_record(low, high, fmt):
    return (fm.hiz_ceil(high, fmt) << 16) | fm.hiz_floor(low, fmt)


def tile_words(depth, stencil, surface):
    """Raw depth (and stencil plane) bytes of one tile in memory order."""
    if surface.format == fm.FMT_D16:
        return depth.astype("<u2").tobytes(), None
    if surface.format == fm.FMT_D24S8:
        word = (depth.astype(np.uint64) << 8) | stencil.astype(np.uint64)
        return word.astype("<u4").tobytes(), None
    return depth.astype("<u4").tobytes(), stencil.astype(np.uint8).tobytes()


# =============================================================================
# Model
# =============================================================================

class RefModel:
    def __init__(self, scene):
        self.scene = scene
        self.commands = []
        self.expect = []
        self.checkpoints = []
        self.memory = MemoryImage()
        self.error_ranges = []
        self.surfaces = {}
        self.states = {}
        self.staging_pending = set()
        self.zbuffers = {}
        self.regions = {}
        self.preloads = []
        self.fence_value = 0
        self.fence_seen = False
        self.queries_active = set()
        self.query_counts = {}
        self.queries_done = {}
        self.packets_sent = False
        self.segment_quads = 0
        self.expect_surface = []
        self.poisoned_tiles = set()
        # quads reported alike whether or not their tile is poisoned, by tile, since the last flush
        self.poison_neutral = {}
        self.preload_image = {}
        self.fault_specs = []
        self.record_fields = {}
        self.raw_tiles = set()
        self.touched = set()
        self.touched_maybe = set()
        self.changed = set()
        self.wb_error_tiles = {}
        self.wb_poisoned = set()
        self.wb_dirty = set()
        self.wb_first_dirty = set()
        self.segment_tiles = set()
        self.fill_tiles = set()
        self.fill_tiles_maybe = set()
        self.watchdog = 0
        self.bad_returns = 0
        self.samples_total = 0
        self.segment = 0
        self.counts = {name: [0, 0] for name in COUNTERS}
        self.hiz_counts = {name: [0, 0] for name in HIZ_COUNTERS}
        self.hiz = {}
        self.hiz_lines = set()
        self.hiz_lost = False
        self.hiz_unreliable = set()
        # surfaces whose every HiZ write fails and whose lines have been written, so that a line may
        # have been dropped after four failed writes
        self.hiz_maybe_unreliable = set()
        self.optional_groups = 0
        self.abort_unpredicted = False
        self.hiz_error_lines = {}
        # tile-state lines that no read can reach, and whether one was read in this segment
        self.ttab_failed_lines = set()
        self.ttab_failed_read = set()
        self.tstate_memory = {}
        self.hiz_poisoned_tiles = set()
        # poisoned tiles that a packet has certainly reached, so that every later packet is poisoned
        self.poison_reached = set()
        # poisoned tiles that a packet with a tile access reached, and those whose poison code HiZ
        # certainly holds because a flush completed after it
        self.poison_accessed = set()
        self.hiz_poison_known = set()
        # surfaces whose memory image is no longer predicted, because their tile states may be lost
        self.unchecked_surfaces = set()
        # surfaces whose tile-table lines may be dropped with their states lost, so that any later
        # tile of theirs may be installed poisoned
        self.lost_state_surfaces = set()
        self.hiz_touched_lines = set()
        self.hiz_written_lines = set()
        self.hiz_built = scene.options.get("hiz", "built" if HIZ_BUILT_IN_RELEASE else "absent") == "built"
        self.exact_culls = 0
        self.block_tiles = {}
        # tag-taking items and the item of every expected quad, one list per reset segment
        self.segment_tag_items = [[]]
        self.segment_entry_items = [[]]
        # tag items whose quads a confirmed provisional cull may kill, and segments whose reports a
        # discarding abort may thin out, so that the killed-quad check skips them
        self.segment_provisional_items = [set()]
        self.segment_abort_discard = set()
        # provisional range per tile, and tiles whose bank-line error may follow confirmed provisional culls
        self.provisional_ranges = {}
        self.provisional_poison_tiles = set()
        # written samples per tile for the write-back checks: packets, lines, tiles since the last flush
        self.write_packets = {}
        self.written_lines = {}
        self.written_since_flush = set()
        self.segment_lines = {}
        self.segment_cleared = set()
        self.read_failed = set()
        self.preloaded_raw = set()

    @property
    def tag_items(self):
        return self.segment_tag_items[-1]

    @property
    def entry_items(self):
        return self.segment_entry_items[-1]

    # -------------------------------------------------------------------------
    # Emission
    # -------------------------------------------------------------------------

    def emit(self, line):
        self.commands.append(line)

    def apb_write(self, addr, data):
        self.emit("A %03x %08x" % (addr, data & 0xFFFFFFFF))

    def apb_read(self, addr, expect, mask=0xFFFFFFFF):
        self.emit("R %03x %08x %08x" % (addr, expect & mask, mask))

    def event(self, code, arg, flag=0):
        self.emit("E %d %d %08x" % (code, flag, arg))
        if code in (EVT_QUERY_BEGIN, EVT_QUERY_END, EVT_FAST_CLEAR, EVT_FENCE):
            self.tag_items.append(("E", 1, False, "event %d" % code))

    def fence_sync(self):
        self.fence_value = (self.fence_value + 1) & 0xFFFFFFFF
        self.event(EVT_FENCE, self.fence_value)
        self.emit("G %08x" % self.fence_value)
        self.fence_seen = True
        self.staging_pending.clear()

    def staging(self, key, base, words):
        if key in self.staging_pending:
            self.fence_sync()
        for index, word in enumerate(words):
            self.apb_write(base + 4 * index, word)
        self.staging_pending.add(key)

    # -------------------------------------------------------------------------
    # Tables
    # -------------------------------------------------------------------------

    def region_init(self, surface):
        """Memory image of a new surface: every tile cleared, HiZ records at the clear value."""
        key = surface.depth_base
        if key in self.regions:
            return
        self.regions[key] = copy.deepcopy(surface)
        tiles = surface.tiles_w * surface.tiles_h
        self.memory.write(surface.tstate_base, bytes(max(16, (tiles + 3) // 4)))
        clear = surface.clear_value()
        record = hiz_record(clear, clear, surface.format)
        if self.scene.options.get("hiz_memory") == "zero":
            # a zero record is [0, 0], which the first fill of a cleared tile unites with the clear value
            record = 0
        self.memory.write(surface.hiz_base, record.to_bytes(4, "little") * tiles)
        self.zbuffers[key] = ZBuffer(surface)
        self.tstate_memory[key] = self.zbuffers[key].cleared.copy()

    def commit_surface(self, index, surface):
        old = self.surfaces.get(index)
        if old is not None and old.depth_base == surface.depth_base:
            zbuffer = self.zbuffers[surface.depth_base]
            if zbuffer.cleared.any() and (old.clear_value() != surface.clear_value()
                                          or old.clear_stencil != surface.clear_stencil):
                raise SceneError("surface %d changes its clear value while tiles are still cleared" % index)
        if surface.depth_base in self.regions:
            first = self.regions[surface.depth_base]
            for field in ("format", "samples", "log2_w", "log2_h", "stencil_base", "hiz_base", "tstate_base"):
                if getattr(first, field) != getattr(surface, field):
                    raise SceneError("surface %d reuses a region with a different %s" % (index, field))
        self.region_init(surface)
        self.surfaces[index] = copy.deepcopy(surface)

    def commit_tstate_writes(self, surface):
        """A commit writes each dirty state line of the old entry until one write succeeds.

        An error range fails one write, so the line reaches memory at the commit and its record is
        expected at the next checkpoint.
        """
        specs = []
        for spec in self.fault_specs:
            cause, direction, key, low, high = spec
            if direction == "ttabwrite" and key[0] == surface.depth_base and self.tstate_line_dirty(key):
                mask = self.tstate_line_mask(self.regions[key[0]], self.tstate_line(key)[1])
                self.tstate_memory[key[0]][mask] = self.zbuffers[key[0]].cleared[mask]
                spec = (cause, "ttabcommit", key, low, high)
            specs.append(spec)
        self.fault_specs = specs

    def item_surface(self, item):
        if item.index in self.surfaces:
            self.commit_tstate_writes(self.surfaces[item.index])
        self.staging(("surface", item.index), REG_SURF_BASE + ENTRY_STRIDE * item.index, surface_words(item.entry))
        self.event(EVT_SURF_COMMIT, item.index)
        self.commit_surface(item.index, item.entry)

    def item_state(self, item):
        self.staging(("state", item.index), REG_DRAW_BASE + ENTRY_STRIDE * item.index,
                     draw_state_words(item.entry))
        self.event(EVT_DRAW_COMMIT, item.index)
        self.states[item.index] = copy.deepcopy(item.entry)

    # -------------------------------------------------------------------------
    # Surface contents
    # -------------------------------------------------------------------------

    def item_clear(self, item):
        """Fast clear from the staging entry; the active entry takes the new clear value."""
        active = self.surfaces[item.index]
        staged = copy.deepcopy(active)
        for key, value in item.pairs:
            if key not in ("clear_depth", "clear_stencil"):
                raise SceneError("clear takes clear_depth and clear_stencil")
            setattr(staged, key, int(value, 0))
        staged.clear_x0, staged.clear_y0, staged.clear_x1, staged.clear_y1 = item.rect
        self.staging(("surface", item.index), REG_SURF_BASE + ENTRY_STRIDE * item.index, surface_words(staged))
        self.event(EVT_FAST_CLEAR, item.index)

        # cleared tiles outside the rectangle keep the old value as raw tiles
        zbuffer = self.zbuffers[active.depth_base]
        x0, y0, x1, y1 = item.rect
        inside = np.zeros(zbuffer.cleared.shape, dtype=bool)
        inside[y0:y1 + 1, x0:x1 + 1] = True
        changes_value = (staged.clear_value(), staged.clear_stencil) != (active.clear_value(), active.clear_stencil)
        unreadable = self.clear_unreadable_lines(active, inside, changes_value)
        inside &= ~unreadable
        if changes_value:
            zbuffer.cleared &= inside
        zbuffer.depth[inside] = staged.clear_value()
        zbuffer.stencil[inside] = staged.clear_stencil
        zbuffer.cleared |= inside
        self.surfaces[item.index] = staged

        # a record filled later unites the memory copy, which may be older than the clear
        hiz = self.hiz_surface(active)
        self.provisional_forget(active.depth_base, (x0, y0, x1, y1))
        for ty in range(y0, y1 + 1):
            for tx in range(x0, x1 + 1):
                hiz.records[(tx, ty)] = None
                self.poison_reached.discard((active.depth_base, tx, ty))
                self.poison_accessed.discard((active.depth_base, tx, ty))
                self.hiz_poison_known.discard((active.depth_base, tx, ty))
                self.wb_poisoned.discard((active.depth_base, tx, ty))
                if inside[ty, tx]:
                    # the tile is filled from the clear value from now on, so its poisoning and its block end
                    key = (active.depth_base, tx, ty)
                    self.segment_cleared.add(key)
                    self.read_failed.discard(key)
                    self.poisoned_tiles.discard(key)
                    self.hiz_poisoned_tiles.discard(key)
                    self.block_tiles.pop(key, None)
                    # a block that no packet has read yet is never read now, so it logs no record
                    read = key in self.touched or key in self.touched_maybe
                    self.fault_specs = [spec for spec in self.fault_specs if not (
                        spec[2] == key and (spec[1] == "blockdone" or (
                            spec[1] in ("block", "blockoptional") and not read)))]
        if (x0, y0, x1, y1) == (0, 0, active.tiles_w - 1, active.tiles_h - 1):
            self.hiz_unreliable.discard(active.depth_base)
            wz_inject.surface_cleared(self, active.depth_base)

    def clear_unreadable_lines(self, surface, inside, changes_value):
        """Tiles of the rectangle whose state line cannot be read, each such line reported once.

        The line is left as it was and the tile table logs cause 3 at the tile-state address of the
        first tile of the rectangle in the line.
        """
        unreadable = np.zeros(inside.shape, dtype=bool)
        failed = sorted(line for base, line in self.ttab_failed_lines if base == surface.depth_base)
        if failed and changes_value:
            raise SceneError("a clear with a new value over an unreadable tile-state line is not modeled")
        if failed and (surface.tiles_w < 8 or surface.tiles_h < 8):
            raise SceneError("an unreadable tile-state line is modeled on surfaces of 8x8 tiles or more")
        for line in failed:
            mask = self.tstate_line_mask(surface, line) & inside
            if not mask.any():
                continue
            unreadable |= mask
            self.ttab_failed_read.add((surface.depth_base, line))
            index, tx, ty = min((fm.tile_index(tx, ty, surface.log2_w, surface.log2_h), tx, ty)
                                for ty, tx in zip(*np.nonzero(mask)))
            address = surface.tstate_base + index // 4
            self.fault_specs.append((FAULT_ECC_TTAB, "ttabclear", (surface.depth_base, int(tx), int(ty)),
                                     address, address))
        return unreadable

    def item_preload(self, item):
        if self.packets_sent:
            raise SceneError("preload must come before the first draw")
        surface = self.surfaces[item.index]
        zbuffer = self.zbuffers[surface.depth_base]
        rng = np.random.default_rng(self.scene.seed * 7919 + item.index)
        x0, y0, x1, y1 = item.rect
        for ty in range(y0, y1 + 1):
            for tx in range(x0, x1 + 1):
                shape = (64, surface.samples)
                if surface.format == fm.FMT_D16:
                    depth = rng.integers(0, 1 << 16, shape, dtype=np.uint32)
                elif surface.format == fm.FMT_D24S8:
                    depth = rng.integers(0, 1 << 24, shape, dtype=np.uint32)
                else:
                    depth = rng.integers(0, fm.FLOAT_ONE_BITS + 1, shape, dtype=np.uint32)
                stencil = rng.integers(0, 256, shape, dtype=np.uint8) if fm.has_stencil(surface.format) else \
                    np.full(shape, surface.clear_stencil, dtype=np.uint8)
                zbuffer.depth[ty, tx] = depth
                zbuffer.stencil[ty, tx] = stencil
                zbuffer.cleared[ty, tx] = False
                self.preload_image[(surface.depth_base, tx, ty)] = (depth.copy(), stencil.copy())
                self.preloaded_raw.add((surface.depth_base, tx, ty))
                self.write_raw_tile(surface, tx, ty, depth, stencil)
                self.tstate_memory[surface.depth_base][ty, tx] = False
        self.preloads.append(item)

    def write_raw_tile(self, surface, tx, ty, depth, stencil):
        index = fm.tile_index(tx, ty, surface.log2_w, surface.log2_h)
        data, plane = tile_words(depth, stencil, surface)
        self.memory.write(surface.depth_base + index * fm.raw_tile_bytes(surface.format, surface.samples), data)
        if plane is not None:
            self.memory.write(surface.stencil_base + index * 64 * surface.samples, plane)
        byte_addr = surface.tstate_base + index // 4
        old = self.memory.read(byte_addr, 1)[0]
        shift = 2 * (index % 4)
        self.memory.write(byte_addr, bytes([(old & ~(3 << shift)) | (fm.TSTATE_RAW << shift)]))
        record = hiz_record(int(depth.min()), int(depth.max()), surface.format)
        self.memory.write(surface.hiz_base + 4 * index, record.to_bytes(4, "little"))

    def raw_view(self, surface, data, plane):
        """Depth and stencil of a tile read as raw from its memory bytes."""
        samples = surface.samples
        if surface.format == fm.FMT_D16:
            depth = np.frombuffer(data, dtype="<u2").astype(np.uint32).reshape(64, samples)
            return depth, np.full((64, samples), surface.clear_stencil, dtype=np.uint8)
        words = np.frombuffer(data, dtype="<u4").reshape(64, samples)
        if surface.format == fm.FMT_D24S8:
            return (words >> 8).astype(np.uint32), (words & 0xFF).astype(np.uint8)
        return words.astype(np.uint32), np.frombuffer(plane, dtype=np.uint8).reshape(64, samples).copy()

    def item_preload_block(self, item):
        """A 4:1 or 2:1 block written by the model's own encoder, well formed or broken on purpose."""
        if self.packets_sent:
            raise SceneError("preload_block must come before the first draw")
        surface = self.surfaces[item.index]
        zbuffer = self.zbuffers[surface.depth_base]
        fmt = surface.format
        samples = surface.samples
        tx, ty = item.tile_x, item.tile_y
        rng = np.random.default_rng(self.scene.seed * 7919 + 31 * tx + ty)
        off_x, off_y = fm.sample_offsets(samples)

        # one plane, or two split along the anti-diagonal so that pair A holds them
        zfix = None
        for part in range(2 if item.state == "c21" else 1):
            plane_a = item.depth + part * (fm.ZFIX_ONE // 10)
            plane = fm.plane_zfix(plane_a, int(rng.integers(-(1 << 16), 1 << 16)),
                                  int(rng.integers(-(1 << 16), 1 << 16)), off_x, off_y)
            zfix = plane if part == 0 else np.where((fm.PIXEL_X + fm.PIXEL_Y)[:, None] >= 7, plane, zfix)
        depth = fm.zfix_to_format(zfix, fmt)
        stencil_value = int(rng.integers(0, 256)) if fm.has_stencil(fmt) else surface.clear_stencil
        stencil = np.full((64, samples), stencil_value, dtype=np.uint8)
        state, data = ws.encode_block(depth, stencil, fmt, samples)
        want = fm.TSTATE_C41 if item.state == "c41" else fm.TSTATE_C21
        if state != want:
            raise SceneError("tile (%d, %d) encodes as state %d, not %s" % (tx, ty, state, item.state))
        if item.bad:
            data = ws.break_block(data, fmt, samples, state, item.bad)
            if ws.decode_block(data, fmt, samples, state)[2] is None:
                raise SceneError("the broken block of tile (%d, %d) still decodes" % (tx, ty))

        # the block at the depth tile address, the rest of the raw footprint zero
        index = fm.tile_index(tx, ty, surface.log2_w, surface.log2_h)
        size = fm.raw_tile_bytes(fmt, samples)
        low = surface.depth_base + index * size
        raw = bytes(data) + bytes(size - len(data))
        self.memory.write(low, raw)
        plane = None
        if fmt == fm.FMT_D32FS8:
            plane = bytes([stencil_value]) * (64 * samples)
            self.memory.write(surface.stencil_base + index * 64 * samples, plane)
        byte_addr = surface.tstate_base + index // 4
        old = self.memory.read(byte_addr, 1)[0]
        shift = 2 * (index % 4)
        self.memory.write(byte_addr, bytes([(old & ~(3 << shift)) | (state << shift)]))
        # a full-range record, so that HiZ never decides the tile on contents the fill may not deliver
        self.memory.write(surface.hiz_base + 4 * index, FULL_RANGE_RECORD.to_bytes(4, "little"))

        key = (surface.depth_base, tx, ty)
        raw_depth, raw_stencil = self.raw_view(surface, raw, plane)
        zbuffer.cleared[ty, tx] = False
        self.tstate_memory[surface.depth_base][ty, tx] = False
        if item.bad:
            zbuffer.depth[ty, tx], zbuffer.stencil[ty, tx] = raw_depth, raw_stencil
        else:
            zbuffer.depth[ty, tx], zbuffer.stencil[ty, tx] = depth, stencil
        high = low + len(data) - 1
        self.block_tiles[key] = {"raw": (raw_depth, raw_stencil), "bad": bool(item.bad), "axi": None,
                                 "touches": 0, "low": low, "high": high}
        if item.bad or not CODEC_BUILT_IN_RELEASE:
            self.fault_specs.append((FAULT_CODEC_REJECT, "block", key, low, high))
            self.error_ranges.append(("REJECT", "read", low, high, 0))

    def store_packet(self, packet, state, surface, zbuffer, coverage, interpolated, tile_key, mode):
        """A packet whose store entry fails its check: tags taken, no quad issued, its tile poisoned."""
        face = state.back if packet.back else state.front
        _, legal_cull, _ = self.hiz_packet(packet, state, surface, zbuffer, coverage, interpolated, face, mode,
                                           False)
        if legal_cull and not self.store_victim_read():
            raise SceneError("the packet-store victim at tile (%d, %d) may be culled, so its entry may never be"
                             " read" % (packet.tile_x, packet.tile_y))
        if self.store_victim_read():
            self.free_older_poison_flags(tile_key)
        tags = sum(1 for quad in range(16) if coverage[4 * quad:4 * quad + 4].any())
        self.tag_items.append(("P", tags, False, "tile %d,%d draw %d primitive %d (store error)" % (
            packet.tile_x, packet.tile_y, packet.draw_idx, packet.prim)))
        # whether the failed packet's samples count as killed is not fixed, so the sum is a range
        self.counts["killed"][1] += int(coverage.sum())
        self.touched.add(tile_key)
        self.poisoned_tiles.add(tile_key)
        self.hiz_poisoned_tiles.add(tile_key)
        self.hiz_surface(surface).poison((packet.tile_x, packet.tile_y))
        self.commands.append("T %03x %03x %x %d %0128x %09x %08x %08x %09x %09x %d" % (
            packet.tile_x, packet.tile_y, packet.draw_idx, packet.back, packet.coverage_int(),
            packet.plane_a & ((1 << 36) - 1), packet.plane_b & 0xFFFFFFFF, packet.plane_c & 0xFFFFFFFF,
            packet.z_min, packet.z_max, self.segment_quads))

    def note_poison_neutral(self, tile_key, state, mode, poisoned, covered_bits, issued_bits, final_bits):
        """An EARLY quad that passes whole and writes nothing is reported alike on a poisoned tile."""
        if self.store_victim_read() and mode == fm.MODE_EARLY and not poisoned and not state.stencil \
                and not (state.depth_test and state.depth_write) and covered_bits == issued_bits == final_bits:
            self.poison_neutral.setdefault(tile_key, []).append(len(self.expect) - 1)

    def free_older_poison_flags(self, tile_key):
        """Quads of the tile still being split or tested when the victim's entry fails may see the poisoning
        (interface section 12.2), so the flag of each neutral quad since the last flush is free."""
        for index in self.poison_neutral.pop(tile_key, []):
            words = self.expect[index].split()
            words[7] = "2"
            self.expect[index] = " ".join(words)

    def store_victim_read(self):
        """A victim that the exact test culls still has its entry read when the scene places it behind a
        full-coverage writer whose fill is outstanding. The record is then still widened by that writer,
        and a provisional cull is refused only at the data stage, after the entry is read."""
        return self.scene.options.get("store_victim_window") == "1"

    def footprint(self):
        """Cache bytes of the tiles drawn since the last flush, stencil plane included. A tile takes
        whole 512-byte units of the depth cache, so a small tile counts as a full unit."""
        total = 0
        for base, _, _ in self.segment_tiles:
            surface = self.regions[base]
            size = fm.raw_tile_bytes(surface.format, surface.samples)
            if surface.format == fm.FMT_D32FS8:
                size += 64 * surface.samples
            total += -(-size // DCACHE_UNIT_BYTES) * DCACHE_UNIT_BYTES
        return total

    def wb_error_packet(self, packet, state, surface, zbuffer, coverage, interpolated, face, mode, tile_key):
        """A packet on a tile whose write-back fails, after the tile was first made dirty.

        A failed write-back leaves the tile resident and poisoned until the entry is dropped, and a later
        miss fills the last image that reached memory, so both the poisoned flag and the stored contents
        depend on when the tile was evicted. Only packets whose results do not depend on the stored
        contents are predicted: their quads pass whole, with the poisoned flag left free.
        """
        func = fm.effective_depth_func(state.func, state.reverse_z)
        if mode != fm.MODE_EARLY or state.stencil or state.bounds or (
                state.depth_test and func != fm.CMP["ALWAYS"]):
            raise SceneError("tile (%d, %d) has a failing write-back and was drawn before, so it takes only early"
                             " draws with depth ALWAYS and no stencil or bounds test" % (packet.tile_x,
                                                                                           packet.tile_y))
        tx, ty = packet.tile_x, packet.tile_y
        # whether HiZ has taken the poison code by now is free, so its accept is too
        self.hiz_packet(packet, state, surface, zbuffer, coverage, interpolated, face, mode, True)
        self.touched.add(tile_key)
        self.wb_dirty.add(tile_key)
        full = np.zeros((64, 8), dtype=bool)
        full[:, :surface.samples] = coverage
        item_index = len(self.tag_items)
        tags = sum(1 for quad in range(16) if coverage[4 * quad:4 * quad + 4].any())
        self.tag_items.append(("P", tags, False, "tile %d,%d draw %d primitive %d" % (
            tx, ty, packet.draw_idx, packet.prim)))
        line_index = len(self.commands)
        offset = 0
        passed = 0
        # the flag is free, and with poison_sticky it must stay set once a report of the tile has it
        flag = 3 if self.scene.options.get("poison_sticky") == "1" else 2
        if tile_key in self.wb_poisoned:
            flag = 1
        for quad in range(16):
            if not coverage[4 * quad:4 * quad + 4].any():
                continue
            offset += 1
            bits = quad_bits(full, quad)
            self.expect.append("Q %03x %03x %x %x %08x %08x %d 0 0" % (tx, ty, quad, packet.draw_idx, bits, bits,
                                                                       flag))
            self.entry_items.append((item_index, offset - 1))
            self.segment_quads += 1
            self.expect_surface.append((self.segment, surface.depth_base, tx, ty, quad, packet.draw_idx))
            passed += bin(bits).count("1")
        for name, value in (("issued", tags), ("passed", passed)):
            self.counts[name][0] += value
            self.counts[name][1] += value
        for slot in self.queries_active:
            self.query_counts[slot][0] += passed
            self.query_counts[slot][1] += passed
        self.commands.insert(line_index, "T %03x %03x %x %d %0128x %09x %08x %08x %09x %09x %d" % (
            tx, ty, packet.draw_idx, packet.back, packet.coverage_int(),
            packet.plane_a & ((1 << 36) - 1), packet.plane_b & 0xFFFFFFFF, packet.plane_c & 0xFFFFFFFF,
            packet.z_min, packet.z_max, self.segment_quads))

    def block_fill(self, tile_key, zbuffer, tx, ty):
        """The first fill of a preloaded block: a rejected block or a failed fill poisons the tile."""
        block = self.block_tiles[tile_key]
        block["touches"] += 1
        rejected = block["bad"] or not CODEC_BUILT_IN_RELEASE
        # with HiZ built the record keeps the poison code, so every later packet is poisoned as well
        if rejected and block["axi"] is None and block["touches"] > 1 and not self.hiz_built:
            raise SceneError("tile (%d, %d) holds a rejected block and takes one packet only, because the"
                             " time of its refill as a raw tile is free" % (tx, ty))
        if (rejected or block["axi"] is not None) and tile_key not in self.poisoned_tiles:
            # memory keeps the block, and the tile state becomes RAW
            self.poisoned_tiles.add(tile_key)
            zbuffer.depth[ty, tx], zbuffer.stencil[ty, tx] = block["raw"]

    # -------------------------------------------------------------------------
    # Tile packets
    # -------------------------------------------------------------------------

    def item_packet(self, item):
        packet = item.packet
        state = self.states.get(packet.draw_idx)
        if state is None:
            raise SceneError("packet uses draw state %d before its commit" % packet.draw_idx)
        surface = self.surfaces[state.surface]
        zbuffer = self.zbuffers[surface.depth_base]
        samples = surface.samples
        self.packets_sent = True

        self.samples_total += int(packet.coverage.sum())

        coverage = packet.coverage[:, :samples]
        off_x, off_y = fm.sample_offsets(samples)
        zfix = fm.plane_zfix(packet.plane_a, packet.plane_b, packet.plane_c, off_x, off_y)
        interpolated = fm.zfix_to_format(zfix, surface.format).astype(np.int64)
        face = state.back if packet.back else state.front
        mode = state.test_mode()
        tx, ty = packet.tile_x, packet.tile_y
        tile_key = (surface.depth_base, tx, ty)
        if getattr(self, "store_victim", None) == tile_key and coverage.any():
            self.store_victim = None
            self.store_packet(packet, state, surface, zbuffer, coverage, interpolated, tile_key, mode)
            return
        if tile_key in self.block_tiles and coverage.any():
            self.block_fill(tile_key, zbuffer, tx, ty)
        if coverage.any():
            self.segment_tiles.add(tile_key)
            if self.wb_error_tiles.get(tile_key) == "dirty" and self.footprint() > DCACHE_MIN_BYTES:
                self.wb_error_tiles[tile_key] = "failed"
        if self.wb_error_tiles.get(tile_key) == "failed" and coverage.any():
            self.wb_error_packet(packet, state, surface, zbuffer, coverage, interpolated, face, mode, tile_key)
            return
        if coverage.any() and self.ttab_failed_lines:
            line = self.tstate_line(tile_key)
            if line in self.ttab_failed_lines:
                self.ttab_failed_read.add(line)
        if coverage.any():
            wz_inject.tile_drawn(self, tile_key)
        poisoned = tile_key in self.poisoned_tiles
        before = zbuffer.snapshot_tile(tx, ty)
        delta = dict.fromkeys(COUNTERS, 0)

        # HiZ test against the loosest legal record, and what the exact test allows
        _, legal_cull, _ = self.hiz_packet(packet, state, surface, zbuffer, coverage,
                                          interpolated, face, mode, poisoned)
        provisional_free = self.provisional_packet(packet, state, surface, zbuffer, coverage, face, mode,
                                                   tile_key, legal_cull)
        skips = (state.depth_write == 0 or not state.depth_test) and not state.stencil
        if poisoned and coverage.any() and not legal_cull and not skips:
            self.poison_accessed.add(tile_key)

        if poisoned and mode == fm.MODE_EARLY:
            # a poisoned quad passes every test and writes nothing
            issued = coverage.copy()
            final = issued
            active = np.zeros_like(coverage)
        elif mode == fm.MODE_EARLY:
            issued = zbuffer.test(tx, ty, coverage, interpolated, state, face, update=True)
            final = issued
            active = coverage
        else:
            issued = coverage.copy()
            safe = state.safe_reject(face) or not fm.has_stencil(surface.format)
            if mode == fm.MODE_EARLY_REJECT and safe and state.depth_test and not poisoned:
                # a safe reject looks at the depth test alone
                func = fm.effective_depth_func(state.func, state.reverse_z)
                stored = zbuffer.depth[ty, tx].astype(np.int64)
                issued &= fm.compare(func, interpolated, stored)
            program = self.scene.programs.get(packet.draw_idx, Program())
            px = tx * 8 + fm.PIXEL_X
            py = ty * 8 + fm.PIXEL_Y
            discard, depth_bits = program.outputs(self.scene.seed, packet.draw_idx, px, py)
            alive = issued & ~discard[:, None]
            if state.writes_depth:
                shader_depth, clamped, is_nan = fm.shader_depth_to_format(
                    depth_bits, surface.format, state.vp_min, state.vp_max)
                incoming = np.broadcast_to(shader_depth.astype(np.int64)[:, None], alive.shape)
                # counted for every pixel with an issued sample, discarded or not
                pixel_issued = issued.any(axis=1)
                delta["clamped"] = int((clamped & pixel_issued).sum())
                delta["nan"] = int((is_nan & pixel_issued).sum())
                if mode == fm.MODE_EARLY_REJECT:
                    unclamped, _, _ = fm.shader_depth_to_format(depth_bits, surface.format, 0, fm.FLOAT_ONE_BITS)
                    unclamped = np.broadcast_to(unclamped.astype(np.int64)[:, None], alive.shape)
                    self.check_promise(state, incoming, unclamped, interpolated, alive, packet)
            else:
                incoming = interpolated
            if poisoned:
                # the late test passes every sample that the shader kept and writes nothing
                final = alive
                active = np.zeros_like(coverage)
            else:
                final = zbuffer.test(tx, ty, alive, incoming, state, face, update=True)
                active = alive

        # a packet that may be culled and still issues quads has them only when HiZ lets it through
        optional = (legal_cull or provisional_free) and bool(issued.any())
        if coverage.any():
            (self.touched_maybe if legal_cull else self.touched).add(tile_key)
            # a packet that may be culled, or that skips the cache, need not fill its tile
            skips = (state.depth_write == 0 or not state.depth_test) and not state.stencil
            (self.fill_tiles_maybe if (legal_cull or skips) else self.fill_tiles).add(tile_key)
        if optional:
            self.optional_groups += 1
        group = self.optional_groups if optional else 0

        if not zbuffer.same_tile(tx, ty, before):
            self.changed.add(tile_key)
        self.record_written(surface, state, face, tile_key, active, final, poisoned)
        if self.wb_error_tiles.get(tile_key) == "clean" and final.any() and (state.depth_write or state.stencil) \
                and self.write_range_met(tile_key, self.segment_lines.get(tile_key, set()), self.segment_cleared):
            self.wb_error_tiles[tile_key] = "dirty"
            self.wb_dirty.add(tile_key)
            self.wb_first_dirty.add(tile_key)
        delta["killed"] = int(coverage.sum()) - int(issued.sum())
        line_index = len(self.commands)
        full_issued = np.zeros((64, 8), dtype=bool)
        full_final = np.zeros((64, 8), dtype=bool)
        full_issued[:, :samples] = issued
        full_final[:, :samples] = final
        full_cover = np.zeros((64, 8), dtype=bool)
        full_cover[:, :samples] = coverage
        item_index = len(self.tag_items)
        tags = sum(1 for quad in range(16) if coverage[4 * quad:4 * quad + 4].any())
        self.tag_items.append(("P", tags, legal_cull, "tile %d,%d draw %d primitive %d" % (
            tx, ty, packet.draw_idx, packet.prim)))
        if provisional_free:
            self.segment_provisional_items[-1].add(item_index)
        offset = 0
        for quad in range(16):
            if not coverage[4 * quad:4 * quad + 4].any():
                continue
            offset += 1
            issued_bits = quad_bits(full_issued, quad)
            if not issued_bits:
                continue
            final_bits = quad_bits(full_final, quad)
            flag = 2 if not poisoned and surface.depth_base in self.lost_state_surfaces else int(poisoned)
            self.expect.append("Q %03x %03x %x %x %08x %08x %d 0 %d" % (
                tx, ty, quad, packet.draw_idx, issued_bits, final_bits, flag, group))
            self.note_poison_neutral(tile_key, state, mode, poisoned, quad_bits(full_cover, quad), issued_bits,
                                     final_bits)
            self.entry_items.append((item_index, offset - 1))
            self.segment_quads += 1
            self.expect_surface.append((self.segment, surface.depth_base, tx, ty, quad, packet.draw_idx))
            delta["issued"] += 1
            passed = bin(final_bits).count("1")
            delta["passed"] += passed
        for name, value in delta.items():
            if optional and name == "killed":
                # a culled packet counts its samples in CULLED_SAMPLES, which is checked with EARLY_KILLED
                self.counts[name][1] += int(coverage.sum())
                self.counts[name][0] += value
                continue
            self.counts[name][1] += value
            if not optional:
                self.counts[name][0] += value
        for slot in self.queries_active:
            self.query_counts[slot][1] += delta["passed"]
            if not optional:
                self.query_counts[slot][0] += delta["passed"]
        self.commands.insert(line_index, "T %03x %03x %x %d %0128x %09x %08x %08x %09x %09x %d" % (
            packet.tile_x, packet.tile_y, packet.draw_idx, packet.back, packet.coverage_int(),
            packet.plane_a & ((1 << 36) - 1), packet.plane_b & 0xFFFFFFFF, packet.plane_c & 0xFFFFFFFF,
            packet.z_min, packet.z_max, self.segment_quads))

    def record_written(self, surface, state, face, tile_key, active, final, poisoned):
        """Samples that the packet may write: passing samples under a depth write and, with stencil
        writes, every tested sample. Lines are 64-byte offsets in the raw tile, plane 1 being the
        separate stencil plane."""
        if poisoned:
            return
        samples = surface.samples
        depth_written = final if (state.depth_test and state.depth_write) else np.zeros_like(final)
        stencil_on = bool(state.stencil) and fm.has_stencil(surface.format) and state.stencil_writes(face)
        stencil_written = active if stencil_on else np.zeros_like(final)
        if not (depth_written.any() or stencil_written.any()):
            return
        self.write_packets[tile_key] = self.write_packets.get(tile_key, 0) + 1
        self.written_since_flush.add(tile_key)
        lines = set()
        size = fm.bytes_per_sample(surface.format)
        separate = surface.format == fm.FMT_D32FS8
        for pixel, sample in zip(*np.nonzero(depth_written | (stencil_written if not separate else False))):
            lines.add((0, ((int(pixel) * samples + int(sample)) * size) // 64))
        if separate:
            for pixel, sample in zip(*np.nonzero(stencil_written)):
                lines.add((1, (int(pixel) * samples + int(sample)) // 64))
        self.written_lines.setdefault(tile_key, set()).update(lines)
        self.segment_lines.setdefault(tile_key, set()).update(lines)

    def raw_tile_lines(self, surface):
        """64-byte lines of one raw tile, with its stencil plane."""
        lines = fm.raw_tile_bytes(surface.format, surface.samples) // 64
        if surface.format == fm.FMT_D32FS8:
            lines += surface.samples
        return lines

    def write_dirty_file(self, path):
        """Tile addresses and what the scene wrote in each, for the write-back checks."""
        with open(path, "w") as handle:
            for surface in self.scene_regions.values():
                for ty in range(surface.tiles_h):
                    for tx in range(surface.tiles_w):
                        key = (surface.depth_base, tx, ty)
                        index = fm.tile_index(tx, ty, surface.log2_w, surface.log2_h)
                        depth_bytes = fm.raw_tile_bytes(surface.format, surface.samples)
                        stencil = surface.stencil_base + index * 64 * surface.samples \
                            if surface.format == fm.FMT_D32FS8 else 0
                        lines = sorted(self.written_lines.get(key, set()))
                        handle.write("%d %d %010x %010x %d %d %d %d %s\n" % (
                            tx, ty, surface.depth_base + index * depth_bytes, stencil, depth_bytes,
                            64 * surface.samples if stencil else 0, self.write_packets.get(key, 0),
                            int(key in self.preloaded_raw),
                            ",".join("%d:%d" % line for line in lines) or "-"))

    # -------------------------------------------------------------------------
    # HiZ
    # -------------------------------------------------------------------------

    def hiz_surface(self, surface):
        key = surface.depth_base
        if key not in self.hiz:
            self.hiz[key] = wh.HizSurface(surface)
        return self.hiz[key]

    def hiz_poisoned_key(self, surface):
        return {(tx, ty) for base, tx, ty in self.hiz_poisoned_tiles if base == surface.depth_base}

    def hiz_packet(self, packet, state, surface, zbuffer, coverage, interpolated, face, mode, poisoned):
        """HiZ outcome of the loosest legal record, and the culls and accepts the exact test allows."""
        if not coverage.any():
            return wh.HIZ_AMBIGUOUS, False, False
        tx, ty = packet.tile_x, packet.tile_y
        tile = (tx, ty)
        fmt = surface.format
        hiz = self.hiz_surface(surface)
        index = fm.tile_index(tx, ty, surface.log2_w, surface.log2_h)
        line = (surface.depth_base, surface.hiz_base + (index // 8) * 32)
        if (surface.depth_base, index // 8) in self.hiz_error_lines and line not in self.hiz_touched_lines:
            if self.hiz_error_lines[(surface.depth_base, index // 8)] != (surface.depth_base, tx, ty):
                raise SceneError("the first packet on the failing HiZ line must be on the named tile")
        self.hiz_touched_lines.add(line)
        if tile not in hiz.records:
            word = int.from_bytes(self.memory.read(surface.hiz_base + 4 * index, 4), "little")
            hiz.install(tile, word, bool(zbuffer.cleared[ty, tx]), surface.clear_value())
            self.hiz_lines.add((surface.depth_base, index // 8))
        if len(self.hiz_lines) > HIZ_LINES_RESIDENT:
            # lines may be evicted and filled again with the clear value united in, so records are not known
            self.hiz_lost = True
        unreliable = surface.depth_base in self.hiz_unreliable
        if poisoned or unreliable:
            hiz.poison(tile)
        safe = state.safe_reject(face) or not fm.has_stencil(fmt)
        codes = wh.packet_range(packet, fmt)
        record = None if self.hiz_lost else hiz.record(tile)
        outcome = wh.hiz_test(state, mode, safe, codes, record)

        # exact test on the covered samples at this point in primitive order
        stored = zbuffer.depth[ty, tx].astype(np.int64)
        if state.depth_test:
            depth_pass = fm.compare(fm.effective_depth_func(state.func, state.reverse_z), interpolated, stored)
        else:
            depth_pass = np.ones(coverage.shape, dtype=bool)
        if state.bounds:
            bounds_pass = (stored >= state.bounds_min) & (stored <= state.bounds_max)
        else:
            bounds_pass = np.ones(coverage.shape, dtype=bool)
        exact_pass = depth_pass & bounds_pass & coverage
        eligible = mode != fm.MODE_LATE and not unreliable
        # a tile poisoned by a depth fill error can still be culled or accepted before the poison reaches HiZ
        eligible = eligible and (packet.tile_x, packet.tile_y) not in self.hiz_poisoned_key(surface)
        # a packet behind one that reached the poisoned tile is handled as poisoned and never culled, whenever
        # HiZ tested it. An accept only lets the quads pass, as the poisoning does.
        tile_key = (surface.depth_base, tx, ty)
        reached = self.hiz_built and tile_key in self.poison_reached
        legal_cull = eligible and not reached and safe and not exact_pass.any()
        if poisoned and not legal_cull:
            self.poison_reached.add(tile_key)
        # HiZ neither culls nor accepts a tile whose poison code it holds (interface section 12.2)
        legal_accept = (eligible and mode == fm.MODE_EARLY and tile_key not in self.hiz_poison_known
                        and not (coverage & ~(depth_pass & bounds_pass)).any())
        if not legal_cull and wh.written_codes(state, codes, fmt) is not None:
            self.hiz_written_lines.add(line)
        self.exact_culls += int(legal_cull)
        if not self.hiz_built:
            return wh.HIZ_AMBIGUOUS, False, False
        if outcome == wh.HIZ_CULLED and not legal_cull:
            raise SceneError("model HiZ record %s culls tile (%d, %d) of primitive %d, which has a passing sample"
                             % (record, tx, ty, packet.prim))
        if outcome == wh.HIZ_ACCEPTED and not legal_accept:
            raise SceneError("model HiZ record %s accepts tile (%d, %d) of primitive %d, which has a failing sample"
                             % (record, tx, ty, packet.prim))
        # a surface that may have dropped a HiZ line may be HiZ-unreliable, so its culls and accepts are free
        sure = surface.depth_base not in self.hiz_maybe_unreliable
        self.hiz_counts["culled"][0] += int(sure and outcome == wh.HIZ_CULLED)
        self.hiz_counts["culled"][1] += int(legal_cull)
        self.hiz_counts["culled_samples"][0] += int(coverage.sum()) if sure and outcome == wh.HIZ_CULLED else 0
        self.hiz_counts["culled_samples"][1] += int(coverage.sum()) if legal_cull else 0
        self.hiz_counts["accepted"][0] += int(sure and outcome == wh.HIZ_ACCEPTED)
        self.hiz_counts["accepted"][1] += int(legal_accept)

        # updates of a packet that passes. A full-coverage writer's direct range is a report, which
        # the loosest record never takes.
        if outcome != wh.HIZ_CULLED and not poisoned and not unreliable:
            written = wh.written_codes(state, codes, fmt)
            if written is not None:
                hiz.widen(tile, written)
        return outcome, legal_cull, legal_accept

    def check_promise(self, state, shader, unclamped, interpolated, alive, packet):
        """The promise holds for the shader's own depth. The viewport clamp can move a kept promise
        across the interpolated depth, so a sample breaks it only before and after the clamp."""
        func = fm.effective_depth_func(state.func, state.reverse_z)
        if func in (fm.CMP["LESS"], fm.CMP["LEQUAL"]):
            broken = alive & (shader < interpolated) & (unclamped < interpolated)
        else:
            broken = alive & (shader > interpolated) & (unclamped > interpolated)
        if broken.any():
            raise SceneError("conservative depth promise broken by primitive %d at tile (%d, %d)" % (
                packet.prim, packet.tile_x, packet.tile_y))

    # -------------------------------------------------------------------------
    # Provisional culls
    # -------------------------------------------------------------------------

    def provisional_packet(self, packet, state, surface, zbuffer, coverage, face, mode, tile_key, legal_cull):
        """Whether a confirmed provisional cull may kill the quads of a packet that the exact test passes.

        A packet culled against a provisional range fails every sample once the writer that set the
        range has written (Interface Specification, sections 9.5 and 9.6), so its cull is already a
        legal one. The exception is a tile whose bank line fails an uncorrectable read after the
        provisional culls behind it were confirmed, which leaves them standing over the samples that
        the poisoned writer never wrote. The model then allows every packet behind the victim that
        its provisional range culls. That range is formed from the tile's exact contents, which no
        record undercuts, so the model allows every cull that the block may make.
        """
        if not self.hiz_built or not coverage.any():
            return False
        fmt = surface.format
        codes = wh.packet_range(packet, fmt)
        free = False
        if tile_key in self.provisional_poison_tiles or self.bank_victim(tile_key):
            self.provisional_poison_tiles.add(tile_key)
            provisional = self.provisional_ranges.get(tile_key)
            safe = state.safe_reject(face) or not fm.has_stencil(fmt)
            free = (not legal_cull and provisional is not None
                    and wh.hiz_test(state, mode, safe, codes, provisional) == wh.HIZ_CULLED)
            if free:
                # a confirmed provisional cull counts in CULLED_TILES and CULLED_SAMPLES
                self.hiz_counts["culled"][1] += 1
                self.hiz_counts["culled_samples"][1] += int(coverage.sum())

        # A writer that may be culled need not widen the range, and if it passes it may set a range of
        # its own, so the model narrows by its direct range and otherwise leaves the range alone.
        written = wh.written_codes(state, codes, fmt)
        if written is None or surface.depth_base in self.hiz_unreliable:
            return free
        stored = zbuffer.depth[packet.tile_y, packet.tile_x]
        exact = wh.value_codes(int(stored.min()), int(stored.max()), fmt)
        direct = self.direct_range(state, coverage, mode, codes, exact)
        current = self.provisional_ranges.get(tile_key)
        if direct is not None and legal_cull and current is not None:
            self.provisional_ranges[tile_key] = self.direct_range(state, coverage, mode, direct, current)
        elif direct is not None and not legal_cull:
            self.provisional_ranges[tile_key] = direct
        elif current is not None and not legal_cull:
            self.provisional_ranges[tile_key] = wh.union(current, written)
        return free

    @staticmethod
    def direct_range(state, coverage, mode, codes, record):
        """Direct range of a full-coverage EARLY writer over a record (rule 2 of section 9.6), or None."""
        if (mode != fm.MODE_EARLY or state.writes_depth or state.discards or state.stencil or state.bounds
                or codes[0] > codes[1] or not coverage.all()):
            return None
        func = fm.effective_depth_func(state.func, state.reverse_z)
        if func in (fm.CMP["LESS"], fm.CMP["LEQUAL"]):
            return min(record[0], codes[0]), min(record[1], codes[1])
        if func in (fm.CMP["GREATER"], fm.CMP["GEQUAL"]):
            return max(record[0], codes[0]), max(record[1], codes[1])
        return codes if func == fm.CMP["ALWAYS"] else None

    def bank_victim(self, tile_key):
        """The packet is the first one after an uncorrectable depth-cache bank injection on its tile."""
        for spec in getattr(self, "injections", []):
            if (spec["array"] == "dc_bank" and spec["cause"] and spec["key"] == tile_key and not spec["settled"]
                    and not any(line[0] == "T" for line in self.commands[spec["command_pos"]:])):
                return True
        return False

    def provisional_forget(self, base, rect):
        """A fast clear gives up the provisional ranges of the tiles it rewrites."""
        x0, y0, x1, y1 = rect
        for key in [key for key in self.provisional_ranges if key[0] == base
                    and x0 <= key[1] <= x1 and y0 <= key[2] <= y1]:
            del self.provisional_ranges[key]
        self.provisional_poison_tiles = {key for key in self.provisional_poison_tiles if not (
            key[0] == base and x0 <= key[1] <= x1 and y0 <= key[2] <= y1)}

    # -------------------------------------------------------------------------
    # Events and testbench actions
    # -------------------------------------------------------------------------

    def item_fence(self, item):
        self.fence_value = item.value
        self.fence_seen = True
        self.event(EVT_FENCE, item.value, item.irq)

    def item_query_begin(self, item):
        self.event(EVT_QUERY_BEGIN, item.value)
        self.queries_active.add(item.value)
        self.query_counts[item.value] = [0, 0]
        self.queries_done.pop(item.value, None)

    def item_query_end(self, item):
        self.event(EVT_QUERY_END, item.value)
        self.queries_active.discard(item.value)
        self.queries_done[item.value] = self.query_counts[item.value]

    def flush_started(self):
        """Packets after a flush command wait at the port until it completes (interface section 13.1),
        so a failing tile that is dirty at the command is poisoned for every one of them."""
        for _cause, direction, key, _low, _high in self.fault_specs:
            if direction == "write" and key in self.wb_error_tiles and key in self.wb_dirty:
                self.wb_error_tiles[key] = "failed"
                self.wb_poisoned.add(key)

    def write_meets_range(self, key, low, lines, cleared):
        """Whether the tile's write-back sends a burst into the failing range that starts at low.

        A tile that memory holds as RAW and that encodes as RAW again is written in its written lines
        only (interface sections 9.7 and 10.1), so a D32F S8 range on a plane that no draw has written
        since the last write-back meets no burst. A tile that encodes as one block writes the depth
        plane alone, and every other tile is written whole.
        """
        surface = self.regions[key[0]]
        if surface.format != fm.FMT_D32FS8:
            return True
        zbuffer = self.zbuffers[key[0]]
        tx, ty = key[1], key[2]
        stencil_range = low >= surface.stencil_base
        raw = ws.encode_block(zbuffer.depth[ty, tx], zbuffer.stencil[ty, tx], surface.format, surface.samples,
                              compress=bool(surface.compress))[0] == fm.TSTATE_RAW
        if not raw:
            return not stencil_range
        memory = self.tstate_memory.get(key[0])
        if key in cleared or (memory is not None and memory[ty, tx]):
            return True
        return any(part == int(stencil_range) for part, _ in lines)

    def write_range_met(self, key, lines, cleared):
        return any(self.write_meets_range(key, low, lines, cleared)
                   for _cause, direction, spec_key, low, _high in self.fault_specs
                   if direction == "write" and spec_key == key)

    def failed_write_image(self, key, low):
        """Memory image of a tile whose write-back failed on the range starting at low.

        A raw D32F S8 tile is written as a depth plane and a stencil plane, and the plane outside the
        failing range is still written (interface section 12.3). The buffer holds what it wrote, because
        after the failure the tile takes no stencil draw and no depth draw that the model applies. A
        tile that encodes as one block keeps both planes.
        """
        surface = self.regions[key[0]]
        zbuffer = self.zbuffers[key[0]]
        tx, ty = key[1], key[2]
        depth, stencil = self.preload_image[key]
        split = surface.format == fm.FMT_D32FS8 and ws.encode_block(
            zbuffer.depth[ty, tx], zbuffer.stencil[ty, tx], surface.format, surface.samples,
            compress=bool(surface.compress))[0] == fm.TSTATE_RAW
        stencil_range = split and low >= surface.stencil_base
        if not stencil_range:
            zbuffer.depth[ty, tx] = depth
        if not split or stencil_range:
            zbuffer.stencil[ty, tx] = stencil

    def item_flush(self, _item):
        wz_inject.settle(self)
        clean = getattr(_item, "clean", 0)
        self.emit("F %d %d" % (len(self.checkpoints), self.segment_quads) + (" 1" if clean else ""))
        self.written_since_flush = set()
        self.poison_neutral = {}
        segment_lines, self.segment_lines = self.segment_lines, {}
        segment_cleared, self.segment_cleared = self.segment_cleared, set()
        # a failed write-back leaves memory as it was, and every failing fill or write-back is logged
        expected_faults = []
        failed_lines = set()
        remaining = []
        for spec in self.fault_specs:
            cause, direction, key, low, high = spec
            line = (key[0], low)
            fields = self.record_fields.get(spec, "")
            # One record per failing burst (interface section 12.3). A fill of a raw tile is one burst
            # per 512 bytes, and any number of fills may fail. A write-back moves each run of dirty
            # lines as bursts of up to 512 bytes, and a tile whose write-back fails is poisoned and
            # never written again, so its records are bounded by one write-back: one per 512 bytes
            # when the segment's exact packets wrote every line of the range, one per two lines
            # otherwise. The first record takes the expectation and the next ones the optional
            # extras, so a full FIFO may drop at most the bound in all, and a record beyond the
            # bound of a write-back is unexpected.
            lines64 = (high - low + 1) // 64
            if cause not in (FAULT_AXI_SLVERR, FAULT_AXI_DECERR):
                bursts = 0
            elif direction == "read":
                bursts = -(-lines64 // 8)
            else:
                surface = self.regions[key[0]]
                plane = int(surface.format == fm.FMT_D32FS8 and low >= surface.stencil_base)
                written = {line for part, line in segment_lines.get(key, set()) if part == plane}
                bursts = -(-lines64 // 8) if len(written) == lines64 else -(-lines64 // 2)

            def expect_records(optional, fields=""):
                if bursts == 0 or (bursts == 1 and direction == "read"):
                    expected_faults.append((cause, key, low, high, optional + fields))
                    return
                expected_faults.append((cause, key, low, high, optional + " once" + fields))
                expected_faults.extend([(cause, key, low, high, " optional once" + fields)] * (bursts - 1))
                # a fast clear ends the poisoning, so a tile cleared in the segment can fail again
                if direction == "read" or key in segment_cleared:
                    expected_faults.pop()
                    expected_faults.append((cause, key, low, high, " optional" + fields))

            if direction == "read" and cause in (FAULT_AXI_SLVERR, FAULT_AXI_DECERR) and key in self.read_failed:
                # the tile stays poisoned, and a poisoned descriptor makes no tile access. A dropped HiZ
                # line loses the poison code (interface section 12.4), so the tile may be filled again.
                if key[0] in self.hiz_maybe_unreliable and (key in self.touched or key in self.touched_maybe):
                    expected_faults.append((cause, key, low, high, " optional" + fields))
            elif direction == "read" and key in self.touched:
                expect_records("", fields)
                if cause in (FAULT_AXI_SLVERR, FAULT_AXI_DECERR) and self.hiz_built:
                    self.read_failed.add(key)
            elif direction == "read" and key in self.touched_maybe:
                # every packet of the tile may have been culled, so the fill may never have been read
                expect_records(" optional", fields)
            if direction == "write" and key in self.changed and self.wb_error_tiles.get(key) != "failed" and \
                    not self.write_meets_range(key, low, segment_lines.get(key, set()), segment_cleared):
                # the write-back succeeds, and memory holds the buffer's image from here on
                self.wb_error_tiles[key] = "clean"
                self.preload_image[key] = self.zbuffers[key[0]].snapshot_tile(key[1], key[2])
            elif direction == "write" and (key in self.changed or key in self.wb_dirty):
                # a tile made dirty for the first time fails at least once, by eviction or by this flush,
                # but a tile left poisoned by an earlier failure may have nothing left to write back
                required = key in self.wb_first_dirty
                expect_records("" if required else " optional")
                if key in self.wb_error_tiles and key in self.wb_dirty:
                    self.wb_error_tiles[key] = "failed"
                    # the flush ends after the failed write, so HiZ holds the poison code from here on
                    self.wb_poisoned.add(key)
                self.failed_write_image(key, low)
            if direction in ("block", "blockoptional") and (key in self.touched or key in self.touched_maybe):
                required = direction == "block" and key in self.touched
                expected_faults.append((cause, key, low, high, "" if required else " optional"))
                remaining.append((cause, "blockdone", key, low, high))
                continue
            if direction == "blockdone":
                # a failed fill of the block is logged again only after a dropped HiZ line lost the
                # tile's poison code (interface section 12.4)
                if key[0] in self.hiz_maybe_unreliable and (key in self.touched or key in self.touched_maybe):
                    expected_faults.append((cause, key, low, high, " optional"))
                remaining.append(spec)
                continue
            if direction in ("ttabclear", "tagloss"):
                expected_faults.append((cause, key, low, high, ""))
                continue
            if direction == "ttabread":
                # one record per failing burst, whichever tile's request it served
                lines = {(key[0], line) for line in spec_lines(low, self.regions[key[0]])}
                if lines & self.ttab_failed_read:
                    expected_faults.append((cause, (key[0], 0xFFF, 0xFFF), low, high, ""))
                remaining.append(spec)
                continue
            if direction == "hizread" and line in self.hiz_touched_lines:
                expected_faults.append((cause, key, low, high, ""))
                continue
            if direction == "ttabwrite" and self.tstate_line_dirty(key):
                # the line stays resident and dirty, so memory keeps the old states until the next flush
                expected_faults.append((cause, (key[0], 0xFFF, 0xFFF), low, high, ""))
                failed_lines.add(self.tstate_line(key))
                continue
            if direction == "ttabcommit":
                expected_faults.append((cause, (key[0], 0xFFF, 0xFFF), low, high, ""))
                continue
            if direction == "ttabonce" and key in self.touched:
                expected_faults.append((cause, key, low, high, " once"))
                continue
            if direction == "ttabevery":
                surface = self.regions[key[0]]
                lines = -(-surface.tiles_w * surface.tiles_h // wz_inject.TSTATE_LINE_TILES)
                dirty = any(self.tstate_line_dirty((key[0],) + self.line_tile(surface, line)) for line in range(lines))
                if dirty:
                    self.unchecked_surfaces.add(key[0])
                expected_faults.append((cause, (key[0], 0xFFF, 0xFFF), low, high,
                                        " once" if dirty else " optional once"))
                expected_faults += [(cause, (key[0], 0xFFF, 0xFFF), low, high, " optional once")] * TTAB_EVERY_RECORDS
                remaining.append(spec)
                continue
            if direction == "hizevery":
                # one record per failed line write, far more than the FIFO holds, so all but the first
                # are optional and account for the dropped ones
                written = any(base == key[0] for base, _ in self.hiz_written_lines)
                if written:
                    self.hiz_maybe_unreliable.add(key[0])
                expected_faults.append((cause, (key[0], 0xFFF, 0xFFF), low, high,
                                        " once" if written else " optional once"))
                expected_faults += [(cause, (key[0], 0xFFF, 0xFFF), low, high, " optional once")] * HIZ_EVERY_RECORDS
                remaining.append(spec)
                continue
            if direction == "hizwrite" and line in self.hiz_written_lines:
                # a line write-back names no single tile
                expected_faults.append((cause, (key[0], 0xFFF, 0xFFF), low, high, ""))
                continue
            remaining.append(spec)
        self.fault_specs = remaining
        # the depth cache sends its poison requests before the flush completes, so HiZ holds the poison
        # code of every tile poisoned so far (interface sections 12.2 and 13.1)
        self.hiz_poison_known |= self.poison_accessed | self.wb_poisoned
        self.touched = set()
        self.touched_maybe = set()
        self.changed = set()
        self.wb_dirty = set()
        self.wb_first_dirty = set()
        self.segment_tiles = set()
        self.hiz_written_lines = set()
        self.ttab_failed_read = set()
        for cause, key, low, high, optional in expected_faults:
            self.emit("K %d %03x %03x %010x %010x%s" % (cause, key[1], key[2], low, high, optional))
        overflow = self.bad_returns > FAULT_FIFO_DEPTH and not expected_faults and not self.watchdog
        for _ in range(0 if overflow else self.bad_returns):
            self.emit("K %d fff fff 0 0 once" % FAULT_BAD_RETURN)
        if overflow:
            self.emit("O %d %d" % (self.bad_returns, FAULT_BAD_RETURN))
        elif self.watchdog and (expected_faults or self.bad_returns):
            # watchdog records come with the others, and their number is checked against the overdue quads
            self.emit("K %d fff fff 0 0 optional" % FAULT_WATCHDOG)
            self.emit("J watchdog")
        elif self.watchdog:
            self.emit("Y")
        elif [fault for fault in expected_faults if "optional" not in fault[4]] or self.bad_returns:
            self.emit("J")
        elif expected_faults:
            self.emit("J optional")
        else:
            self.apb_read(REG_FAULT_COUNT, 0)
        self.bad_returns = 0
        self.staging_pending.clear()
        if self.fence_seen:
            self.apb_read(REG_FENCE, self.fence_value)
        self.counter_checks()
        if self.scene.options.get("check_fills") == "1":
            self.fill_check()
        self.emit("C")
        for slot, (low, high) in sorted(self.queries_done.items()):
            self.apb_range(REG_QUERY_BASE + 4 * slot, None, low, high)
        if self.queries_done or self.queries_active:
            done = sum(1 << s for s in self.queries_done)
            active = sum(1 << s for s in self.queries_active)
            self.apb_read(REG_QUERY_STATUS, active | (done << 8), 0xFFFF)
        regions = []
        for key, zbuffer in self.zbuffers.items():
            if key in self.unchecked_surfaces:
                continue
            depth, stencil = zbuffer.snapshot()
            surface = self.regions[key]
            memory = self.tstate_memory.setdefault(key, zbuffer.cleared.copy())
            kept = np.zeros(zbuffer.cleared.shape, dtype=bool)
            for base, line_index in failed_lines:
                if base == key:
                    kept |= self.tstate_line_mask(surface, line_index)
            # tiles whose state line failed to reach memory read back through the old states
            stale = kept & memory
            depth[stale] = self.current_clear(key, surface)[0]
            stencil[stale] = self.current_clear(key, surface)[1]
            self.tstate_memory[key] = np.where(kept, memory, zbuffer.cleared)
            bad_blocks = {(tile[1], tile[2]) for tile, block in self.block_tiles.items()
                          if tile[0] == key and block["bad"] and block["touches"] == 0}
            raw_tiles = {(tile[1], tile[2]) for tile in self.raw_tiles if tile[0] == key}
            regions.append({"surface": surface, "depth": depth, "stencil": stencil, "bad_blocks": bad_blocks,
                            "raw_tiles": raw_tiles,
                            "clear_depth": self.current_clear(key, surface)[0],
                            "clear_stencil": self.current_clear(key, surface)[1]})
        self.checkpoints.append({"segment": self.segment, "regions": regions})
        self.raw_tiles = set()

    def tstate_line(self, key):
        surface = self.regions[key[0]]
        index = fm.tile_index(key[1], key[2], surface.log2_w, surface.log2_h)
        return key[0], index // wz_inject.TSTATE_LINE_TILES

    def line_tile(self, surface, line_index):
        """Coordinates of one tile of a tile-state line."""
        for ty in range(surface.tiles_h):
            for tx in range(surface.tiles_w):
                if fm.tile_index(tx, ty, surface.log2_w, surface.log2_h) // wz_inject.TSTATE_LINE_TILES == line_index:
                    return tx, ty
        raise SceneError("tile-state line %d holds no tile" % line_index)

    def tstate_line_mask(self, surface, line_index):
        mask = np.zeros((surface.tiles_h, surface.tiles_w), dtype=bool)
        for ty in range(surface.tiles_h):
            for tx in range(surface.tiles_w):
                index = fm.tile_index(tx, ty, surface.log2_w, surface.log2_h)
                mask[ty, tx] = index // wz_inject.TSTATE_LINE_TILES == line_index
        return mask

    def tstate_line_dirty(self, key):
        """Whether a tile of the key's state line changed its cleared flag since memory last took the line."""
        surface = self.regions[key[0]]
        mask = self.tstate_line_mask(surface, self.tstate_line(key)[1])
        memory = self.tstate_memory.get(key[0])
        cleared = self.zbuffers[key[0]].cleared
        return memory is not None and bool((mask & (memory != cleared)).any())

    def fill_check(self):
        """TILES_FILLED counts one fill per drawn tile while nothing can be evicted or dropped."""
        for item in self.scene.items:
            if item.kind in ("clear", "abort", "reset", "error", "inject", "preload_block"):
                raise SceneError("check_fills takes no %s, which can drop or refill a tile" % item.kind)
        tiles = self.fill_tiles | self.fill_tiles_maybe
        total = 0
        for base, _, _ in tiles:
            surface = self.regions[base]
            total += fm.raw_tile_bytes(surface.format, surface.samples)
            if surface.format == fm.FMT_D32FS8:
                total += 64 * surface.samples
        if total > DCACHE_MIN_BYTES:
            raise SceneError("check_fills needs every drawn tile to fit the smallest depth cache")
        self.apb_range(REG_CNT_BASE + 4 * CNT_TILES_FILLED, None, len(self.fill_tiles), len(tiles),
                       "tiles_filled")

    def counter_checks(self):
        """Counters that depend on culling are checked within what HiZ may legally do."""
        culled = self.hiz_counts["culled"]
        self.apb_range(REG_CNT_BASE + 4 * CNT_CULLED_TILES, None, culled[0], culled[1], "hiz_culled_tiles")
        self.exact_culls_at_flush = self.exact_culls
        samples = self.hiz_counts["culled_samples"]
        self.apb_range(REG_CNT_BASE + 4 * CNT_CULLED_SAMPLES, None, samples[0], samples[1])
        accepted = self.hiz_counts["accepted"]
        self.apb_range(REG_CNT_BASE + 4 * CNT_ACCEPTED_TILES, None, accepted[0], accepted[1])
        for index, name in sorted(COUNTER_NAMES.items()):
            low, high = self.counts[name]
            if name == "killed":
                # culled samples are not killed by the early test, so the two counters are checked as a sum
                self.apb_range(REG_CNT_BASE + 4 * index, REG_CNT_BASE + 4 * CNT_CULLED_SAMPLES, low, high)
            elif low == high:
                self.apb_read(REG_CNT_BASE + 4 * index, low)
            else:
                self.apb_range(REG_CNT_BASE + 4 * index, None, low, high)
        low, high = getattr(self, "ecc_after_flush", (0, 0))
        if high:
            # a corrected error in write-back data is counted during the flush
            self.apb_range(REG_CNT_BASE + 4 * 8, None, low, high)
            self.apb_write(REG_CNT_BASE + 4 * 8, 0)
            self.ecc_after_flush = (0, 0)
        else:
            self.apb_read(REG_CNT_BASE + 4 * 8, 0)
        parity = getattr(self, "dirty_parity_after_flush", 0)
        self.apb_read(REG_CNT_BASE + 4 * CNT_DIRTY_PARITY, parity)
        if parity:
            self.apb_write(REG_CNT_BASE + 4 * CNT_DIRTY_PARITY, 0)
            self.dirty_parity_after_flush = 0
        self.apb_read(REG_CNT_BASE + 4 * 15, 0)

    def apb_range(self, addr, second, low, high, label="-"):
        """Register value, or the sum of two registers, within [low, high]."""
        self.emit("N %03x %03x %08x %08x %s" % (addr, 0xFFF if second is None else second, low & 0xFFFFFFFF,
                                                high & 0xFFFFFFFF, label))

    def current_clear(self, key, fallback):
        for surface in self.surfaces.values():
            if surface.depth_base == key:
                return surface.clear_value(), surface.clear_stencil
        return fallback.clear_value(), fallback.clear_stencil

    def item_reset(self, item):
        if self.block_tiles:
            raise SceneError("a scene with preloaded blocks takes no reset")
        keep = getattr(item, "keep", 0)
        self.emit("X %d %08x" % (item.delay, RESET_FENCE + self.segment) + (" 1" if keep else ""))
        self.reset_segment()
        # the old quad that the shader returns after the reset is one more bad return
        if keep:
            self.bad_returns += 1

    def reset_segment(self):
        self.abort_unpredicted = False
        self.raw_tiles = set()
        self.written_since_flush = set()
        self.segment += 1
        self.segment_quads = 0
        self.poisoned_tiles = set()
        self.poison_neutral = {}
        self.preload_image = {}
        self.fault_specs = []
        self.touched = set()
        self.changed = set()
        self.wb_error_tiles = {}
        self.wb_poisoned = set()
        self.wb_dirty = set()
        self.wb_first_dirty = set()
        self.segment_tiles = set()
        self.expect.append("S")
        # after reset the memory image is loaded again and the tables are empty
        self.zbuffers = {}
        self.regions = {}
        self.staging_pending.clear()
        self.queries_active.clear()
        self.queries_done.clear()
        self.counts = {name: [0, 0] for name in COUNTERS}
        self.hiz_counts = {name: [0, 0] for name in HIZ_COUNTERS}
        self.hiz = {}
        self.hiz_lines = set()
        self.hiz_lost = False
        self.hiz_unreliable = set()
        self.hiz_maybe_unreliable = set()
        self.poison_reached = set()
        self.poison_accessed = set()
        self.hiz_poison_known = set()
        self.ttab_lost = set()
        self.drawn_tiles = set()
        self.exact_culls = 0
        self.segment_tag_items.append([])
        self.segment_entry_items.append([])
        self.segment_provisional_items.append(set())
        self.provisional_ranges = {}
        self.provisional_poison_tiles = set()
        self.touched = set()
        self.touched_maybe = set()
        self.changed = set()
        self.watchdog = 0
        self.bad_returns = 1
        self.fence_value = RESET_FENCE + self.segment - 1
        self.fence_seen = True
        surfaces, states = self.surfaces, self.states
        self.surfaces, self.states = {}, {}
        for surface in self.scene_regions.values():
            self.region_init(surface)
        for index, surface in sorted(surfaces.items()):
            self.staging(("surface", index), REG_SURF_BASE + ENTRY_STRIDE * index, surface_words(surface))
            self.event(EVT_SURF_COMMIT, index)
            self.commit_surface(index, surface)
            # the reloaded image leaves its tiles cleared, and they read as the clear value staged again
            zbuffer = self.zbuffers[surface.depth_base]
            zbuffer.depth[zbuffer.cleared] = surface.clear_value()
            zbuffer.stencil[zbuffer.cleared] = surface.clear_stencil
        # the preloaded tiles are replayed into the committed surfaces, which they need for their layout
        for preload in list(self.preloads):
            self.replay_preload(preload)
        for index, state in sorted(states.items()):
            self.staging(("state", index), REG_DRAW_BASE + ENTRY_STRIDE * index, draw_state_words(state))
            self.event(EVT_DRAW_COMMIT, index)
            self.states[index] = state

    def item_error(self, item):
        if self.packets_sent:
            raise SceneError("error ranges must come before the first draw")
        surface = self.surfaces[item.index]
        index = fm.tile_index(item.tile_x, item.tile_y, surface.log2_w, surface.log2_h)
        key = (surface.depth_base, item.tile_x, item.tile_y)
        cause = FAULT_AXI_SLVERR if item.response == "SLVERR" else FAULT_AXI_DECERR
        if key in self.block_tiles and not (item.obj == "ttab" and getattr(item, "once", False)):
            block = self.block_tiles[key]
            if item.direction != "read" or item.obj != "depth":
                raise SceneError("an error range on a block tile is a depth read error")
            block["axi"] = cause
            self.error_ranges.append((item.response, "read", block["low"], block["high"], 0))
            if CODEC_BUILT_IN_RELEASE:
                spec = (FAULT_CODEC_REJECT, "block", key, block["low"], block["high"])
                if spec in self.fault_specs and not block["bad"]:
                    self.fault_specs.remove(spec)
                self.fault_specs.append((cause, "block", key, block["low"], block["high"]))
            else:
                # the fill may still read the block before it is rejected
                self.fault_specs.append((cause, "blockoptional", key, block["low"], block["high"]))
            return
        if item.obj == "ttab" and item.direction == "read" and getattr(item, "once", False):
            # only the first read of the beat fails, and it is made for the named tile's HiZ line fill, so
            # that tile alone is installed poisoned with state RAW and its HiZ record takes the poison code
            if key not in self.block_tiles:
                raise SceneError("a tile-state read error with once needs a preloaded block on the tile")
            low = (surface.tstate_base + (index // wz_inject.TSTATE_LINE_TILES) * 16) & ~31
            high = low + 31
            self.error_ranges.append((item.response, "read", low, high, 1))
            self.block_tiles[key]["axi"] = cause
            self.hiz_poisoned_tiles.add(key)
            self.fault_specs.append((cause, "ttabonce", key, low, high))
            return
        if item.obj == "ttab" and item.direction == "write" and getattr(item, "every", False):
            # every tile-table write of the surface fails, so its lines stay excluded and may be dropped
            # with their tile states lost, after which the surface's memory image is not predicted
            low = surface.tstate_base
            high = surface.tstate_base + ((surface.tiles_w * surface.tiles_h // 4 + 31) & ~31) - 1
            self.error_ranges.append((item.response, "write", low, high, 0))
            self.fault_specs.append((cause, "ttabevery", key, low, high))
            self.lost_state_surfaces.add(surface.depth_base)
            return
        if item.obj == "ttab" and item.direction == "read":
            # every read of the beat fails, so both state lines in it stay unreadable and every tile of
            # theirs that is drawn is installed poisoned
            low = (surface.tstate_base + (index // wz_inject.TSTATE_LINE_TILES) * 16) & ~31
            high = low + 31
            self.error_ranges.append((item.response, "read", low, high, 0))
            for line in spec_lines(low, surface):
                self.ttab_failed_lines.add((surface.depth_base, line))
                mask = self.tstate_line_mask(surface, line)
                for ty, tx in zip(*np.nonzero(mask)):
                    self.poisoned_tiles.add((surface.depth_base, int(tx), int(ty)))
                    self.hiz_poisoned_tiles.add((surface.depth_base, int(tx), int(ty)))
            self.fault_specs.append((cause, "ttabread", key, low, high))
            return
        if item.obj == "ttab":
            # one failing write of the 32-byte beat that holds the tile's state line
            if item.direction != "write":
                raise SceneError("a tile-table error range is a line write-back error")
            low = (surface.tstate_base + (index // wz_inject.TSTATE_LINE_TILES) * 16) & ~31
            high = low + 31
            self.error_ranges.append((item.response, "write", low, high, 1))
            self.fault_specs.append((cause, "ttabwrite", key, low, high))
            return
        if item.obj == "hiz" and item.direction == "write" and getattr(item, "every", False):
            # every HiZ write of the surface fails, so lines stay excluded and may be dropped in turn
            low = surface.hiz_base
            high = surface.hiz_base + ((surface.tiles_w * surface.tiles_h * 4 + 31) & ~31) - 1
            self.error_ranges.append((item.response, "write", low, high, 0))
            self.fault_specs.append((cause, "hizevery", key, low, high))
            return
        if key not in self.preload_image and not (item.obj == "hiz" and item.direction == "write"):
            raise SceneError("an error range needs a preloaded raw tile")
        if item.obj == "hiz":
            # one failing burst on the HiZ line; a fill poisons the tile that requested it
            if not self.hiz_built:
                raise SceneError("a HiZ error range needs option hiz=built")
            low = surface.hiz_base + (index // 8) * 32
            high = low + 31
            self.error_ranges.append((item.response, item.direction, low, high, 1))
            line = (surface.depth_base, index // 8)
            if item.direction == "read":
                self.hiz_error_lines[line] = key
                self.poisoned_tiles.add(key)
                self.hiz_poisoned_tiles.add(key)
            self.fault_specs.append((cause, "hiz" + item.direction, key, low, high))
            return
        if item.obj == "stencil":
            if item.direction == "write" and surface.compress:
                raise SceneError("a stencil write error range needs compression off, because a compressed"
                                 " tile writes no stencil plane")
            low = surface.stencil_base + index * 64 * surface.samples
            high = low + 64 * surface.samples - 1
        else:
            size = fm.raw_tile_bytes(surface.format, surface.samples)
            low = surface.depth_base + index * size
            high = low + size - 1
        self.error_ranges.append((item.response, item.direction, low, high, 0))
        self.fault_specs.append((cause, item.direction, key, low, high))
        if item.direction == "read":
            self.poisoned_tiles.add(key)
        else:
            self.wb_error_tiles[key] = "clean"

    def item_abort(self, item):
        """Abort in mid-traffic, or on an idle block.

        An abort that discards or invalidates marks every surface HiZ-unreliable until a fast clear
        covers it whole. With traffic in flight, what it drops is not predicted and a reset must follow.
        On a block left idle by a flush nothing is dropped, and the same holds for a discard after an
        idle point, so the scene goes on.
        """
        if item.discard:
            self.segment_abort_discard.add(self.segment)
        if item.reset:
            # a reset that lands while the abort runs ends it, and the segment starts again from memory
            if self.block_tiles:
                raise SceneError("a scene with preloaded blocks takes no reset")
            self.emit("Q %d %d %d %d %08x %d" % (item.discard, item.invalidate, item.delay, item.reset,
                                                RESET_FENCE + self.segment, item.access))
            self.reset_segment()
            return
        line = "Q %d %d %d 0 0 %d" % (item.discard, item.invalidate, item.delay, item.access)
        if self.scene.options.get("abort_dirty_bound") == "1":
            # every tile written since the last flush counts at its raw footprint
            line += " %d" % sum(self.raw_tile_lines(self.scene_regions[key[0]]) for key in self.written_since_flush)
        self.emit(line)
        self.written_since_flush = set()
        if not (item.discard or item.invalidate):
            return
        quiet = self.previous_kind == "flush" or (self.previous_kind == "idle" and not item.invalidate)
        if not quiet:
            self.abort_unpredicted = True
            return
        self.hiz_unreliable |= set(self.zbuffers)

    def item_busy(self, item):
        self.emit("I %d" % self.segment_quads)
        self.emit("W %s" % item.what)

    def item_watchdog(self, item):
        self.watchdog = item.bound
        self.emit("D %d" % item.bound)

    def item_apb(self, item):
        words = item.words
        error = "error" in words
        pairs = dict(w.split("=", 1) for w in words if "=" in w)
        addr = int(words[1], 0)
        if words[0] == "write":
            self.emit("%s %03x %08x %x" % ("B" if error else "A", addr, int(words[2], 0) & 0xFFFFFFFF,
                                          int(pairs.get("strb", "0xf"), 0)))
        elif error:
            self.emit("V %03x" % addr)
        else:
            self.apb_read(addr, int(words[2], 0), int(pairs.get("mask", "0xffffffff"), 0))

    def replay_preload(self, item):
        packets_sent = self.packets_sent
        self.packets_sent = False
        self.preloads.remove(item)
        self.item_preload(item)
        self.packets_sent = packets_sent

    # -------------------------------------------------------------------------
    # Run
    # -------------------------------------------------------------------------

    def run(self):
        handlers = {
            "surface": self.item_surface, "state": self.item_state, "clear": self.item_clear,
            "preload": self.item_preload, "preload_block": self.item_preload_block,
            "packet": self.item_packet, "fence": self.item_fence,
            "query_begin": self.item_query_begin, "query_end": self.item_query_end, "flush": self.item_flush,
            "reset": self.item_reset, "error": self.item_error, "apb": self.item_apb,
            "watchdog": self.item_watchdog, "abort": self.item_abort, "busy": self.item_busy,
            "inject": lambda item: wz_inject.arm(self, item),
        }
        self.scene_regions = {}
        self.previous_kind = None
        for item in self.scene.items:
            if self.abort_unpredicted and item.kind not in ("reset", "pause"):
                raise SceneError("a discarding or invalidating abort must be followed by a reset")
            if item.kind == "surface":
                self.scene_regions.setdefault(item.entry.depth_base, item.entry)
            if item.kind in handlers:
                handlers[item.kind](item)
            elif item.kind == "idle":
                self.emit("I %d" % self.segment_quads)
            elif item.kind == "bad_return":
                # with nothing in flight, no tag is outstanding
                self.emit("I %d" % self.segment_quads)
                self.emit("U")
                self.bad_returns += 1
            elif item.kind == "flush_async":
                self.emit("H")
                # the command races the raster queue unless an idle point has emptied it
                if self.previous_kind == "idle":
                    self.flush_started()
            elif item.kind == "sync":
                self.fence_sync()
            elif item.kind == "pause":
                self.emit("P %d" % item.cycles)
            elif item.kind == "latency":
                self.emit("I %d" % self.segment_quads)
                self.emit("L")
            elif item.kind == "measure" and item.what == "start":
                self.emit("M start")
            elif item.kind == "measure":
                self.emit("M stop %d" % self.segment_quads)
            else:
                raise SceneError("no handler for %s" % item.kind)
            self.previous_kind = item.kind
        if not self.checkpoints or self.scene.items[-1].kind != "flush":
            self.item_flush(None)
        self.emit("Z %d" % self.segment_quads)
        return self
