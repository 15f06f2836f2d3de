# =============================================================================
# wz_inject.py : Array error injection and its predicted outcome
# =============================================================================

import numpy as np

import wz_formats as fm
from wz_scene import SceneError

REG_IRQ_STATUS = 0x010
REG_IRQ_ENABLE = 0x014
REG_ECC_CORRECTED = 0x040 + 4 * 8
IRQ_FAULT = 0x1

FAULT_ECC_DCACHE = 1
FAULT_ECC_HIZ = 2
FAULT_ECC_TTAB = 3
FAULT_PARITY_ORDER = 7
FAULT_PARITY_HAZARD = 8
FAULT_ECC_TAG = 11
FAULT_ECC_STORE = 12
FAULT_WB_ERROR = 13

TSTATE_LINE_TILES = 64
WBUF_DATA_LOW = 7
BEAT_BYTES = 32
TILE_QUADS = 16
TAG_SPACE = 1 << 10
TSTATE_CODE_BITS = 6
HIZ_LINE_TILES = 8
HIZ_SLOT_BITS = 64

# Bits of one SECDED code word, where two flips in different words are two corrected errors
CODE_WORD_BITS = {"fill_buf": 72}

# Array name, its code and the cause of an uncorrectable error. A "dup" array holds each word twice
# with a parity bit per copy, so one failing copy is corrected. A "dup secded" array holds each word
# twice under SECDED, so a double-bit error in one copy is corrected as well. A "dup both" target
# flips the same two bits in both copies of a "dup secded" line tag, so no identity is left. A "tile parity" array
# has parity only, so any detected error poisons the tile that the word names. A "vote" array holds
# each word three times, so any error in one copy is outvoted and counted as corrected. The packet
# store's forward window and its RAM are two SECDED copies of the newest entries, and a HiZ queue
# marker is rebuilt from the word's key copy, so these count as "dup secded" too. A "spare"
# array is a copy that is read only when its primary word fails, so an error in it alone changes
# nothing.
ARRAYS = {
    "map_free":    ("dup", FAULT_ECC_TAG),
    "dc_tag":      ("dup", FAULT_ECC_TAG),
    "ttab_tag":    ("dup secded", FAULT_ECC_TAG),
    "hiz_tag":     ("dup secded", FAULT_ECC_TAG),
    "ttab_tag_both": ("dup both", FAULT_ECC_TAG),
    "hiz_tag_both":  ("dup both", FAULT_ECC_TAG),
    "dc_dirty":    ("dirty parity", 0),
    "miss":        ("tile parity", FAULT_ECC_TAG),
    "miss_entry":  ("tile parity", FAULT_ECC_TAG),
    "map_line":    ("tile parity", FAULT_ECC_TAG),
    "surface":     ("secded", FAULT_ECC_TAG),
    "wbuf":        ("secded", FAULT_WB_ERROR),
    "codec_enc":   ("secded", FAULT_WB_ERROR),
    "dc_wbuf":     ("secded", FAULT_WB_ERROR),
    "dc_wbuf_last": ("secded", FAULT_WB_ERROR),
    "dc_wbuf_control": ("secded", FAULT_WB_ERROR),
    "codec_field": ("secded", FAULT_WB_ERROR),
    "codec_dec":   ("secded", FAULT_ECC_DCACHE),
    "draw_state":  ("secded", FAULT_ECC_TAG),
    "dc_queue":    ("secded", FAULT_ECC_STORE),
    "dc_queue_entry": ("secded", FAULT_ECC_STORE),
    "fill_buf":    ("secded", FAULT_ECC_DCACHE),
    "dc_bank":     ("secded", FAULT_ECC_DCACHE),
    "ttab":        ("secded", FAULT_ECC_TTAB),
    "hiz":         ("secded", FAULT_ECC_HIZ),
    "hiz_queue":   ("secded", FAULT_ECC_STORE),
    "hiz_queue_marker": ("dup secded", FAULT_ECC_STORE),
    "hiz_queue_report": ("secded", FAULT_ECC_STORE),
    "store_window": ("dup secded", FAULT_ECC_STORE),
    "store_forwarded": ("dup secded", FAULT_ECC_STORE),
    "mem_req":     ("dup secded", FAULT_WB_ERROR),
    "mem_addr":    ("vote", FAULT_WB_ERROR),
    "mem_waddr":   ("vote", FAULT_WB_ERROR),
    "mem_rsplit":  ("vote", FAULT_WB_ERROR),
    "mem_wsplit":  ("vote", FAULT_WB_ERROR),
    "mem_worder":  ("vote", FAULT_WB_ERROR),
    "mem_rinfo":   ("secded", FAULT_WB_ERROR),
    "slot_result": ("parity", FAULT_PARITY_ORDER),
    "slot_return": ("parity", FAULT_PARITY_ORDER),
    "hazard":      ("parity", FAULT_PARITY_HAZARD),
    "store":       ("secded", FAULT_ECC_STORE),
    "order_ring":  ("vote", FAULT_PARITY_ORDER),
    "slot_ident":  ("spare", FAULT_PARITY_ORDER),
}


