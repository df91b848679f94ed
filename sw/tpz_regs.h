/* ============================================================================
 * tpz_regs.h : Topazolite-TBR register map for software
 * ========================================================================== */
#ifndef TPZ_REGS_H
#define TPZ_REGS_H

#include <stdint.h>

/* ---------------------------------------------------------------------------
 * Global registers
 * ------------------------------------------------------------------------- */
#define TPZ_ID                0x000u
#define TPZ_BUILD             0x004u
#define TPZ_CTRL              0x008u
#define TPZ_STATUS            0x00Cu
#define TPZ_IRQ_STATUS        0x010u
#define TPZ_IRQ_ENABLE        0x014u
#define TPZ_SUBMIT            0x018u
#define TPZ_SUBMIT_STATUS     0x01Cu
#define TPZ_ERR_INFO          0x020u
#define TPZ_ERR_ADDR_LO       0x024u
#define TPZ_ERR_ADDR_HI       0x028u
#define TPZ_DONE_PASS         0x02Cu

#define TPZ_HEAP_BASE_LO      0x040u
#define TPZ_HEAP_BASE_HI      0x044u
#define TPZ_HEAP_PAGES        0x048u
#define TPZ_STACK_BASE_LO     0x04Cu
#define TPZ_STACK_BASE_HI     0x050u
#define TPZ_LOW_MARK          0x054u
#define TPZ_RESUME_MARK       0x058u
#define TPZ_VERTEX_CAP        0x05Cu
#define TPZ_HEAP_FREE         0x060u
#define TPZ_CTX0_PAGES        0x064u
#define TPZ_CTX1_PAGES        0x068u

#define TPZ_CYCLES_LO         0x100u
#define TPZ_CYCLES_HI         0x104u
#define TPZ_TRIANGLES         0x108u
#define TPZ_TILES             0x10Cu
#define TPZ_QUADS             0x110u
#define TPZ_RT_RD_LO          0x114u
#define TPZ_RT_RD_HI          0x118u
#define TPZ_RT_WR_LO          0x11Cu
#define TPZ_RT_WR_HI          0x120u
#define TPZ_FLUSHES           0x124u
#define TPZ_FENCE_LOG         0x128u
#define TPZ_FENCE_COUNT       0x12Cu
#define TPZ_DEPTH_REJECTS     0x130u

/* Context blocks */
#define TPZ_CTX(c)            (0x080u + 0x040u * (uint32_t)(c))
#define TPZ_CTX_TABLE_LO      0x00u
#define TPZ_CTX_TABLE_HI      0x04u
#define TPZ_CTX_BITMAP_LO     0x08u
#define TPZ_CTX_BITMAP_HI     0x0Cu
#define TPZ_CTX_LIST_LOG_LO   0x10u
#define TPZ_CTX_LIST_LOG_HI   0x14u
#define TPZ_CTX_VTX_LOG_LO    0x18u
#define TPZ_CTX_VTX_LOG_HI    0x1Cu
#define TPZ_CTX_EPOCH         0x20u
#define TPZ_CTX_STATE         0x24u

/* ---------------------------------------------------------------------------
 * Descriptor staging
 * ------------------------------------------------------------------------- */
#define TPZ_DESC_FRAME              0x400u
#define TPZ_DESC_MODE               0x404u
#define TPZ_DESC_SCISSOR_X          0x408u
#define TPZ_DESC_SCISSOR_Y          0x40Cu
#define TPZ_DESC_SAMPLE_POS_LO      0x410u
#define TPZ_DESC_SAMPLE_POS_HI      0x414u
#define TPZ_DESC_BLEND_CONST(i)     (0x418u + 4u * (uint32_t)(i))
#define TPZ_DESC_DS_BASE_LO         0x440u
#define TPZ_DESC_DS_BASE_HI         0x444u
#define TPZ_DESC_DS_PITCH           0x448u
#define TPZ_DESC_DS_FORMAT          0x44Cu
#define TPZ_DESC_DS_CLEAR           0x450u
#define TPZ_DESC_DS_CONTROL         0x454u
#define TPZ_DESC_STENCIL_FRONT      0x458u
#define TPZ_DESC_STENCIL_FRONT_MASK 0x45Cu
#define TPZ_DESC_STENCIL_BACK       0x460u
#define TPZ_DESC_STENCIL_BACK_MASK  0x464u

