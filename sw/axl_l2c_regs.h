/*
 * axl_l2c_regs.h -- register map of the Axial-L2C register block (APB4, 32-bit registers).
 *
 * Offsets are byte offsets from the block's APB base (Registers chapter of the specification).
 */
#ifndef AXL_L2C_REGS_H
#define AXL_L2C_REGS_H

#include <stdint.h>

/* ---- identification and configuration (read only) ---- */
#define AXL_REG_ID              0x000u
#define AXL_REG_VERSION         0x004u
#define AXL_REG_CONFIG0         0x008u
#define AXL_REG_CONFIG1         0x00Cu
#define AXL_REG_CONFIG2         0x010u
#define AXL_REG_STATUS          0x014u

#define AXL_ID_MAGIC            0x41584C32u  /* "AXL2" */
#define AXL_VERSION_MAJOR(v)    (((v) >> 16) & 0xFFFFu)
#define AXL_VERSION_MINOR(v)    ((v) & 0xFFFFu)

#define AXL_CONFIG0_BANKS(v)      ((v) & 0xFFu)
#define AXL_CONFIG0_WAYS(v)       (((v) >> 8) & 0xFFu)
#define AXL_CONFIG0_SET_BITS(v)   (((v) >> 16) & 0xFFu)  /* log2 of sets per bank */
#define AXL_CONFIG0_PORTS(v)      (((v) >> 24) & 0xFFu)
#define AXL_CONFIG1_PORT_BYTES(v) ((v) & 0xFFu)          /* requester port data bytes */
#define AXL_CONFIG1_MPORTS(v)     (((v) >> 8) & 0xFFu)
#define AXL_CONFIG1_MEM_BYTES(v)  (((v) >> 16) & 0xFFu)  /* manager port data bytes */
#define AXL_CONFIG1_MSHRS(v)      (((v) >> 24) & 0xFFu)  /* per bank */
#define AXL_CONFIG2_WB(v)         ((v) & 0xFFu)          /* write-back entries per bank */
#define AXL_CONFIG2_STREAMS(v)    (((v) >> 8) & 0xFFu)
#define AXL_CONFIG2_PF_BUDGET(v)  (((v) >> 16) & 0xFFu)
#define AXL_CONFIG2_PARTS(v)      (((v) >> 24) & 0xFFu)

#define AXL_STATUS_BANK_INIT_DONE_MASK 0x0000000Fu  /* one bit per bank */
#define AXL_STATUS_INIT_DONE           (1u << 4)    /* every bank */
#define AXL_STATUS_VALID_ANY           (1u << 8)    /* some bank holds a valid line */

/* ---- control and hash ---- */
#define AXL_REG_CTRL            0x018u
#define AXL_CTRL_PF_ENABLE      (1u << 0)

#define AXL_REG_HASH_MASK0      0x020u  /* writable only while no line is valid */
#define AXL_REG_HASH_MASK1      0x024u
#define AXL_REG_QOS_WEIGHT      0x028u  /* 4 bits per port, port p at bits 4p+3:4p */
#define AXL_QOS_WEIGHT_SHIFT(p) (4u * (uint32_t)(p))
#define AXL_QOS_WEIGHT_MASK     0xFu
#define AXL_REG_AGING_LIMIT     0x02Cu  /* bits 7:0, cycles */

/* ---- scratchpad ---- */
#define AXL_REG_SP_BASE_LO      0x030u  /* address bits 31:0, bits below the capacity read 0 */
#define AXL_REG_SP_BASE_HI      0x034u  /* address bits 39:32 */
#define AXL_REG_SP_WAYS         0x038u  /* bits 4:0, requested scratchpad ways */
#define AXL_REG_SP_STATUS       0x03Cu  /* read only */
#define AXL_SP_WAYS_MASK           0x1Fu
#define AXL_SP_STATUS_OPEN_WAYS(v) ((v) & 0x1Fu)          /* ways of the open window */
#define AXL_SP_STATUS_BUSY         (1u << 8)              /* a split change runs */
#define AXL_SP_STATUS_REQ_WAYS(v)  (((v) >> 16) & 0x1Fu)  /* last accepted request */

/* ---- partitions ---- */
#define AXL_REG_PART_WAY_MASK(i) (0x040u + 4u * (uint32_t)(i))  /* i = 0..7 */
#define AXL_NUM_PART_REGS        8u

