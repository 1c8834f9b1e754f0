Registers
=========

The register block (``axl_regs``) is an APB4 subordinate with a 12-bit address and 32-bit
registers. Offsets below are byte offsets; ``PADDR[1:0]`` is ignored. ``PPROT`` is not decoded.
``PSTRB`` selects the bytes a write changes. The block answers with ``PSLVERR`` (and changes
nothing) for:

* an offset that is not in the map below,
* a write to a read-only (RO) register,
* a write to ``HASH_MASK0`` or ``HASH_MASK1`` while any configured bank holds a valid line
  (``STATUS.VALID_ANY``),
* a write to ``MAINT_CMD`` that pushes a command (PUSH set) while the maintenance command
  queue is full, or with the reserved kind 3: nothing is queued and the fields keep their
  values,
* a write to ``SP_WAYS`` while a split change runs (``SP_STATUS.BUSY``), or one that requests
  more than ways minus one scratchpad ways (at least one way stays cache),
* a write to ``BW_WINDOW`` that would set LEN below 64 (the specification's shortest window),
* a write to ``WAY_PWR`` that would set a configured way's REQ to 3 (reserved), or a way of the
  scratchpad (the top ``max(SP_STATUS.OPEN_WAYS, SP_STATUS.REQ_WAYS while SP_STATUS.BUSY)``
  ways) to anything but ON: no field is taken,
* a write to ``SP_WAYS`` of ``k`` while any of the top ``k`` ways is not settled ON (way power
  gating: its REQ or STATE is not ON, or WAY_BUSY.BUSY is set).

Reads of write-only registers and of reserved bits return 0 without an error. All storage is in
the core clock domain; an access crosses the clock domains through two request/acknowledge
handshake synchronizers and completes in a few cycles of each clock (``PREADY`` is low
meanwhile). A transfer cut by a core reset alone (its request sent to the core domain, its
answer not yet back) completes with ``PSLVERR`` and read data 0, and the registers are at their
reset values after it; a transfer that starts while the core domain is in reset waits until the
core reset is released and is then performed. After a reset of either domain alone, every access
is answered with its own register's data (Integration chapter, section "Resets").

Access types: RO read only; RW read and write; WO write only (reads 0); W1C write one to clear;
RWC read, any write clears.

Register map
------------

=========  ===================  ======  ===========================  ===================
offset     name                 access  reset                        state
=========  ===================  ======  ===========================  ===================
0x000      ID                   RO      0x41584C32 ("AXL2")          implemented
0x004      VERSION              RO      0x00010000 (1.0)             implemented
0x008      CONFIG0              RO      configuration                implemented
0x00C      CONFIG1              RO      configuration                implemented
0x010      CONFIG2              RO      configuration                implemented
0x014      STATUS               RO      from the banks               implemented
0x018      CTRL                 RW      0x00000001                   implemented
0x020      HASH_MASK0           RW      0x84210842                   implemented
0x024      HASH_MASK1           RW      0x10842108                   implemented
0x028      QOS_WEIGHT           RW      0x00001111                   implemented
0x02C      AGING_LIMIT          RW      0x00000040                   implemented
0x030      SP_BASE_LO           RW      0x00000000                   implemented
0x034      SP_BASE_HI           RW      0x000000FF                   implemented
0x038      SP_WAYS              RW      0x00000000                   implemented
0x03C      SP_STATUS            RO      0x00000000                   implemented
0x040-05C  PART_WAY_MASK0..7    RW      all configured ways          implemented
0x060      MAINT_CMD            RW      0x00000000                   implemented
0x064      MAINT_START_LO       RW      0x00000000                   implemented
0x068      MAINT_START_HI       RW      0x00000000                   implemented
0x06C      MAINT_END_LO         RW      0x00000000                   implemented
0x070      MAINT_END_HI         RW      0x00000000                   implemented
0x074      MAINT_SET_WAY        RW      0x00000000                   implemented
0x078      MAINT_STATUS         RO      0x00000000                   implemented
0x080      ERR_INJ              RW      0x00000000                   implemented
0x084      PF_MSHR_RESERVE      RW      0x00000001                   implemented
0x088      SCRUB_INTERVAL       RW      0x00000000 (off)             implemented
0x08C      SCRUB_PASS_COUNT     RO      0x00000000                   implemented
0x094      PF_BOUNDARY          RW      0x00000000 (4 KiB)           implemented
0x100      ERR_STATUS           RO      0x00000000                   implemented
0x104      ERR_LOC              RO      0x00000000                   implemented
0x108      ERR_LA_LO            RO      0x00000000                   implemented
0x10C      ERR_LA_HI            RO      0x00000000                   implemented
0x110      ERR_SYNDROME         RO      0x00000000                   implemented
0x114      ERR_COUNT            RO      0x00000000                   implemented
0x118      ERR_CLEAR            WO      --                           implemented
0x120      IRQ_STATUS           RO      0x00000000                   implemented
0x124      IRQ_ENABLE           RW      0x00000000                   implemented
0x128      IRQ_CLEAR            W1C     --                           implemented
0x140      HIT_COUNT            RWC     0x00000000                   implemented
0x144      MISS_COUNT           RWC     0x00000000                   implemented
0x148      EVICT_COUNT          RWC     0x00000000                   implemented
0x14C      PF_ISSUED_COUNT      RWC     0x00000000                   implemented
0x150      PF_USEFUL_COUNT      RWC     0x00000000                   implemented
0x154      PF_LATE_COUNT        RWC     0x00000000                   implemented
0x158      PF_DROP_COUNT        RWC     0x00000000                   implemented
0x160      PF_ERR_COUNT         RWC     0x00000000                   implemented
0x180-19C  PART_HIT_COUNT0..7   RWC     0x00000000                   implemented
0x1A0-1BC  PART_MISS_COUNT0..7  RWC     0x00000000                   implemented
0x200-23C  LPF context 0        see     List prefetcher chapter      implemented
0x240-27C  LPF context 1        see     List prefetcher chapter      implemented
0x300      BW_WINDOW            RW      0x00001000 (4,096 cycles)    implemented
0x304      BW_STATUS            RO      0x00000000                   implemented
0x308      BW_WIN_COUNT         RO      0x00000000                   implemented
0x340-35C  BW_LIMIT0..7         RW      0x0000FFFF (unlimited)       implemented
0x360-37C  BW_PART_CFG0..7      RW      QUOTA = MSHRs per bank       implemented
0x380-39C  BW_THROTTLED0..7     RWC     0x00000000                   implemented
0x3A0-3BC  BW_CHARGED0..7       RWC     0x00000000                   implemented
0x3C0-3DC  BW_WIN_LINES0..7     RO      0x00000000                   implemented
0x400      PWR_CTRL             RW      0x00000000 (gating on)       implemented
0x404      WAY_PWR              RW      0x00000000 (every way ON)    implemented
0x408      WAY_STATE            RO      0x00000000                   implemented
0x40C      WAY_BUSY             RO      0x00000000                   implemented
0x410      PWR_STATUS           RO      0x00000001                   implemented
0x414      PWR_CNT_SEL          RW      0x00000000                   implemented
0x418      WAY_ON_CYCLES        RWC     0x00000000                   implemented
0x41C      WAY_RET_CYCLES       RWC     0x00000000                   implemented
0x420      WAY_OFF_CYCLES       RWC     0x00000000                   implemented
0x424      WAKE_COUNT           RWC     0x00000000                   implemented
0x430-43C  CG_GATED_CYCLES0..3  RWC     0x00000000                   implemented
0x480-4BC  IDLE_LIMIT0..15      RW      0x00000000 (off)             implemented
0x500      SPARE_CONFIG         RO      configuration                implemented
0x504      SPARE_STATUS         RO      from the fuse sample         implemented
0x508      SPARE_MAP            RO      from the fuse sample         implemented
0x50C      SPARE_CAPACITY       RO      capacity in use              implemented
=========  ===================  ======  ===========================  ===================

Every register of the map is implemented.

Fields
------

ID (0x000)
  [31:0] magic 0x41584C32.

VERSION (0x004)
  [31:16] major, [15:0] minor.

CONFIG0 (0x008)
  [7:0] banks; [15:8] ways; [23:16] log2 of sets per bank; [31:24] requester ports.

CONFIG1 (0x00C)
  [7:0] requester port data width in bytes; [15:8] manager ports; [23:16] manager port data
  width in bytes; [31:24] MSHRs per bank.

CONFIG2 (0x010)
  [7:0] write-back entries per bank; [15:8] prefetch streams; [23:16] prefetch line budget;
  [31:24] partitions.

STATUS (0x014)
  [3:0] BANK_INIT_DONE, one bit per configured (logical) bank (0 for absent banks): the bank has
  finished writing invalid tags after reset; a logical bank not in use (degraded operation, Bank
  sparing chapter) reads 1 once the fuses are sampled with at least one bank in use. [4]
  INIT_DONE: every configured bank has. [8] VALID_ANY: some configured bank holds a valid line;
  exact also after uncorrectable tag entries (the way of such an entry is invalidated, and the
  bank follows the state of the set it writes, not the entry's lost bits: bank chapter,
  Initialization).

CTRL (0x018)
  [0] PF_ENABLE, prefetcher enable (reset 1). Other bits reserved, read 0. While it is 0 the
  stream prefetcher still trains its streams on the banks' events but chooses no prefetch; a
  prefetch already presented to a bank stays until the bank takes it (Stream prefetcher
  chapter). Clear it before a hash mask write, so that no prefetch is presented across the
  change.

HASH_MASK0, HASH_MASK1 (0x020, 0x024)
  [31:0] mask of bank-index bit 0 and 1 over line-address bits ``LA[b+31:b]`` (architecture,
  Address map). A mask of a bank-index bit the configuration does not have is stored but has
  no effect. Writable only while VALID_ANY is 0.

QOS_WEIGHT (0x028)
  [4p+3:4p] weighted round-robin weight of requester port p (p = 0..3), 0 acts as 1. Bits
  [31:16] reserved.

AGING_LIMIT (0x02C)
  [7:0] aging limit of the request crossbar: a queue head whose port has waited more than
  AGING_LIMIT cycles at its bank wins that bank's arbitration whatever its QoS, and of several
  such heads the one whose wait began first (ties by lowest port). The wait counts the cycles
  the head waits without a taken grant, also those in which a write head is held back for a
  landing slot or for its port's buffer read port, and starts again after each cycle in which
  there is no head, the bank stops its partition, or a head of a boosted partition competes
  and it is not boosted (Crossbars chapter, Structure and Read port conflicts).

SP_BASE_LO, SP_BASE_HI (0x030, 0x034)
  Scratchpad aperture base, physical address bits [31:0] and [39:32] (HI bits [31:8] reserved).
  The aperture is aligned to the capacity in use (SPARE_CAPACITY: smaller than the configured
  capacity in degraded operation, Bank sparing chapter): address bits below log2(capacity in
  use) read 0 and ignore writes. Reset 0xFF_0000_0000.

PART_WAY_MASK0..7 (0x040 + 4i)
  [15:0] ways partition i may allocate into; bits at or above the way count read 0. All eight
  registers exist on every configuration; partitions at or above the configured count are not
  used (their IDs fold to partition 0).

SP_WAYS (0x038)
  [4:0] COUNT: requested scratchpad way count. A write with PSTRB[0] starts a split change to
  COUNT ways (partition control chapter) and reads back COUNT from then on; a write with
  PSTRB[0] low changes nothing. Refused with PSLVERR, and nothing changes, while
  SP_STATUS.BUSY is set, when COUNT is above ways minus one, or when any of the top COUNT ways
  is not settled ON (way power gating: its WAY_PWR.REQ, as it is at the end of the access
  cycle, or its WAY_STATE.STATE is not ON, or WAY_BUSY.BUSY is set). A request equal to the open
  count completes at once (BUSY for a cycle, IRQ_STATUS.MAINT set). The window is the first
  COUNT x (capacity in use / ways) bytes of the aperture once the change has completed.

SP_STATUS (0x03C)
  [4:0] OPEN_WAYS: scratchpad ways of the open window (accesses in the aperture beyond it
  answer DECERR). While a change from n to k runs, OPEN_WAYS is n when k > n (the window
  opens at completion) and k when k < n (the window shrinks first). [8] BUSY: a split change
  runs. [20:16] REQ_WAYS: the count of the last accepted SP_WAYS write.

MAINT_CMD (0x060)
  [1:0] KIND: 0 clean, 1 invalidate, 2 clean and invalidate, 3 reserved. [3:2] SCOPE: 0
  address range (MAINT_START to MAINT_END), 1 one set and way of one bank (MAINT_SET_WAY), 2
  every line of partition PART, 3 the whole cache. [6:4] PART. [31] PUSH: reads 0. A write
  stores KIND, SCOPE and PART (byte-strobed); when the write sets PUSH (PSTRB[3] and bit 31)
  it also queues the command made of the fields as written in that access and the current
  MAINT_START, MAINT_END and MAINT_SET_WAY values. Refused with PSLVERR, and nothing is stored
  or queued, when the queue is full (MAINT_STATUS.QUEUED is 4) or KIND is 3. A command never
  changes scratchpad data (the open window's ways are left alone). Semantics (architecture,
  Decisions): clean puts in memory every write whose B was sent before the command was queued;
  invalidate leaves no line of the scope valid unless it was written after the command was
  queued (dirty data is discarded); completion means every line the command cleaned is in
  memory.

MAINT_START_LO, MAINT_START_HI, MAINT_END_LO, MAINT_END_HI (0x064-0x070)
  Physical address range of a SCOPE 0 command, bits [31:0] (LO) and [39:32] (HI, bits [31:8]
  reserved). START is the first byte and END the last byte; the lines holding them are
  included. A range whose END is below START covers no line.

MAINT_SET_WAY (0x074)
  [7:0] SET, [19:16] WAY, [25:24] BANK (a logical bank) of a SCOPE 1 command. Bits of a field at
  or above the configuration's set, way or bank count (log2) read 0 and ignore writes. In
  degraded operation the command ignores the bits of BANK at or above log2 of the banks in use
  (Bank sparing chapter).

MAINT_STATUS (0x078)
  [2:0] QUEUED: register commands in the queue, the running one included (0 to 4). [8] BUSY:
  a command runs (a register command or a step of a split change). [9] WB_ERR: a write-back
  of the last completed register command was answered with an error (set at that command's
  completion, cleared when the next register command starts). [13:12] RUN_KIND and [18:16]
  RUN_SCOPE of the running command (0 when idle; RUN_SCOPE 4 is a split step, 5 a power walk
  of way power gating). [31:24] DONE_COUNT: register commands completed since reset, wrapping
  (split steps and power walks are not counted). Each completion sets
  IRQ_STATUS.MAINT. Software waits for a command by reading DONE_COUNT before the push and
  polling until it has advanced by the number of commands pushed, or by the interrupt.

ERR_INJ (0x080)
  Error injection, for test. [1:0] TAG_BITS: bits to flip (1 or 2; 0 and 3 none) in the
  codeword of the next tag entry that bank BANK writes; [3:2] DATA_BITS: bits to flip (1 or 2)
  in the codeword of the next data word that bank BANK writes; [5:4] BANK, a logical bank (the
  physical bank that serves it injects, Bank sparing chapter; a bank not in use injects
  nothing and the fields stay armed). TAG_BITS and
  DATA_BITS read back their value while armed and each returns to 0 when bank BANK reports that
  injection done (bank outputs ``inj_tag_done_o`` / ``inj_data_done_o``,
  ``axl_unit_status_t.evt_inj_*_done``); BANK keeps its value. All fields are in byte 0: a write
  with PSTRB[0] low leaves them unchanged. The flipped
  bits of a tag entry are its valid bit (and its dirty bit), so that a failed correction shows
  as a lost line; those of a data word are its data bits 0 (and 1). A bank injects at most once
  per arming: it ignores the field until the field has gone back to 0. A write while a field is
  armed replaces it.

PF_MSHR_RESERVE (0x084)
  [4:0] free MSHRs a bank keeps from prefetches (reset 1 on every configuration). A bank takes
  a prefetch only while its free MSHRs, less every allocation that the operations ahead of it
  in S1 to S3 may make, exceed this value, and signals the prefetcher to pause while its free
  MSHRs are at or below it; a prefetch the bank does not take stays with its stream (Stream
  prefetcher chapter, Bank side). A value at or above the bank's MSHR count stops prefetching
  into that bank. A change takes effect for the prefetches offered after it.

  The reset value is 1, chosen by measurement on Gateway (Stream
  prefetcher chapter, Measured; ``perf_prefetch`` with ``+PF_RESERVE``, ``pf_throttle``):
  with hint 0 the prefetch figure is 78.5% at 1, 73.6% at 2 and 57.8% at 4, with hint 3
  96.0%, 83.9% and 77.4% (target 90%); ``pf_throttle`` measures 0.942 demand beats per cycle
  per manager port at 1 (target 0.9). 0 is accepted: prefetches may then take a bank's last
  free MSHR.

SCRUB_INTERVAL (0x088)
  [15:0] cycles between patrol scrub steps (a step follows the acceptance of the previous one
  by at least SCRUB_INTERVAL + 1 cycles), 0 turns the scrubber off. A step checks one way of
  one set in every bank (patrol scrubber, partition control chapter); a pass checks every way
  of every set, scratchpad ways included, and takes ways x sets-per-bank steps. A new value
  takes effect at the next step; the walk keeps its position while the scrubber is off.

SCRUB_PASS_COUNT (0x08C)
  [15:0] patrol scrub passes completed over every line of every bank since reset, wrapping.

PF_BOUNDARY (0x094)
  [3:0] stop boundary of the prefetch streams: 4 KiB << value, 0 (4 KiB, reset) to 9 (2 MiB).
  A write that would set a value above 9 is refused with PSLVERR and changes nothing. A stream
  issues prefetches only within the naturally aligned block of this size that holds its
  newest demand line; when the demand moves into the next block the stream goes on there
  with the same depth (page continuation, Stream prefetcher chapter). A stream whose newest
  demand carried AxUSER hint 3 (``AXL_HINT_CROSS``) is not stopped by it; every stream still
  waits at a 2 MiB boundary for its demand. The register holds the new value from the core
  cycle after the write is performed; the prefetcher registers it once more, chooses no
  prefetch in the cycle the new value reaches its issue choice (every stream's candidate was
  computed with the old one) and chooses under the new value from the cycle after, the third
  core cycle after the write. A prefetch chosen before stays in its bank's request slot until
  the bank takes it, so it may still reach memory under the old value. The value may be changed
  at any time.

ERR_STATUS (0x100)
  [0] VALID: an error is logged; [1] OVERFLOW: another error arrived while one was logged (or
  with it, in the cycle that logged it); [6:4] KIND: 0 correctable data, 1 uncorrectable data,
  2 correctable tag, 3 uncorrectable tag, 4 write-back answered with an error, 5 fill answered
  with an error, 6 dirty line lost (uncorrectable tag of a way whose entry read as valid and
  dirty; its data is discarded).

  The log holds the first error since the last clear; an uncorrectable error (every kind but 0
  and 2) that arrives while a correctable one is held replaces it, once, and sets OVERFLOW.
  Among errors of one cycle, uncorrectable ones win, then the lowest bank, then the lowest
  source (tag check, data correction, write-back response, refill response). ERR_LOC,
  ERR_LA_LO/HI and ERR_SYNDROME describe the held error: set and way for tag and data errors,
  the word for data errors, the line address for every kind (zero set and way for write-back
  and fill errors).

ERR_LOC (0x104)
  [2:0] physical bank (Bank sparing chapter: with no bank disabled it equals the logical bank);
  [15:8] set; [19:16] way; [26:24] word of the line.

ERR_LA_LO, ERR_LA_HI (0x108, 0x10C)
  Line address (byte address / 64) of the logged error, bits [31:0] and [33:32].

ERR_SYNDROME (0x110)
  [7:0] SECDED syndrome of the logged error.

ERR_COUNT (0x114)
  [15:0] correctable errors; [31:16] uncorrectable, lost-line and downstream errors; both
  saturate at 0xFFFF. Every error event is counted, also several in one cycle (each bank
  reports each source on its own link). An uncorrectable word of a dirty line is counted once,
  by the access or scrub that poisons the line: later reads, atomics, scrub passes, cleans and
  the eviction of the poisoned line report nothing (bank chapter, ECC handling), and each
  uncorrectable line the patrol scrubber finds is counted once, in the pass that finds it.

ERR_CLEAR (0x118)
  [0] write 1 (with PSTRB[0]) to empty the error log and zero both counters.

IRQ_STATUS (0x120)
  [0] ERR: set when the log counts an uncorrectable or downstream error; [1] MAINT: set when a
  register maintenance command (MAINT_STATUS.DONE_COUNT advances) or a scratchpad split change
  (SP_STATUS.BUSY falls) completes; [2] LPF_DONE: a list prefetcher context reached its list
  end (record list full or record flush complete, replay end); [3] LPF_ERR: a list read or
  write of a context was answered with an error (List prefetcher chapter); [4] PWR_DONE: every
  way reached its requested power state (Way power gating chapter, Interrupt). Bits 2 and 3 read
  0 on a configuration without list contexts. A set wins over a
  clear in the same cycle. Once the uncorrectable counter has saturated, further errors no
  longer set ERR until the log is cleared.

IRQ_ENABLE (0x124)
  [4:0] enables of the status bits. ``irq_err_o`` = (ERR and its enable) or (LPF_ERR and its
  enable), ``irq_maint_o`` = (MAINT and its enable) or (LPF_DONE and its enable) or (PWR_DONE
  and its enable), both from core-domain flops.

IRQ_CLEAR (0x128)
  [4:0] write 1 to clear the status bit.

HIT_COUNT, MISS_COUNT, EVICT_COUNT (0x140-0x148)
  [31:0] demand hits, demand misses and dirty evictions summed over the banks, wrapping. A
  demand access that meets its line's refill in flight (a secondary access, answered from or
  merged into the MSHR) counts as a miss, so every demand access counts once, as a hit or as a
  miss. Any write sets the counter to 0, whatever its data and PSTRB (events of that cycle
  still count).