# =============================================================================
# Scene command
# =============================================================================

def parse(args):
    """inject <array> <single|double> <surface> <tile_x> <tile_y> [bits=low[,high]] [together]"""
    bits = None
    together = bool(args) and args[-1] == "together"
    if together:
        args = args[:-1]
    if len(args) == 6 and args[5].startswith("bits="):
        bits = [int(value, 0) for value in args[5][5:].split(",")]
        args = args[:5]
        if len(bits) != (2 if args[1] == "double" else 1):
            raise SceneError("bits= names one bit for a single error and two for a double")
    if len(args) != 5 or args[0] not in ARRAYS or args[1] not in ("single", "double"):
        raise SceneError("inject takes an array (%s), single or double, a surface and a tile" %
                         ", ".join(sorted(ARRAYS)))
    if ARRAYS[args[0]][0] in ("parity", "dirty parity", "spare") and args[1] != "single":
        raise SceneError("a parity array takes a single-bit error only")
    if ARRAYS[args[0]][0] == "dup both" and args[1] != "double":
        raise SceneError("a flip in both tag copies is a double-bit error in each")
    return {"array": args[0], "double": args[1] == "double", "surface": int(args[2], 0),
            "tile_x": int(args[3], 0), "tile_y": int(args[4], 0), "bits": bits, "together": together}


def tile_range(surface, tile_x, tile_y):
    index = fm.tile_index(tile_x, tile_y, surface.log2_w, surface.log2_h)
    size = fm.raw_tile_bytes(surface.format, surface.samples)
    low = surface.depth_base + index * size
    return low, low + size - 1


def flipped_bits(spec, surface):
    """Bits to flip in the RAM word that is read or written first after arming."""
    if spec.get("bits"):
        return spec["bits"][0], spec["bits"][1] if spec["double"] else -1
    if spec["array"] == "wbuf":
        # data bits 0 and 1 of the beat's first 64-bit word, above the 7 bits of ID and last flag
        return WBUF_DATA_LOW, WBUF_DATA_LOW + 1 if spec["double"] else -1
    if spec["array"] == "ttab":
        # the tile's own 6-bit code, at its position in the 64-tile line
        index = fm.tile_index(spec["tile_x"], spec["tile_y"], surface.log2_w, surface.log2_h)
        base = (index % TSTATE_LINE_TILES) * TSTATE_CODE_BITS
        return base, base + 1 if spec["double"] else -1
    if spec["array"] == "hiz":
        # the low bits of the tile's record, in the array of its position in the line
        index = fm.tile_index(spec["tile_x"], spec["tile_y"], surface.log2_w, surface.log2_h)
        base = (index % HIZ_LINE_TILES) * HIZ_SLOT_BITS
        return base, base + 1 if spec["double"] else -1
    return 0, 1 if spec["double"] else -1


# =============================================================================
# Model hooks
# =============================================================================