/* ---- maintenance command queue ---- */
#define AXL_REG_MAINT_CMD       0x060u
#define AXL_REG_MAINT_START_LO  0x064u  /* first byte of a range, address bits 31:0 */
#define AXL_REG_MAINT_START_HI  0x068u  /* address bits 39:32 */
#define AXL_REG_MAINT_END_LO    0x06Cu  /* last byte of a range, address bits 31:0 */
#define AXL_REG_MAINT_END_HI    0x070u  /* address bits 39:32 */
#define AXL_REG_MAINT_SET_WAY   0x074u
#define AXL_REG_MAINT_STATUS    0x078u  /* read only */

#define AXL_MAINT_KIND_CLEAN     0u
#define AXL_MAINT_KIND_INVAL     1u  /* dirty data is discarded */
#define AXL_MAINT_KIND_CLEAN_INV 2u
#define AXL_MAINT_SCOPE_RANGE    0u  /* MAINT_START .. MAINT_END */
#define AXL_MAINT_SCOPE_SET_WAY  1u  /* MAINT_SET_WAY */
#define AXL_MAINT_SCOPE_PART     2u  /* every line of a partition */
#define AXL_MAINT_SCOPE_ALL      3u  /* the whole cache */
#define AXL_MAINT_CMD_KIND(k)    (((uint32_t)(k) & 0x3u) << 0)
#define AXL_MAINT_CMD_SCOPE(s)   (((uint32_t)(s) & 0x3u) << 2)
#define AXL_MAINT_CMD_PART(p)    (((uint32_t)(p) & 0x7u) << 4)
#define AXL_MAINT_CMD_PUSH       (1u << 31)  /* queue the command; PSLVERR when the queue is full */
#define AXL_MAINT_SET_WAY_SET(s)  (((uint32_t)(s) & 0xFFu) << 0)
#define AXL_MAINT_SET_WAY_WAY(w)  (((uint32_t)(w) & 0xFu) << 16)
#define AXL_MAINT_SET_WAY_BANK(b) (((uint32_t)(b) & 0x3u) << 24)
#define AXL_MAINT_STATUS_QUEUED(v)     ((v) & 0x7u)         /* queued, running one included */
#define AXL_MAINT_STATUS_BUSY          (1u << 8)
#define AXL_MAINT_STATUS_WB_ERR        (1u << 9)            /* last command's write-back error */
#define AXL_MAINT_STATUS_RUN_KIND(v)   (((v) >> 12) & 0x3u)
#define AXL_MAINT_STATUS_RUN_SCOPE(v)  (((v) >> 16) & 0x7u) /* 4: a scratchpad split step */
#define AXL_MAINT_STATUS_DONE_COUNT(v) (((v) >> 24) & 0xFFu)
#define AXL_MAINT_QUEUE_DEPTH          4u

/* ---- error injection, prefetcher reserve, scrubber ---- */
#define AXL_REG_ERR_INJ         0x080u  /* error injection for test */
#define AXL_REG_PF_MSHR_RESERVE 0x084u  /* bits 4:0, free MSHRs kept from prefetches */
#define AXL_PF_MSHR_RESERVE_MASK 0x1Fu
#define AXL_REG_SCRUB_INTERVAL  0x088u  /* bits 15:0, cycles between scrub steps, 0 off */
#define AXL_SCRUB_INTERVAL_MASK 0xFFFFu
#define AXL_REG_SCRUB_PASS_COUNT 0x08Cu /* bits 15:0, completed passes, read only */
#define AXL_REG_PF_BOUNDARY     0x094u  /* bits 3:0, stop boundary 4 KiB << value (0 to 9) */
#define AXL_PF_BOUNDARY_MASK    0xFu
#define AXL_PF_BOUNDARY_MAX     9u      /* 2 MiB; a larger value is refused (PSLVERR) */
#define AXL_PF_BOUNDARY_BYTES(v) (4096u << (v))

/* ---- error log (read only) ---- */
#define AXL_REG_ERR_STATUS      0x100u
#define AXL_REG_ERR_LOC         0x104u
#define AXL_REG_ERR_LA_LO       0x108u  /* line address bits 31:0 */
#define AXL_REG_ERR_LA_HI       0x10Cu  /* line address bits 33:32 */
#define AXL_REG_ERR_SYNDROME    0x110u
#define AXL_REG_ERR_COUNT       0x114u
#define AXL_REG_ERR_CLEAR       0x118u  /* write only */

