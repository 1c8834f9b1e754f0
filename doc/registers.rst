Registers
=========

The register block (``axl_regs``) is an APB4 subordinate with a 12-bit address and 32-bit
registers. Offsets below are byte offsets; ``PADDR[1:0]`` is ignored. ``PPROT`` is not decoded.
``PSTRB`` selects the bytes a write changes. The block answers with ``PSLVERR`` (and changes
nothing) for:

* an offset that is not in the map below,
* a write to a read-only (RO) register,
* a write to a register marked *not yet implemented*,
* a write to ``HASH_MASK0`` or ``HASH_MASK1`` while any configured bank holds a valid line
  (``STATUS.VALID_ANY``).

Reads of write-only registers, of reserved bits and of registers not yet implemented return 0
without an error. All storage is in the core clock domain; an access crosses the clock domains
through two request/acknowledge handshake synchronizers and completes in a few cycles of each
clock (``PREADY`` is low meanwhile).

Access types: RO read only; RW read and write; WO write only (reads 0); W1C write one to clear;
RWC read, any write clears.

Register map
------------

=========  ==================  ======  ===========================  ===================
offset     name                access  reset                        state
=========  ==================  ======  ===========================  ===================
0x000      ID                  RO      0x41584C32 ("AXL2")          implemented
0x004      VERSION             RO      0x00010000 (1.0)             implemented
0x008      CONFIG0             RO      configuration                implemented
0x00C      CONFIG1             RO      configuration                implemented
0x010      CONFIG2             RO      configuration                implemented
0x014      STATUS              RO      from the banks               implemented
0x018      CTRL                RW      0x00000001                   implemented
0x020      HASH_MASK0          RW      0x84210842                   implemented
0x024      HASH_MASK1          RW      0x10842108                   implemented
0x028      QOS_WEIGHT          RW      0x00001111                   implemented
0x02C      AGING_LIMIT         RW      0x00000040                   implemented
0x030      SP_BASE_LO          RW      0x00000000                   implemented
0x034      SP_BASE_HI          RW      0x000000FF                   implemented
0x038      SP_WAYS             RW      0x00000000                   not yet implemented
0x03C      SP_STATUS           RO      0x00000000                   not yet implemented
0x040-05C  PART_WAY_MASK0..7   RW      all configured ways          implemented
0x060      MAINT_CMD           RW      0x00000000                   not yet implemented
0x064      MAINT_START_LO      RW      0x00000000                   not yet implemented
0x068      MAINT_START_HI      RW      0x00000000                   not yet implemented
0x06C      MAINT_END_LO        RW      0x00000000                   not yet implemented
0x070      MAINT_END_HI        RW      0x00000000                   not yet implemented
0x074      MAINT_SET_WAY       RW      0x00000000                   not yet implemented
0x078      MAINT_STATUS        RO      0x00000000                   not yet implemented
0x080      ERR_INJ             RW      0x00000000                   implemented
0x084      PF_MSHR_RESERVE     RW      MSHRs per bank / 4           implemented
0x088      SCRUB_INTERVAL      RW      0x00000000 (off)             not yet implemented
0x100      ERR_STATUS          RO      0x00000000                   implemented
0x104      ERR_LOC             RO      0x00000000                   implemented
0x108      ERR_LA_LO           RO      0x00000000                   implemented
0x10C      ERR_LA_HI           RO      0x00000000                   implemented
0x110      ERR_SYNDROME        RO      0x00000000                   implemented
0x114      ERR_COUNT           RO      0x00000000                   implemented
0x118      ERR_CLEAR           WO      --                           implemented
0x120      IRQ_STATUS          RO      0x00000000                   implemented
0x124      IRQ_ENABLE          RW      0x00000000                   implemented
0x128      IRQ_CLEAR           W1C     --                           implemented
0x140      HIT_COUNT           RWC     0x00000000                   implemented
0x144      MISS_COUNT          RWC     0x00000000                   implemented
0x148      EVICT_COUNT         RWC     0x00000000                   implemented
0x14C      PF_ISSUED_COUNT     RWC     0x00000000                   implemented
0x150      PF_USEFUL_COUNT     RWC     0x00000000                   implemented
0x154      PF_LATE_COUNT       RWC     0x00000000                   implemented
0x158      PF_DROP_COUNT       RWC     0x00000000                   implemented
0x180-19C  PART_HIT_COUNT0..7  RWC     0x00000000                   not yet implemented
0x1A0-1BC  PART_MISS_COUNT0..7 RWC     0x00000000                   not yet implemented
=========  ==================  ======  ===========================  ===================