def arm(model, item):
    """Called where the scene places the injection, before the victim packet."""
    spec = dict(item.spec)
    if spec["surface"] not in model.surfaces:
        raise SceneError("inject names surface %d before its commit" % spec["surface"])
    surface = model.surfaces[spec["surface"]]
    spec["key"] = (surface.depth_base, spec["tile_x"], spec["tile_y"])
    spec["command_pos"] = len(model.commands)
    spec["expect_pos"] = len(model.expect)
    spec["before"] = model.zbuffers[surface.depth_base].snapshot_tile(spec["tile_x"], spec["tile_y"])
    spec["settled"] = False
    kind, cause = ARRAYS[spec["array"]]
    spec["cause"] = cause if (spec["double"] or kind in ("parity", "tile parity", "entry parity")) else 0
    if kind in ("vote", "spare", "dup secded"):
        spec["cause"] = 0
    word_bits = CODE_WORD_BITS.get(spec["array"])
    if spec["double"] and spec["bits"] and word_bits and spec["bits"][0] // word_bits != spec["bits"][1] // word_bits:
        spec["cause"] = 0

    # expected record address: the tile, its tile-state byte, or none for the hazard table
    low, high = tile_range(surface, spec["tile_x"], spec["tile_y"])
    if spec["array"] == "ttab":
        index = fm.tile_index(spec["tile_x"], spec["tile_y"], surface.log2_w, surface.log2_h)
        low = surface.tstate_base + (index - index % TSTATE_LINE_TILES) // 4
        high = surface.tstate_base + index // 4
    elif spec["array"] in ("hiz", "hiz_queue", "hiz_queue_report"):
        # a HiZ queue record names the tile's HiZ record as well
        index = fm.tile_index(spec["tile_x"], spec["tile_y"], surface.log2_w, surface.log2_h)
        low = high = surface.hiz_base + 4 * index
    elif spec["array"] == "hazard":
        # the address field holds the quad index of the quad that read the entry
        low, high = 0, TILE_QUADS - 1
    elif spec["cause"] == FAULT_PARITY_ORDER:
        # the address field holds the quad's sequence tag
        low, high = 0, TAG_SPACE - 1
    elif spec["array"] == "codec_dec":
        if spec["key"] not in model.block_tiles or model.block_tiles[spec["key"]]["bad"]:
            raise SceneError("a decoder-buffer victim must be a well-formed preloaded block")
    elif spec["array"] in ("wbuf", "codec_enc", "codec_field", "dc_wbuf", "dc_wbuf_last", "dc_wbuf_control"):
        # the record carries the first byte address of the write request, which is the tile's
        low = high = low
        if spec["cause"]:
            zbuffer = model.zbuffers[surface.depth_base]
            if spec["key"] in model.changed or zbuffer.cleared[spec["tile_y"], spec["tile_x"]]:
                raise SceneError("a write-buffer victim tile must hold raw data written no later than the last"
                                 " flush, because the failing beat keeps what memory holds")
    elif spec["array"] in ("dc_queue", "dc_queue_entry"):
        # a descriptor-queue record has address 0 and names the packet's tile, which the tile code gives, or
        # the word's copy of the tile fields when two flips in the cache entry defeat that code as well
        low, high = 0, 0
    elif spec["array"] == "store" and spec["cause"]:
        # the record's address is 0, and the testbench takes a zero range as any address
        low, high = 0, 0
        zbuffer = model.zbuffers[surface.depth_base]
        if spec["key"] in model.changed or zbuffer.cleared[spec["tile_y"], spec["tile_x"]]:
            raise SceneError("a packet-store victim tile must hold raw data written no later than the last flush,"
                             " because its dirty data is dropped and its state becomes RAW")
        model.store_victim = spec["key"]
    spec["fault"] = (spec["cause"], "read", spec["key"], low, high)
    if kind == "dup both":
        arm_tag_loss(model, spec, surface)

    if spec["cause"]:
        # The interrupt must be low before the injection, so that the check of its rise means
        # something. An injection placed with no idle point after an earlier one of the segment may
        # fire together with it, so it neither clears nor checks the interrupt.
        pending = [other for other in getattr(model, "injections", []) if other["cause"] and not other["settled"]]
        if not pending or model.previous_kind == "idle":
            model.apb_write(REG_IRQ_STATUS, IRQ_FAULT)
            model.apb_read(REG_IRQ_STATUS, 0, IRQ_FAULT)
            model.apb_write(REG_IRQ_ENABLE, IRQ_FAULT)
        model.fault_specs.append(spec["fault"])
    if spec["cause"] in (FAULT_ECC_DCACHE, FAULT_ECC_TTAB, FAULT_ECC_HIZ) or (
            spec["cause"] and spec["array"] in ("dc_queue", "dc_queue_entry", "miss", "miss_entry", "map_line", "hiz_queue")):
        model.poisoned_tiles.add(spec["key"])
    if spec["array"] == "hiz_queue_report" and not model.hiz_built:
        raise SceneError("inject on the HiZ queue needs option hiz=built")
    if spec["cause"] == FAULT_ECC_HIZ or (spec["cause"] and spec["array"] == "hiz_queue"):
        if not model.hiz_built:
            raise SceneError("inject on the HiZ array needs option hiz=built")
        model.hiz_poisoned_tiles.add(spec["key"])
    if not hasattr(model, "injections"):
        model.injections = []
        model.inject_lines = []
    model.injections.append(spec)