#define AXL_ERR_STATUS_VALID    (1u << 0)
#define AXL_ERR_STATUS_OVERFLOW (1u << 1)
#define AXL_ERR_STATUS_KIND(v)  (((v) >> 4) & 0x7u)
#define AXL_ERR_KIND_DATA_CE    0u
#define AXL_ERR_KIND_DATA_UE    1u
#define AXL_ERR_KIND_TAG_CE     2u
#define AXL_ERR_KIND_TAG_UE     3u
#define AXL_ERR_KIND_WB         4u
#define AXL_ERR_KIND_FILL       5u
#define AXL_ERR_KIND_LOST_DIRTY 6u  /* uncorrectable tag of a dirty way: data lost */
#define AXL_ERR_LOC_BANK(v)     ((v) & 0x7u)   /* physical bank */
#define AXL_ERR_LOC_SET(v)      (((v) >> 8) & 0xFFu)
#define AXL_ERR_LOC_WAY(v)      (((v) >> 16) & 0xFu)
#define AXL_ERR_LOC_WORD(v)     (((v) >> 24) & 0x7u)
#define AXL_ERR_COUNT_CE(v)     ((v) & 0xFFFFu)
#define AXL_ERR_COUNT_UE(v)     (((v) >> 16) & 0xFFFFu)
#define AXL_ERR_CLEAR_BIT       (1u << 0)

/* ERR_INJ fields (all in byte 0): bits to invert (1 or 2) in the next tag entry / data word
 * write of BANK; TAG_BITS and DATA_BITS read back while armed and return to 0 once that bank
 * has injected; BANK keeps its value. */
#define AXL_ERR_INJ_TAG_BITS(n)  (((uint32_t)(n) & 0x3u) << 0)
#define AXL_ERR_INJ_DATA_BITS(n) (((uint32_t)(n) & 0x3u) << 2)
#define AXL_ERR_INJ_BANK(b)      (((uint32_t)(b) & 0x3u) << 4)  /* logical bank */

/* ---- interrupts ---- */
#define AXL_REG_IRQ_STATUS      0x120u  /* read only */
#define AXL_REG_IRQ_ENABLE      0x124u
#define AXL_REG_IRQ_CLEAR       0x128u  /* write one to clear */
#define AXL_IRQ_ERR             (1u << 0)
#define AXL_IRQ_MAINT           (1u << 1)
#define AXL_IRQ_LPF_DONE        (1u << 2)  /* a list context reached its end (irq_maint_o) */
#define AXL_IRQ_LPF_ERR         (1u << 3)  /* a list read or write failed (irq_err_o) */
#define AXL_IRQ_PWR_DONE        (1u << 4)  /* every way at its requested state (irq_maint_o) */

/* ---- AxUSER of a request: {hint[1:0], partition[2:0]} ---- */
#define AXL_USER(hint, part)    ((((uint32_t)(hint) & 0x3u) << 3) | ((uint32_t)(part) & 0x7u))
#define AXL_HINT_DEFAULT        0u  /* demand misses may start a stream */
#define AXL_HINT_NOPF           1u  /* never seen by the prefetcher */
#define AXL_HINT_STREAM         2u  /* a miss starts a stream at once */
#define AXL_HINT_CROSS          3u  /* as the default; the stream may cross PF_BOUNDARY */

/* ---- event counters (any write clears, whatever its data and strobes) ---- */
#define AXL_REG_HIT_COUNT       0x140u
#define AXL_REG_MISS_COUNT      0x144u
#define AXL_REG_EVICT_COUNT     0x148u
#define AXL_REG_PF_ISSUED_COUNT 0x14Cu  /* prefetches that allocated an MSHR */
#define AXL_REG_PF_USEFUL_COUNT 0x150u  /* first demand hits on prefetched lines */
#define AXL_REG_PF_LATE_COUNT   0x154u  /* demand accesses that met an in-flight prefetch */
#define AXL_REG_PF_DROP_COUNT   0x158u  /* bank events dropped at a full event queue */
#define AXL_REG_PF_ERR_COUNT    0x160u  /* prefetch refills that failed downstream, dropped */
#define AXL_REG_PART_HIT_COUNT(i)  (0x180u + 4u * (uint32_t)(i))  /* i = 0..7 */
#define AXL_REG_PART_MISS_COUNT(i) (0x1A0u + 4u * (uint32_t)(i))

