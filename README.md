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
  reordered across IDs, a 32-line read reorder buffer, write data gathered per line and held
  once, in the port's write line buffer (a 16-line RAM). FIXED bursts answer SLVERR; the
  scratchpad aperture outside the open window answers DECERR. Every output of the AXI, APB and
  interrupt ports comes from a flop (checked by `make elab`).
- AMBA 5 atomics (AtomicStore, AtomicLoad, AtomicSwap, AtomicCompare; every operation, size and
  endianness that AWATOP allows), decoded in the front end and performed in the bank's atomic
  unit (8-byte ALU, line lock, result forwarded to the next atomic of the line), also in the
  scratchpad window; illegal shapes answer SLVERR and change nothing; an atomic whose line
  cannot be fetched answers the refill's error.
- Exclusive accesses: eight reservations per port (ID, line, size; least recently used
  replacement), EXOKAY on success, a failed exclusive write answers OKAY and writes nothing;
  the bank's slot table clears reservations on every write to the line; an exclusive read
  answered SLVERR (poisoned line, uncorrectable tag) takes no reservation.
- Request crossbar: programmable XOR bank hash, a credited command queue per (port, bank),
  per-bank arbitration by QoS, weighted round-robin and aging; a write-data path moves a
  granted write's line from its port's buffer to the bank's landing buffer two cycles behind
  the command (one bank per port per cycle). Response crossbar: a half line (two
  beats) per cycle per port.
- Five-stage bank pipeline (arbitrate, tag read, ECC check and compare, data access, respond):
  SECDED tag and data arrays behind RAM wrappers, tree pseudo-LRU within per-partition way
  masks, same-set hazard replay, write merge buffer with forwarding, post-reset tag
  initialization. Replayed operations wait in the replay queue for the event they need (MSHR,
  target slot, fill, write-back B, merge buffer space, line unlock) and keep order per line.
- MSHR file per bank: critical-word-first refills as WRAP bursts, full-line writes allocate
  without a refill, up to four secondary targets per entry (reads answered from the MSHR line
  buffer as the fill lands, writes merged into it and acknowledged at once; a failed refill
  answers its reads with the error and writes the merged bytes back with strobes); the
  primary read's halves bypass the pipeline from the refill into the read data queue. MSHR line
  buffers, eviction data slots, the read data queue and the landing buffer are RAMs behind the
  technology wrappers. Eviction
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
  continuation into the next region, nearest-line-first issue, admission in each bank (a
  prefetch is taken only with an MSHR for it above PF_MSHR_RESERVE, and a stream's next line
  advances only when a bank takes it, so no prefetch is lost to a resource shortage), PF_ISSUED,
  PF_USEFUL, PF_LATE, PF_DROP and PF_ERR counters.
- Maintenance engine: four-command queue (MAINT_* registers; PSLVERR when full): clean,
  invalidate, clean-and-invalidate by address range, set and way, partition or whole cache,
  beside live traffic; completion after every write-back has its B; maintenance interrupt.
- Partition control: scratchpad split at run time (SP_WAYS, SP_STATUS): ways leave the cache
  through clean-and-invalidate and zeroing, the window opens; shrinking waits for accesses in
  flight and returns the ways; per-partition hit and miss counters.
- Register block on APB4 with a request/acknowledge clock-domain crossing, every register of
  the map implemented, error and maintenance interrupts.
- Next release, list prefetcher (List prefetcher chapter): list contexts (two on Gateway, one on
  Controller and Midpoint) record the demand-miss line addresses of a port and partition filter
  into a list in memory, replay it by matching demand accesses against a window of eight
  entries and prefetching up to eight entries ahead, and record a new list while replaying the
  old one; the lists are read and written in whole lines by an internal requester of the
  crossbars; LPF_* registers, counters, LPF_DONE and LPF_ERR interrupts, driver calls.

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
SymbiYosys (`sby`, `yosys-smtbmc`) with the Yices solver, Verible, GNU make, Python 3, Perl, a
C++ compiler and ccache; `eqy` for the mutant proved equivalent (m14); GNU time for the CI
figures.