#define TPZ_DESC_RT(t)              (0x480u + 0x040u * (uint32_t)(t))
#define TPZ_RT_BASE_LO              0x00u
#define TPZ_RT_BASE_HI              0x04u
#define TPZ_RT_PITCH                0x08u
#define TPZ_RT_FORMAT               0x0Cu
#define TPZ_RT_BLEND                0x10u
#define TPZ_RT_CLEAR_LO             0x14u
#define TPZ_RT_CLEAR_HI             0x18u
#define TPZ_RT_RESOLVE_LO           0x1Cu
#define TPZ_RT_RESOLVE_HI           0x20u
#define TPZ_RT_RESOLVE_PITCH        0x24u

/* ---------------------------------------------------------------------------
 * Fields
 * ------------------------------------------------------------------------- */
#define TPZ_CTRL_HEAP_INIT          (1u << 0)
#define TPZ_CTRL_COUNTERS_CLEAR     (1u << 1)

#define TPZ_STATUS_QUEUED(v)        ((v) & 0x7u)
#define TPZ_STATUS_HEAP_READY       (1u << 3)
#define TPZ_STATUS_HEAP_FAULTED     (1u << 4)
#define TPZ_STATUS_CTX_BOUND(c)     (1u << (5 + (c)))
#define TPZ_STATUS_IDLE             (1u << 7)
#define TPZ_STATUS_HEAP_REFUSED     (1u << 8)

#define TPZ_IRQ_PASS_DONE           (1u << 0)
#define TPZ_IRQ_ERROR               (1u << 1)
#define TPZ_IRQ_SUBMIT_REFUSED      (1u << 2)
#define TPZ_IRQ_HEAP_READY          (1u << 3)

#define TPZ_SUBMIT_GO               (1u << 0)
#define TPZ_SUBMIT_LAST_PASS(v)     ((v) & 0xFFu)
#define TPZ_SUBMIT_REFUSED          (1u << 8)
#define TPZ_SUBMIT_CODE(v)          (((v) >> 9) & 0x7u)
#define TPZ_SUBMIT_NEXT_PASS(v)     (((v) >> 16) & 0xFFu)

#define TPZ_ERR_VALID               (1u << 0)
#define TPZ_ERR_CODE(v)             (((v) >> 1) & 0x7u)
#define TPZ_ERR_CLASS(v)            (((v) >> 4) & 0x7u)
#define TPZ_ERR_RESP(v)             (((v) >> 7) & 0x3u)
#define TPZ_ERR_PASS(v)             (((v) >> 16) & 0xFFu)
#define TPZ_ERR_CTX(v)              (((v) >> 24) & 0x1u)

#define TPZ_DONE_PASS_ID(v)         ((v) & 0xFFu)
#define TPZ_DONE_ABORTED            (1u << 8)
#define TPZ_DONE_COUNT(v)           (((v) >> 16) & 0xFFFFu)

#define TPZ_FRAME(w, h)             (((uint32_t)(w) & 0x7FFFu) | (((uint32_t)(h) & 0x7FFFu) << 16))
#define TPZ_MODE(samples_log2, targets, cull, front_ccw, scissor) \
  (((uint32_t)(samples_log2) & 0x3u) | (((uint32_t)(targets) & 0xFu) << 4) | \
   (((uint32_t)(cull) & 0x3u) << 8) | (((uint32_t)(front_ccw) & 0x1u) << 10) | \
   (((uint32_t)(scissor) & 0x1u) << 11))
#define TPZ_SPAN(first, after)      (((uint32_t)(first) & 0x7FFFu) | (((uint32_t)(after) & 0x7FFFu) << 16))
#define TPZ_DS_FORMAT(fmt, dload, sload, dstore, sstore) \
  (((uint32_t)(fmt) & 0x7u) | (((uint32_t)(dload) & 0x3u) << 4) | (((uint32_t)(sload) & 0x3u) << 6) | \
   (((uint32_t)(dstore) & 0x3u) << 8) | (((uint32_t)(sstore) & 0x3u) << 10))
#define TPZ_DS_CONTROL(clear_stencil, test, func, write, late, stencil) \
  (((uint32_t)(clear_stencil) & 0xFFu) | (((uint32_t)(test) & 0x1u) << 8) | \
   (((uint32_t)(func) & 0x7u) << 9) | (((uint32_t)(write) & 0x1u) << 12) | \
   (((uint32_t)(late) & 0x1u) << 13) | (((uint32_t)(stencil) & 0x1u) << 14))
#define TPZ_STENCIL_OPS(func, fail, zfail, zpass) \
  (((uint32_t)(func) & 0x7u) | (((uint32_t)(fail) & 0x7u) << 4) | \
   (((uint32_t)(zfail) & 0x7u) << 8) | (((uint32_t)(zpass) & 0x7u) << 12))