PF_ISSUED_COUNT, PF_USEFUL_COUNT, PF_LATE_COUNT, PF_DROP_COUNT (0x14C-0x158)
  [31:0] summed over the banks, wrapping; any write sets the counter to 0, whatever its data
  and PSTRB (events of that cycle still count). PF_ISSUED_COUNT: prefetches that allocated an
  MSHR (``axl_unit_status_t.evt_pf_issued``, from the banks). PF_USEFUL_COUNT: first demand
  hits on prefetched lines (``evt_pf_useful``, from the banks). PF_LATE_COUNT: demand accesses
  that met an in-flight prefetch (``evt_pf_late``, from the banks).
  PF_DROP_COUNT: bank events the prefetcher dropped because that bank's event queue (two
  entries; the prefetcher takes one event a cycle) was full (``pf_evt_drop``, a count per
  cycle).

PF_ERR_COUNT (0x160)
  [31:0] prefetch refills that failed downstream (SLVERR or DECERR) and that no demand access
  met, summed over the banks, wrapping (``evt_pf_err``); any write sets it to 0. Such a refill
  is dropped silently: the line is not allocated, the error log does not record it and
  IRQ_STATUS.ERR is not set. A refill error of a prefetch that a demand access met is logged
  as a fill error (ERR_STATUS.KIND 5) like any other.

