// =============================================================================
// wz_regs.h : Willemite-HiZ register map for software
// =============================================================================

#ifndef WZ_REGS_H
#define WZ_REGS_H

// =============================================================================
// Register offsets
// =============================================================================

#define WZ_REG_ID                 0x000u
#define WZ_REG_BUILD              0x004u
#define WZ_REG_CTRL               0x008u
#define WZ_REG_STATUS             0x00Cu
#define WZ_REG_IRQ_STATUS         0x010u
#define WZ_REG_IRQ_ENABLE         0x014u
#define WZ_REG_FENCE              0x018u
#define WZ_REG_WATCHDOG           0x01Cu
#define WZ_REG_FAULT_COUNT        0x020u
#define WZ_REG_FAULT_INFO         0x024u
#define WZ_REG_FAULT_TILE         0x028u
#define WZ_REG_FAULT_ADDR_LO      0x02Cu
#define WZ_REG_FAULT_ADDR_HI      0x030u
#define WZ_REG_FAULT_POP          0x034u
#define WZ_REG_FAULT_OVERFLOW     0x038u
#define WZ_REG_QUERY_STATUS       0x03Cu
#define WZ_REG_COUNTER_BASE       0x040u
#define WZ_REG_QUERY_BASE         0x080u
#define WZ_REG_DRAW_BASE          0x400u
#define WZ_REG_SURF_BASE          0x800u
#define WZ_ENTRY_STRIDE           64u

#define WZ_REG_COUNTER(n)         (WZ_REG_COUNTER_BASE + 4u * (unsigned)(n))
#define WZ_REG_QUERY_RESULT(s)    (WZ_REG_QUERY_BASE + 4u * (unsigned)(s))
#define WZ_REG_DRAW(i, w)         (WZ_REG_DRAW_BASE + WZ_ENTRY_STRIDE * (unsigned)(i) + 4u * (unsigned)(w))
#define WZ_REG_SURF(i, w)         (WZ_REG_SURF_BASE + WZ_ENTRY_STRIDE * (unsigned)(i) + 4u * (unsigned)(w))

// =============================================================================
// Sizes
// =============================================================================

#define WZ_ID_VALUE               0x575A0100u
#define WZ_DRAW_STATES            16u
#define WZ_SURFACES               4u
#define WZ_QUERY_SLOTS            8u
#define WZ_COUNTERS               16u
#define WZ_FAULT_FIFO_DEPTH       16u
#define WZ_DRAW_WORDS             9u
#define WZ_SURF_WORDS             13u

// =============================================================================
// Identification and control
// =============================================================================

// BUILD
#define WZ_BUILD_MSAA_LOG2_SHIFT        0u
#define WZ_BUILD_MSAA_LOG2_MASK         0x0000000Fu
#define WZ_BUILD_QUADS_LOG2_SHIFT       4u
#define WZ_BUILD_QUADS_LOG2_MASK        0x000000F0u
#define WZ_BUILD_DCACHE_KB_SHIFT        8u
#define WZ_BUILD_DCACHE_KB_MASK         0x0000FF00u
#define WZ_BUILD_HIZ_LOG2_SHIFT         16u
#define WZ_BUILD_HIZ_LOG2_MASK          0x000F0000u

// CTRL
#define WZ_CTRL_FLUSH                   0x00000001u
#define WZ_CTRL_ABORT                   0x00000002u
#define WZ_CTRL_ABORT_DISCARD           0x00000004u
#define WZ_CTRL_ABORT_INVALIDATE        0x00000008u

// STATUS
#define WZ_STATUS_IDLE                  0x00000001u
#define WZ_STATUS_FLUSH_BUSY            0x00000002u
#define WZ_STATUS_ABORT_BUSY            0x00000004u
#define WZ_STATUS_FAULT_PENDING         0x00000008u
#define WZ_STATUS_FAULT_FIFO_SHIFT      8u
#define WZ_STATUS_FAULT_FIFO_MASK       0x0000FF00u

// IRQ_STATUS and IRQ_ENABLE
#define WZ_IRQ_FAULT                    0x00000001u
#define WZ_IRQ_FENCE                    0x00000002u
#define WZ_IRQ_FLUSH_DONE               0x00000004u
#define WZ_IRQ_ABORT_DONE               0x00000008u
#define WZ_IRQ_WATCHDOG                 0x00000010u
#define WZ_IRQ_FAULT_OVERFLOW           0x00000020u
#define WZ_IRQ_ALL                      0x0000003Fu

// =============================================================================
// Fault records
// =============================================================================

#define WZ_FAULT_COUNT_MASK             0x0000001Fu

#define WZ_FAULT_INFO_CAUSE_SHIFT       0u
#define WZ_FAULT_INFO_CAUSE_MASK        0x0000000Fu
#define WZ_FAULT_INFO_SURFACE_SHIFT     4u
#define WZ_FAULT_INFO_SURFACE_MASK      0x00000030u
#define WZ_FAULT_INFO_DRAW_SHIFT        6u
#define WZ_FAULT_INFO_DRAW_MASK         0x000003C0u
#define WZ_FAULT_INFO_VALID             0x80000000u

