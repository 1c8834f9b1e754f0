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
  the bank's slot table clears reservations on every write to the line; an exclusive read
  answered SLVERR (poisoned line, uncorrectable tag) takes no reservation.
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
  write-back tracker until the B; a write-back's AWUSER is the partition of the request or
  maintenance command that caused it. Memory-side manager per manager port (unique downstream
  IDs, error mapping, WUSER poison).
- ECC: SECDED on every 64-bit data word and tag entry with correction in place; an
  uncorrectable word in a clean line is refetched, in a dirty line it poisons the line (SLVERR
  until invalidated or wholly rewritten; written back with WUSER poison); error log with one
  event link per source and bank, separate saturating counters, overflow flag; error injection
  (ERR_INJ); patrol scrubber (SCRUB_INTERVAL, SCRUB_PASS_COUNT) with a two-entry follow-up
  queue per bank (a second uncorrectable line found in a pass is handled in that pass too);
  errors in scratchpad ways logged at their window address.
- Stream prefetcher: ascending streams trained by demand misses of every bank (an event queue
  per bank, a 32-entry recent-miss filter on Gateway), adaptive depth per stream under a global
  line budget, stop boundary (PF_BOUNDARY, 4 KiB to 2 MiB; AxUSER hint 3 crosses it) with
  continuation into the next region, MSHR reserve throttle (PF_MSHR_RESERVE), PF_ISSUED,
  PF_USEFUL, PF_LATE, PF_DROP and PF_ERR counters.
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

Tools on `PATH`: Verilator 5.052 (with `verilator_coverage`), slang, Yosys with `read_slang`,
SymbiYosys (`sby`, `yosys-smtbmc`) with the Yices solver, Verible, GNU make, Python 3, a C++
compiler and ccache.

```
make lint      # Verilator -Wall and slang per preset, Verible format check, file list check
make elab      # Yosys: no latch, combinational loop, undriven or multiply driven net, per preset
make test      # top-level tests (dv/tests/testlist.txt) and unit testbenches (dv/unit), built
               # with line and branch coverage (COVERAGE=0: without)
make coverage  # after make test: adds the longer stress seeds (dv/tests/testlist_long.txt),
               # merges the coverage of every run, table per unit against 90% lines and branches
make formal    # SymbiYosys k-induction proofs of the common control cells (dv/formal)
make mutants   # the 30 one-line RTL faults of dv/mutants/mutants.txt, each run on a copy
.ci/run        # CI: installs what it needs, then the six targets above
make format    # rewrite the sources in the checked Verible format
make synth     # not in CI: OpenROAD flow synthesis on ASAP7 and OpenSTA at the slow corner
               # (SYN_TOP=<unit> for one unit; SYN_PRESET, SYN_CORES)
make pnr       # not in CI: OpenROAD flow layout of Controller on ASAP7 (whole up to 40,000
               # cells, else unit by unit), sign-off figures, then make gls (PNR_CORES)
make gls       # not in CI: Controller's synthesized netlist runs smoke (Verilator) and the
               # four-state reset X check (Icarus); needs Icarus Verilog 13 too
```

`make test` builds one simulator per preset into `build/sim/<preset>/`, writes one log per run
to `build/logs/` and one coverage data file per run to `build/coverage/dat/`, prints one result
line per run and ends with `N passed, N failed`. Tests listed in `dv/tests/known_fail.txt`
still run and are reported as known failures. The feature cover points every run prints are
summed into `build/coverage/summary.txt` and checked against `dv/tests/cover_goals.txt` (run
`coverage/goals`). `make coverage` writes `build/coverage/report.txt` (table per unit, the runs
merged, every point not hit) and `build/coverage/annotated/`; `make formal` writes
`build/formal/`; `make mutants` writes `build/mutants/report.txt`.
Variables: `PRESETS`, `JOBS` (parallel runs), `VJOBS` (C++ build jobs per simulator),
`TIMEOUT` (seconds per run), `COVERAGE`, `MUTANT_JOBS` (faults at the same time).