PART_HIT_COUNT0..7, PART_MISS_COUNT0..7 (0x180 + 4i, 0x1A0 + 4i)
  [31:0] demand hits and misses of partition i summed over the banks, wrapping: a bank's
  ``evt_hit`` or ``evt_miss`` pulse counts in the counter of its ``evt_dem_part``. Any write
  sets the counter to 0, whatever its data and PSTRB (events of that cycle still count). All
  eight pairs exist on every configuration; partition IDs at or above the configured count
  fold to partition 0, so those counters stay 0. Their sums equal HIT_COUNT and MISS_COUNT.

List prefetcher group (0x200 to 0x2FF)
  Context ``c`` (0 to ``Cfg.num_lpf_ctx - 1``, two on Gateway, one on Controller and Midpoint)
  has sixteen words at ``0x200 + 0x40*c``: LPF_CTRL (+0x00, RW, reset 0x00000400: [1:0] MODE,
  [2] PAUSE, [3] RESUME write-only, [11:8] DEPTH 0 to 8, [14:12] PART), LPF_FILTER (+0x04, RW,
  reset PORT_MASK [3:0] one bit per configured port, PART_MASK [15:8] 0xFF), LPF_REC_BASE_LO
  (+0x08, RW, [31:6]), LPF_REC_BASE_HI (+0x0C, RW, [7:0]), LPF_REC_LEN (+0x10, RW, [15:0]
  lines), LPF_PLAY_BASE_LO (+0x14), LPF_PLAY_BASE_HI (+0x18), LPF_PLAY_LEN (+0x1C), LPF_STATUS
  (+0x20, RO), LPF_REC_POS (+0x24, RW while off), LPF_PLAY_POS (+0x28, RW while off),
  LPF_MATCH_COUNT, LPF_NOMATCH_COUNT, LPF_SKIP_COUNT, LPF_ISSUE_COUNT, LPF_DROP_COUNT (+0x2C to
  +0x3C, RWC). All reset to 0 except LPF_CTRL and LPF_FILTER. The List prefetcher chapter gives
  every field, the refusals (PSLVERR) and the status bits. Offsets of a context that is not
  configured, and 0x280 to 0x2FF, answer PSLVERR.
