# =============================================================================
# wz_scene.py : Scene files and their expansion into tile packets
# =============================================================================

import copy
import shlex

import numpy as np

import wz_formats as fm
from wz_shader import Program

SUBPIXEL = 16
TILE_UNITS = 8 * SUBPIXEL
PLANE_A_MAX = (1 << 35) - 1
PLANE_BC_MAX = (1 << 31) - 1

REGION_BASE = 0x80_0000_0000
REGION_STRIDE = 0x0400_0000


class SceneError(Exception):
    pass


# =============================================================================
# Table entries
# =============================================================================

class Surface:
    FIELDS = ("format", "samples", "log2_w", "log2_h", "depth_base", "stencil_base", "hiz_base",
              "tstate_base", "compress", "clear_depth", "clear_stencil", "clear_x0", "clear_y0",
              "clear_x1", "clear_y1")

    def __init__(self, index):
        region = REGION_BASE + index * REGION_STRIDE
        self.format = fm.FMT_D24S8
        self.samples = 4
        self.log2_w = 3
        self.log2_h = 3
        self.depth_base = region
        self.stencil_base = region + 0x0100_0000
        self.hiz_base = region + 0x0200_0000
        self.tstate_base = region + 0x0300_0000
        self.compress = 0
        self.clear_depth = None
        self.clear_stencil = 0
        self.clear_x0 = 0
        self.clear_y0 = 0
        self.clear_x1 = 0
        self.clear_y1 = 0

    @property
    def tiles_w(self):
        return 1 << self.log2_w

    @property
    def tiles_h(self):
        return 1 << self.log2_h

    def clear_value(self):
        if self.clear_depth is None:
            return int(fm.zfix_to_format(fm.ZFIX_ONE, self.format))
        if self.format == fm.FMT_D16:
            return self.clear_depth & 0xFFFF
        if self.format == fm.FMT_D24S8:
            return self.clear_depth & 0xFFFFFF
        return self.clear_depth


class StencilFace:
    def __init__(self):
        self.func = fm.CMP["ALWAYS"]
        self.fail_op = fm.SOP["KEEP"]
        self.depth_fail_op = fm.SOP["KEEP"]
        self.pass_op = fm.SOP["KEEP"]
        self.ref = 0
        self.read_mask = 0xFF
        self.write_mask = 0xFF


class DrawState:
    def __init__(self):
        self.surface = 0
        self.depth_test = 1
        self.depth_write = 1
        self.func = fm.CMP["LESS"]
        self.reverse_z = 0
        self.stencil = 0
        self.bounds = 0
        self.cons_depth = fm.CONS_OFF
        self.writes_depth = 0
        self.discards = 0
        self.writes_storage = 0
        self.early_override = 0
        self.front = StencilFace()
        self.back = StencilFace()
        self.bounds_min = 0
        self.bounds_max = 0xFFFFFFFF
        self.vp_min = 0x00000000
        self.vp_max = fm.FLOAT_ONE_BITS
        self.query = 0

    def stencil_writes(self, face):
        return bool(self.stencil) and face.write_mask != 0 and (
            face.fail_op != fm.SOP["KEEP"] or face.depth_fail_op != fm.SOP["KEEP"]
            or face.pass_op != fm.SOP["KEEP"])

    def safe_reject(self, face):
        """A failing sample needs no stencil update (the condition for culling and early reject)."""
        return (not self.stencil) or face.write_mask == 0 or (
            face.fail_op == fm.SOP["KEEP"] and face.depth_fail_op == fm.SOP["KEEP"])

    def test_mode(self):
        # a disabled depth test is ALWAYS, which no conservative-depth mode keeps culling for
        func = fm.effective_depth_func(self.func, self.reverse_z) if self.depth_test else fm.CMP["ALWAYS"]
        keeps_culling = ((self.cons_depth == fm.CONS_GREATER_EQUAL and func in (fm.CMP["LESS"], fm.CMP["LEQUAL"]))
                         or (self.cons_depth == fm.CONS_LESS_EQUAL
                             and func in (fm.CMP["GREATER"], fm.CMP["GEQUAL"])))
        if self.writes_storage and not self.early_override:
            return fm.MODE_LATE
        if self.writes_depth:
            if self.cons_depth != fm.CONS_OFF and keeps_culling:
                return fm.MODE_EARLY_REJECT
            return fm.MODE_LATE
        if self.discards:
            return fm.MODE_EARLY_REJECT
        return fm.MODE_EARLY