CI times, measured on a clean clone of this branch with `.ci/run` on the 8-core machine while
it was heavily shared (load 40 to 60, memory swapping): `make lint`, `make elab` (129 s, 303 s
and 953 s for Controller, Midpoint and Gateway) and `make formal` (58 s; 7 s on a lightly
loaded machine) passed; `make test`, built with coverage, was still running after 100 minutes
(150 runs finished on all three presets, among them `mgr_fields` and `pf_counters`, with no
failure but the known ones), so `make coverage` and `make mutants` had not started. The half-hour aim of the six targets is therefore not yet measured, nor is the
slowdown of the coverage build (its measurement was stopped to free memory); on the lighter load
of the earlier measurements `make lint elab test` took 10.5 to 12 minutes without coverage.

Documentation: `doc/index.rst` (architecture, interfaces, registers, integration, units, test
plan).

## Measured results

Gateway, measured in cycles by the performance tests of `make test` (fixed seeds: 1, and 3 for
the miss bandwidth as well):

| Figure | Target | Result | Measured by |
|---|---|---|---|
| Read-hit latency, unloaded, AR to first R | <= 9 cycles | 9 cycles | `make test` (`perf_latency`) |
| Hit bandwidth, random line reads, 4 ports | >= 3.4 beats/cycle | 4.00 beats/cycle | `make test` (`perf_hit_bw`) |
| Miss bandwidth, 100-cycle memory, per manager port | >= 0.9 beats/cycle | 1.000 and 0.975 (seed 1), 0.997 and 0.957 (seed 3) | `make test` (`perf_miss_bw`) |
| Miss bandwidth, every victim dirty, per manager port | >= 0.9 beats/cycle | 0.993 and 0.999 (W beats 0.993 and 1.000) | `make test` (`perf_dirty_miss_bw`) |
| Two ports hitting beside two missing: per hitting port; per manager port | >= 0.85; >= 0.9 | 1.000 and 1.000; 0.899 and 0.875 (missed) | `make test` (`perf_mixed_bw`) |
| Prefetch: demand reads hitting after each stream's first 4 lines, 8 streams, 4 KiB boundary, hint 0 | >= 90% | 61.4% (missed; 287 of 2016 late, 491 misses) | `make test` (`perf_prefetch` seed 1) |
| The same with AxUSER hint 3 (streams cross the boundary) | >= 90% | 81.7% (missed at the reset reserve of 4; 96.1% with reserve 0) | `make test` (`perf_prefetch` seed 2, `+PF_HINT=3`) |
| Demand miss bandwidth with prefetching, reset reserve | >= 0.9 beats/cycle | 0.951 | `make test` (`pf_throttle`) |
| 64 same-address AtomicLoad-adds, first to last completion | <= 252 cycles (one per 4) | 191 (resident line), 192 (first one missing) | `make test` (`perf_atomic`) |
| Timing at 500 MHz, ASAP7, slow corner, before placement | no negative slack | unit by unit, see below | `make synth SYN_TOP=<unit>` |

Synthesis (`make synth SYN_TOP=<unit> SYN_CORES=2`, Gateway configuration, unit constraints
`syn/axl_unit.sdc` with 30% of the period budgeted on each side of a unit, worst setup slack in
ps against the 2,000 ps period): `axl_resp_xbar` +513.3, `axl_mem_mgr` +723.5, `axl_regs` +918.7
(APB clock +3,836.5; handshake crossings under maximum-delay constraints), `axl_prefetcher`
+134.0 (28,413 cells), `axl_mshr_file` +437.3 and
`axl_evict_buf` +183.5 (each on its own after its fix), `axl_req_xbar` -14.2 (second attempt),
`axl_port_fe` -228.6, `axl_bank` -193.6 (first attempt, before the MSHR file and eviction buffer
fixes; not run again). The whole Gateway was not synthesized to the end: its technology mapping
was still running after more than two hours on this shared machine and was stopped. Details in
the Integration chapter, section "Synthesis results".

`.ci/run` (`make lint elab test`: 174 runs, 139 top-level test-list lines, 33 unit testbench
runs and the two coverage checks) took 10 minutes 29 seconds to 11 minutes 59 seconds on 8
cores from a clean clone in three runs, each with 166 passed, 0 failed and 8 known failures. The
ten-minute aim is missed; no test was dropped for it.

