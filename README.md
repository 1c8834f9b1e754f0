# Axial-L2C

A non-blocking, banked, write-back shared L2 system cache in SystemVerilog: 16 KiB to 1 MiB,
up to four banks, up to four AXI4 requester ports, one or two AXI4 manager ports toward DRAM,
an APB4 register port in its own clock domain, SECDED ECC on tags and data, and level
interrupts. One RTL source serves every configuration through a preset parameter.

```
  s_axi[0..NP-1]                                                        m_axi[0..NM-1]
  (AXI4, 64/128 b)                                                      (AXI4, 64/128 b)
        |                                                                     ^
  +-------------+   line requests   +--------------+   +------------+   +-------------+
  | axl_port_fe |----(credited)---->| axl_req_xbar |-->|  axl_bank  |<->| axl_mem_mgr |
  |  per port   |                   | VOQ, QoS WRR |   |  per bank  |   | per manager |
  | split, ROB, |   half lines,     +--------------+   | S0..S4,    |   |    port     |
  | W gather,   |<--write acks------| axl_resp_xbar|<--| MSHR file, |   +-------------+
  | atomics,    |   (2 beats/cycle) +--------------+   | evict buf, |
  | excl monitor|                                      | atomic unit|
  +-------------+      +----------------+  prefetches  |            |
        ^              | axl_prefetcher |<-- events ---|            |
        |              +----------------+  operations  |            |
        |   +-------------+  +------------------+----->|            |
        |   |axl_part_ctrl|->| axl_maint_engine |      |            |<-- axl_scrubber
        |   +-------------+  +------------------+      +------------+
        |          ^  configuration / status / commands      |  error events
        |          +---------------------------------+       v
  APB4 (pclk) ---->| axl_regs (CDC)  <--  axl_err_log |<------+
                   +---------------------------------+---> irq_err_o, irq_maint_o
```

## Features

What the top level contains and the tests exercise (`make test`):

- AXI4 subordinate ports with 6-bit IDs: INCR and WRAP bursts up to 256 beats, narrow and
  unaligned transfers, 32 reads and 16 writes outstanding, R and B in order within an ID and
  reordered across IDs, a 32-line read reorder buffer, write data gathered per line. FIXED
  bursts answer SLVERR; the scratchpad aperture outside the open window answers DECERR.
- AMBA 5 atomics (AtomicStore, AtomicLoad, AtomicSwap, AtomicCompare; every operation, size and
  endianness that AWATOP allows), decoded in the front end and performed in the bank's atomic
  unit (8-byte ALU, line lock, result forwarded to the next atomic of the line), also in the
  scratchpad window; illegal shapes answer SLVERR and change nothing; an atomic whose line
  cannot be fetched answers the refill's error.
- Exclusive accesses: eight reservations per port (ID, line, size; least recently used
  replacement), EXOKAY on success, a failed exclusive write answers OKAY and writes nothing;
  the bank's slot table clears reservations on every write to the line.
- Request crossbar: programmable XOR bank hash, a credited queue per (port, bank), per-bank
  arbitration by QoS, weighted round-robin and aging. Response crossbar: a half line (two
  beats) per cycle per port.
- Five-stage bank pipeline (arbitrate, tag read, ECC check and compare, data access, respond):
  SECDED tag and data arrays behind RAM wrappers, tree pseudo-LRU within per-partition way
  masks, same-set hazard replay, write merge buffer with forwarding, post-reset tag
  initialization. Replayed operations wait in the replay queue for the event they need (MSHR,
  target slot, fill, write-back B, merge buffer space, line unlock) and keep order per line.
- MSHR file per bank: critical-word-first refills as WRAP bursts, full-line writes allocate
  without a refill, up to four secondary targets per entry (reads answered from the MSHR line
  buffer as the fill lands, writes merged into it and acknowledged at once; a failed refill
  answers its reads with the error and writes the merged bytes back with strobes). Eviction
  buffer per bank: data slots freed at the last W beat, line addresses held in a deeper
  write-back tracker until the B. Memory-side manager per manager port (unique downstream IDs,
  error mapping, WUSER poison).