/* ---- list prefetcher, context c (0 or 1) at 0x200 + 0x40 c ---- */
#define AXL_LPF_CTX(c)              (0x200u + 0x40u * (uint32_t)(c))
#define AXL_REG_LPF_CTRL(c)         (AXL_LPF_CTX(c) + 0x00u)
#define AXL_REG_LPF_FILTER(c)       (AXL_LPF_CTX(c) + 0x04u)
#define AXL_REG_LPF_REC_BASE_LO(c)  (AXL_LPF_CTX(c) + 0x08u)  /* address bits 31:6 */
#define AXL_REG_LPF_REC_BASE_HI(c)  (AXL_LPF_CTX(c) + 0x0Cu)  /* address bits 39:32 */
#define AXL_REG_LPF_REC_LEN(c)      (AXL_LPF_CTX(c) + 0x10u)  /* lines, bits 15:0 */
#define AXL_REG_LPF_PLAY_BASE_LO(c) (AXL_LPF_CTX(c) + 0x14u)
#define AXL_REG_LPF_PLAY_BASE_HI(c) (AXL_LPF_CTX(c) + 0x18u)
#define AXL_REG_LPF_PLAY_LEN(c)     (AXL_LPF_CTX(c) + 0x1Cu)
#define AXL_REG_LPF_STATUS(c)       (AXL_LPF_CTX(c) + 0x20u)  /* read only */
#define AXL_REG_LPF_REC_POS(c)      (AXL_LPF_CTX(c) + 0x24u)  /* entries; writable while off */
#define AXL_REG_LPF_PLAY_POS(c)     (AXL_LPF_CTX(c) + 0x28u)  /* entries; writable while off */
#define AXL_REG_LPF_MATCH_COUNT(c)  (AXL_LPF_CTX(c) + 0x2Cu)  /* counters: any write clears */
#define AXL_REG_LPF_NOMATCH_COUNT(c) (AXL_LPF_CTX(c) + 0x30u)
#define AXL_REG_LPF_SKIP_COUNT(c)   (AXL_LPF_CTX(c) + 0x34u)
#define AXL_REG_LPF_ISSUE_COUNT(c)  (AXL_LPF_CTX(c) + 0x38u)
#define AXL_REG_LPF_DROP_COUNT(c)   (AXL_LPF_CTX(c) + 0x3Cu)

#define AXL_LPF_MODE_OFF        0u
#define AXL_LPF_MODE_RECORD     1u
#define AXL_LPF_MODE_REPLAY     2u
#define AXL_LPF_MODE_REC_PLAY   3u  /* replay the play list, record into the record list */
#define AXL_LPF_CTRL_MODE(m)    ((uint32_t)(m) & 0x3u)
#define AXL_LPF_CTRL_PAUSE      (1u << 2)
#define AXL_LPF_CTRL_RESUME     (1u << 3)   /* with a start of a replay: keep PLAY_POS */
#define AXL_LPF_CTRL_DEPTH(d)   (((uint32_t)(d) & 0xFu) << 8)   /* 0 to 8 */
#define AXL_LPF_CTRL_PART(p)    (((uint32_t)(p) & 0x7u) << 12)  /* of list accesses, prefetches */
#define AXL_LPF_DEPTH_MAX       8u
#define AXL_LPF_FILTER(ports, parts) \
  (((uint32_t)(ports) & 0xFu) | (((uint32_t)(parts) & 0xFFu) << 8))

#define AXL_LPF_STATUS_REC_BUSY  (1u << 0)  /* recording, or writing the last lines */
#define AXL_LPF_STATUS_PLAY_BUSY (1u << 1)
#define AXL_LPF_STATUS_REC_END   (1u << 2)  /* the record list filled */
#define AXL_LPF_STATUS_PLAY_END  (1u << 3)  /* the replay reached the end of its list */
#define AXL_LPF_STATUS_RD_ERR    (1u << 4)
#define AXL_LPF_STATUS_WR_ERR    (1u << 5)
#define AXL_LPF_STATUS_PAUSED    (1u << 6)

