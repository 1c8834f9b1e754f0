/*
 * axl_l2c_drv.c -- small driver for the Axial-L2C register block.
 */
#include "axl_l2c_drv.h"

void axl_l2c_init(axl_l2c_t *dev, uintptr_t base)
{
  dev->base = (volatile uint32_t *)base;
}

uint32_t axl_l2c_read(const axl_l2c_t *dev, uint32_t offset)
{
  return dev->base[offset / 4u];
}

void axl_l2c_write(const axl_l2c_t *dev, uint32_t offset, uint32_t value)
{
  dev->base[offset / 4u] = value;
}

int axl_l2c_wait_init(const axl_l2c_t *dev, uint32_t max_polls)
{
  uint32_t n;

  if (axl_l2c_read(dev, AXL_REG_ID) != AXL_ID_MAGIC) {
    return -1;
  }
  for (n = 0; n < max_polls; n++) {
    if ((axl_l2c_read(dev, AXL_REG_STATUS) & AXL_STATUS_INIT_DONE) != 0u) {
      return 0;
    }
  }
  return -2;
}

int axl_l2c_set_hash_masks(const axl_l2c_t *dev, uint32_t mask0, uint32_t mask1)
{
  /* The block refuses the write while a line is valid; check first so that the caller
   * gets an error code instead of a bus error. */
  if ((axl_l2c_read(dev, AXL_REG_STATUS) & AXL_STATUS_VALID_ANY) != 0u) {
    return -1;
  }
  axl_l2c_write(dev, AXL_REG_HASH_MASK0, mask0);
  axl_l2c_write(dev, AXL_REG_HASH_MASK1, mask1);
  return 0;
}

void axl_l2c_set_qos_weight(const axl_l2c_t *dev, uint32_t port, uint32_t weight)
{
  uint32_t v = axl_l2c_read(dev, AXL_REG_QOS_WEIGHT);

  v &= ~(AXL_QOS_WEIGHT_MASK << AXL_QOS_WEIGHT_SHIFT(port));
  v |= (weight & AXL_QOS_WEIGHT_MASK) << AXL_QOS_WEIGHT_SHIFT(port);
  axl_l2c_write(dev, AXL_REG_QOS_WEIGHT, v);
}

void axl_l2c_set_aging_limit(const axl_l2c_t *dev, uint32_t cycles)
{
  axl_l2c_write(dev, AXL_REG_AGING_LIMIT, cycles & 0xFFu);
}

void axl_l2c_pf_enable(const axl_l2c_t *dev, int enable)
{
  uint32_t v = axl_l2c_read(dev, AXL_REG_CTRL);

  v = enable ? (v | AXL_CTRL_PF_ENABLE) : (v & ~AXL_CTRL_PF_ENABLE);
  axl_l2c_write(dev, AXL_REG_CTRL, v);
}

void axl_l2c_pf_set_reserve(const axl_l2c_t *dev, uint32_t mshrs)
{
  axl_l2c_write(dev, AXL_REG_PF_MSHR_RESERVE, mshrs & AXL_PF_MSHR_RESERVE_MASK);
}

int axl_l2c_pf_set_boundary(const axl_l2c_t *dev, uint32_t bytes)
{
  uint32_t v;

  for (v = 0u; v <= AXL_PF_BOUNDARY_MAX; v++) {
    if (AXL_PF_BOUNDARY_BYTES(v) == bytes) {
      axl_l2c_write(dev, AXL_REG_PF_BOUNDARY, v);
      return 0;
    }
  }
  return -1;
}

static uint32_t axl_l2c_read_count(const axl_l2c_t *dev, uint32_t offset, int clear)
{
  uint32_t v = axl_l2c_read(dev, offset);

  if (clear) {
    axl_l2c_write(dev, offset, 0u);
  }
  return v;
}

void axl_l2c_pf_read_counts(const axl_l2c_t *dev, axl_l2c_pf_count_t *cnt, int clear)
{
  cnt->issued  = axl_l2c_read_count(dev, AXL_REG_PF_ISSUED_COUNT, clear);
  cnt->useful  = axl_l2c_read_count(dev, AXL_REG_PF_USEFUL_COUNT, clear);
  cnt->late    = axl_l2c_read_count(dev, AXL_REG_PF_LATE_COUNT, clear);
  cnt->dropped = axl_l2c_read_count(dev, AXL_REG_PF_DROP_COUNT, clear);
  cnt->errors  = axl_l2c_read_count(dev, AXL_REG_PF_ERR_COUNT, clear);
}

