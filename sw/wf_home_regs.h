/* Wainfleet-HN home node slice: APB register offsets and fields */
#ifndef WF_HOME_REGS_H
#define WF_HOME_REGS_H

/* Every register is 32 bits wide and word aligned in a 4 KB window. Any other
 * offset in the window, or an offset that is not a multiple of 4, answers with
 * PSLVERR. Writes to read-only registers are ignored. */
#define WF_HOME_REG_SPAN 0x1000u

/* ID (read only) */
#define WF_HOME_ID                     0x000u
#define WF_HOME_ID_IDENT_SHIFT         16u
#define WF_HOME_ID_IDENT_MASK          0xffff0000u
#define WF_HOME_ID_IDENT_VALUE         0x5746u
#define WF_HOME_ID_VARIANT_SHIFT       8u
#define WF_HOME_ID_VARIANT_MASK        0x00000100u
#define WF_HOME_ID_VARIANT_SF          0u
#define WF_HOME_ID_VARIANT_MD          1u
#define WF_HOME_ID_SLICE_ID_SHIFT      0u
#define WF_HOME_ID_SLICE_ID_MASK       0x0000000fu

/* CONTROL: MD_ENABLE is set by writing 1 and cleared only by reset. It reads 0 in SF. */
#define WF_HOME_CONTROL                0x004u
#define WF_HOME_CONTROL_MD_ENABLE_SHIFT 0u
#define WF_HOME_CONTROL_MD_ENABLE_MASK 0x00000001u

/* STATUS (read only) */
#define WF_HOME_STATUS                 0x008u
#define WF_HOME_STATUS_INIT_DONE_SHIFT 0u
#define WF_HOME_STATUS_INIT_DONE_MASK  0x00000001u
#define WF_HOME_STATUS_REQ_CREDITS_SHIFT 1u
#define WF_HOME_STATUS_REQ_CREDITS_MASK 0x00000002u
#define WF_HOME_STATUS_ACTIVE_SHIFT    8u
#define WF_HOME_STATUS_ACTIVE_MASK     0x0000ff00u

/* INJECT: writing 1 arms one error, CE and UE in the next directory row written (in the entry of
 * the line whose lookup writes it), BUF in the next data buffer write with an enabled byte, META
 * (MD only) in the next metadata word read from memory, PARK in the park table row of the next
 * lookup that parks, IO_BE in the byte-enable store row of the next WR_DATA beat, WQ_BE in the
 * next byte-enable row of the memory write queue, and (MD only) COMMIT in the next committed state
 * the memory interface keeps, DMETA in the next metadata table state row, WAIT in the next
 * waiting-request row and PWT_META in the metadata word of the next write entering the memory
 * interface's pending-write table. Reads 0. */
#define WF_HOME_INJECT                 0x00cu
#define WF_HOME_INJECT_CE_SHIFT        0u
#define WF_HOME_INJECT_CE_MASK         0x00000001u
#define WF_HOME_INJECT_UE_SHIFT        1u
#define WF_HOME_INJECT_UE_MASK         0x00000002u
#define WF_HOME_INJECT_BUF_SHIFT       2u
#define WF_HOME_INJECT_BUF_MASK        0x00000004u
#define WF_HOME_INJECT_META_SHIFT      3u
#define WF_HOME_INJECT_META_MASK       0x00000008u
#define WF_HOME_INJECT_PARK_SHIFT      4u
#define WF_HOME_INJECT_PARK_MASK       0x00000010u
#define WF_HOME_INJECT_IO_BE_SHIFT     5u
#define WF_HOME_INJECT_IO_BE_MASK      0x00000020u
#define WF_HOME_INJECT_WQ_BE_SHIFT     6u
#define WF_HOME_INJECT_WQ_BE_MASK      0x00000040u
#define WF_HOME_INJECT_COMMIT_SHIFT    7u
#define WF_HOME_INJECT_COMMIT_MASK     0x00000080u
#define WF_HOME_INJECT_DMETA_SHIFT     8u
#define WF_HOME_INJECT_DMETA_MASK      0x00000100u
#define WF_HOME_INJECT_WAIT_SHIFT      9u
#define WF_HOME_INJECT_WAIT_MASK       0x00000200u
#define WF_HOME_INJECT_PWT_META_SHIFT  10u
#define WF_HOME_INJECT_PWT_META_MASK   0x00000400u