/* List entry in memory: eight 64-bit entries a line; bit 63 set for a line address in bits
 * 33:0 (byte address >> 6), clear for the end of the list. */
#define AXL_LPF_ENTRY_V          (1ull << 63)
#define AXL_LPF_ENTRY(line_addr) (AXL_LPF_ENTRY_V | ((uint64_t)(line_addr) & 0x3FFFFFFFFull))
#define AXL_LPF_ENTRIES_PER_LINE 8u
/* ---- bandwidth regulation, 0x300 to 0x3FF (i = partition 0..7) ---- */
#define AXL_REG_BW_WINDOW       0x300u  /* bits 15:0 window length in cycles, 64 to 65535 */
#define AXL_BW_WINDOW_MIN       64u     /* a smaller length is refused (PSLVERR) */
#define AXL_BW_WINDOW_MAX       65535u
#define AXL_REG_BW_STATUS       0x304u  /* read only */
#define AXL_BW_STATUS_HOLD(s)   ((s) & 0xFFu)          /* over MAX, hard: no new MSHR */
#define AXL_BW_STATUS_DEMOTE(s) (((s) >> 8) & 0xFFu)   /* over MAX, soft: lower priority */
#define AXL_BW_STATUS_BOOST(s)  (((s) >> 16) & 0xFFu)  /* under MIN: higher priority */
#define AXL_REG_BW_WIN_COUNT    0x308u  /* windows started since reset, wrapping */
#define AXL_REG_BW_LIMIT(i)     (0x340u + 4u * (uint32_t)(i))
#define AXL_BW_LIMIT(max_lines, min_lines) \
  (((uint32_t)(max_lines) & 0xFFFFu) | (((uint32_t)(min_lines) & 0xFFFFu) << 16))
#define AXL_BW_MAX_UNLIMITED    0xFFFFu  /* MAX value without a limit; MAX 0 acts as 1 */
#define AXL_REG_BW_PART_CFG(i)  (0x360u + 4u * (uint32_t)(i))
#define AXL_BW_PART_CFG_HARD    0x1u     /* hard limit: over MAX no new MSHR */
#define AXL_BW_PART_CFG_QUOTA(n) (((uint32_t)(n) & 0x1Fu) << 8)  /* MSHRs a bank, 0 acts as 1 */
#define AXL_REG_BW_THROTTLED(i) (0x380u + 4u * (uint32_t)(i))  /* any write clears */
#define AXL_REG_BW_CHARGED(i)   (0x3A0u + 4u * (uint32_t)(i))  /* any write clears */
#define AXL_REG_BW_WIN_LINES(i) (0x3C0u + 4u * (uint32_t)(i))  /* read only */

/* ---- way power gating and idle clock gating, 0x400 to 0x4FF (w = way, b = bank) ---- */
#define AXL_REG_PWR_CTRL        0x400u
#define AXL_PWR_CTRL_CG_DIS     0x1u     /* keep every bank's pipeline clock running */
#define AXL_REG_WAY_PWR         0x404u   /* REQ of way w in bits 2w+1:2w */
#define AXL_REG_WAY_STATE       0x408u   /* read only: STATE of way w in bits 2w+1:2w */
#define AXL_REG_WAY_BUSY        0x40Cu   /* read only: BUSY bit w, WAKE bit 16+w */
#define AXL_REG_PWR_STATUS      0x410u   /* read only */
#define AXL_REG_PWR_CNT_SEL     0x414u   /* way shown by the three state-cycle counters */
#define AXL_REG_WAY_ON_CYCLES   0x418u   /* counters: any write clears the selected way's */
#define AXL_REG_WAY_RET_CYCLES  0x41Cu
#define AXL_REG_WAY_OFF_CYCLES  0x420u
#define AXL_REG_WAKE_COUNT      0x424u   /* any write clears */
#define AXL_REG_CG_GATED_CYCLES(b) (0x430u + 4u * (uint32_t)(b))  /* any write clears */
#define AXL_REG_IDLE_LIMIT(w)   (0x480u + 4u * (uint32_t)(w))     /* bits 23:0, 0: off */