Tests that require their stimulus to have happened (`make test`): `race`, `maint_race`,
`merge`, `hammer`, `stress` and the feature cover goals (`dv/tests/cover_goals.txt`, summed into
`build/coverage/summary.txt`) fail when the counted events fall below their minimums.

## Known issues

Failing tests, listed in `dv/tests/known_fail.txt` (they run and are reported as known
failures):
- `perf_prefetch`: 61.4% of the demand reads hit at the 4 KiB boundary with hint 0, 81.7% with
  hint 3, target 90%. The eight streams start and cross page ends together; each then needs
  about ten lines in flight at once, 80 against 64 MSHRs (48 above the reset reserve of 4).
  With the reserve at 0: 76.1% and 96.1%. Two attempts made (event queues, larger filter, one
  prefetch per bank a cycle; S0 holding prefetches while MSHRs are short: 55.9% and 80.5% at the
  reset reserve, 76.4% and 95.6% at reserve 0, so not kept).
- `perf_mixed_bw`: the missing ports reach 0.899 and 0.875 beats per cycle per manager port
  beside two hitting ports, target 0.9: each missing port's 32 read trackers bound it at the
  end-to-end miss latency. Two attempts made.
- `stress` seed 2 (`+STRESS_MAINT=1 +STRESS_SCRUB=1`, every preset): the test's own minimum of
  4 clean-over-writes races is not reached (0 to 2); its data checks pass.
- `stress` seed 3 (`+STRESS_SPLIT=1`, every preset): the test's scratchpad split changes do
  not complete in both directions within the test.
- Six cover goals of the stress family (listed there as `coverage/...`).

Timing: `axl_port_fe` -228.6 ps (reorder buffer bypass onto R, input to output of the unit),
`axl_req_xbar` -14.2 ps (queue read pointer through QoS compare, grant and head selection to
`bank_req_wline_o`), `axl_bank` -193.6 ps at its first attempt and not re-timed after its
fixes; the whole Gateway has not been synthesized to the end. Two attempts were made on the
front end and the crossbar.

Coverage, formal and mutant targets (`make coverage`, `make formal`, `make mutants`):
- `make formal`: eight k-induction proofs pass (Common cells chapter, section "Formal proofs").
- `make coverage` has not yet run to the end. A partial merge of the first 53 runs of a CI run
  (Controller and Midpoint tests, bank unit testbenches; test plan, section "Coverage
  collection") gives 95.3% of lines and 95.9% of branches in total, with `common` lines at 72.4%
  and `ecc` branches at 78.1%, under the 90% target; no exclusion is written.
- `make mutants`: the list of 30 drawn faults passes its checks; only m23 has been run
  (killed). The other 29 have not been run yet (test plan, section "Planted-fault checks").
- `pf_counters` on Controller (new test): PF_USEFUL_COUNT 0 and PF_ISSUED_COUNT 3 after two
  ascending streams, where Midpoint gives 105 of 129; listed as a known failure, not analysed.
- The CI half-hour aim is not yet measured (section "Build and test").

Weaknesses found by tests or by reasoning:
- A secondary write merges into the MSHR line buffer at once even while read targets of the
  entry wait; a read recorded before the write can then return the write's bytes in a half
  forwarded after the merge (allowed by AXI, as the two are not ordered; looser than ordering
  rule 1 read literally).
- An exclusive read that misses and whose refill fails (SLVERR or DECERR) still records its
  reservation at S2 (the error is known only at the FILL), so the exclusive write after it may
  succeed.
- `axl_prefetcher` synthesizes to 28,413 cells on Gateway (budget 25,000; slack +134 ps): the
  one-prefetch-per-bank issue costs about 4,000 of them (estimate from generic mapping).
- The top-level `maint_smoke` test drives the engine's command input by force instead of
  through the MAINT registers (`maint_cmds` uses the registers).
- Miss bandwidth is measured with random line addresses only. Address patterns that put most
  misses on one bank of a manager port get less (that bank's 16 MSHRs bound it).
- A failed assertion stops the simulator before the test prints its TEST FAILED line; the test
  runner counts the run as failed (no TEST PASSED line, non-zero exit).
- The testbench's X checks do nothing under Verilator's two-state simulation.