int axl_l2c_maint_push(const axl_l2c_t *dev, const axl_l2c_maint_t *cmd)
{
  uint32_t st = axl_l2c_read(dev, AXL_REG_MAINT_STATUS);

  if (AXL_MAINT_STATUS_QUEUED(st) >= AXL_MAINT_QUEUE_DEPTH) {
    return -1;
  }
  axl_l2c_write(dev, AXL_REG_MAINT_START_LO, (uint32_t)cmd->start);
  axl_l2c_write(dev, AXL_REG_MAINT_START_HI, (uint32_t)(cmd->start >> 32) & 0xFFu);
  axl_l2c_write(dev, AXL_REG_MAINT_END_LO, (uint32_t)cmd->end);
  axl_l2c_write(dev, AXL_REG_MAINT_END_HI, (uint32_t)(cmd->end >> 32) & 0xFFu);
  axl_l2c_write(dev, AXL_REG_MAINT_SET_WAY, AXL_MAINT_SET_WAY_SET(cmd->set) |
                AXL_MAINT_SET_WAY_WAY(cmd->way) | AXL_MAINT_SET_WAY_BANK(cmd->bank));
  axl_l2c_write(dev, AXL_REG_MAINT_CMD, AXL_MAINT_CMD_KIND(cmd->kind) |
                AXL_MAINT_CMD_SCOPE(cmd->scope) | AXL_MAINT_CMD_PART(cmd->part) |
                AXL_MAINT_CMD_PUSH);
  return 0;
}

int axl_l2c_maint_run(const axl_l2c_t *dev, const axl_l2c_maint_t *cmd, uint32_t max_polls)
{
  uint32_t st = axl_l2c_read(dev, AXL_REG_MAINT_STATUS);
  /* The command completes after the ones queued before it (the running one included):
   * DONE_COUNT (8 bits, wrapping) must advance by their number plus one. */
  uint32_t done0 = AXL_MAINT_STATUS_DONE_COUNT(st);
  uint32_t need  = AXL_MAINT_STATUS_QUEUED(st) + 1u;
  uint32_t n;

  if (axl_l2c_maint_push(dev, cmd) != 0) {
    return -1;
  }
  for (n = 0; n < max_polls; n++) {
    st = axl_l2c_read(dev, AXL_REG_MAINT_STATUS);
    if (((AXL_MAINT_STATUS_DONE_COUNT(st) - done0) & 0xFFu) >= need) {
      return ((st & AXL_MAINT_STATUS_WB_ERR) != 0u) ? 1 : 0;
    }
  }
  return -2;
}

int axl_l2c_sp_set_ways(const axl_l2c_t *dev, uint32_t ways, uint32_t max_polls)
{
  uint32_t cfg_ways = AXL_CONFIG0_WAYS(axl_l2c_read(dev, AXL_REG_CONFIG0));
  uint32_t st       = axl_l2c_read(dev, AXL_REG_SP_STATUS);
  uint32_t n;

  if (ways + 1u > cfg_ways || (st & AXL_SP_STATUS_BUSY) != 0u) {
    return -1;
  }
  axl_l2c_write(dev, AXL_REG_SP_WAYS, ways & AXL_SP_WAYS_MASK);
  /* BUSY is set before the next access completes; a request for the open count clears it
   * within a cycle, so completion is BUSY low with the window at the requested size. */
  for (n = 0; n < max_polls; n++) {
    st = axl_l2c_read(dev, AXL_REG_SP_STATUS);
    if ((st & AXL_SP_STATUS_BUSY) == 0u && AXL_SP_STATUS_OPEN_WAYS(st) == ways) {
      return 0;
    }
  }
  return -2;
}

uint32_t axl_l2c_sp_open_ways(const axl_l2c_t *dev)
{
  return AXL_SP_STATUS_OPEN_WAYS(axl_l2c_read(dev, AXL_REG_SP_STATUS));
}

void axl_l2c_set_scrub_interval(const axl_l2c_t *dev, uint32_t cycles)
{
  axl_l2c_write(dev, AXL_REG_SCRUB_INTERVAL, cycles & AXL_SCRUB_INTERVAL_MASK);
}