BW_WINDOW (0x300)
  [15:0] LEN: length of the regulation window in core cycles, 64 to 65,535 (the specification's
  limits; reset 4,096). Bits [31:16] reserved. A write that would set LEN below 64 is refused
  with PSLVERR and changes nothing. An accepted write (any strobes) ends the current window and
  starts a new one of the new length: the write at the end of core cycle r makes r+2 the
  first cycle of a window (Bandwidth regulation chapter, Timing).

BW_STATUS (0x304)
  [7:0] HOLD, [15:8] DEMOTE, [23:16] BOOST: the regulation state of partitions 0 to 7 as the
  banks and managers see it in that cycle. HOLD: over its maximum with the hard limit (no new
  MSHR); DEMOTE: over its maximum with the soft limit (lower priority); BOOST: under its minimum
  (higher priority). All 0 after reset and while no limit is set.

BW_WIN_COUNT (0x308)
  [31:0] regulation windows started since reset (``win_start`` pulses, restarts included),
  wrapping.

BW_LIMIT0..7 (0x340 + 4i)
  [15:0] MAX: memory lines partition i may be charged per window before its limit acts; 0xFFFF
  (reset) is unlimited; 0 acts as 1. [31:16]
  MIN: lines per window below which the partition is boosted (reset 0: never). A partition is
  over its maximum while its window count is at or above MAX, and boosted while the count is
  below MIN and it is not over its maximum. A line is charged at each refill read and each
  write-back issued to memory, to the partition in its ARUSER or AWUSER (Bandwidth regulation
  chapter, Charging). A new value takes effect two cycles after the write, within the current
  window.