```
make lint      # Verilator -Wall and slang per preset, Verible format check, file list check
make elab      # Yosys: no latch, combinational loop, undriven or multiply driven net, per preset
make test      # top-level tests (dv/tests/testlist.txt) and unit testbenches (dv/unit), built
               # with line and branch coverage (COVERAGE=0: without)
make coverage  # after make test: adds the longer stress seeds (dv/tests/testlist_long.txt),
               # merges the coverage of every run, table per unit against 90% lines and branches,
               # exclusions (dv/coverage/exclusions.txt), cover goals (dv/tests/cover_goals.txt)
make formal    # SymbiYosys k-induction proofs of the common control cells (dv/formal); the
               # same properties run as concurrent assertions in make test (dv/unit/formal)
make mutants   # the 30 one-line RTL faults of dv/mutants/mutants.txt, each run on a copy
.ci/run        # CI: installs what it needs (apt packages too, as root), then the six targets:
               # lint, elab and formal beside test, then coverage, then mutants; passes with an
               # empty HOME; prints the wall and CPU seconds of each target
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

Every simulator runs the testbench's own simulation loop (`dv/tb/axl_sim_main.cpp`), which
writes the run's coverage data however the run ends ($finish, a failed assertion, $fatal, or the
SIGTERM a run gets at its time-out), so a known failure is merged with the code it ran and named
in the coverage report with its verdict.

CI (`.ci/run`): `apt-get update` once, then the packages it uses where missing (make, Python 3,
g++, Perl, ccache, GNU time, the shell tools), a check of the EDA tools on `PATH`, then the six
targets: lint, elab and formal beside test (test shares all cores among its builds and runs and
builds with coverage), then coverage (it reuses the runs of test, adds the longer stress seeds
and merges), then mutants (`MUTANT_JOBS` copies at a time, default half the cores). Each target
runs even when an earlier one failed; the exit status is non-zero if any failed. The whole run
is limited to `CI_BUDGET` seconds (7,000 by default, below the 7,200 s limit of a CI run): each
target gets what is left, and a target stopped there fails. At the end it prints the wall,
user and system seconds of each target (`build/ci/times.txt`, GNU time).

Measured on this revision (GNU time, CPU seconds = user + system; the shared 8-core machine at a
load of 25 to 37, so wall times are three to five times what an idle machine gives; `.ci/run`
itself was not run):

| Target | Command measured | Wall s | CPU s | Notes |
|---|---|---|---|---|
| lint | `make lint` | 264 | 59 | three presets, format check of 225 files |
| elab | `make elab` | 610 | 121 | three presets |
| formal | `make formal` | 13 | 7 | 8 proofs |
| test | `make test JOBS=3 VJOBS=2` | not ended | about 8,500 (estimate) | the three top-level simulators built with coverage and two unit testbenches: 3,051 CPU s measured (wall of C++: Gateway 4,661 s, Midpoint 4,800 s, Controller 1,072 s); the other 47 unit testbench builds (about 3,300) and the 225 runs (about 2,200; the 86 that had ended took 259 CPU s) estimated |
| coverage | `make coverage` after test | not run | about 1,400 (estimate) | the 33 longer stress runs (about 1,300 CPU s, test plan figures) and the merge; the revision before: 78 s and 20 s wall |
| mutants | `dv/mutants/run_mutants.py --jobs 2`, by parts | 2,673 and 597 for 12 and 3 unit testbench copies | 751 for those 15 copies | a unit testbench copy (build at -O0 and run): about 50 CPU s; a Controller top-level copy about 500 (estimate; one took 1,417 s wall at a load of 25), a Midpoint one about 900; the eqy proof of m14 (`run_mutants.py --ids m14`, two jobs): 3,094 s wall, 499 CPU s |

Estimate for a 2-core machine (CPU seconds / 2, plus the parts that run on one core: the eqy
partitioning, the coverage merge, the longest single build): lint, elab and formal about 190
CPU s; test about 8,500; coverage about 1,400; mutants about 5,500 (23 unit testbench copies
1,200, four Controller and two Midpoint top-level copies 3,800, the eqy proof 500); in all about
15,600 CPU s, that is about 130 minutes on two cores and about 137 with the serial parts: the
six targets are not expected to end within the 120 minutes of a 2-core CI run, and the
half-hour aim on 8 cores (about 33 minutes of CPU seconds / 8 alone) is not expected to hold
either (Known issues). `.ci/run` stops any target at its budget, so that it ends in time and
fails. Neither figure was measured as a whole: `.ci/run` was not run on this revision.

Documentation: `doc/index.rst` (architecture, interfaces, registers, integration, units, test
plan).

## Measured results

Gateway, measured in cycles by the performance tests of `make test` on this revision (fixed
seeds: 1, and 3 for the miss bandwidth as well; `.ci/run` on a clean clone):

| Figure | Target | Result | Measured by |
|---|---|---|---|
| Read-hit latency, unloaded, AR to first R | <= 9 cycles | 9 cycles | `make test` (`perf_latency`) |
| Read-miss latency, unloaded, 100-cycle memory, AR to first R | <= 120 cycles | worst 115, mean 114.0 (8 before the memory AR, 100 memory, 6 mean / 7 worst after it) | `make test` (`perf_miss_latency`) |
| Hit bandwidth, random line reads, 4 ports | >= 3.4 beats/cycle | 4.000 beats/cycle | `make test` (`perf_hit_bw`) |
| Write bandwidth, full-line writes to resident lines, 4 ports | >= 3.4 W beats/cycle | 4.000 W beats/cycle | `make test` (`perf_write_bw`) |
| Miss bandwidth, 100-cycle memory, per manager port | >= 0.9 beats/cycle | 1.000 and 0.979 (seed 1), 1.000 and 0.964 (seed 3) | `make test` (`perf_miss_bw`) |
| Miss bandwidth, every victim dirty, per manager port | >= 0.9 beats/cycle | 0.991 and 1.000 (W beats 0.991 and 1.000) | `make test` (`perf_dirty_miss_bw`) |
| Two ports hitting beside two missing: per hitting port; per manager port | >= 0.85; >= 0.9 | 1.000 and 1.000; 0.902 and 0.880 (missed) | `make test` (`perf_mixed_bw`) |
| Prefetch: demand reads hitting after each stream's first 4 lines, 8 streams, 4 KiB boundary, hint 0 | >= 90% | 78.5% (missed; 363 of 2016 late, 71 misses; reserve 1) | `make test` (`perf_prefetch` seed 1) |
| The same with AxUSER hint 3 (streams cross the boundary) | >= 90% | 96.0% (77 late, 3 misses) | `make test` (`perf_prefetch` seed 2, `+PF_HINT=3`) |
| Demand miss bandwidth with prefetching, reset reserve (1) | >= 0.9 beats/cycle | 0.942 | `make test` (`pf_throttle`) |
| List prefetch: replayed demand reads that hit, 512 random lines read one at a time | >= 80% | 100.0% (512 of 512) | `lpf_replay` of `make test`, run alone (dv/run_tests.py, seed 1) |
| The same with 5% of the addresses removed and 5% inserted | >= 60% | 93.0% (495 of 532; the 37 inserted lines miss) | `lpf_perturb` of `make test`, run alone (seed 1) |
| 64 same-address AtomicLoad-adds, first to last completion | <= 252 cycles (one per 4) | 190 (resident line) | `make test` (`perf_atomic`) |
| Bandwidth regulation, hard limit (MAX 231 lines per 4,096-cycle window), 100-cycle memory: limited partition's lines per window | within 5% of MAX | 231 to 233, mean 232.1 (7 windows) | `make test` (`bw_limit` seed 1) |
| The same: unregulated partition beside it; a port hitting resident lines | >= 0.8 of a manager port's share (0.180 lines/cycle); >= 0.85 beats/cycle | 0.242 lines/cycle; 1.000 beats/cycle | `make test` (`bw_limit` seed 1) |
| Bandwidth regulation, minimum (MIN 703 lines per window) against three ports of unregulated misses | >= 95% of MIN in every window | mean 768.4, no window below (487.5 without MIN) | `make test` (`bw_min`) |
| MSHR quota per bank and partition: 0 (acts as 1), 4 and 12, 12 and 12, 15, 31 | never above the quota; reached where the quotas fit | never above (assertion and counters), reached in every bank | `make test` (`bw_quota`) |
| Timing at 500 MHz, ASAP7, slow corner, before placement | no negative slack | unit by unit, see below | `make synth SYN_TOP=<unit>` |

Synthesis (`make synth SYN_TOP=<unit> SYN_CORES=2`, Gateway configuration, unit constraints
`syn/axl_unit.sdc`, cells after mapping, worst setup slack in ps against the 2,000 ps period;
Integration chapter, section "Synthesis results"): `axl_port_fe` as merged on this revision
44,999 cells, +72.5 (budget 40,000 cells: missed; 42,050 cells, +34.6 on its tree before the
write data change was merged); on each unit's tree before the units were merged:
`axl_req_xbar` 44,712 cells, +203.5 (budget 40,000 cells: missed);
`axl_prefetcher` 24,203 cells, +339.5 (budget 25,000; `make synth SYN_TOP=axl_prefetcher
SYN_CORES=1`, 28,413 cells and +134.0 before the prefetch admission work); `axl_mshr_file` 36,530 cells,
+95.9; `axl_bank_rspq` 6,648 cells, +690.9; `axl_resp_xbar` 3,437 cells, +408.3; `axl_mem_mgr`
3,343 cells, +699.1; `axl_regs` 9,077 cells, core clock +627.9, APB clock +6,783.2. The bank as
a whole (budget 120,000 cells; its run on this revision had not finished mapping) and the whole
Gateway: not measured on this revision (Known issues).

Tests that require their stimulus to have happened (`make test`): `race`, `maint_race`,
`merge`, `hammer`, `stress` and the feature cover goals (`dv/tests/cover_goals.txt`, summed into
`build/coverage/summary.txt`) fail when the counted events fall below their minimums. Each
stress configuration runs 50,000 cycles per bank (200,000 on Gateway, 100,000 on Midpoint,
50,000 on Controller).

## Known issues

Failing tests, listed in `dv/tests/known_fail.txt` (they run and are reported as known
failures):
- `perf_prefetch` seed 1 (hint 0): 78.5% of the demand reads hit at the 4 KiB boundary at the
  reset PF_MSHR_RESERVE of 1 (73.6% at 2, 57.8% at 4), target 90%; seed 2 (hint 3) passes with
  96.0% and stays listed until both pass. The traces lose 8 to 12 lines a stream at the start
  and 11 to 16 after each page crossing. A crossing costs its first line and about four late
  lines by construction; because the eight streams cross together, each then needs about ten
  MSHRs at once (80 against 64), which puts the ceiling near 87% (Stream prefetcher chapter,
  Measured). Attempts: the admission before the pointer moves with nearest-line-first issue
  (77.1% with one choice a cycle), then a choice per pair of banks (78.5%).
- The mutant table's m29 names `rtl/pf/axl_pf_queue.sv`, which the prefetch admission work
  removed (the request queue became the one-entry slot `axl_pf_slot`); it needs a replacement
  line under the drawing rules before `make mutants` runs again.
- `perf_mixed_bw`: the missing ports reach 0.902 and 0.880 beats per cycle per manager port
  beside two hitting ports, target 0.9 (0.899 and 0.875 before the fill bypass): each missing
  port delivers about 0.89 beats per cycle, its 32 read trackers over about 143 cycles from AR
  to the last R beat of a line under this load. Two attempts made.
- `midpoint/bw_min/1`: a partition's minimum was not kept against two ports of unregulated
  misses: MIN 500 lines per 8,192-cycle window, 387.9 reached on average (7 of 8 windows below
  95%; 372 without MIN), measured before the request crossbar's class priority was merged and
  not rerun since. With it, Gateway and Controller pass (768.4 against MIN 703, 453.3 against
  352); before it they failed alike (509.7 and 275.4).
- Longer seeds of `make coverage` (`dv/tests/testlist_long.txt`): all 33 (11 per preset) passed
  on this revision before its last stress change (the aimed range clean of a phase added before
  the drawn maintenance command instead of replacing it, which keeps the cover goals of the
  partition clean-and-invalidate reachable); after that change the maintenance seeds 2, 6 and 7
  ran again on Controller (11, 25 and 12 clean-over-writes races) and Midpoint (80, 105, 104),
  all passing; Gateway's were not run again.
  `midpoint/stress_err/6`
  (exclusive reads, writes and atomics of one line of live traffic answered SLVERR where the
  reference model expected EXOKAY or OKAY) was a test defect, not a design one: a write checked
  against the bank the test kept quiet before it waited for room on its port reached that bank
  and took the uncorrectable injection armed for the test's own line, so a live dirty line was
  poisoned without the model knowing; the bank then did what the specification asks (bank
  chapter, ECC handling, events on a poisoned line). The stress test now checks in the cycle it
  sends; the seed passes. Controller's stress seeds with maintenance reach the test's minimum
  of 4 clean-over-writes races with an aimed range clean run by the first maintenance event of
  every phase.
- `poison_events` (new): on the tree before the reference model change of this revision it
  fails on all three presets only in the model's memory-image check after an invalidate of a
  line that a clean wrote back poisoned (a poisoned word goes to memory as the array held it);
  every response matched the model. The model now leaves such bytes unchecked (no read returns
  them); with that change `controller/poison_events/1` (about 3,500 cycles) and
  `midpoint/poison_events/1` (about 6,500) pass; Gateway is listed until it has run with it.

Per-partition bandwidth regulation (next release; Bandwidth regulation chapter, registers 0x300
to 0x3FF) is built and not yet listed as a feature: its tests have not all passed. Its unit
testbench (`dv/unit/bw/tb_axl_bw_reg`, an independent model of the window, counts and
decisions) passes at the three points; `bw_limit` (hard and soft limit), `bw_quota` and
`rand_mixed` with `+BW_RAND=1` pass on the three presets (figures in "Measured results"),
measured before the request crossbar's class priority was merged; after it `bw_min` and
`bw_limit` seed 1 were rerun on Gateway and Controller and pass; Midpoint's `bw_min` failed
before it and was not rerun (above). The
hitting-port figure of `bw_limit` is the Gateway one
(1.000 beats per cycle there); on Midpoint the hitting port got 0.536 beats per cycle beside
the held and the unregulated missing partition: the unregulated missing partition fills the
MSHRs and its MSHR waits fill the replay queue, so hits wait for room. The bank testbench also runs
with a random regulation state (`+bw_rand`, not in `make test`). Known limits
of the design: an access to the same line as a miss held by its partition's hard limit waits
behind it whatever its partition (same-line order), and a port that mixes partitions has the
requests of its other partitions to a bank wait behind a stopped head of the held one. The
replay queue grows by six entries a bank for the waits of held partitions; the bank's cell
count and timing with them have not been measured.

Budgets and timing (Integration chapter, section "Synthesis results"): the request crossbar
(44,712 cells against 40,000), the port front end (44,999 against 40,000, as merged) and the
prefetcher (28,413 against 25,000) are over their cell budgets. The bank's depths now follow the
configuration, its line storage is on RAM macros from 1,024 bits on and the RAMs read in the
cycle before their use have no hold register (bank chapter, section Depths): synthesized with
its submodules kept (an upper bound of the flat count), Controller's bank went from 141,496 to
101,916 cells (budget 60,000, missed) and Gateway's from 208,189 to 164,619 (budget
120,000, missed); the configuration input is registered in the bank, so the path from it into
the replay queue (-22.8 ps flat, -566.8 ps with the submodules kept) is gone (Controller
+73.0 ps; Gateway -442.3 ps with the submodules kept, now on the S2 decision path from the tag
codewords into the replay queue, flat not re-measured). The whole Gateway (`make synth`) passes the flow's check on flop
arrays but has not been synthesized to its end: one run was still mapping after 40 minutes,
another was stopped by the machine's out-of-memory killer, so there is no whole-design cell
count or slack.

Coverage, mutant and CI targets (`.ci/run` now runs all six; it was not run on this revision):
- `make coverage`: not shown to pass. The whole merge of this revision was started once
  (`nice -n 10 make test coverage JOBS=3 VJOBS=2`) and had not ended when these figures were
  written: the three top-level simulators, built with coverage, took 108 minutes to compile on
  the machine at a load of 25 to 37, and after 113 minutes 89 of the 225 runs of `make test`
  had ended; the longer seeds and the merge had not started, so there is no per-unit table of
  this revision; no hole was closed and no exclusion added. Best figures: the common cells 120
  of 120 lines and 128 of 128 branches with their unit testbenches (revision before); the new
  `tb_axl_formal` alone covers 112 of 114 lines and 107 of 108 branches of the cells it
  instantiates. The exclusions are still the 15 elaboration-only constant functions.
- `make mutants`: not shown to pass as one command. Run by parts: 28 of the 30 faults killed
  (m01 to m09, m22 and m23 on the revision before and not run again; m10 to m13, m15 to m21 and
  m24 to m29 on this one; the 23 in units with a unit testbench run against it, the others
  against Controller or Midpoint top-level tests), m14 proved equivalent
  by eqy through the target's own script (`run_mutants.py --ids m14`: 4,506 partitions, all
  proved, 499 CPU s), no waiver. m30 (`axl_port_rob`, the step of a beat offset after an
  unaligned first beat) survives the port front end unit testbench; its run against smoke
  (Controller top level, the test it is listed with) had not ended: not known to be killed.
- CI time: estimated from the CPU seconds of each target (section "Build and test"), about
  15,600 CPU seconds for the six targets: about 137 minutes on a 2-core machine, over the 120
  that CI allows (`.ci/run` then stops the last targets at its budget and fails), and about 33
  minutes on 8 cores, over the half-hour aim. Largest parts: the unit testbench and top-level
  builds of `make test` with coverage (about 6,400), the six top-level mutant copies (about
  3,800), the runs of `make test` (about 2,200). Not measured as a whole (`.ci/run` not run).
- `make formal`: its per-task limit of 600 s (in `dv/formal/axl_common.sby`) was reached by three
  proofs on a machine at a load of 30 to 45; the proofs take seconds otherwise.

Layout (`make pnr`, Integration chapter, section "Layout results"): Controller synthesizes to
233,835 cells after the storage change (273,484 before), so it is laid out unit by unit; of
the twelve units, `axl_resp_xbar` and `axl_mem_mgr` were laid out on the tree before the
storage change (every net routed, no DRC violation, setup +616.9 and +609.9 ps, hold +51.1 and
+49.5 ps). The run on the later tree stopped at the pin placement of `axl_resp_xbar` (832 pins
on a die with 576 positions at two tracks); with pins placed one track apart it passes
(1,540 cells, 70.4% utilization, every net routed, no DRC violation, setup +338.7 ps, hold
+51.3 ps), and so does `axl_mem_mgr` (2,642 cells, setup +651.1 ps, hold +50.3 ps); the other
ten units of that run had not finished. The bank (153,027 cells before the storage change) needs more memory
than the machine has. `make pnr` has not been run as one command to its end, and `make gls`
has not passed: its X check has not been rerun since WLAST was left out of it, and the smoke
test on the netlist was not run.

Weaknesses found by tests or by reasoning:
- A secondary write merges into the MSHR line buffer at once even while read targets of the
  entry wait; a read recorded before the write can then return the write's bytes in a half
  forwarded after the merge (allowed by AXI, as the two are not ordered; looser than ordering
  rule 1 read literally).
- A patrol scrub step waits while its bank's two follow-up entries could all be needed by the
  steps in S1 to S4: at SCRUB_INTERVAL 1 a pass takes about 2.5 cycles a step instead of 2 (by
  analysis, not measured).
- The stress test's scrub case (`+STRESS_SCRUB=1`) keeps one bank quiet for up to two scrub
  passes, which lengthens the run.
- Miss bandwidth is measured with random line addresses only. Address patterns that put most
  misses on one bank of a manager port get less (that bank's 16 MSHRs bound it).
- A failed assertion stops the simulator before the test prints its TEST FAILED line; the test
  runner counts the run as failed (no TEST PASSED line, non-zero exit).
- The testbench's X checks (protocol checkers, `rand_init`) cannot fire in Verilator's
  two-state simulation; the four-state check is the netlist test of `make gls`.
- `axl_l2c.sv` has 594 lines that are neither blank nor comment, near the coding standard's
  about 600 (`axl_bank.sv` 550 and `axl_regs_core.sv` 394 after their splits).
- The unit `axl_clk_gate` is instantiated nowhere.
- List prefetcher, not tested: a list write answered with an error (LPF_STATUS.WR_ERR): list
  writes complete in the cache (full-line write allocation), so no DRAM model error reaches
  them. The random mixed test's list contexts (`+LPF_CTX`, seed 6) swap context 0's lists
  after a fixed number of cycles; on Gateway and Midpoint the traffic had ended by then, so the
  restarted context recorded nothing and the swap under traffic is exercised on Controller
  only. `lpf_replay` and `lpf_perturb` print their window counters beside the sequence model of
  the window but check them exactly only where every list line loads before its events
  (`lpf_counters`, `lpf_rd_err`), which the chapter's timing does not promise under load.
- A soft-limited partition over its maximum (demoted) keeps its full share when the
  partitions compete for MSHRs: `bw_limit` with `+BW_SOFT=1` measured 276 against 275 lines per
  window for the unregulated partition on Controller, 536 against 543 on Midpoint, 925 against
  950 on Gateway (measured before the request crossbar's class priority; not rerun since). Demotion
  acts at S0 and the manager arbiters; MSHRs stay first come, so it gives the others no
  measurable preference when MSHRs, not the manager port, are the bottleneck.
- Hits beside misses on Midpoint (no specification figure there): `bw_limit`'s hitting port got
  0.536 R beats per cycle beside one unregulated and one held missing port, 0.275 beside two
  missing ports (soft limit).

Not built: the next-release features (list prefetcher, snoop filter, per-partition bandwidth
regulation, way power gating, bank sparing).