/* IRQ_STATUS: one bit per error class, the log's valid bit. Write 1 to clear the log. */
#define WF_HOME_IRQ_STATUS             0x010u
#define WF_HOME_IRQ_STATUS_MASK        0x000000ffu

/* IRQ_ENABLE: one bit per error class */
#define WF_HOME_IRQ_ENABLE             0x014u
#define WF_HOME_IRQ_ENABLE_MASK        0x000000ffu

/* Error classes, also the bit positions in IRQ_STATUS and IRQ_ENABLE */
#define WF_HOME_ERR_SLICE              0u
#define WF_HOME_ERR_PROTO              1u
#define WF_HOME_ERR_DIR_CE             2u
#define WF_HOME_ERR_DIR_UE             3u
#define WF_HOME_ERR_AXI_RD             4u
#define WF_HOME_ERR_AXI_WR             5u
#define WF_HOME_ERR_BUF_PAR            6u
#define WF_HOME_ERR_META               7u
#define WF_HOME_NUM_ERR_CLASSES        8u

/* Error log of class c, 16 bytes per class */
#define WF_HOME_ERR_ADDR_LO(c)         (0x100u + 0x10u * (c))
#define WF_HOME_ERR_ADDR_HI(c)         (0x104u + 0x10u * (c))
#define WF_HOME_ERR_INFO(c)            (0x108u + 0x10u * (c))
#define WF_HOME_ERR_COUNT(c)           (0x10cu + 0x10u * (c))

/* ERR_ADDR_LO holds PA[31:0] of the logged line, ERR_ADDR_HI holds PA[47:32] */
#define WF_HOME_ERR_ADDR_LO_MASK       0xffffffc0u
#define WF_HOME_ERR_ADDR_HI_MASK       0x0000ffffu
#define WF_HOME_ERR_INFO_VALID_SHIFT   31u
#define WF_HOME_ERR_INFO_VALID_MASK    0x80000000u
#define WF_HOME_ERR_INFO_OVERFLOW_SHIFT 30u
#define WF_HOME_ERR_INFO_OVERFLOW_MASK 0x40000000u
#define WF_HOME_ERR_INFO_AGENT_SHIFT   0u
#define WF_HOME_ERR_INFO_AGENT_MASK    0x0000001fu

/* ERR_COUNT saturates at 0xffff; any write clears it */
#define WF_HOME_ERR_COUNT_MASK         0x0000ffffu

/* Event counters: 32 bits, wrap at 2^32, any write clears */
#define WF_HOME_EVT_REQ_ACCEPT         0u
#define WF_HOME_EVT_REQ_RETRY          1u
#define WF_HOME_EVT_CREDIT_GRANT       2u
#define WF_HOME_EVT_DIR_HIT            3u
#define WF_HOME_EVT_DIR_MISS           4u
#define WF_HOME_EVT_SNP_FWD            5u
#define WF_HOME_EVT_SNP_INV            6u
#define WF_HOME_EVT_MEM_READ           7u
#define WF_HOME_EVT_MEM_WRITE          8u
#define WF_HOME_EVT_SPEC_DROP          9u
#define WF_HOME_EVT_DIR_PARK           10u
#define WF_HOME_EVT_EVICT              11u
#define WF_HOME_EVT_DIR_PASS           12u
#define WF_HOME_NUM_EVENTS             13u

#define WF_HOME_EVT_COUNT(e)           (0x200u + 0x4u * (e))

#endif