BW_PART_CFG0..7 (0x360 + 4i)
  [0] HARD: the limit of partition i is hard (over its maximum it allocates no new MSHR; its
  misses wait for the next window) when 1, soft (it loses priority at S0 and at the manager
  ports) when 0 (reset). [12:8] QUOTA: MSHRs partition i may hold in each bank (reset: MSHRs per
  bank, that is no limit: 16 on Gateway, 4 on Controller, 8 on Midpoint); 0 acts as 1; a value
  at or above the MSHRs per bank is no limit. The quotas may sum to more than the MSHRs of a
  bank: they are caps on a shared pool, not reservations (Bandwidth regulation chapter, MSHR
  quota). Other bits reserved.

BW_THROTTLED0..7 (0x380 + 4i)
  [31:0] core cycles in which partition i was held or demoted (BW_STATUS.HOLD[i] or
  DEMOTE[i]), wrapping. Any write sets the counter to 0, whatever its data and PSTRB (the cycle
  of the write still counts).

BW_CHARGED0..7 (0x3A0 + 4i)
  [31:0] memory lines charged to partition i (refills and write-backs summed over the banks),
  wrapping. Any write sets the counter to 0, whatever its data and PSTRB (lines of the cycle of
  the write still count).

BW_WIN_LINES0..7 (0x3C0 + 4i)
  [15:0] lines charged to partition i in the current window, saturating at 0xFFFF.

