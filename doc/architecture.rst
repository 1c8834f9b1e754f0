Architecture
============

This chapter describes the architecture of Axial-L2C. Link formats, handshakes and port lists
are fixed in the Interfaces chapter; each unit's inside is in its own chapter under
``doc/units``.

Context
-------

Axial-L2C is a shared, banked, non-blocking, write-back memory-side cache. Requesters (core L1
caches, DMA engines, accelerators) reach it through up to four AXI4 subordinate ports; it
reaches DRAM through one or two AXI4 manager ports. It is the point of coherence below the L1
caches: every access to a line is serialized in the one bank that owns the line. L1 coherence
is kept by software. The cache is not inclusive of the L1 caches, so it accepts write-backs of
lines it no longer holds.

Clocks and resets
-----------------

* ``clk_i``, the core clock, 500 MHz (2.0 ns) on ASAP7 at the slow corner. Every unit runs on it
  except the APB protocol logic of the register block.
* ``pclk_i``, the APB clock, 100 MHz, asynchronous to ``clk_i``. The only crossing is a
  request/acknowledge handshake synchronizer from the common cells; the register storage is in
  the core domain, so units read their configuration without a synchronizer.
* ``rst_ni`` and ``presetn_i``: active low, asserted asynchronously, released through one
  reset synchronizer per domain. Either may be asserted alone: the register block's crossing
  takes each into the other domain, so a reset of one domain clears both halves of it
  (Integration chapter, Resets). All control state is reset; RAM contents are not. After reset
  each bank walks its sets and writes invalid tags with valid check bits before it accepts
  requests (256 cycles on Gateway); the front ends hold AR and AW until every bank has
  finished, and a status bit shows it.
