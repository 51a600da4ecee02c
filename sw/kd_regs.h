/* ============================================================================
 * kd_regs.h
 * Kaduna-L2 APB register offsets and fields
 * ============================================================================
 */

#ifndef KD_REGS_H
#define KD_REGS_H

/* ----------------------------------------------------------------------------
 * Full-build sizes
 * ----------------------------------------------------------------------------
 */

#define KD_SLICES                    4u
#define KD_JOURNAL_DEPTH             1024u
#define KD_ID_VALUE                  0x4b440100u

/* ----------------------------------------------------------------------------
 * Register offsets
 * ----------------------------------------------------------------------------
 */

#define KD_REG_ID                    0x000u
#define KD_REG_CTRL                  0x004u
#define KD_REG_STATUS                0x008u
#define KD_REG_JOURNAL_LIMIT         0x010u
#define KD_REG_JOURNAL_WATERMARK     0x014u
#define KD_REG_ERR_STATUS            0x020u
#define KD_REG_ERR_ADDR_LO           0x024u
#define KD_REG_ERR_ADDR_HI           0x028u
#define KD_REG_IRQ_ENABLE            0x02cu

/* Release counters */
#define KD_REG_REL_COUNT_LO          0x040u
#define KD_REG_REL_COUNT_HI          0x044u
#define KD_REG_REL_TOTAL_LO          0x048u
#define KD_REG_REL_TOTAL_HI          0x04cu
#define KD_REG_REL_MAX_LO            0x050u
#define KD_REG_REL_MAX_HI            0x054u

/* Per-slice counters */
#define KD_REG_SLICE_BASE            0x100u
#define KD_REG_SLICE_STRIDE          0x020u
#define KD_REG_SLICE_HITS            0x000u
#define KD_REG_SLICE_MISSES          0x008u
#define KD_REG_SLICE_WRITEBACKS      0x010u
#define KD_REG_SLICE_ADVANCES        0x018u

#define KD_REG_SLICE(slice, counter) \
  (KD_REG_SLICE_BASE + (slice) * KD_REG_SLICE_STRIDE + (counter))
#define KD_REG_HITS_LO(slice)        KD_REG_SLICE((slice), KD_REG_SLICE_HITS)
#define KD_REG_HITS_HI(slice)        (KD_REG_HITS_LO(slice) + 4u)
#define KD_REG_MISSES_LO(slice)      KD_REG_SLICE((slice), KD_REG_SLICE_MISSES)
#define KD_REG_MISSES_HI(slice)      (KD_REG_MISSES_LO(slice) + 4u)
#define KD_REG_WRITEBACKS_LO(slice)  KD_REG_SLICE((slice), KD_REG_SLICE_WRITEBACKS)
#define KD_REG_WRITEBACKS_HI(slice)  (KD_REG_WRITEBACKS_LO(slice) + 4u)
#define KD_REG_ADVANCES_LO(slice)    KD_REG_SLICE((slice), KD_REG_SLICE_ADVANCES)
#define KD_REG_ADVANCES_HI(slice)    (KD_REG_ADVANCES_LO(slice) + 4u)

/* ----------------------------------------------------------------------------
 * Fields
 * ----------------------------------------------------------------------------
 */

/* ID */
#define KD_ID_MINOR_SHIFT            0u
#define KD_ID_MINOR_MASK             0x000000ffu
#define KD_ID_MAJOR_SHIFT            8u
#define KD_ID_MAJOR_MASK             0x0000ff00u
#define KD_ID_DESIGN_SHIFT           16u
#define KD_ID_DESIGN_MASK            0xffff0000u

/* CTRL, commands read as zero */
#define KD_CTRL_FLUSH_SHIFT          0u
#define KD_CTRL_FLUSH_MASK           0x00000001u
#define KD_CTRL_INVAL_SHIFT          1u
#define KD_CTRL_INVAL_MASK           0x00000002u

/* STATUS */
#define KD_STATUS_FLUSH_BUSY_SHIFT   0u
#define KD_STATUS_FLUSH_BUSY_MASK    0x00000001u
#define KD_STATUS_INVAL_BUSY_SHIFT   1u
#define KD_STATUS_INVAL_BUSY_MASK    0x00000002u
#define KD_STATUS_INIT_BUSY_SHIFT    2u
#define KD_STATUS_INIT_BUSY_MASK     0x00000004u

/* JOURNAL_LIMIT and JOURNAL_WATERMARK */
#define KD_JOURNAL_LIMIT_SHIFT       0u
#define KD_JOURNAL_LIMIT_MASK        0x000007ffu
#define KD_JOURNAL_WATERMARK_SHIFT   0u
#define KD_JOURNAL_WATERMARK_MASK    0x000007ffu

/* ERR_STATUS and IRQ_ENABLE share one bit per error kind */
#define KD_ERR_RRESP_SHIFT           0u
#define KD_ERR_RRESP_MASK            0x00000001u
#define KD_ERR_BRESP_SHIFT           1u
#define KD_ERR_BRESP_MASK            0x00000002u
#define KD_ERR_FAR_SHIFT             2u
#define KD_ERR_FAR_MASK              0x00000004u
#define KD_ERR_REQUEST_SHIFT         3u
#define KD_ERR_REQUEST_MASK          0x00000008u
#define KD_ERR_ALL_MASK              0x0000000fu

/* ERR_ADDR_LO and ERR_ADDR_HI */
#define KD_ERR_ADDR_LO_ADDR_SHIFT    0u
#define KD_ERR_ADDR_LO_ADDR_MASK     0xffffffffu
#define KD_ERR_ADDR_HI_ADDR_SHIFT    0u
#define KD_ERR_ADDR_HI_ADDR_MASK     0x000000ffu
#define KD_ERR_ADDR_HI_KIND_SHIFT    8u
#define KD_ERR_ADDR_HI_KIND_MASK     0x00000700u

/* Error kinds as held in ERR_ADDR_HI.KIND */
#define KD_ERR_KIND_RRESP            0u
#define KD_ERR_KIND_BRESP            1u
#define KD_ERR_KIND_FAR              2u
#define KD_ERR_KIND_REQUEST          3u

/* Counter high words */
#define KD_COUNTER_HI_SHIFT          0u
#define KD_COUNTER_HI_MASK           0x0000ffffu
#define KD_COUNTER_WIDTH             48u

#endif /* KD_REGS_H */