Way power group (0x400 to 0x4FF)
  Way power gating and the idle clock gating of the banks (Way power gating chapter). Way
  ``w`` is 0 to ``ways - 1`` (16 on Gateway, 4 on Controller, 8 on Midpoint); fields of ways at
  or above the configured count read 0 and ignore writes, without an error. Offsets of the group
  not listed in the map answer PSLVERR.

PWR_CTRL (0x400)
  [0] CG_DIS: 1 keeps every bank's pipeline clock running (idle clock gating off); 0 (reset)
  lets each bank gate its pipeline clock while it is quiet. A change takes effect two cycles
  after the write. Other bits reserved.

WAY_PWR (0x404)
  [2w+1:2w] REQ of way ``w``: the requested power state, ``axl_way_pwr_e`` (0 ON, 1 RET, 2 OFF,
  3 reserved); reset 0, every way ON. Byte-strobed: the fields of bytes without their strobe keep
  their value. A write is refused with PSLVERR, and no field changes, when the merged value
  sets a configured way's REQ to 3, or a protected way's (the top ``max(OPEN_WAYS, REQ_WAYS
  while BUSY)`` ways of SP_STATUS) to anything but ON. An accepted write starts the way's
  sequence in the next cycle where REQ differs from STATE and the way's sequencer is idle (a
  running sequence ends first). Hardware writes REQ too: a wake sets the way's REQ to ON, the
  expiry of its idle timer sets it to RET; a write of software in the same cycle wins, and a wake
  still pending is applied in a later cycle.