uint32_t axl_l2c_scrub_passes(const axl_l2c_t *dev)
{
  return axl_l2c_read(dev, AXL_REG_SCRUB_PASS_COUNT) & 0xFFFFu;
}

void axl_l2c_part_read_counts(const axl_l2c_t *dev, uint32_t part, uint32_t *hits,
                              uint32_t *misses, int clear)
{
  *hits   = axl_l2c_read_count(dev, AXL_REG_PART_HIT_COUNT(part & 0x7u), clear);
  *misses = axl_l2c_read_count(dev, AXL_REG_PART_MISS_COUNT(part & 0x7u), clear);
}

int axl_l2c_bw_set_window(const axl_l2c_t *dev, uint32_t cycles)
{
  if ((cycles < AXL_BW_WINDOW_MIN) || (cycles > AXL_BW_WINDOW_MAX)) {
    return -1;
  }
  axl_l2c_write(dev, AXL_REG_BW_WINDOW, cycles);
  return 0;
}

void axl_l2c_bw_set_part(const axl_l2c_t *dev, uint32_t part, uint32_t max_lines,
                         uint32_t min_lines, int hard, uint32_t mshr_quota)
{
  axl_l2c_write(dev, AXL_REG_BW_LIMIT(part & 0x7u), AXL_BW_LIMIT(max_lines, min_lines));
  axl_l2c_write(dev, AXL_REG_BW_PART_CFG(part & 0x7u),
                (hard ? AXL_BW_PART_CFG_HARD : 0u) | AXL_BW_PART_CFG_QUOTA(mshr_quota));
}

void axl_l2c_bw_read_counts(const axl_l2c_t *dev, uint32_t part, uint32_t *lines,
                            uint32_t *throttled, int clear)
{
  *lines     = axl_l2c_read_count(dev, AXL_REG_BW_CHARGED(part & 0x7u), clear);
  *throttled = axl_l2c_read_count(dev, AXL_REG_BW_THROTTLED(part & 0x7u), clear);
}

void axl_l2c_read_err_log(const axl_l2c_t *dev, axl_l2c_err_t *log)
{
  uint32_t st  = axl_l2c_read(dev, AXL_REG_ERR_STATUS);
  uint32_t loc = axl_l2c_read(dev, AXL_REG_ERR_LOC);
  uint32_t lo  = axl_l2c_read(dev, AXL_REG_ERR_LA_LO);
  uint32_t hi  = axl_l2c_read(dev, AXL_REG_ERR_LA_HI);
  uint32_t cnt = axl_l2c_read(dev, AXL_REG_ERR_COUNT);

  log->valid     = st & AXL_ERR_STATUS_VALID;
  log->overflow  = (st & AXL_ERR_STATUS_OVERFLOW) != 0u;
  log->kind      = AXL_ERR_STATUS_KIND(st);
  log->bank      = AXL_ERR_LOC_BANK(loc);
  log->set       = AXL_ERR_LOC_SET(loc);
  log->way       = AXL_ERR_LOC_WAY(loc);
  log->word      = AXL_ERR_LOC_WORD(loc);
  log->line_addr = ((uint64_t)(hi & 0x3u) << 32) | lo;
  log->syndrome  = axl_l2c_read(dev, AXL_REG_ERR_SYNDROME) & 0xFFu;
  log->ce_count  = AXL_ERR_COUNT_CE(cnt);
  log->ue_count  = AXL_ERR_COUNT_UE(cnt);
}

void axl_l2c_clear_err_log(const axl_l2c_t *dev)
{
  axl_l2c_write(dev, AXL_REG_ERR_CLEAR, AXL_ERR_CLEAR_BIT);
}

/* Every interrupt status bit of the map (the list prefetcher's read 0 without list contexts). */
#define AXL_IRQ_ALL (AXL_IRQ_ERR | AXL_IRQ_MAINT | AXL_IRQ_LPF_DONE | AXL_IRQ_LPF_ERR | \
                     AXL_IRQ_PWR_DONE)

void axl_l2c_irq_enable(const axl_l2c_t *dev, uint32_t mask)
{
  axl_l2c_write(dev, AXL_REG_IRQ_ENABLE, mask & AXL_IRQ_ALL);
}