def arm_tag_loss(model, spec, surface):
    """Both copies of a line tag fail, so the line has no identity and is never written back.

    The record names nothing (cause 11, every field 0) and is expected at the next flush. A HiZ line
    marks every surface HiZ-unreliable. A tile-table line that was clean matches memory and is only
    dropped. A dirty one loses its tile states, so every surface answers RAW and poisons each tile
    it is asked for until a fast clear covers the whole surface, and HiZ is marked as well.
    """
    spec["fault"] = (FAULT_ECC_TAG, "tagloss", (surface.depth_base, 0, 0), 0, 0)
    bases = {entry.depth_base for entry in model.surfaces.values()}
    if spec["array"] == "hiz_tag_both":
        if not model.hiz_built:
            raise SceneError("inject on the HiZ tags needs option hiz=built")
        model.hiz_unreliable |= bases
    elif model.tstate_line_dirty(spec["key"]):
        model.ttab_lost = set(bases)
        model.ttab_lost_tiles = set()
        model.ttab_drawn_before_loss = set(getattr(model, "drawn_tiles", set()))
        model.hiz_unreliable |= bases


def tile_drawn(model, key):
    """Called for every covered tile packet, before its poisoned flag is taken."""
    if key[0] in getattr(model, "ttab_lost", set()) and key not in model.ttab_lost_tiles:
        if key in model.ttab_drawn_before_loss:
            raise SceneError("a tile drawn before its tile states were lost may still be in the depth cache,"
                             " so whether its lookup is poisoned is not known")
        model.ttab_lost_tiles.add(key)
        model.poisoned_tiles.add(key)
        model.hiz_poisoned_tiles.add(key)
    if not hasattr(model, "drawn_tiles"):
        model.drawn_tiles = set()
    model.drawn_tiles.add(key)


def surface_cleared(model, base):
    """A fast clear of a whole surface makes its tile states known again."""
    if base in getattr(model, "ttab_lost", set()):
        model.ttab_lost.discard(base)
        lifted = {key for key in model.ttab_lost_tiles if key[0] == base}
        model.ttab_lost_tiles -= lifted
        model.poisoned_tiles -= lifted
        model.hiz_poisoned_tiles -= lifted


def victim_packet(model, spec):
    """The first tile packet after the injection point, and the packets accepted up to it."""
    accepted = sum(1 for line in model.commands[:spec["command_pos"]] if line[0] in "TE")
    for line in model.commands[spec["command_pos"]:]:
        if line[0] in "TE":
            accepted += 1
        if line[0] == "T":
            words = line.split()
            return int(words[1], 16), int(words[2], 16), int(words[3], 16), accepted
    raise SceneError("inject is followed by no tile packet before the flush")