WAY_STATE (0x408)
  [2w+1:2w] STATE of way ``w``: the power state reached last, 0 ON, 1 RET, 2 OFF. It changes in
  the cycle after the synchronized acknowledge that completes a handshake (RET and OFF), after
  the retention exit's acknowledge has fallen (RET to ON), and after the tag initialization walk
  (OFF to ON); during a sequence it keeps the state the way leaves.

WAY_BUSY (0x40C)
  [w] BUSY: way ``w`` is not settled: REQ differs from STATE or a sequence runs. [16+w] WAKE: a
  wake request of way ``w`` is pending (set by a bank's request, cleared when it has set REQ to
  ON or when the way reaches ON).

PWR_STATUS (0x410)
  [0] SETTLED: every way is settled (STATE equals REQ and BUSY is clear; reset 1). [1] WALK: a
  power walk runs or waits for the maintenance engine. [11:8] WALK_WAY: the way of that walk (0
  when none). [12] WALK_OFF: the walk is the CLEAN_INV walk before power-off (0: the INVAL walk
  after power-up).

PWR_CNT_SEL (0x414)
  [3:0] WAY: the way whose state-cycle counters WAY_ON_CYCLES, WAY_RET_CYCLES and
  WAY_OFF_CYCLES show; bits at or above log2 of the way count read 0 and ignore writes.