#define AXL_WAY_ON              0u
#define AXL_WAY_RET             1u       /* retention: contents kept, no access */
#define AXL_WAY_OFF             2u       /* powered off: contents lost */
#define AXL_WAY_PWR_FIELD(w, s) (((uint32_t)(s) & 0x3u) << (2u * (uint32_t)(w)))
#define AXL_WAY_PWR_GET(v, w)   (((v) >> (2u * (uint32_t)(w))) & 0x3u)
#define AXL_WAY_BUSY(v, w)      (((v) >> (uint32_t)(w)) & 0x1u)
#define AXL_WAY_WAKE(v, w)      (((v) >> (16u + (uint32_t)(w))) & 0x1u)
#define AXL_PWR_STATUS_SETTLED  (1u << 0)  /* every way at its request, no sequence running */
#define AXL_PWR_STATUS_WALK     (1u << 1)  /* a power walk runs or waits */
#define AXL_PWR_STATUS_WALK_WAY(s) (((s) >> 8) & 0xFu)
#define AXL_PWR_STATUS_WALK_OFF (1u << 12) /* the walk before power-off (else after power-up) */
#define AXL_IDLE_LIMIT_MAX      0x00FFFFFFu
/* ---- bank sparing (read only, static after the fuse sample of each core reset) ---- */
#define AXL_REG_SPARE_CONFIG    0x500u
#define AXL_SPARE_CONFIG_PBANKS(v)  ((v) & 0x7u)          /* physical banks */
#define AXL_SPARE_CONFIG_SPARES(v)  (((v) >> 4) & 0x7u)   /* spare banks */
#define AXL_SPARE_CONFIG_BANKS(v)   (((v) >> 8) & 0x7u)   /* configured logical banks */
#define AXL_REG_SPARE_STATUS    0x504u
#define AXL_SPARE_ST_SAMPLED    0x1u   /* fuses sampled: the group is valid */
#define AXL_SPARE_ST_FUSE_VALID 0x2u   /* fuse_valid_i was 1 at the sample */
#define AXL_SPARE_ST_SPARE_USED 0x4u   /* full capacity with a disabled bank */
#define AXL_SPARE_ST_DEGRADED   0x8u   /* fewer banks in use than configured */
#define AXL_SPARE_ST_NO_BANK    0x10u  /* no good bank: the cache stays in initialization */
#define AXL_SPARE_ST_BANKS_USED(v)  (((v) >> 8) & 0x7u)   /* 0, 1, 2 or 4 */
#define AXL_SPARE_ST_GOOD(v)        (((v) >> 12) & 0x7u)  /* good physical banks */
#define AXL_SPARE_ST_DISABLED(v)    (((v) >> 16) & 0x1Fu) /* sampled disabled mask */
#define AXL_SPARE_ST_RUNNING(v)     (((v) >> 24) & 0x1Fu) /* physical banks in use */
#define AXL_REG_SPARE_MAP       0x508u
#define AXL_SPARE_MAP_PBANK(v, n)   (((v) >> (4u * (n))) & 0x7u)  /* physical bank of n */
#define AXL_SPARE_MAP_VALID(v, n)   (((v) >> (4u * (n) + 3u)) & 0x1u)  /* n in use */
#define AXL_REG_SPARE_CAPACITY  0x50Cu  /* capacity in use, bytes */

/* ---- reset values ---- */
#define AXL_RST_CTRL            0x00000001u
#define AXL_RST_HASH_MASK0      0x84210842u
#define AXL_RST_HASH_MASK1      0x10842108u
#define AXL_RST_QOS_WEIGHT      0x00001111u
#define AXL_RST_AGING_LIMIT     0x00000040u
#define AXL_RST_SP_BASE_HI      0x000000FFu
#define AXL_RST_PF_BOUNDARY     0x00000000u  /* 4 KiB */
#define AXL_RST_LPF_CTRL        0x00000400u  /* off, depth 4 */
#define AXL_RST_BW_WINDOW       0x00001000u  /* 4096 cycles */
#define AXL_RST_BW_LIMIT        0x0000FFFFu  /* no maximum, no minimum */
#define AXL_RST_PWR_STATUS      0x00000001u  /* settled, every way ON */
/* BW_PART_CFGi after reset: soft, QUOTA = MSHRs per bank (no quota) */

#endif /* AXL_L2C_REGS_H */