uint32_t axl_l2c_irq_status(const axl_l2c_t *dev)
{
  return axl_l2c_read(dev, AXL_REG_IRQ_STATUS);
}

void axl_l2c_irq_ack(const axl_l2c_t *dev, uint32_t mask)
{
  axl_l2c_write(dev, AXL_REG_IRQ_CLEAR, mask & AXL_IRQ_ALL);
}

/* ---- list prefetcher ---- */

static int axl_l2c_lpf_idle(const axl_l2c_t *dev, uint32_t ctx)
{
  uint32_t ctrl = axl_l2c_read(dev, AXL_REG_LPF_CTRL(ctx));
  uint32_t st = axl_l2c_read(dev, AXL_REG_LPF_STATUS(ctx));

  return (AXL_LPF_CTRL_MODE(ctrl) == AXL_LPF_MODE_OFF) && ((st & AXL_LPF_STATUS_REC_BUSY) == 0u);
}

static void axl_l2c_lpf_set_list(const axl_l2c_t *dev, uint32_t lo, uint32_t hi, uint32_t len,
                                 uint64_t base, uint32_t lines)
{
  axl_l2c_write(dev, lo, (uint32_t)base & ~0x3Fu);
  axl_l2c_write(dev, hi, (uint32_t)(base >> 32) & 0xFFu);
  axl_l2c_write(dev, len, lines & 0xFFFFu);
}

static uint32_t axl_l2c_lpf_ctrl(const axl_l2c_lpf_cfg_t *cfg, uint32_t mode)
{
  uint32_t depth = (cfg->depth > AXL_LPF_DEPTH_MAX) ? AXL_LPF_DEPTH_MAX : cfg->depth;

  return AXL_LPF_CTRL_MODE(mode) | AXL_LPF_CTRL_DEPTH(depth) | AXL_LPF_CTRL_PART(cfg->part);
}

static int axl_l2c_lpf_start(const axl_l2c_t *dev, uint32_t ctx, const axl_l2c_lpf_cfg_t *cfg,
                             uint32_t mode)
{
  axl_l2c_write(dev, AXL_REG_LPF_FILTER(ctx), AXL_LPF_FILTER(cfg->ports, cfg->parts));
  axl_l2c_write(dev, AXL_REG_LPF_CTRL(ctx), axl_l2c_lpf_ctrl(cfg, mode));
  return 0;
}

int axl_l2c_lpf_record(const axl_l2c_t *dev, uint32_t ctx, const axl_l2c_lpf_cfg_t *cfg,
                       uint64_t base, uint32_t len)
{
  if (!axl_l2c_lpf_idle(dev, ctx)) {
    return -1;
  }
  axl_l2c_lpf_set_list(dev, AXL_REG_LPF_REC_BASE_LO(ctx), AXL_REG_LPF_REC_BASE_HI(ctx),
                       AXL_REG_LPF_REC_LEN(ctx), base, len);
  return axl_l2c_lpf_start(dev, ctx, cfg, AXL_LPF_MODE_RECORD);
}

int axl_l2c_lpf_replay(const axl_l2c_t *dev, uint32_t ctx, const axl_l2c_lpf_cfg_t *cfg,
                       uint64_t base, uint32_t len)
{
  if (!axl_l2c_lpf_idle(dev, ctx)) {
    return -1;
  }
  axl_l2c_lpf_set_list(dev, AXL_REG_LPF_PLAY_BASE_LO(ctx), AXL_REG_LPF_PLAY_BASE_HI(ctx),
                       AXL_REG_LPF_PLAY_LEN(ctx), base, len);
  return axl_l2c_lpf_start(dev, ctx, cfg, AXL_LPF_MODE_REPLAY);
}

int axl_l2c_lpf_rec_replay(const axl_l2c_t *dev, uint32_t ctx, const axl_l2c_lpf_cfg_t *cfg,
                           uint64_t play_base, uint32_t play_len, uint64_t rec_base,
                           uint32_t rec_len)
{
  if (!axl_l2c_lpf_idle(dev, ctx)) {
    return -1;
  }
  axl_l2c_lpf_set_list(dev, AXL_REG_LPF_PLAY_BASE_LO(ctx), AXL_REG_LPF_PLAY_BASE_HI(ctx),
                       AXL_REG_LPF_PLAY_LEN(ctx), play_base, play_len);
  axl_l2c_lpf_set_list(dev, AXL_REG_LPF_REC_BASE_LO(ctx), AXL_REG_LPF_REC_BASE_HI(ctx),
                       AXL_REG_LPF_REC_LEN(ctx), rec_base, rec_len);
  return axl_l2c_lpf_start(dev, ctx, cfg, AXL_LPF_MODE_REC_PLAY);
}