def settle(model):
    """Called at the start of every flush to fix the expected results of the segment.

    The corrected errors of every injection settled here are checked once, as one sum.
    """
    corrected = [0, 0]
    checked = False

    # injections marked together all arm at the count of the first of them in the segment
    together_arms = [victim_packet(model, spec)[3] for spec in getattr(model, "injections", [])
                     if spec["together"] and not spec["settled"]]
    together_arm = min(together_arms) if together_arms else 0

    for spec in getattr(model, "injections", []):
        if spec["settled"]:
            # the record is expected once, at the flush that follows the injection
            if spec["fault"] in model.fault_specs:
                model.fault_specs.remove(spec["fault"])
            if spec["key"] in model.touched:
                raise SceneError("the injected tile is drawn again after its flush")
            continue
        spec["settled"] = True
        tile_x, tile_y, draw_idx, accepted = victim_packet(model, spec)
        if (tile_x, tile_y) != (spec["tile_x"], spec["tile_y"]):
            raise SceneError("the packet after inject is at tile %d,%d, not the named tile" % (tile_x, tile_y))
        surface = model.surfaces[spec["surface"]]
        low_bit, high_bit = flipped_bits(spec, surface)
        # hazard-table, write-back, tile-table tag and lost-tag records name no draw, and a HiZ range
        # report carries no draw either, so their draw index reads 0
        record_draw = 0 if (spec["cause"] in (FAULT_PARITY_HAZARD, FAULT_WB_ERROR) or
                            spec["array"] in ("ttab_tag", "hiz_queue_report")) else draw_idx
        record_surface = spec["surface"]
        if ARRAYS[spec["array"]][0] == "dup both":
            record_draw, record_surface = 0, 0
            if getattr(model, "ttab_lost", set()):
                raise SceneError("a surface that lost tile states must be fast-cleared whole before the flush")
        model.inject_lines.append("%d %s %d %d %d %d %d %d %d%s" % (
            together_arm if spec["together"] else accepted, spec["array"], low_bit, high_bit, spec["cause"],
            record_surface, record_draw, spec["tile_x"], spec["tile_y"], " 1" if spec["together"] else ""))
        if spec["cause"]:
            record_fields(model, spec, record_surface, record_draw)
        if spec["array"] != "store":
            model.poisoned_tiles.discard(spec["key"])
        if spec["array"] == "hiz_queue_report" and spec["cause"]:
            # the report is lost after the victim packet has passed HiZ, so only later packets see the
            # poisoned record
            model.hiz_poisoned_tiles.add(spec["key"])
            model.hiz_surface(surface).poison((spec["tile_x"], spec["tile_y"]))

        if spec["array"] == "wbuf" and spec["cause"]:
            lose_first_beat(model, spec, surface)
        elif spec["array"] in ("codec_enc", "codec_field", "dc_wbuf", "dc_wbuf_last", "dc_wbuf_control") and spec["cause"]:
            lose_first_beat(model, spec, surface, whole=True)
        elif spec["array"] == "codec_dec" and spec["cause"]:
            # memory keeps the block and the poisoned tile's state becomes RAW
            zbuffer = model.zbuffers[spec["key"][0]]
            raw_depth, raw_stencil = model.block_tiles[spec["key"]]["raw"]
            zbuffer.depth[spec["tile_y"], spec["tile_x"]] = raw_depth
            zbuffer.stencil[spec["tile_y"], spec["tile_x"]] = raw_stencil

        if spec["array"] == "dc_dirty":
            # the tile is written whole at the flush, and the parity error is counted there
            model.dirty_parity_after_flush = 1
            continue
        if spec["cause"] == 0 and spec["array"] in ("wbuf", "codec_enc", "codec_field", "dc_wbuf", "dc_wbuf_last", "dc_wbuf_control", "mem_waddr",
                                                   "mem_wsplit", "mem_worder"):
            # write-back data is read during the flush, and the encoder reads a raw tile's beat twice
            low, high = getattr(model, "ecc_after_flush", (0, 0))
            model.ecc_after_flush = (low + 1, high + (2 if spec["array"] == "codec_enc" else 1))
            continue
        if spec["cause"] == 0 and spec["array"] == "codec_dec":
            checked = True
            corrected[0] += 1
            corrected[1] += 2
            continue

        if ARRAYS[spec["array"]][0] == "spare":
            # the primary word passes, so the copy is never used and nothing is counted or logged
            checked = True
            continue

        if spec["cause"] == 0:
            # one corrected error, counted once and scrubbed
            checked = True
            corrected[0] += 1
            corrected[1] += 1
        elif spec["cause"] == FAULT_PARITY_ORDER:
            poison_quads(model, spec)

    if checked:
        model.emit("I %d" % model.segment_quads)
        if corrected[0] == corrected[1]:
            model.apb_read(REG_ECC_CORRECTED, corrected[0])
        else:
            model.apb_range(REG_ECC_CORRECTED, None, corrected[0], corrected[1])
        if corrected[1]:
            model.apb_write(REG_ECC_CORRECTED, 0)


# Arrays whose uncorrectable error poisons the victim tile, which is dropped and left RAW in memory
TILE_POISONING = ("dc_bank", "fill_buf", "codec_dec", "ttab", "hiz", "hiz_queue", "store", "dc_queue",
                  "dc_queue_entry", "dc_tag", "map_line", "miss", "miss_entry", "dc_wbuf", "codec_enc",
                  "codec_field", "wbuf")