A register *not yet implemented* reads 0 and refuses writes; the configuration field it will
drive is held at its reset value meanwhile (``sp_ways`` 0, ``scrub_interval`` 0).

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
  [3:0] BANK_INIT_DONE, one bit per configured bank (0 for absent banks): the bank has finished
  writing invalid tags after reset. [4] INIT_DONE: every configured bank has. [8] VALID_ANY:
  some configured bank holds a valid line.

CTRL (0x018)
  [0] PF_ENABLE, prefetcher enable (reset 1). Other bits reserved, read 0. While it is 0 the
  stream prefetcher still trains its streams on the banks' events but issues no prefetch, and
  discards queued prefetches that no bank has been shown yet (Stream prefetcher chapter). Clear
  it before a hash mask write, so that no prefetch is queued across the change.

HASH_MASK0, HASH_MASK1 (0x020, 0x024)
  [31:0] mask of bank-index bit 0 and 1 over line-address bits ``LA[b+31:b]`` (architecture,
  Address map). A mask of a bank-index bit the configuration does not have is stored but has
  no effect. Writable only while VALID_ANY is 0.

QOS_WEIGHT (0x028)
  [4p+3:4p] weighted round-robin weight of requester port p (p = 0..3), 0 acts as 1. Bits
  [31:16] reserved.

AGING_LIMIT (0x02C)
  [7:0] cycles a crossbar queue head may wait before it wins its bank's arbitration regardless
  of QoS.

SP_BASE_LO, SP_BASE_HI (0x030, 0x034)
  Scratchpad aperture base, physical address bits [31:0] and [39:32] (HI bits [31:8] reserved).
  The aperture is aligned to the capacity: address bits below log2(capacity) read 0 and ignore
  writes. Reset 0xFF_0000_0000.

PART_WAY_MASK0..7 (0x040 + 4i)
  [15:0] ways partition i may allocate into; bits at or above the way count read 0. All eight
  registers exist on every configuration; partitions at or above the configured count are not
  used (their IDs fold to partition 0).

SP_WAYS (0x038, not yet implemented)
  [4:0] requested scratchpad way count (written to start a split change).

SP_STATUS (0x03C, not yet implemented)
  [4:0] open scratchpad ways; [8] split change in progress.

MAINT_CMD .. MAINT_STATUS (0x060-0x078, not yet implemented)
  Maintenance command queue: MAINT_CMD [1:0] kind (clean, invalidate, clean and invalidate),
  [3:2] selection (address range, set and way, partition, whole cache), [6:4] partition, [31]
  push; MAINT_START_LO/HI and MAINT_END_LO/HI the physical address range; MAINT_SET_WAY [7:0]
  set, [19:16] way; MAINT_STATUS [2:0] queued commands, [8] busy.

ERR_INJ (0x080)
  Error injection, for test. [1:0] TAG_BITS: bits to flip (1 or 2; 0 and 3 none) in the
  codeword of the next tag entry that bank BANK writes; [3:2] DATA_BITS: bits to flip (1 or 2)
  in the codeword of the next data word that bank BANK writes; [5:4] BANK. TAG_BITS and
  DATA_BITS read back their value while armed and each returns to 0 when bank BANK reports that
  injection done (bank outputs ``inj_tag_done_o`` / ``inj_data_done_o``,
  ``axl_unit_status_t.evt_inj_*_done``); BANK keeps its value. All fields are in byte 0: a write
  with PSTRB[0] low leaves them unchanged. The flipped
  bits of a tag entry are its valid bit (and its dirty bit), so that a failed correction shows
  as a lost line; those of a data word are its data bits 0 (and 1). A bank injects at most once
  per arming: it ignores the field until the field has gone back to 0. A write while a field is
  armed replaces it.