int32_t axl_l2c_lpf_stop(const axl_l2c_t *dev, uint32_t ctx, uint32_t max_polls)
{
  uint32_t ctrl = axl_l2c_read(dev, AXL_REG_LPF_CTRL(ctx));
  uint32_t n;

  /* MODE to OFF keeps the other fields; RESUME reads 0. */
  axl_l2c_write(dev, AXL_REG_LPF_CTRL(ctx), ctrl & ~AXL_LPF_CTRL_MODE(3u));
  for (n = 0; n < max_polls; n++) {
    if ((axl_l2c_read(dev, AXL_REG_LPF_STATUS(ctx)) & AXL_LPF_STATUS_REC_BUSY) == 0u) {
      return (int32_t)axl_l2c_read(dev, AXL_REG_LPF_REC_POS(ctx));
    }
  }
  return -2;
}

int axl_l2c_lpf_swap(const axl_l2c_t *dev, uint32_t ctx)
{
  uint32_t rec_lo, rec_hi, rec_pos, play_lo, play_hi, play_len, lines;

  if (!axl_l2c_lpf_idle(dev, ctx)) {
    return -1;
  }
  rec_lo = axl_l2c_read(dev, AXL_REG_LPF_REC_BASE_LO(ctx));
  rec_hi = axl_l2c_read(dev, AXL_REG_LPF_REC_BASE_HI(ctx));
  rec_pos = axl_l2c_read(dev, AXL_REG_LPF_REC_POS(ctx));
  play_lo = axl_l2c_read(dev, AXL_REG_LPF_PLAY_BASE_LO(ctx));
  play_hi = axl_l2c_read(dev, AXL_REG_LPF_PLAY_BASE_HI(ctx));
  play_len = axl_l2c_read(dev, AXL_REG_LPF_PLAY_LEN(ctx));
  /* recorded lines, the padded last line or the marker line included (a full list has none:
   * the replay stops at its length) */
  lines = rec_pos / AXL_LPF_ENTRIES_PER_LINE + 1u;
  if (lines > axl_l2c_read(dev, AXL_REG_LPF_REC_LEN(ctx))) {
    lines = axl_l2c_read(dev, AXL_REG_LPF_REC_LEN(ctx));
  }
  axl_l2c_write(dev, AXL_REG_LPF_PLAY_BASE_LO(ctx), rec_lo);
  axl_l2c_write(dev, AXL_REG_LPF_PLAY_BASE_HI(ctx), rec_hi);
  axl_l2c_write(dev, AXL_REG_LPF_PLAY_LEN(ctx), lines);
  axl_l2c_write(dev, AXL_REG_LPF_REC_BASE_LO(ctx), play_lo);
  axl_l2c_write(dev, AXL_REG_LPF_REC_BASE_HI(ctx), play_hi);
  axl_l2c_write(dev, AXL_REG_LPF_REC_LEN(ctx), play_len);
  return 0;
}

void axl_l2c_lpf_pause(const axl_l2c_t *dev, uint32_t ctx, int pause)
{
  uint32_t ctrl = axl_l2c_read(dev, AXL_REG_LPF_CTRL(ctx));

  ctrl = pause ? (ctrl | AXL_LPF_CTRL_PAUSE) : (ctrl & ~AXL_LPF_CTRL_PAUSE);
  axl_l2c_write(dev, AXL_REG_LPF_CTRL(ctx), ctrl);
}

uint32_t axl_l2c_lpf_status(const axl_l2c_t *dev, uint32_t ctx)
{
  return axl_l2c_read(dev, AXL_REG_LPF_STATUS(ctx));
}

