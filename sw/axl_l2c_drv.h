/*
 * axl_l2c_drv.h -- small driver for the Axial-L2C register block.
 *
 * The caller supplies the APB base address of the block. Accessors are volatile 32-bit loads
 * and stores; an access the block refuses (PSLVERR) is reported by the bus as the platform
 * does it and is not visible here.
 */
#ifndef AXL_L2C_DRV_H
#define AXL_L2C_DRV_H

#include <stdint.h>
#include "axl_l2c_regs.h"

typedef struct {
  volatile uint32_t *base;   /* APB base of the register block */
} axl_l2c_t;

typedef struct {
  uint32_t valid;     /* an error is logged */
  uint32_t overflow;  /* more errors arrived after it */
  uint32_t kind;      /* AXL_ERR_KIND_* */
  uint32_t bank;
  uint32_t set;
  uint32_t way;
  uint32_t word;
  uint64_t line_addr; /* 34-bit line address (byte address >> 6) */
  uint32_t syndrome;
  uint32_t ce_count;
  uint32_t ue_count;
} axl_l2c_err_t;

void     axl_l2c_init(axl_l2c_t *dev, uintptr_t base);
uint32_t axl_l2c_read(const axl_l2c_t *dev, uint32_t offset);
void     axl_l2c_write(const axl_l2c_t *dev, uint32_t offset, uint32_t value);

/* Checks the ID register and waits until every bank has finished its tag initialization.
 * Returns 0 when ready, -1 on a wrong ID, -2 when max_polls reads did not see it ready. */
int      axl_l2c_wait_init(const axl_l2c_t *dev, uint32_t max_polls);

/* Programs both hash masks. Only legal while no line is valid (after reset, or after a
 * whole-cache clean-and-invalidate); returns -1 without writing while lines are valid. */
int      axl_l2c_set_hash_masks(const axl_l2c_t *dev, uint32_t mask0, uint32_t mask1);

/* Weighted round-robin weight (0 to 15, 0 acts as 1) of one requester port. */
void     axl_l2c_set_qos_weight(const axl_l2c_t *dev, uint32_t port, uint32_t weight);
void     axl_l2c_set_aging_limit(const axl_l2c_t *dev, uint32_t cycles);

/* Stream prefetcher: enable (CTRL.PF_ENABLE), MSHR reserve per bank, stop boundary, event
 * counters. */
typedef struct {
  uint32_t issued;  /* prefetches that allocated an MSHR */
  uint32_t useful;  /* first demand hits on prefetched lines */
  uint32_t late;    /* demand accesses that met an in-flight prefetch */
  uint32_t dropped; /* bank events dropped at a full event queue */
  uint32_t errors;  /* prefetch refills that failed downstream (dropped silently) */
} axl_l2c_pf_count_t;

void     axl_l2c_pf_enable(const axl_l2c_t *dev, int enable);
void     axl_l2c_pf_set_reserve(const axl_l2c_t *dev, uint32_t mshrs);
/* Stop boundary of the streams in bytes: a power of two from 4 KiB to 2 MiB. Returns -1
 * without writing for any other value. Streams whose demand carries AXL_HINT_CROSS are not
 * stopped by it. */
int      axl_l2c_pf_set_boundary(const axl_l2c_t *dev, uint32_t bytes);
/* Reads the five counters; with clear set, zeroes each one after reading it (events between
 * the read and the clear are lost). */
void     axl_l2c_pf_read_counts(const axl_l2c_t *dev, axl_l2c_pf_count_t *cnt, int clear);

/* Maintenance command (MAINT_* registers). start and end are byte addresses of a RANGE
 * command (the lines holding them are included); set, way and bank those of a SET_WAY
 * command; part that of a PART command. */
typedef struct {
  uint32_t kind;   /* AXL_MAINT_KIND_* */
  uint32_t scope;  /* AXL_MAINT_SCOPE_* */
  uint32_t part;
  uint64_t start;
  uint64_t end;
  uint32_t set;
  uint32_t way;
  uint32_t bank;
} axl_l2c_maint_t;

/* Queues one command. Returns -1 without writing when the four-entry queue is full (the block
 * would refuse the push), 0 otherwise. Only one software agent may push commands. */
int      axl_l2c_maint_push(const axl_l2c_t *dev, const axl_l2c_maint_t *cmd);

/* Queues one command and waits for its completion (every line it cleaned is in memory).
 * Returns 0 on completion, 1 when a write-back of the command was answered with an error,
 * -1 when the queue was full, -2 when max_polls status reads did not see it complete. */