#define WZ_FAULT_TILE_X_SHIFT           0u
#define WZ_FAULT_TILE_X_MASK            0x00000FFFu
#define WZ_FAULT_TILE_Y_SHIFT           16u
#define WZ_FAULT_TILE_Y_MASK            0x0FFF0000u

#define WZ_FAULT_ADDR_HI_MASK           0x000000FFu

// Fault causes
#define WZ_FAULT_NONE                   0u
#define WZ_FAULT_ECC_DCACHE             1u
#define WZ_FAULT_ECC_HIZ                2u
#define WZ_FAULT_ECC_TTAB               3u
#define WZ_FAULT_AXI_SLVERR             4u
#define WZ_FAULT_AXI_DECERR             5u
#define WZ_FAULT_CODEC_REJECT           6u
#define WZ_FAULT_PARITY_ORDER           7u
#define WZ_FAULT_PARITY_HAZARD          8u
#define WZ_FAULT_WATCHDOG               9u
#define WZ_FAULT_BAD_RETURN             10u
#define WZ_FAULT_ECC_TAG                11u
#define WZ_FAULT_ECC_STORE              12u
#define WZ_FAULT_WB_ERROR               13u

// =============================================================================
// Queries and counters
// =============================================================================

#define WZ_QUERY_STATUS_ACTIVE_SHIFT    0u
#define WZ_QUERY_STATUS_ACTIVE_MASK     0x000000FFu
#define WZ_QUERY_STATUS_READY_SHIFT     8u
#define WZ_QUERY_STATUS_READY_MASK      0x0000FF00u

#define WZ_CNT_CULLED_TILES             0u
#define WZ_CNT_CULLED_SAMPLES           1u
#define WZ_CNT_ACCEPTED_TILES           2u
#define WZ_CNT_QUADS_ISSUED             3u
#define WZ_CNT_SAMPLES_PASSED           4u
#define WZ_CNT_EARLY_KILLED             5u
#define WZ_CNT_DEPTH_CLAMPED            6u
#define WZ_CNT_DEPTH_NAN                7u
#define WZ_CNT_ECC_CORRECTED            8u
#define WZ_CNT_BUSY_CYCLES              9u
#define WZ_CNT_TILES_FILLED             10u
#define WZ_CNT_TILES_WRITTEN            11u
#define WZ_CNT_BYTES_READ               12u
#define WZ_CNT_BYTES_WRITTEN            13u
#define WZ_CNT_DIRTY_PARITY             14u

// =============================================================================
// Draw-state staging words
// =============================================================================

#define WZ_DRAW_W_CONTROL               0u
#define WZ_DRAW_W_FRONT_MASKS           1u
#define WZ_DRAW_W_FRONT_OPS             2u
#define WZ_DRAW_W_BACK_MASKS            3u
#define WZ_DRAW_W_BACK_OPS              4u
#define WZ_DRAW_W_BOUNDS_MIN            5u
#define WZ_DRAW_W_BOUNDS_MAX            6u
#define WZ_DRAW_W_VIEWPORT_MIN          7u
#define WZ_DRAW_W_VIEWPORT_MAX          8u

// Word 0
#define WZ_DRAW_SURFACE_SHIFT           0u
#define WZ_DRAW_SURFACE_MASK            0x00000003u
#define WZ_DRAW_DEPTH_TEST_EN           0x00000004u
#define WZ_DRAW_DEPTH_WRITE_EN          0x00000008u
#define WZ_DRAW_DEPTH_FUNC_SHIFT        4u
#define WZ_DRAW_DEPTH_FUNC_MASK         0x00000070u
#define WZ_DRAW_REVERSE_Z               0x00000080u
#define WZ_DRAW_STENCIL_EN              0x00000100u
#define WZ_DRAW_BOUNDS_EN               0x00000200u
#define WZ_DRAW_CONS_DEPTH_SHIFT        10u
#define WZ_DRAW_CONS_DEPTH_MASK         0x00000C00u
#define WZ_DRAW_SHADER_WRITES_DEPTH     0x00001000u
#define WZ_DRAW_SHADER_DISCARDS         0x00002000u
#define WZ_DRAW_SHADER_WRITES_STORAGE   0x00004000u
#define WZ_DRAW_EARLY_OVERRIDE          0x00008000u

// Words 1 and 3
#define WZ_STENCIL_REF_SHIFT            0u
#define WZ_STENCIL_REF_MASK             0x000000FFu
#define WZ_STENCIL_READ_MASK_SHIFT      8u
#define WZ_STENCIL_READ_MASK_MASK       0x0000FF00u
#define WZ_STENCIL_WRITE_MASK_SHIFT     16u
#define WZ_STENCIL_WRITE_MASK_MASK      0x00FF0000u