WAY_ON_CYCLES, WAY_RET_CYCLES, WAY_OFF_CYCLES (0x418, 0x41C, 0x420)
  [31:0] core cycles in which the selected way's STATE was ON, RET and OFF, wrapping. Each way
  has its three counters; every cycle adds one to exactly one of them. Any write sets the
  selected way's counter of that register to 0, whatever its data and PSTRB (the cycle of the
  write still counts).

WAKE_COUNT (0x424)
  [31:0] wake-ups of all ways, wrapping: a demand access (or a maintenance clean) found its line
  in a way whose gate was closed and set the way's REQ to ON (a RET way or a way draining to
  RET). Any write sets it to 0 (events of that cycle still count).

CG_GATED_CYCLES0..3 (0x430 + 4b)
  [31:0] core cycles in which bank ``b``'s pipeline clock was gated, wrapping; the registers of
  banks at or above the configured count read 0. Any write sets the counter to 0 (the cycle of
  the write still counts). While PWR_CTRL.CG_DIS is set no cycle is gated, so the counter
  keeps its value (it is not cleared by CG_DIS).

IDLE_LIMIT0..15 (0x480 + 4w)
  [23:0] LIMIT of way ``w``: after LIMIT consecutive idle cycles of the way (Way power gating
  chapter, Idle timer) its REQ becomes RET; 0 (reset) turns the timer off. Bits [31:24]
  reserved. A write clears the way's idle count.
Bank sparing group (0x500 to 0x53F)
  Read-only status of fuse-selected bank sparing (Bank sparing chapter), static after the fuse
  sample that follows each core reset. Writes to the group and accesses to 0x510 to 0x53F answer
  PSLVERR. On a configuration without a spare (Controller) the group reads constants: one
  physical bank, no spare, SAMPLED 1, FUSE_VALID 0, logical bank 0 on physical bank 0, the
  configured capacity.

SPARE_CONFIG (0x500)
  [2:0] PBANKS: physical banks (5 on Gateway, 3 on Midpoint, 1 on Controller); [6:4] SPARES:
  spare banks (1, 1, 0); [10:8] BANKS: configured logical banks (4, 2, 1). Other bits read 0.

SPARE_STATUS (0x504)
  [0] SAMPLED: the fuse ports have been sampled since the last core reset (the map and every
  other field of the group are valid). [1] FUSE_VALID: ``fuse_valid_i`` was 1 at the sample.
  [2] SPARE_USED: the cache runs at the configured capacity and at least one physical bank is
  disabled, the spare included. [3] DEGRADED: fewer banks are in use than configured.
  [4] NO_BANK: no physical bank is good; the cache stays in initialization. [10:8] BANKS_USED:
  logical banks in use (0, 1, 2 or 4). [14:12] GOOD: good physical banks. [20:16] DISABLED:
  the disabled-bank mask as sampled, bit p for physical bank p (0 when FUSE_VALID is 0).
  [28:24] RUNNING: physical banks that serve a logical bank, bit p for physical bank p. Other
  bits read 0. Every field reads 0 before the sample.

SPARE_MAP (0x508)
  [4n+2:4n] physical bank of logical bank n, [4n+3] VALID: logical bank n is in use, for n = 0
  to 3. Fields of logical banks not in use (and of banks the configuration does not have) read
  0. With no bank disabled logical bank n is on physical bank n.

SPARE_CAPACITY (0x50C)
  [31:0] capacity in use in bytes: banks in use x sets per bank x ways x 64 (Gateway 0x00100000
  at full capacity, 0x00080000 on two banks, 0x00040000 on one; 0 with NO_BANK or before the
  sample). The scratchpad aperture (SP_BASE) and window (SP_WAYS) are sized by this value.
