# =============================================================================
# wz_zbuffer.py : Plain per-sample depth and stencil buffer
# =============================================================================

import numpy as np

import wz_formats as fm


class ZBuffer:
    """Depth and stencil of one surface, indexed [tile_y, tile_x, morton pixel, sample]."""

    def __init__(self, surface):
        self.format = surface.format
        self.samples = surface.samples
        shape = (surface.tiles_h, surface.tiles_w, 64, surface.samples)
        self.depth = np.full(shape, surface.clear_value(), dtype=np.uint32)
        self.stencil = np.full(shape, surface.clear_stencil, dtype=np.uint8)
        # tiles never written since the memory image showed them cleared
        self.cleared = np.ones(shape[:2], dtype=bool)

    def snapshot(self):
        return self.depth.copy(), self.stencil.copy()

    def snapshot_tile(self, tile_x, tile_y):
        return self.depth[tile_y, tile_x].copy(), self.stencil[tile_y, tile_x].copy()

    def same_tile(self, tile_x, tile_y, image):
        return (np.array_equal(self.depth[tile_y, tile_x], image[0])
                and np.array_equal(self.stencil[tile_y, tile_x], image[1]))

    def tile(self, tile_x, tile_y):
        return self.depth[tile_y, tile_x], self.stencil[tile_y, tile_x]

    def test(self, tile_x, tile_y, active, incoming, state, face, update):
        """Bounds, stencil and depth test of the active samples of one tile.

        active and incoming are [64, samples]. Returns the passing samples. With update the
        stencil operations and the depth write are applied to the buffer.
        """
        stored_depth = self.depth[tile_y, tile_x].astype(np.int64)
        stored_stencil = self.stencil[tile_y, tile_x].astype(np.int64)

        # bounds on the stored depth
        if state.bounds:
            bounds_ok = (stored_depth >= state.bounds_min) & (stored_depth <= state.bounds_max)
        else:
            bounds_ok = np.ones(active.shape, dtype=bool)

        # stencil
        stencil_on = bool(state.stencil) and fm.has_stencil(self.format)
        if stencil_on:
            mask = face.read_mask
            stencil_ok = fm.compare(face.func, face.ref & mask, stored_stencil & mask)
        else:
            stencil_ok = np.ones(active.shape, dtype=bool)

        # depth
        if state.depth_test:
            func = fm.effective_depth_func(state.func, state.reverse_z)
            depth_ok = fm.compare(func, incoming, stored_depth)
        else:
            depth_ok = np.ones(active.shape, dtype=bool)

        tested = active & bounds_ok
        passed = tested & stencil_ok & depth_ok
        if not update:
            return passed

        if stencil_on:
            fail_value = fm.stencil_op(face.fail_op, stored_stencil, face.ref)
            depth_fail_value = fm.stencil_op(face.depth_fail_op, stored_stencil, face.ref)
            pass_value = fm.stencil_op(face.pass_op, stored_stencil, face.ref)
            result = np.where(~stencil_ok, fail_value, np.where(~depth_ok, depth_fail_value, pass_value))
            merged = (stored_stencil & ~face.write_mask & 0xFF) | (result & face.write_mask)
            new_stencil = np.where(tested, merged, stored_stencil)
            if (new_stencil != stored_stencil).any() or (tested.any() and face.write_mask):
                self.cleared[tile_y, tile_x] = False
            self.stencil[tile_y, tile_x] = new_stencil.astype(np.uint8)

        if state.depth_test and state.depth_write:
            new_depth = np.where(passed, incoming, stored_depth)
            if passed.any():
                self.cleared[tile_y, tile_x] = False
            self.depth[tile_y, tile_x] = new_depth.astype(np.uint32)
        return passed