void axl_l2c_lpf_read_counts(const axl_l2c_t *dev, uint32_t ctx, axl_l2c_lpf_count_t *cnt,
                             int clear)
{
  cnt->matched = axl_l2c_read_count(dev, AXL_REG_LPF_MATCH_COUNT(ctx), clear);
  cnt->unmatched = axl_l2c_read_count(dev, AXL_REG_LPF_NOMATCH_COUNT(ctx), clear);
  cnt->skipped = axl_l2c_read_count(dev, AXL_REG_LPF_SKIP_COUNT(ctx), clear);
  cnt->issued = axl_l2c_read_count(dev, AXL_REG_LPF_ISSUE_COUNT(ctx), clear);
  cnt->dropped = axl_l2c_read_count(dev, AXL_REG_LPF_DROP_COUNT(ctx), clear);
}

/* ---- way power gating and idle clock gating ---- */

int axl_l2c_way_pwr_request(const axl_l2c_t *dev, uint32_t way_mask, uint32_t state)
{
  uint32_t ways = AXL_CONFIG0_WAYS(axl_l2c_read(dev, AXL_REG_CONFIG0));
  uint32_t sp = axl_l2c_read(dev, AXL_REG_SP_STATUS);
  uint32_t prot = AXL_SP_STATUS_OPEN_WAYS(sp);
  uint32_t req;
  uint32_t w;

  /* The open window, and the ways a growing split change adds, stay ON. */
  if (((sp & AXL_SP_STATUS_BUSY) != 0u) && (AXL_SP_STATUS_REQ_WAYS(sp) > prot)) {
    prot = AXL_SP_STATUS_REQ_WAYS(sp);
  }
  if (state > AXL_WAY_OFF) {
    return -1;
  }
  req = axl_l2c_read(dev, AXL_REG_WAY_PWR);
  for (w = 0; w < ways; w++) {
    if ((way_mask & (1u << w)) == 0u) {
      continue;
    }
    if ((state != AXL_WAY_ON) && (w + prot >= ways)) {
      return -1;
    }
    req = (req & ~AXL_WAY_PWR_FIELD(w, 3u)) | AXL_WAY_PWR_FIELD(w, state);
  }
  axl_l2c_write(dev, AXL_REG_WAY_PWR, req);
  return 0;
}

uint32_t axl_l2c_way_pwr_state(const axl_l2c_t *dev, uint32_t way)
{
  return AXL_WAY_PWR_GET(axl_l2c_read(dev, AXL_REG_WAY_STATE), way);
}

int axl_l2c_way_pwr_settled(const axl_l2c_t *dev)
{
  return (axl_l2c_read(dev, AXL_REG_PWR_STATUS) & AXL_PWR_STATUS_SETTLED) != 0u;
}

int axl_l2c_way_pwr_wait(const axl_l2c_t *dev, uint32_t max_polls)
{
  uint32_t n;

  for (n = 0; n < max_polls; n++) {
    if (axl_l2c_way_pwr_settled(dev)) {
      return 0;
    }
  }
  return -2;
}

void axl_l2c_way_idle_limit(const axl_l2c_t *dev, uint32_t way, uint32_t cycles)
{
  axl_l2c_write(dev, AXL_REG_IDLE_LIMIT(way), cycles & AXL_IDLE_LIMIT_MAX);
}

void axl_l2c_clock_gating(const axl_l2c_t *dev, int enable)
{
  axl_l2c_write(dev, AXL_REG_PWR_CTRL, enable ? 0u : AXL_PWR_CTRL_CG_DIS);
}

void axl_l2c_way_pwr_cycles(const axl_l2c_t *dev, uint32_t way, axl_l2c_way_cycles_t *cyc,
                            int clear)
{
  axl_l2c_write(dev, AXL_REG_PWR_CNT_SEL, way);
  cyc->on = axl_l2c_read_count(dev, AXL_REG_WAY_ON_CYCLES, clear);
  cyc->ret = axl_l2c_read_count(dev, AXL_REG_WAY_RET_CYCLES, clear);
  cyc->off = axl_l2c_read_count(dev, AXL_REG_WAY_OFF_CYCLES, clear);
}

uint32_t axl_l2c_wake_count(const axl_l2c_t *dev, int clear)
{
  return axl_l2c_read_count(dev, AXL_REG_WAKE_COUNT, clear);
}

uint32_t axl_l2c_gated_cycles(const axl_l2c_t *dev, uint32_t bank, int clear)
{
  return axl_l2c_read_count(dev, AXL_REG_CG_GATED_CYCLES(bank), clear);
}