PF_MSHR_RESERVE (0x084)
  [4:0] free MSHRs a bank keeps from prefetches (reset MSHRs per bank / 4: 4 on Gateway, 1 on
  Controller, 2 on Midpoint). A bank allocates an MSHR for a prefetch only while its free MSHRs
  exceed this value, and signals the prefetcher to pause at or below it. A value at or above
  the bank's MSHR count stops prefetching into that bank.

SCRUB_INTERVAL (0x088, not yet implemented)
  [15:0] cycles between patrol scrub steps, 0 turns the scrubber off.

ERR_STATUS (0x100)
  [0] VALID: an error is logged; [1] OVERFLOW: another error arrived while one was logged;
  [6:4] KIND: 0 correctable data, 1 uncorrectable data, 2 correctable tag, 3 uncorrectable tag,
  4 write-back answered with an error, 5 fill answered with an error.

ERR_LOC (0x104)
  [1:0] bank; [15:8] set; [19:16] way; [26:24] word of the line.

ERR_LA_LO, ERR_LA_HI (0x108, 0x10C)
  Line address (byte address / 64) of the logged error, bits [31:0] and [33:32].

ERR_SYNDROME (0x110)
  [7:0] SECDED syndrome of the logged error.

ERR_COUNT (0x114)
  [15:0] correctable errors; [31:16] uncorrectable and downstream errors; both saturate.

ERR_CLEAR (0x118)
  [0] write 1 (with PSTRB[0]) to empty the error log and zero both counters.

IRQ_STATUS (0x120)
  [0] ERR: set when the log counts an uncorrectable or downstream error; [1] MAINT: set when a
  maintenance command or scratchpad split completes (no unit sets it yet). A set wins over a
  clear in the same cycle. Once the uncorrectable counter has saturated, further errors no
  longer set ERR until the log is cleared.

IRQ_ENABLE (0x124)
  [1:0] enables of the status bits. ``irq_err_o`` = ERR and its enable, ``irq_maint_o`` =
  MAINT and its enable, both from core-domain flops.

IRQ_CLEAR (0x128)
  [1:0] write 1 to clear the status bit.

HIT_COUNT, MISS_COUNT, EVICT_COUNT (0x140-0x148)
  [31:0] demand hits, demand misses and dirty evictions summed over the banks, wrapping. Any
  write sets the counter to 0, whatever its data and PSTRB (events of that cycle still count).

PF_ISSUED_COUNT, PF_USEFUL_COUNT, PF_LATE_COUNT, PF_DROP_COUNT (0x14C-0x158)
  [31:0] summed over the banks, wrapping; any write sets the counter to 0, whatever its data
  and PSTRB (events of that cycle still count). PF_ISSUED_COUNT: prefetches that allocated an
  MSHR (``axl_unit_status_t.evt_pf_issued``, from the banks). PF_USEFUL_COUNT: first demand
  hits on prefetched lines (``evt_pf_useful``, from the banks). PF_LATE_COUNT: demand accesses
  that met an in-flight prefetch (``evt_pf_late``, from the banks).
  PF_DROP_COUNT: bank events the prefetcher could not take (it takes one a cycle;
  ``pf_evt_drop``, a count per cycle).

PART_HIT_COUNT0..7, PART_MISS_COUNT0..7 (0x180-0x1BC, not yet implemented)
  [31:0] demand hits and misses of partition i (``evt_dem_part`` with ``evt_hit`` and
  ``evt_miss``).