* ``test_en_i`` is the test mode. It bypasses every reset synchronizer (the top level's two and
  those of the register block's crossing) and opens every clock gate: each bank's idle clock
  gate (``axl_bank_pwr``) and, in a configuration with a spare bank, each physical bank's clock
  gate in the bank array ``axl_l2c_banks``, whose bank resets then follow the core reset alone.
* ``irq_err_o`` and ``irq_maint_o``: active-high levels from core-domain flops, set by status
  bits, masked by enables, cleared by writing one to the status bit.

Configurations
--------------

One RTL source serves every configuration. The top level ``axl_l2c`` takes a preset name and
derives the configuration record from it; 64-byte lines and a 40-bit physical address are fixed.

========================= ============ ========== ===========
parameter                 Gateway      Controller Midpoint
========================= ============ ========== ===========
capacity                  1 MiB        16 KiB     128 KiB
banks x ways (sets/bank)  4 x 16 (256) 1 x 4 (64) 2 x 8 (128)
requester ports, width    4, 128 bit   2, 64 bit  3, 128 bit
manager ports, width      2, 128 bit   1, 64 bit  1, 128 bit
MSHRs, write-back entries 16, 8        4, 2       8, 4
prefetch streams, budget  16, 64       2, 8       4, 16
partitions                8            2          4
list prefetcher contexts  2            1          1
spare banks (physical)    1 (5)        0 (1)      1 (3)
========================= ============ ========== ===========

Elaboration checks reject: banks other than 1, 2 or 4; ways not a power of two from 2 to 16;
sets per bank not a power of two; capacity outside 16 KiB to 1 MiB; port or memory data width
other than 64 or 128; more manager ports than banks, or banks not divisible by manager ports;
MSHRs, write-back entries, streams or partitions out of range; a prefetch budget below the
stream count; an unknown preset name. Partition IDs at or above the configured count use
partition 0.

Address map
-----------

The line address is ``LA = addr[39:6]`` (34 bits). With ``b`` = log2(banks) and ``s`` =
log2(sets per bank):

* **Bank hash.** ``bank = LA[b-1:0] XOR h``, where bit ``i`` of ``h`` is the parity of
  ``HASH_MASK[i] AND LA[b+31:b]``. The masks are registers with a reset value that spreads
  lines well. They may be written only while the cache holds no valid line (after a
  whole-cache clean-and-invalidate); otherwise the write is refused with PSLVERR. Because ``h``
  depends only on address bits above the bank bits, (tag, set, bank) gives back the line
  address.
* **Set and tag.** ``set = LA[b+s-1:b]``, ``tag = LA[33:b+s]`` (24 bits on Gateway, 28 on
  Controller).
* **Scratchpad aperture.** A register-programmed base, aligned to the capacity, spanning the
  capacity. An access outside the aperture is an ordinary cached access.
* **Scratchpad window.** Scratchpad ways are taken from the top way down; with ``k`` of them
  the window is the first ``k x (capacity / ways)`` bytes of the aperture. An offset ``o`` in the
  window maps, with ``L = o >> 6``, to bank ``L[b-1:0]``, set ``L[b+s-1:b]`` and way
  ``(ways - 1) - (L >> (b+s))``, without the hash. An access in the aperture but outside the
  window gets DECERR and touches nothing.

Units and flows
---------------

.. code-block:: text

   s_axi[p] -> axl_port_fe[p] --(line requests, write data)--> axl_req_xbar --> axl_bank[n]
   s_axi[p] <- axl_port_fe[p] <--(read data 2 beats/cycle, acks)-- axl_resp_xbar <-- axl_bank[n]
   axl_bank[n] <--(miss reads, write-backs, fills, B)--> axl_mem_mgr[m] <--> m_axi[m]
   axl_bank[n] <--> stream prefetcher (miss/hit events in, prefetch requests out, throttle)
   axl_bank[n] <--> maintenance engine and partition control (per-bank operations, done)
   axl_bank[n] <--> patrol scrubber;  ECC events --> axl_err_log
   APB (pclk) --> axl_regs (CDC) --> configuration and status of every unit, interrupts

**Port front end** (``axl_port_fe``, one per port). Accepts AR, AW and W: INCR and WRAP bursts,
narrow and unaligned transfers, up to 256 beats; FIXED bursts get SLVERR. Splits bursts into
line requests, computes the bank with the shared hash and decodes the scratchpad aperture. It
holds 32 read and 16 write trackers and a 32-line read reorder buffer; a buffer slot is
allocated when the line request issues, so read data always has a place to land. R returns in
order within an ID and in any order across IDs. Write data is gathered per line with its byte
mask; a write line request issues only when its data is complete. B returns in order within an
ID. The front end owns the port's eight exclusive reservation slots and decodes AWATOP.

**Request crossbar** (``axl_req_xbar``). A virtual output queue per (port, bank), so a busy
bank never blocks a port's requests to other banks. Ports issue only with a credit of the
bank's queue. Per bank one arbiter per cycle: a head that has waited past the aging limit wins
first (of several, the one whose wait began first, ties by lowest port), else the highest
AxQOS, equal QoS by weighted round-robin with per-port weights from registers.

**Response crossbar** (``axl_resp_xbar``). Bank to port, a half line (two beats) per cycle per
link: read data with reorder buffer slot, half index and response; write and atomic
completions. The 2x speedup over a port's R channel lets four ports reach 3.4 beats per cycle
although each bank answers in order.

**Bank** (``axl_bank``, one per bank). Five stages, one operation per cycle:

* S0 arbitrate: fill completions, the replay queue, write merge buffer drains when it is full,
  maintenance and partition-control operations, demand requests, prefetches, scrubs, in that
  priority, with a starvation guard for the last three. An operation issues only with its
  response slot reserved.
* S1 tag read: all ways of the set with their line state; replacement state.
* S2 ECC check and compare: SECDED check of every way's tag entry in parallel with the compare
  (hit only with a zero syndrome); MSHR, eviction buffer, write merge buffer and line-lock
  matches; victim choice; same-set hazard check. S2 is the bank's serialization point.
* S3 data access: data array read or word-column write; tag and state writes; MSHR allocation;
  victim read into the eviction buffer.
* S4 respond: SECDED correction, write merge buffer forwarding, response out, atomic ALU input.

An operation that meets a hazard (same set being rewritten, an MSHR or write-back entry it
must wait for, a locked line, a full resource) goes to the replay queue and re-enters S0 ahead
of new requests. The bank holds the MSHR file (``axl_mshr_file``: victim way chosen and marked
fill-pending at allocation, up to four secondary targets, critical-word-first refill, full-line
writes without refill), the eviction buffer (``axl_evict_buf``: dirty victims, cleaned lines
and non-allocating write-backs, address-matched against new misses), the write merge buffer,
tree pseudo-LRU replacement limited to the partition's way mask, and the atomic unit (8-byte
ALU, line locked from S2 to the result write, forwarding for one atomic per four cycles to one
address).

**Memory-side manager** (``axl_mem_mgr``, one per manager port). Manager port ``m`` serves
banks ``m x BanksPerMport`` to ``(m + 1) x BanksPerMport - 1``. The downstream ID is
``{bank within the port, MSHR or eviction index}``, unique per outstanding transaction, so the
DRAM may reorder freely. It arbitrates AR and AW among its banks and steers R and B back by ID,
always accepted. Downstream errors on a fill become the response of every read target; errors
on a write-back are logged and raise the error interrupt. WUSER carries a poison bit per beat.

**Stream prefetcher** (``axl_prefetcher``, one). Takes one bank event a cycle, trains or
allocates ascending streams with adaptive depths under the global line budget, and presents
prefetches to each bank through one request register. Up to two streams are chosen a cycle (one
per pair of banks), the one whose next line is nearest its last demand line first; a stream's
next line advances only when its bank takes the request (Stream prefetcher chapter).

**Maintenance engine, partition control, scrubber.** The maintenance engine
(``axl_maint_engine``) queues four register commands and walks each into per-bank operations,
one a cycle per bank beside live traffic; partition control (``axl_part_ctrl``) runs the
scratchpad split through the engine's split command port; the patrol scrubber
(``axl_scrubber``) offers one set and way a step to every bank (Maintenance engine and
Partition control chapters).