int      axl_l2c_maint_run(const axl_l2c_t *dev, const axl_l2c_maint_t *cmd,
                           uint32_t max_polls);

/* Scratchpad split: requests ways scratchpad ways (at most ways minus one) and waits until
 * the change has completed and the window is ways x capacity / ways bytes at SP_BASE.
 * Returns 0 when done, -1 without writing when the count is out of range or a change runs,
 * -2 when max_polls status reads did not see it complete. */
int      axl_l2c_sp_set_ways(const axl_l2c_t *dev, uint32_t ways, uint32_t max_polls);
uint32_t axl_l2c_sp_open_ways(const axl_l2c_t *dev);

/* Patrol scrubber: cycles between steps (0 turns it off, at most 65535) and completed passes
 * over every line (wrapping at 16 bits). */
void     axl_l2c_set_scrub_interval(const axl_l2c_t *dev, uint32_t cycles);
uint32_t axl_l2c_scrub_passes(const axl_l2c_t *dev);

/* Demand hits and misses of partition part (0 to 7); with clear set, zeroes both after
 * reading them. */
void     axl_l2c_part_read_counts(const axl_l2c_t *dev, uint32_t part, uint32_t *hits,
                                  uint32_t *misses, int clear);

/* Bandwidth regulation. Window length in cycles (64 to 65535; a write restarts the window):
 * returns -1 without writing when out of range. Per partition: max_lines and min_lines per
 * window (AXL_BW_MAX_UNLIMITED and 0 turn them off), hard limit (over the maximum the
 * partition allocates no new MSHR and its misses wait for the next window) or soft (it only
 * loses priority), and the MSHRs it may hold in each bank (the MSHR count: no quota). */
int      axl_l2c_bw_set_window(const axl_l2c_t *dev, uint32_t cycles);
void     axl_l2c_bw_set_part(const axl_l2c_t *dev, uint32_t part, uint32_t max_lines,
                             uint32_t min_lines, int hard, uint32_t mshr_quota);
/* Lines charged to partition part (refills and write-backs) and cycles it was held or
 * demoted; with clear set, zeroes both after reading them. */
void     axl_l2c_bw_read_counts(const axl_l2c_t *dev, uint32_t part, uint32_t *lines,
                                uint32_t *throttled, int clear);

void     axl_l2c_read_err_log(const axl_l2c_t *dev, axl_l2c_err_t *log);
void     axl_l2c_clear_err_log(const axl_l2c_t *dev);

/* List prefetcher (List prefetcher chapter). A list is len lines at a 64-byte aligned byte
 * address base; ports and parts are the filter masks of the demand requests the context
 * records and matches; part is the partition of its own list accesses and prefetches. */
typedef struct {
  uint32_t ports;   /* bit p: subordinate port p */
  uint32_t parts;   /* bit i: partition i */
  uint32_t part;    /* partition of the list traffic */
  uint32_t depth;   /* entries prefetched after a match, 0 to 8 */
} axl_l2c_lpf_cfg_t;

typedef struct {
  uint32_t matched;    /* demand accesses that matched a window entry */
  uint32_t unmatched;  /* demand accesses that matched none */
  uint32_t skipped;    /* list entries passed over by a later match */
  uint32_t issued;     /* prefetches taken by a bank */
  uint32_t dropped;    /* record entries dropped (write path busy) */
} axl_l2c_lpf_count_t;

/* Starts recording into the list (base, len lines). Returns -1 without writing when the
 * context is not off or its last record is still being written, 0 otherwise. */
int      axl_l2c_lpf_record(const axl_l2c_t *dev, uint32_t ctx, const axl_l2c_lpf_cfg_t *cfg,
                            uint64_t base, uint32_t len);
/* Starts replaying the list (base, len lines) from its first entry. Same returns. */
int      axl_l2c_lpf_replay(const axl_l2c_t *dev, uint32_t ctx, const axl_l2c_lpf_cfg_t *cfg,
                            uint64_t base, uint32_t len);
/* Replays play_base and records the new sequence into rec_base at once. Same returns. */
int      axl_l2c_lpf_rec_replay(const axl_l2c_t *dev, uint32_t ctx,
                                const axl_l2c_lpf_cfg_t *cfg, uint64_t play_base,
                                uint32_t play_len, uint64_t rec_base, uint32_t rec_len);
/* Stops the context and waits until its record (if any) is written. Returns the number of
 * entries recorded, or -2 when max_polls status reads did not see the writes complete. */