#define TPZ_STENCIL_MASKS(ref, read, write) \
  (((uint32_t)(ref) & 0xFFu) | (((uint32_t)(read) & 0xFFu) << 8) | (((uint32_t)(write) & 0xFFu) << 16))
#define TPZ_RT_FORMAT_WORD(fmt, load, store, mask, blend) \
  (((uint32_t)(fmt) & 0x7u) | (((uint32_t)(load) & 0x3u) << 4) | (((uint32_t)(store) & 0x3u) << 8) | \
   (((uint32_t)(mask) & 0xFu) << 12) | (((uint32_t)(blend) & 0x1u) << 16))
#define TPZ_RT_BLEND_WORD(src_rgb, dst_rgb, src_a, dst_a, op_rgb, op_a) \
  (((uint32_t)(src_rgb) & 0xFu) | (((uint32_t)(dst_rgb) & 0xFu) << 4) | \
   (((uint32_t)(src_a) & 0xFu) << 8) | (((uint32_t)(dst_a) & 0xFu) << 12) | \
   (((uint32_t)(op_rgb) & 0x7u) << 16) | (((uint32_t)(op_a) & 0x7u) << 20))

/* ---------------------------------------------------------------------------
 * Enumerations
 * ------------------------------------------------------------------------- */
enum tpz_err_code    { TPZ_ERR_NONE, TPZ_ERR_BUS, TPZ_ERR_HEAP_TOO_SMALL, TPZ_ERR_HEAP_FAULT,
                       TPZ_ERR_SUBMIT_FULL, TPZ_ERR_DESC_INVALID };
enum tpz_axi_class   { TPZ_CLS_LIST_WRITE, TPZ_CLS_HEAP, TPZ_CLS_LIST_READ, TPZ_CLS_VERTEX,
                       TPZ_CLS_BITMAP, TPZ_CLS_RT_LOAD, TPZ_CLS_RT_STORE };
enum tpz_color_fmt   { TPZ_FMT_NONE, TPZ_FMT_RGBA8, TPZ_FMT_RGB10A2, TPZ_FMT_RGBA16F, TPZ_FMT_R32F };
enum tpz_ds_fmt      { TPZ_DS_NONE, TPZ_DS_D16, TPZ_DS_D24S8, TPZ_DS_D32F, TPZ_DS_S8 };
enum tpz_load_act    { TPZ_LOAD_CLEAR, TPZ_LOAD_LOAD, TPZ_LOAD_DONTCARE };
enum tpz_store_act   { TPZ_STORE_STORE, TPZ_STORE_RESOLVE, TPZ_STORE_DONTCARE };
enum tpz_cmp_func    { TPZ_CMP_NEVER, TPZ_CMP_LESS, TPZ_CMP_EQUAL, TPZ_CMP_LEQUAL, TPZ_CMP_GREATER,
                       TPZ_CMP_NOTEQUAL, TPZ_CMP_GEQUAL, TPZ_CMP_ALWAYS };
enum tpz_stencil_op  { TPZ_SOP_KEEP, TPZ_SOP_ZERO, TPZ_SOP_REPLACE, TPZ_SOP_INCR_SAT, TPZ_SOP_DECR_SAT,
                       TPZ_SOP_INVERT, TPZ_SOP_INCR_WRAP, TPZ_SOP_DECR_WRAP };
enum tpz_blend_factor { TPZ_BF_ZERO, TPZ_BF_ONE, TPZ_BF_SRC_COLOR, TPZ_BF_ONE_MINUS_SRC_COLOR,
                        TPZ_BF_DST_COLOR, TPZ_BF_ONE_MINUS_DST_COLOR, TPZ_BF_SRC_ALPHA,
                        TPZ_BF_ONE_MINUS_SRC_ALPHA, TPZ_BF_DST_ALPHA, TPZ_BF_ONE_MINUS_DST_ALPHA,
                        TPZ_BF_CONST_COLOR, TPZ_BF_ONE_MINUS_CONST_COLOR, TPZ_BF_CONST_ALPHA,
                        TPZ_BF_ONE_MINUS_CONST_ALPHA, TPZ_BF_SRC_ALPHA_SATURATE };
enum tpz_blend_op    { TPZ_BOP_ADD, TPZ_BOP_SUB, TPZ_BOP_REV_SUB, TPZ_BOP_MIN, TPZ_BOP_MAX };
enum tpz_cull_mode   { TPZ_CULL_NONE, TPZ_CULL_CW, TPZ_CULL_CCW };

#endif