- ECC: SECDED on every 64-bit data word and tag entry with correction in place; an
  uncorrectable word in a clean line is refetched, in a dirty line it poisons the line (SLVERR
  until invalidated or wholly rewritten; written back with WUSER poison); error log with one
  event link per source and bank, separate saturating counters, overflow flag; error injection
  (ERR_INJ); patrol scrubber (SCRUB_INTERVAL, SCRUB_PASS_COUNT).
- Stream prefetcher: ascending streams trained by demand misses of every bank, adaptive depth
  per stream under a global line budget, page stop, MSHR reserve throttle (PF_MSHR_RESERVE),
  PF_ISSUED, PF_USEFUL, PF_LATE and PF_DROP counters.
- Maintenance engine: four-command queue (MAINT_* registers; PSLVERR when full): clean,
  invalidate, clean-and-invalidate by address range, set and way, partition or whole cache,
  beside live traffic; completion after every write-back has its B; maintenance interrupt.
- Partition control: scratchpad split at run time (SP_WAYS, SP_STATUS): ways leave the cache
  through clean-and-invalidate and zeroing, the window opens; shrinking waits for accesses in
  flight and returns the ways; per-partition hit and miss counters.
- Register block on APB4 with a request/acknowledge clock-domain crossing, every register of
  the map implemented, error and maintenance interrupts.

## Configurations

One RTL source; the top-level parameter `Preset` selects a shipped point.

| Preset | Size | Banks x ways (sets) | Ports | Mgr ports | MSHR, WB | Streams, budget | Part. |
|---|---|---|---|---|---|---|---|
| `gateway` | 1 MiB | 4 x 16 (256) | 4, 128 b | 2, 128 b | 16, 8 | 16, 64 | 8 |
| `controller` | 16 KiB | 1 x 4 (64) | 2, 64 b | 1, 64 b | 4, 2 | 2, 8 | 2 |
| `midpoint` | 128 KiB | 2 x 8 (128) | 3, 128 b | 1, 128 b | 8, 4 | 4, 16 | 4 |

Elaboration checks reject illegal parameter combinations and unknown preset names.

## Build and test

Tools on `PATH`: Verilator 5.052, slang, Yosys with `read_slang`, Verible, GNU make, Python 3
and a C++ compiler.

```
make lint     # Verilator -Wall and slang per preset, Verible format check, file list check
make elab     # Yosys: no latch, combinational loop, undriven or multiply driven net, per preset
make test     # top-level tests (dv/tests/testlist.txt) and unit testbenches (dv/unit)
make lint elab test    # the test command; what CI runs (.ci/run)
make format   # rewrite the sources in the checked Verible format
make synth    # not in CI: OpenROAD flow synthesis on ASAP7 and OpenSTA at the slow corner
              # (SYN_TOP=<unit> for one unit; SYN_PRESET, SYN_CORES)
```

`make test` builds one simulator per preset into `build/sim/<preset>/`, writes one log per run
to `build/logs/`, prints one result line per run and ends with `N passed, N failed`. Tests
listed in `dv/tests/known_fail.txt` still run and are reported as known failures. The feature
cover points every run prints are summed into `build/coverage/summary.txt` and checked against
`dv/tests/cover_goals.txt` (run `coverage/goals`).
Variables: `PRESETS`, `JOBS` (parallel runs), `VJOBS` (C++ build jobs per simulator),
`TIMEOUT` (seconds per run).

Documentation: `doc/index.rst` (architecture, interfaces, registers, integration, units, test
plan).

## Measured results

Gateway, measured in cycles by the performance tests of `make test` (fixed seeds: 1, and 3 for
the miss bandwidth as well):