// Words 2 and 4
#define WZ_STENCIL_FUNC_SHIFT           0u
#define WZ_STENCIL_FUNC_MASK            0x00000007u
#define WZ_STENCIL_FAIL_OP_SHIFT        3u
#define WZ_STENCIL_FAIL_OP_MASK         0x00000038u
#define WZ_STENCIL_DEPTH_FAIL_OP_SHIFT  6u
#define WZ_STENCIL_DEPTH_FAIL_OP_MASK   0x000001C0u
#define WZ_STENCIL_PASS_OP_SHIFT        9u
#define WZ_STENCIL_PASS_OP_MASK         0x00000E00u

// =============================================================================
// Surface staging words
// =============================================================================

#define WZ_SURF_W_DEPTH_BASE_LO         0u
#define WZ_SURF_W_DEPTH_BASE_HI         1u
#define WZ_SURF_W_STENCIL_BASE_LO       2u
#define WZ_SURF_W_STENCIL_BASE_HI       3u
#define WZ_SURF_W_HIZ_BASE_LO           4u
#define WZ_SURF_W_HIZ_BASE_HI           5u
#define WZ_SURF_W_TSTATE_BASE_LO        6u
#define WZ_SURF_W_TSTATE_BASE_HI        7u
#define WZ_SURF_W_LAYOUT                8u
#define WZ_SURF_W_CLEAR_DEPTH           9u
#define WZ_SURF_W_CLEAR_STENCIL         10u
#define WZ_SURF_W_CLEAR_MIN             11u
#define WZ_SURF_W_CLEAR_MAX             12u

// Base address words (bases are 4 KB aligned)
#define WZ_SURF_BASE_LO_MASK            0xFFFFF000u
#define WZ_SURF_BASE_HI_MASK            0x000000FFu
#define WZ_SURF_BASE_ALIGN              4096u

// Word 8
#define WZ_SURF_FORMAT_SHIFT            0u
#define WZ_SURF_FORMAT_MASK             0x00000003u
#define WZ_SURF_SAMPLES_LOG2_SHIFT      2u
#define WZ_SURF_SAMPLES_LOG2_MASK       0x0000000Cu
#define WZ_SURF_TILES_X_LOG2_SHIFT      4u
#define WZ_SURF_TILES_X_LOG2_MASK       0x000000F0u
#define WZ_SURF_TILES_Y_LOG2_SHIFT      8u
#define WZ_SURF_TILES_Y_LOG2_MASK       0x00000F00u
#define WZ_SURF_COMPRESS_EN             0x00001000u

// Word 10
#define WZ_SURF_CLEAR_STENCIL_MASK      0x000000FFu

// Words 11 and 12 (inclusive tile rectangle)
#define WZ_SURF_CLEAR_X_SHIFT           0u
#define WZ_SURF_CLEAR_X_MASK            0x00000FFFu
#define WZ_SURF_CLEAR_Y_SHIFT           16u
#define WZ_SURF_CLEAR_Y_MASK            0x0FFF0000u

// =============================================================================
// Encodings
// =============================================================================

// Surface formats
#define WZ_FMT_D16                      0u
#define WZ_FMT_D24S8                    1u
#define WZ_FMT_D32FS8                   2u

// Compare functions
#define WZ_CMP_NEVER                    0u
#define WZ_CMP_LESS                     1u
#define WZ_CMP_EQUAL                    2u
#define WZ_CMP_LEQUAL                   3u
#define WZ_CMP_GREATER                  4u
#define WZ_CMP_NOTEQUAL                 5u
#define WZ_CMP_GEQUAL                   6u
#define WZ_CMP_ALWAYS                   7u

// Stencil operations
#define WZ_SOP_KEEP                     0u
#define WZ_SOP_ZERO                     1u
#define WZ_SOP_REPLACE                  2u
#define WZ_SOP_INCR_SAT                 3u
#define WZ_SOP_DECR_SAT                 4u
#define WZ_SOP_INVERT                   5u
#define WZ_SOP_INCR_WRAP                6u
#define WZ_SOP_DECR_WRAP                7u

// Conservative depth
#define WZ_CONS_OFF                     0u
#define WZ_CONS_GREATER_EQUAL           1u
#define WZ_CONS_LESS_EQUAL              2u

// Tile states in memory
#define WZ_TSTATE_CLEARED               0u
#define WZ_TSTATE_C41                   1u
#define WZ_TSTATE_C21                   2u
#define WZ_TSTATE_RAW                   3u

// Event codes of the rasterizer stream
#define WZ_EVT_NOP                      0u
#define WZ_EVT_DRAW_COMMIT              1u
#define WZ_EVT_SURF_COMMIT              2u
#define WZ_EVT_QUERY_BEGIN              3u
#define WZ_EVT_QUERY_END                4u
#define WZ_EVT_FAST_CLEAR               5u
#define WZ_EVT_FENCE                    6u

// =============================================================================
// Field helpers
// =============================================================================

#define WZ_FIELD_GET(value, name)       (((value) & name##_MASK) >> name##_SHIFT)
#define WZ_FIELD_SET(value, name)       (((unsigned)(value) << name##_SHIFT) & name##_MASK)

#endif // WZ_REGS_H