# =============================================================================
# Stream items
# =============================================================================

class TilePacket:
    __slots__ = ("tile_x", "tile_y", "draw_idx", "back", "coverage", "plane_a", "plane_b", "plane_c",
                 "z_min", "z_max", "prim")

    def coverage_int(self):
        value = 0
        bits = np.flatnonzero(self.coverage.reshape(-1))
        for bit in bits:
            value |= 1 << int(bit)
        return value


class Item:
    """One ordered step of a scene: a packet, an event, a table write or a testbench action."""

    def __init__(self, kind, **fields):
        self.kind = kind
        self.__dict__.update(fields)


# =============================================================================
# Triangle setup
# =============================================================================

def round_div(num, den):
    """Round half up of num/den for den > 0."""
    return (2 * num + den) // (2 * den)


def setup_triangle(verts, surface, draw_idx, prim):
    """Tile packets of one triangle, in row-major tile order."""
    (x0, y0, z0), (x1, y1, z1), (x2, y2, z2) = verts
    area = (x1 - x0) * (y2 - y0) - (x2 - x0) * (y1 - y0)
    if area == 0:
        return []
    back = area < 0
    if back:
        (x1, y1, z1), (x2, y2, z2) = (x2, y2, z2), (x1, y1, z1)
        area = -area

    # plane through vertex 0, shared by every tile
    num_b = (z1 - z0) * (y2 - y0) - (z2 - z0) * (y1 - y0)
    num_c = (x1 - x0) * (z2 - z0) - (x2 - x0) * (z1 - z0)
    plane_b = round_div(num_b, area)
    plane_c = round_div(num_c, area)
    if abs(plane_b) > PLANE_BC_MAX or abs(plane_c) > PLANE_BC_MAX:
        raise SceneError("triangle %d is too steep for the plane format" % prim)
    vertex_z = [z0, z0 + plane_b * (x1 - x0) + plane_c * (y1 - y0), z0 + plane_b * (x2 - x0) + plane_c * (y2 - y0)]
    # covered samples lie in the vertex range before clamping, so it must stay inside [0, 1]
    if min(vertex_z) < 0 or max(vertex_z) > fm.ZFIX_ONE:
        raise SceneError("triangle %d leaves [0, 1] at a vertex after plane rounding" % prim)
    z_min = min(vertex_z)
    z_max = max(vertex_z)

    # tiles of the bounding box, clipped to the surface
    tx0 = max(min(x0, x1, x2) // TILE_UNITS, 0)
    ty0 = max(min(y0, y1, y2) // TILE_UNITS, 0)
    tx1 = min(max(x0, x1, x2) // TILE_UNITS, surface.tiles_w - 1)
    ty1 = min(max(y0, y1, y2) // TILE_UNITS, surface.tiles_h - 1)
    if tx0 > tx1 or ty0 > ty1:
        return []
    samples = surface.samples
    off_x, off_y = fm.sample_offsets(samples)
    tys, txs = np.mgrid[ty0:ty1 + 1, tx0:tx1 + 1]
    txs = txs.reshape(-1)
    tys = tys.reshape(-1)
    sx = txs[:, None, None] * TILE_UNITS + off_x[None]
    sy = tys[:, None, None] * TILE_UNITS + off_y[None]

    # edge functions with the top-left rule
    covered = np.ones(sx.shape, dtype=bool)
    for (ax, ay), (bx, by) in (((x0, y0), (x1, y1)), ((x1, y1), (x2, y2)), ((x2, y2), (x0, y0))):
        dx = bx - ax
        dy = by - ay
        edge = dx * (sy - ay) - dy * (sx - ax)
        top_left = (dy == 0 and dx > 0) or dy < 0
        covered &= (edge >= 0) if top_left else (edge > 0)

    packets = []
    for t in range(len(txs)):
        if not covered[t].any():
            continue
        packet = TilePacket()
        packet.tile_x = int(txs[t])
        packet.tile_y = int(tys[t])
        packet.draw_idx = draw_idx
        packet.back = int(back)
        packet.coverage = np.zeros((64, 8), dtype=bool)
        packet.coverage[:, :samples] = covered[t]
        packet.plane_a = z0 + plane_b * (packet.tile_x * TILE_UNITS - x0) + plane_c * (packet.tile_y * TILE_UNITS - y0)
        if abs(packet.plane_a) > PLANE_A_MAX:
            raise SceneError("triangle %d plane A overflows at tile (%d, %d)" % (prim, packet.tile_x, packet.tile_y))
        packet.plane_b = plane_b
        packet.plane_c = plane_c
        packet.z_min = z_min
        packet.z_max = z_max
        packet.prim = prim
        packets.append(packet)
    return packets


# =============================================================================
# Parsing
# =============================================================================

def parse_int(text):
    return int(text, 0)


def parse_pixels(text):
    """Pixel coordinate to 1/16-pixel units."""
    return int(round(float(text) * SUBPIXEL))


def parse_depth(text):
    value = float(text)
    if not 0.0 <= value <= 1.0:
        raise SceneError("vertex depth %s outside [0, 1]" % text)
    return int(round(value * fm.ZFIX_ONE))


def parse_float_bits(text):
    if text.lower().startswith("0x"):
        return int(text, 16)
    return fm.float_to_bits(float(text))


def parse_enum(table, text):
    key = text.upper() if table is not fm.CONS_NAMES else text.lower()
    if key in table:
        return table[key]
    return parse_int(text)


STATE_KEYS = {
    "surface": parse_int, "depth_test": parse_int, "depth_write": parse_int,
    "func": lambda t: parse_enum(fm.CMP, t), "reverse_z": parse_int, "stencil": parse_int,
    "bounds": parse_int, "cons_depth": lambda t: parse_enum(fm.CONS_NAMES, t),
    "writes_depth": parse_int, "discards": parse_int, "writes_storage": parse_int,
    "early_override": parse_int, "bounds_min": parse_int, "bounds_max": parse_int,
    "vp_min": parse_float_bits, "vp_max": parse_float_bits, "query": parse_int,
}
FACE_KEYS = {
    "func": lambda t: parse_enum(fm.CMP, t), "fail": lambda t: parse_enum(fm.SOP, t),
    "zfail": lambda t: parse_enum(fm.SOP, t), "pass": lambda t: parse_enum(fm.SOP, t),
    "ref": parse_int, "read_mask": parse_int, "write_mask": parse_int,
}
FACE_ATTRS = {"func": "func", "fail": "fail_op", "zfail": "depth_fail_op", "pass": "pass_op",
              "ref": "ref", "read_mask": "read_mask", "write_mask": "write_mask"}
SURFACE_KEYS = {
    "format": lambda t: fm.FORMAT_NAMES[t.upper()], "samples": parse_int, "log2_w": parse_int,
    "log2_h": parse_int, "depth_base": parse_int, "stencil_base": parse_int, "hiz_base": parse_int,
    "tstate_base": parse_int, "compress": parse_int, "clear_depth": parse_int, "clear_stencil": parse_int,
}


def split_pairs(words):
    pairs = []
    for word in words:
        if "=" not in word:
            raise SceneError("expected key=value, got %r" % word)
        key, value = word.split("=", 1)
        pairs.append((key, value))
    return pairs


class Scene:
    """A parsed scene: ordered items plus the per-scene shader programs."""

    def __init__(self, name, seed=1, seed_override=None, sample_ceiling=None):
        self.name = name
        self.seed = seed if seed_override is None else seed_override
        self.seed_override = seed_override
        self.sample_ceiling = sample_ceiling
        self.clamped = []
        self.items = []
        self.programs = {}
        self.options = {}
        self.surfaces = {}
        self.states = {}
        self.prim = 0
        self.rng = np.random.default_rng(self.seed)

    # -------------------------------------------------------------------------
    # Table definitions
    # -------------------------------------------------------------------------

    def define_surface(self, index, pairs):
        surface = copy.deepcopy(self.surfaces.get(index, Surface(index)))
        for key, value in pairs:
            if key not in SURFACE_KEYS:
                raise SceneError("unknown surface field %r" % key)
            setattr(surface, key, SURFACE_KEYS[key](value))
        if surface.samples not in fm.SAMPLE_POSITIONS:
            raise SceneError("sample count %d" % surface.samples)
        if self.sample_ceiling is not None and surface.samples > self.sample_ceiling:
            self.clamped.append((index, surface.samples))
            surface.samples = self.sample_ceiling
        self.surfaces[index] = surface
        self.items.append(Item("surface", index=index, entry=copy.deepcopy(surface)))

    def define_state(self, index, pairs):
        state = copy.deepcopy(self.states.get(index, DrawState()))
        for key, value in pairs:
            if "." in key:
                face_name, field = key.split(".", 1)
                if face_name not in ("front", "back", "both") or field not in FACE_KEYS:
                    raise SceneError("unknown stencil field %r" % key)
                faces = [state.front, state.back] if face_name == "both" else [getattr(state, face_name)]
                for face in faces:
                    setattr(face, FACE_ATTRS[field], FACE_KEYS[field](value))
            elif key in STATE_KEYS:
                setattr(state, key, STATE_KEYS[key](value))
            else:
                raise SceneError("unknown draw-state field %r" % key)
        self.states[index] = state
        self.items.append(Item("state", index=index, entry=copy.deepcopy(state)))

    def define_program(self, index, pairs):
        program = Program()
        for key, value in pairs:
            if key == "discard":
                program.discard = parse_int(value)
            elif key == "depth":
                low, high = value.split(":")
                program.has_depth = 1
                program.depth_lo = parse_float_bits(low)
                program.depth_hi = parse_float_bits(high)
            elif key == "special":
                program.special = parse_int(value)
            else:
                raise SceneError("unknown program field %r" % key)
        if program.depth_lo > program.depth_hi or program.depth_hi >= 0x80000000:
            raise SceneError("program depth range must be non-negative and ordered")
        self.programs[index] = program

    # -------------------------------------------------------------------------
    # Geometry
    # -------------------------------------------------------------------------

    def add_triangle(self, draw_idx, verts):
        state = self.states.get(draw_idx)
        if state is None or state.surface not in self.surfaces:
            raise SceneError("draw with undefined draw state %d" % draw_idx)
        surface = self.surfaces[state.surface]
        packets = setup_triangle(verts, surface, draw_idx, self.prim)
        self.prim += 1
        for packet in packets:
            self.items.append(Item("packet", packet=packet))

    def add_rect(self, draw_idx, x0, y0, x1, y1, z00, z10, z01):
        z11 = z10 + z01 - z00
        corners = [(x0, y0, z00), (x1, y0, z10), (x1, y1, z11), (x0, y1, z01)]
        self.add_triangle(draw_idx, [corners[0], corners[1], corners[2]])
        self.add_triangle(draw_idx, [corners[0], corners[2], corners[3]])

    def add_mesh(self, draw_idx, x0, y0, x1, y1, cols, rows, zc, jitter):
        xs = np.linspace(x0, x1, cols + 1)
        ys = np.linspace(y0, y1, rows + 1)
        grid = {}
        for j in range(rows + 1):
            for i in range(cols + 1):
                x = int(round(xs[i]))
                y = int(round(ys[j]))
                if 0 < i < cols and 0 < j < rows and jitter:
                    x += int(self.rng.integers(-jitter, jitter + 1))
                    y += int(self.rng.integers(-jitter, jitter + 1))
                u = i / cols
                v = j / rows
                z = (zc[0] * (1 - u) * (1 - v) + zc[1] * u * (1 - v) + zc[2] * (1 - u) * v + zc[3] * u * v)
                grid[(i, j)] = (x, y, int(round(z)))
        for j in range(rows):
            for i in range(cols):
                a, b, c, d = grid[(i, j)], grid[(i + 1, j)], grid[(i + 1, j + 1)], grid[(i, j + 1)]
                if (i + j) % 2:
                    self.add_triangle(draw_idx, [a, b, c])
                    self.add_triangle(draw_idx, [a, c, d])
                else:
                    self.add_triangle(draw_idx, [a, b, d])
                    self.add_triangle(draw_idx, [b, c, d])

    def add_random(self, draw_idx, count, size_min, size_max, z_lo, z_hi, area, back_rate):
        ax0, ay0, ax1, ay1 = area
        for _ in range(count):
            while True:
                cx = int(self.rng.integers(ax0, ax1 + 1))
                cy = int(self.rng.integers(ay0, ay1 + 1))
                size = int(self.rng.integers(size_min, size_max + 1))
                verts = []
                for _v in range(3):
                    x = cx + int(self.rng.integers(-size, size + 1))
                    y = cy + int(self.rng.integers(-size, size + 1))
                    z = int(self.rng.integers(z_lo, z_hi + 1))
                    verts.append((x, y, z))
                (x0, y0, _), (x1, y1, _), (x2, y2, _) = verts
                area2 = (x1 - x0) * (y2 - y0) - (x2 - x0) * (y1 - y0)
                if abs(area2) < SUBPIXEL * SUBPIXEL:
                    continue
                want_back = self.rng.random() < back_rate
                if (area2 < 0) != want_back:
                    verts[1], verts[2] = verts[2], verts[1]
                try:
                    self.add_triangle(draw_idx, verts)
                except SceneError:
                    continue
                break

    def add_tiles(self, draw_idx, count, cover, depth, near):
        """Tile packets drawn directly, each a near-flat plane over a random share of the pixels.

        count is a number of packets on random tiles, or None for one full pass in row-major order.
        A share near[0] of the packets takes its depth from the range near[1:] instead.
        """
        state = self.states.get(draw_idx)
        if state is None or state.surface not in self.surfaces:
            raise SceneError("draw with undefined draw state %d" % draw_idx)
        surface = self.surfaces[state.surface]
        if count is None:
            tiles = [(tx, ty) for ty in range(surface.tiles_h) for tx in range(surface.tiles_w)]
        else:
            tiles = [(int(self.rng.integers(0, surface.tiles_w)), int(self.rng.integers(0, surface.tiles_h)))
                     for _ in range(count)]
        for tx, ty in tiles:
            z_lo, z_hi = depth
            if near is not None and self.rng.random() < near[0]:
                z_lo, z_hi = near[1], near[2]
            centre = int(self.rng.integers(z_lo, z_hi + 1))
            # a slope of at most 1/4096 of the range across the tile
            slope = fm.ZFIX_ONE // (4096 * TILE_UNITS)
            plane_b = int(self.rng.integers(-slope, slope + 1))
            plane_c = int(self.rng.integers(-slope, slope + 1))
            plane_a = centre - (plane_b + plane_c) * (TILE_UNITS // 2)
            corners = [plane_a + plane_b * x + plane_c * y for x in (0, TILE_UNITS) for y in (0, TILE_UNITS)]
            if min(corners) < 0 or max(corners) > fm.ZFIX_ONE:
                raise SceneError("tile depth range leaves [0, 1]")
            share = float(self.rng.uniform(cover[0], cover[1]))
            pixels = max(1, int(round(share * 64)))
            chosen = self.rng.permutation(64)[:pixels]
            packet = TilePacket()
            packet.tile_x, packet.tile_y = tx, ty
            packet.draw_idx = draw_idx
            packet.back = 0
            packet.coverage = np.zeros((64, 8), dtype=bool)
            packet.coverage[chosen, :surface.samples] = True
            packet.plane_a, packet.plane_b, packet.plane_c = plane_a, plane_b, plane_c
            packet.z_min, packet.z_max = min(corners), max(corners)
            packet.prim = self.prim
            self.prim += 1
            self.items.append(Item("packet", packet=packet))

    # -------------------------------------------------------------------------
    # Lines
    # -------------------------------------------------------------------------

    def parse_line(self, words):
        op = words[0]
        args = words[1:]
        if op == "seed":
            self.seed = parse_int(args[0]) if self.seed_override is None else self.seed_override
            self.rng = np.random.default_rng(self.seed)
        elif op == "rng":
            self.rng = np.random.default_rng(parse_int(args[0]))
        elif op == "option":
            for key, value in split_pairs(args):
                self.options[key] = value
        elif op == "surface":
            self.define_surface(parse_int(args[0]), split_pairs(args[1:]))
        elif op == "state":
            self.define_state(parse_int(args[0]), split_pairs(args[1:]))
        elif op == "program":
            self.define_program(parse_int(args[0]), split_pairs(args[1:]))
        elif op == "clear":
            index = parse_int(args[0])
            surface = self.surfaces[index]
            rect = [parse_int(a) for a in args[1:5]] if len(args) >= 5 else [
                0, 0, surface.tiles_w - 1, surface.tiles_h - 1]
            pairs = split_pairs(args[5:] if len(args) >= 5 else args[1:])
            self.items.append(Item("clear", index=index, rect=rect, pairs=pairs))
        elif op == "preload":
            index = parse_int(args[0])
            rect = [parse_int(a) for a in args[1:5]]
            self.items.append(Item("preload", index=index, rect=rect))
        elif op == "preload_block":
            index = parse_int(args[0])
            pairs = dict(split_pairs(args[4:]))
            if args[3].lower() not in ("c41", "c21"):
                raise SceneError("preload_block takes c41 or c21")
            self.items.append(Item("preload_block", index=index, tile_x=parse_int(args[1]),
                                   tile_y=parse_int(args[2]), state=args[3].lower(), bad=pairs.get("bad"),
                                   depth=parse_depth(pairs.get("z", "0.6"))))
        elif op == "tri":
            draw_idx = parse_int(args[0])
            values = args[1:10]
            verts = [(parse_pixels(values[3 * k]), parse_pixels(values[3 * k + 1]), parse_depth(values[3 * k + 2]))
                     for k in range(3)]
            self.add_triangle(draw_idx, verts)
        elif op == "rect":
            draw_idx = parse_int(args[0])
            x0, y0, x1, y1 = (parse_pixels(a) for a in args[1:5])
            z00 = parse_depth(args[5])
            z10 = parse_depth(args[6]) if len(args) > 6 else z00
            z01 = parse_depth(args[7]) if len(args) > 7 else z00
            self.add_rect(draw_idx, x0, y0, x1, y1, z00, z10, z01)
        elif op == "mesh":
            draw_idx = parse_int(args[0])
            x0, y0, x1, y1 = (parse_pixels(a) for a in args[1:5])
            cols, rows = parse_int(args[5]), parse_int(args[6])
            zc = [parse_depth(a) for a in args[7:11]]
            jitter = parse_pixels(args[11]) if len(args) > 11 else 0
            self.add_mesh(draw_idx, x0, y0, x1, y1, cols, rows, zc, jitter)
        elif op == "random":
            draw_idx = parse_int(args[0])
            count = parse_int(args[1])
            size_min, size_max = parse_pixels(args[2]), parse_pixels(args[3])
            z_lo, z_hi = parse_depth(args[4]), parse_depth(args[5])
            pairs = dict(split_pairs(args[6:]))
            state = self.states[draw_idx]
            surface = self.surfaces[state.surface]
            area = [0, 0, surface.tiles_w * TILE_UNITS - 1, surface.tiles_h * TILE_UNITS - 1]
            if "area" in pairs:
                area = [parse_pixels(v) for v in pairs["area"].split(",")]
            back_rate = float(pairs.get("back", "0"))
            self.add_random(draw_idx, count, size_min, size_max, z_lo, z_hi, area, back_rate)
        elif op == "tiles":
            # tiles <draw> <count|each> <cover_lo> <cover_hi> <z_lo> <z_hi> [near=share,z_lo,z_hi]
            draw_idx = parse_int(args[0])
            count = None if args[1] == "each" else parse_int(args[1])
            cover = (float(args[2]), float(args[3]))
            if not 0.0 < cover[0] <= cover[1] <= 1.0:
                raise SceneError("tile coverage share outside (0, 1]")
            depth = (parse_depth(args[4]), parse_depth(args[5]))
            pairs = dict(split_pairs(args[6:]))
            near = None
            if "near" in pairs:
                values = pairs["near"].split(",")
                near = (float(values[0]), parse_depth(values[1]), parse_depth(values[2]))
            self.add_tiles(draw_idx, count, cover, depth, near)
        elif op in ("fence", "query_begin", "query_end"):
            self.items.append(Item(op, value=parse_int(args[0]), irq=int(len(args) > 1 and args[1] == "irq")))
        elif op == "watchdog":
            self.items.append(Item("watchdog", bound=parse_int(args[0])))
        elif op == "flush":
            if args and args != ["clean"]:
                raise SceneError("flush takes only the word clean")
            self.items.append(Item(op, clean=int(bool(args))))
        elif op in ("idle", "sync", "bad_return", "flush_async"):
            self.items.append(Item(op))
        elif op == "reset":
            pairs = dict(split_pairs(args[1:]))
            self.items.append(Item("reset", delay=parse_int(args[0]) if args else 0,
                                   keep=parse_int(pairs.get("keep", "0"))))
        elif op == "pause":
            self.items.append(Item("pause", cycles=parse_int(args[0])))
        elif op == "empty":
            # a tile packet with no covered sample, which the block drops
            packet = TilePacket()
            packet.tile_x, packet.tile_y = parse_int(args[1]), parse_int(args[2])
            packet.draw_idx = parse_int(args[0])
            packet.back = 0
            packet.coverage = np.zeros((64, 8), dtype=bool)
            packet.plane_a, packet.plane_b, packet.plane_c = 0, 0, 0
            packet.z_min, packet.z_max = 0, 0
            packet.prim = self.prim
            self.items.append(Item("packet", packet=packet))
        elif op == "apb":
            self.items.append(Item("apb", words=args))
        elif op == "error":
            self.items.append(Item("error", direction=args[0], response=args[1].upper(), index=parse_int(args[2]),
                                   tile_x=parse_int(args[3]), tile_y=parse_int(args[4]),
                                   obj=args[5] if len(args) > 5 else "depth",
                                   every=len(args) > 6 and args[6] == "every",
                                   once=len(args) > 6 and args[6] == "once"))
        elif op == "abort":
            pairs = dict(split_pairs(args))
            self.items.append(Item("abort", discard=parse_int(pairs.get("discard", "0")),
                                   invalidate=parse_int(pairs.get("invalidate", "0")),
                                   delay=parse_int(pairs.get("delay", "0")),
                                   reset=parse_int(pairs.get("reset", "0")),
                                   access=parse_int(pairs.get("access", "0"))))
        elif op == "busy":
            self.items.append(Item("busy", what=args[0]))
        elif op == "inject":
            from wz_inject import parse as parse_inject
            self.items.append(Item("inject", spec=parse_inject(args)))
        elif op == "latency":
            self.items.append(Item("latency"))
        elif op == "measure":
            self.items.append(Item("measure", what=args[0]))
        else:
            raise SceneError("unknown scene command %r" % op)


def load_scene(path, name=None, seed=None, sample_ceiling=None):
    """A scene file, optionally with its seed replaced and its sample counts clamped to a ceiling."""
    scene = Scene(name or path, seed_override=seed, sample_ceiling=sample_ceiling)
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            text = line.split("#", 1)[0].strip()
            if not text:
                continue
            try:
                scene.parse_line(shlex.split(text))
            except (SceneError, KeyError, ValueError, IndexError) as error:
                raise SceneError("%s:%d: %s" % (path, number, error)) from error
    return scene