def record_fields(model, spec, record_surface, record_draw):
    """Surface and draw index of the injection's record, matched to exactly one logged record.

    A packet-store or descriptor-queue record has address 0 exactly. A poisoned victim that no
    packet draws after the idle point behind the victim must read back with state RAW.
    """
    fields = " surface=%d draw=%d once" % (record_surface, record_draw)
    if spec["array"] in ("store", "dc_queue", "dc_queue_entry"):
        fields += " zero"
    model.record_fields[spec["fault"]] = fields
    if spec["array"] in TILE_POISONING:
        prefix = "T %03x %03x " % (spec["tile_x"], spec["tile_y"])
        seen = False
        settled = False
        for line in model.commands[spec["command_pos"]:]:
            if line.startswith(prefix):
                if settled:
                    return
                seen = True
            elif seen and line[0] in "IF":
                settled = True
        model.raw_tiles.add(spec["key"])


def lose_first_beat(model, spec, surface, whole=False):
    """A beat written with no strobe keeps the bytes memory held, and the rest of the tile is written.

    The encoder buffer's check withholds the strobes of every beat from the failing one on, and its
    flip lands in the first beat, so there the whole tile keeps what memory held. The stencil plane of
    a raw D32F S8 tile follows its depth plane in the same beat sequence, so it keeps memory's too.
    """
    # the depth cache's write-buffer hook waits for the victim's own line, so other tiles may be drawn,
    # and another whole-tile write-buffer or encoder victim of the same flush is allowed, because its
    # strobes are withheld as well and the tiles are predicted apart
    victims = {other["key"] for other in getattr(model, "injections", [])
               if other["array"] in ("dc_wbuf", "dc_wbuf_last", "codec_enc") and other["cause"] and whole}
    others = {key for key in model.touched | model.touched_maybe if key != spec["key"] and key not in victims}
    if others and spec["array"] != "dc_wbuf":
        raise SceneError("a write-buffer victim must be the only tile drawn between the flushes around it,"
                         " so that its write-back is the first one after the injection")
    depth, stencil = spec["before"]
    zbuffer = model.zbuffers[spec["key"][0]]
    sample_bytes = 2 if surface.format == fm.FMT_D16 else 4
    count = 64 * surface.samples if whole else BEAT_BYTES // sample_bytes
    tile_depth = zbuffer.depth[spec["tile_y"], spec["tile_x"]].reshape(-1)
    tile_stencil = zbuffer.stencil[spec["tile_y"], spec["tile_x"]].reshape(-1)
    tile_depth[:count] = np.asarray(depth).reshape(-1)[:count]
    if whole or surface.format == fm.FMT_D24S8:
        tile_stencil[:count] = np.asarray(stencil).reshape(-1)[:count]
    # the depth cache poisons the tile, and its HiZ record takes the poison code
    model.hiz_poisoned_tiles.add(spec["key"])


def poison_quads(model, spec):
    """A quad whose order-ring or late-slot entry fails parity reports empty coverage and writes nothing."""
    if model.queries_active:
        raise SceneError("inject on the order ring does not model active queries")
    prefix = "Q %03x %03x " % (spec["tile_x"], spec["tile_y"])
    changed = 0
    for position in range(spec["expect_pos"], len(model.expect)):
        line = model.expect[position]
        if not line.startswith(prefix):
            continue
        words = line.split()
        lost = bin(int(words[6], 16)).count("1")
        model.counts["passed"] = [bound - lost for bound in model.counts["passed"]]
        words[6] = "%08x" % 0
        words[7] = "1"
        model.expect[position] = " ".join(words)
        changed += 1
    if changed != 1:
        raise SceneError("inject on the order ring needs exactly one quad of the tile, found %d" % changed)
    depth, stencil = spec["before"]
    zbuffer = model.zbuffers[spec["key"][0]]
    zbuffer.depth[spec["tile_y"], spec["tile_x"]] = np.asarray(depth)
    zbuffer.stencil[spec["tile_y"], spec["tile_x"]] = np.asarray(stencil)


def write_file(model, directory):
    with open(directory + "/inject.txt", "w") as handle:
        for line in getattr(model, "inject_lines", []):
            handle.write(line + "\n")