int32_t  axl_l2c_lpf_stop(const axl_l2c_t *dev, uint32_t ctx, uint32_t max_polls);
/* After a record-and-replay has been stopped: the recorded list becomes the play list (its
 * length the recorded lines, end marker included) and the old play list the next record
 * list, keeping its length. Returns -1 when the context is not off. */
int      axl_l2c_lpf_swap(const axl_l2c_t *dev, uint32_t ctx);
/* Pause (1) or continue (0) a running context; state and positions are kept. */
void     axl_l2c_lpf_pause(const axl_l2c_t *dev, uint32_t ctx, int pause);
uint32_t axl_l2c_lpf_status(const axl_l2c_t *dev, uint32_t ctx);
void     axl_l2c_lpf_read_counts(const axl_l2c_t *dev, uint32_t ctx, axl_l2c_lpf_count_t *cnt,
                                 int clear);

/* Way power gating (Way power gating chapter). Requests state (AXL_WAY_ON, AXL_WAY_RET or
 * AXL_WAY_OFF) for every way set in way_mask, keeping the others' requests. The block refuses
 * a request other than ON for a way of the scratchpad window; this call checks SP_STATUS
 * first and returns -1 without writing in that case, 0 otherwise. Hardware changes a way's
 * request itself: a demand access to a way in retention sets it to ON (a wake), its idle timer
 * sets it to RET. */
int      axl_l2c_way_pwr_request(const axl_l2c_t *dev, uint32_t way_mask, uint32_t state);
/* State reached last by a way, and whether every way has reached its request. */
uint32_t axl_l2c_way_pwr_state(const axl_l2c_t *dev, uint32_t way);
int      axl_l2c_way_pwr_settled(const axl_l2c_t *dev);
/* Polls until every way is settled: 0, or -2 when max_polls reads did not see it. */
int      axl_l2c_way_pwr_wait(const axl_l2c_t *dev, uint32_t max_polls);
/* Idle timer of a way: cycles without an access before it is put into retention; 0 off. */
void     axl_l2c_way_idle_limit(const axl_l2c_t *dev, uint32_t way, uint32_t cycles);
/* Idle clock gating of the banks: enabled after reset. */
void     axl_l2c_clock_gating(const axl_l2c_t *dev, int enable);

typedef struct {
  uint32_t on;      /* cycles of the way in ON */
  uint32_t ret;     /* ... in RET */
  uint32_t off;     /* ... in OFF */
} axl_l2c_way_cycles_t;

/* Cycles a way spent in each state since reset or the last clear; with clear set, zeroes them
 * after reading. Wake-ups of all ways and gated cycles of bank bank likewise. */
void     axl_l2c_way_pwr_cycles(const axl_l2c_t *dev, uint32_t way, axl_l2c_way_cycles_t *cyc,
                                int clear);
uint32_t axl_l2c_wake_count(const axl_l2c_t *dev, int clear);
uint32_t axl_l2c_gated_cycles(const axl_l2c_t *dev, uint32_t bank, int clear);

/* Bank sparing: the outcome of the fuse sample (Bank sparing chapter) */
typedef struct {
  uint32_t sampled;      /* the fields below are valid */
  uint32_t banks_used;   /* logical banks in use: 0, 1, 2 or 4 */
  uint32_t spare_used;   /* full capacity, a physical bank disabled, the spare included */
  uint32_t degraded;     /* fewer banks in use than configured */
  uint32_t disabled;     /* disabled-bank mask as sampled, bit p: physical bank p */
  uint32_t pbank[4];     /* physical bank of each logical bank in use */
  uint32_t capacity;     /* capacity in use, bytes: size the scratchpad aperture with it */
} axl_l2c_spare_t;

/* Read the bank sparing group; returns 0, or -1 while the fuses are not yet sampled. */
int      axl_l2c_spare_info(const axl_l2c_t *dev, axl_l2c_spare_t *info);

/* Interrupts: AXL_IRQ_ERR, AXL_IRQ_MAINT, AXL_IRQ_LPF_DONE, AXL_IRQ_LPF_ERR, AXL_IRQ_PWR_DONE */
void     axl_l2c_irq_enable(const axl_l2c_t *dev, uint32_t mask);
uint32_t axl_l2c_irq_status(const axl_l2c_t *dev);
void     axl_l2c_irq_ack(const axl_l2c_t *dev, uint32_t mask);

#endif /* AXL_L2C_DRV_H */