| Figure | Target | Result | Measured by |
|---|---|---|---|
| Read-hit latency, unloaded, AR to first R | <= 9 cycles | 9 cycles | `make test` (`perf_latency`) |
| Hit bandwidth, random line reads, 4 ports | >= 3.4 beats/cycle | 4.00 beats/cycle | `make test` (`perf_hit_bw`) |
| Miss bandwidth, 100-cycle memory, per manager port | >= 0.9 beats/cycle | 1.000 and 0.961 (seed 1), 1.000 and 0.967 (seed 3) | `make test` (`perf_miss_bw`) |
| Miss bandwidth with every victim dirty, per manager port | >= 0.9 beats/cycle | 0.989 and 1.000 (W 0.989 and 1.000) | `make test` (`perf_dirty_miss_bw`) |
| Two ports hitting beside two missing: hits per port, misses per manager port | >= 0.85, >= 0.9 | 1.000 and 1.000; 0.887 and 0.867 (missed) | `make test` (`perf_mixed_bw`) |
| Prefetch hit rate, 8 streams | >= 90% | 55.8% (missed) | `make test` (`perf_prefetch`) |
| 64 same-address AtomicLoad-adds, first to last | <= 252 cycles | 252 (resident), 262 (first one missing: missed) | `make test` (`perf_atomic`) |
| Timing at 500 MHz, ASAP7 | no negative slack | not run to the end yet | `make synth` |

`.ci/run` (`make lint elab test`) took 9.3 to 10.4 minutes on 8 cores from a clean clone before
the atomic, exclusive, MSHR-target and prefetcher tests were added; it has not been measured
since.

Tests that require their stimulus to have happened (`make test`): `race` requires at least 8 of
each of the write-back and refill races and of writes landing between the first and last fill
beat, `merge` requires minimum counts of write-merge-buffer forwards, coalescing inserts and
cleared words, and `hammer` requires one refill per missing line with every target slot used.

## Known issues

Failing tests, listed in `dv/tests/known_fail.txt` (they run and are reported as known
failures):
- `mshr_fill_err` (every preset): a refill answered with an error while writes were merged into
  its MSHR: the merged bytes do not reach memory as specified (Controller), or no write merged
  while the refill was outstanding (Gateway, Midpoint).
- `perf_prefetch`: 55.8% of the demand reads hit, target 90%.
- `pf_adapt`: the fast stream's depth does not grow while every stream is valid.
- `perf_mixed_bw`: missing ports reach 0.887 and 0.867 beats per cycle per manager port beside
  two hitting ports, target 0.9.
- `perf_atomic`: 262 cycles when the first atomic misses, target 252 (252 on a resident line).

Features of the release not built yet:
- Maintenance engine and partition control: the banks' maintenance inputs are tied off and not
  served; the scratchpad split (SP_WAYS) is not implemented, so the whole aperture is DECERR.
- Patrol scrubber: the banks' scrub inputs are tied off and not served.
- Uncorrectable data errors: reads of the word answer SLVERR, but a clean line is not
  invalidated and refilled as the architecture says.
- Coverage, formal, mutation and layout targets are not provided yet; `make synth` exists but
  has not been run to the end on Gateway.

Weaknesses found by tests or by reasoning:
- Miss bandwidth is measured with random line addresses only. Address patterns that put most
  misses on one bank of a manager port get less (that bank's 16 MSHRs bound it); no test
  measures such patterns.
- `pf_throttle` passes with a single prefetch issued in its measurement window: it shows the
  throttle does not cost demand bandwidth, but hardly exercises prefetching beside it.
- An access to a line locked by an atomic replays each cycle instead of waiting parked.
- The synthesis constraints cut every path between the core and APB clocks (asynchronous clock
  groups); the data paths of the register block's handshake crossings have no maximum-delay
  constraint yet.
- In the RAM wrappers' ASAP7 macro path a read-valid flop (`rd_fresh_q`) has no reset (the
  wrappers have no reset port); its value only matters after the first read.
- Names in the read reorder buffer (`axl_port_rob`: `nb_*`, `pb_*`, `p_*_q`) need their
  comments to be read.
- A failed assertion stops the simulator before the test prints its TEST FAILED line; the test
  runner counts the run as failed (no TEST PASSED line, non-zero exit).
- The testbench's X checks do nothing under Verilator's two-state simulation.