**ECC and error log.** SECDED over each 64-bit data word and each tag entry. Correctable errors
are corrected in the returned data and written back in place. An uncorrectable data error in a
clean line invalidates it and the access is served as a miss; in a dirty line it marks the line
poisoned, and reads of it return SLVERR until it is invalidated or fully written. The error log
(``axl_err_log``) keeps the first error's kind, location, address and syndrome, saturating
counters and an overflow flag.

**Register block** (``axl_regs``). APB4 with PSTRB and PSLVERR in the ``pclk_i`` domain, a
handshake crossing into the core domain, configuration registers driving every unit, status,
the error log, interrupts and event counters.

Next-release units:

**List prefetcher** (``axl_list_pf``). List contexts record the demand-miss line addresses of
a port and partition filter into a list in memory and replay it ahead of the demand accesses,
through an internal requester of the crossbars (List prefetcher chapter).

**Bandwidth regulation** (``rtl/bw``). Per partition a maximum and a minimum of memory lines a
regulation window, a hard or soft limit and an MSHR quota per bank; the banks charge refills and
write-backs, the regulation unit holds, demotes or boosts partitions at S0, in the request
crossbar and at the manager ports (Bandwidth regulation chapter).

**Way power gating** (``axl_pwr_ctrl``). Each way's data RAMs in every bank form a power
domain: ON, RET or OFF per way, reached by hardware sequences with the SoC power controller;
the banks gate accesses to ways that are not on and wake a retained way on a demand hit; each
bank's pipeline clock is gated while the bank is idle (Way power gating chapter).

**Bank sparing** (``axl_bank_map``). Gateway and Midpoint carry one spare physical bank; fuses
sampled after reset map logical bank n onto the n-th good physical bank on every per-bank link,
inside the bank array ``axl_l2c_banks``; with more defective banks than spares the cache runs
on the largest power of two of good banks (Bank sparing chapter).

Ordering rules
--------------

1. Accesses to one line are performed in the order they reach its bank's S2; a read waiting as
   an MSHR target may return the bytes of a write that reached S2 after it.
2. Two requests from one port to one line are performed in the order the port accepted them.
3. R is in order within an ID; B is in order within an ID; nothing is ordered across IDs.
4. A miss's memory read never overtakes a write-back of the same line.
5. Two write-backs of one line reach memory in order (merged or held).
6. A maintenance command's completion means every line it cleaned is in memory.

Exclusive accesses are decided at the bank's S2, the serialization point: the front end's
reservation slot travels with the request, the bank keeps a valid bit per (port, slot) for the
reserved line, any write to the line at S2 clears matching entries, and an exclusive write
succeeds (EXOKAY) only if its entry is still valid. An exclusive read that is answered with an
error takes no reservation: one that S2 answers SLVERR (a poisoned line or an uncorrectable tag)
clears its (port, slot) entry, and one answered by a refill that fails downstream (SLVERR or
DECERR, known only when the refill completes) has its entry cleared by that refill's FILL, so
the exclusive write that follows it fails (OKAY, nothing written).

Flow control and deadlock freedom
---------------------------------

Every link between units is credited, valid/ready from registered sources, or always accepted
into space reserved beforehand; no valid/ready path is combinational across a unit boundary.
Response slots (reorder buffer slot, write tracker, bank response queue entry) are reserved
before a request enters a bank, and fill buffers and eviction entries before a memory request
issues, so R, B and the response links always drain. Resource shortages inside a bank replay,
and replays win S0 over new requests. A replayed miss may wait for an MSHR or an eviction entry
that a younger operation took, but never for one held by an operation that waits in turn: each
is freed by memory's responses alone, and demand and maintenance take the last free eviction
entry in turns (Bank pipeline chapter, Maintenance operations), so the wait is bounded and does
not grow with a maintenance command.

Error responses
---------------

* SLVERR: poisoned or uncorrectable data, fills that failed downstream, FIXED bursts, atomics
  with operands over 8 bytes, uncorrectable tag errors.
* DECERR: accesses in the scratchpad aperture outside the window.
* Requester protocol violations are not handled by the hardware; the testbench checkers flag
  them.

Latency and throughput budget (Gateway)
---------------------------------------

* Read hit, unloaded, edges after the AR handshake: front end 1, request crossbar 1, bank S0-S4
  5, response crossbar 1, R output 1: 9 cycles, the specification's limit. No stage may be
  added on this path.
* Hit bandwidth: each bank performs one line operation per cycle against a demand of a quarter
  line per cycle per port; the limit is the response path, hence the virtual output queues on
  the request side and the double-width response links.
* Miss bandwidth: 0.9 beats per cycle on a manager port is 0.225 lines per cycle; with about
  130 cycles from miss to fill retirement this needs about 30 misses in flight per manager port
  out of 32 (two banks of 16 MSHRs), so an MSHR is freed the cycle its fill writes and the memory
  read issues within a few cycles of S3.
* Atomics: one per four cycles to one address relies on the atomic unit's result forwarding.

Implementation status
---------------------

Every unit of this architecture is built and connected at the top level, the next-release
units above too; the snoop filter for hardware-coherent requesters is not built. What is measured
short of a specification figure, and what fails its test, is listed in the README's known
issues and in ``dv/tests/known_fail.txt``; the unit chapters say what each unit does not do
yet.
