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

/* Stream prefetcher: enable (CTRL.PF_ENABLE), MSHR reserve per bank, event counters. */
typedef struct {
  uint32_t issued;  /* prefetches that allocated an MSHR */
  uint32_t useful;  /* first demand hits on prefetched lines */
  uint32_t late;    /* demand accesses that met an in-flight prefetch */
  uint32_t dropped; /* bank events the prefetcher could not take */
} axl_l2c_pf_count_t;

void     axl_l2c_pf_enable(const axl_l2c_t *dev, int enable);
void     axl_l2c_pf_set_reserve(const axl_l2c_t *dev, uint32_t mshrs);
/* Reads the four counters; with clear set, zeroes each one after reading it (events between
 * the read and the clear are lost). */
void     axl_l2c_pf_read_counts(const axl_l2c_t *dev, axl_l2c_pf_count_t *cnt, int clear);

void     axl_l2c_read_err_log(const axl_l2c_t *dev, axl_l2c_err_t *log);
void     axl_l2c_clear_err_log(const axl_l2c_t *dev);

/* Interrupts: AXL_IRQ_ERR, AXL_IRQ_MAINT */
void     axl_l2c_irq_enable(const axl_l2c_t *dev, uint32_t mask);
uint32_t axl_l2c_irq_status(const axl_l2c_t *dev);
void     axl_l2c_irq_ack(const axl_l2c_t *dev, uint32_t mask);

#endif /* AXL_L2C_DRV_H */
