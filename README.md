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
  per-bank arbitration by aging, QoS and weighted round-robin (a head past AGING_LIMIT wins
  first, of several the oldest, ties by lowest port); a write-data path moves a granted write's
  line from its port's buffer to the bank's landing buffer two cycles behind the command (one
  bank per port per cycle). Response crossbar: a half line (two beats) per cycle per port.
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
  beside live traffic (a bank's last free eviction entry goes to demand misses and
  maintenance in turns); completion after every write-back has its B; maintenance interrupt.
- Partition control: scratchpad split at run time (SP_WAYS, SP_STATUS): ways leave the cache
  through clean-and-invalidate and zeroing, the window opens; shrinking waits for accesses in
  flight and returns the ways; per-partition hit and miss counters.
- Register block on APB4 with a request/acknowledge clock-domain crossing that a reset of
  either domain alone returns to idle, also during a transfer (a transfer whose request a core
  reset cut answers PSLVERR with read data 0; one started during a core reset waits for its
  release), every register of the map implemented, error and maintenance interrupts.
- Next release, list prefetcher (List prefetcher chapter): list contexts (two on Gateway, one on
  Controller and Midpoint) record the demand-miss line addresses of a port and partition filter
  into a list in memory, replay it by matching demand accesses against a window of eight
  entries and prefetching up to eight entries ahead, and record a new list while replaying the
  old one; the lists are read and written in whole lines by an internal requester of the
  crossbars; LPF_* registers, counters, LPF_DONE and LPF_ERR interrupts, driver calls.
- Next release, per-partition bandwidth regulation (Bandwidth regulation chapter, registers
  0x300 to 0x3FF): a regulation window, per partition a maximum and a minimum of memory lines a
  window (refills and the write-backs a partition's misses cause, charged to it; prefetches to
  the partition that trained them), a hard limit (no new MSHR: misses wait in the replay queue
  for the window start) or a soft one (loss of priority: demoted requests rank below the others
  in the request crossbar, the replay queue and the manager ports but stay under their aging),
  priority under the minimum, an MSHR quota per bank; throttled-cycle and charged-line counters;
  off after reset.
- Next release, way power gating with retention (Way power gating chapter, registers 0x400 to
  0x4FF): per way ON, RET or OFF, requested through WAY_PWR and reached by hardware sequences
  over a four-phase request/acknowledge pair per way and state (`pwr_ret_req_o`/`pwr_ret_ack_i`,
  `pwr_off_req_o`/`pwr_off_ack_i`); to RET the way leaves allocation and its accesses drain
  before the request; a demand hit on a RET way waits in the replay queue and wakes the way; to
  OFF the way is cleaned and invalidated by a by-way walk first and its tags are invalidated
  again after power-up; scratchpad ways stay ON (PSLVERR); an idle timer per way; PWR_DONE
  interrupt; counters of cycles per way and state, wake-ups and gated cycles; data RAM wrappers
  with retention and power-down inputs per way. Idle clock gating: each bank's pipeline runs
  behind a clock gate that closes while the bank is quiet and opens in the cycle a request
  arrives (PWR_CTRL.CG_DIS turns it off); the read-hit latency stays 9 cycles either way.
- Next release, fuse-selected bank sparing (Bank sparing chapter, registers 0x500 to 0x50C):
  Gateway and Midpoint carry one spare bank (five and three physical banks); the fuse ports
  (`fuse_valid_i`, `fuse_bank_dis_i`) are sampled once after each core reset; logical bank n
  runs on the n-th good physical bank through static selects on every per-bank link; idle banks
  are held in reset with their clocks gated; with more defective banks than spares the cache
  runs on the largest power of two of good banks (Gateway 512 or 256 KiB, Midpoint 64 KiB, the
  tags keeping the dropped bank bits); status registers give the map, the spare in use and the
  capacity; the error log names the physical bank.

## Configurations

One RTL source; the top-level parameter `Preset` selects a shipped point.

| Preset | Size | Banks x ways (sets) | Spare banks | Ports | Mgr ports | MSHR, WB | Streams, budget | Part. | List contexts |
|---|---|---|---|---|---|---|---|---|---|
| `gateway` | 1 MiB | 4 x 16 (256) | 1 | 4, 128 b | 2, 128 b | 16, 8 | 16, 64 | 8 | 2 |
| `controller` | 16 KiB | 1 x 4 (64) | 0 | 2, 64 b | 1, 64 b | 4, 2 | 2, 8 | 2 | 1 |
| `midpoint` | 128 KiB | 2 x 8 (128) | 1 | 3, 128 b | 1, 128 b | 8, 4 | 4, 16 | 4 | 1 |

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
               # (dv/mutants/draw.sh check: where each fault's old text stands now)
.ci/run        # CI: installs what it needs (apt packages too, as root), then lint, elab and
               # formal beside test, then coverage beside mutants; passes with an empty HOME;
               # prints the wall and CPU seconds of each target
make format    # rewrite the sources in the checked Verible format
make synth     # not in CI: OpenROAD flow synthesis on ASAP7 and OpenSTA, setup at the slow
               # corner, hold at the slow and fast corners before hold repair
               # (SYN_TOP=<unit> for one unit; SYN_PRESET, SYN_CORES)
make pnr       # not in CI: OpenROAD flow layout of Controller on ASAP7 (whole up to 40,000
               # cells, else unit by unit), sign-off figures with setup and hold at the slow
               # and fast corners, then make gls (PNR_CORES)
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
g++, Perl, ccache, GNU time, the shell tools), a check of the EDA tools on `PATH`, then lint,
elab and formal beside test (test shares all cores among its builds and runs and builds with
coverage), then coverage (it reuses the runs of test and adds the longer stress seeds) beside
mutants, each on half of the cores; the exit status is non-zero if any failed. Each target is
limited to what is left of `CI_BUDGET` seconds (7,000 by default), and a target stopped there
fails. At the end it prints the wall, user and system seconds of each target
(`build/ci/times.txt`, GNU time). The mutant target fails when a fault expected to be killed
survives, when a proof or a waiver does not hold, or when a fault's old text is not on its
recorded line (test plan, section "Planted-fault checks").

CPU seconds: every call of `dv/run_tests.py` (make test, make coverage, each mutant copy) writes
`build/logs/cpu.txt`, the CPU seconds (user and system of each process and its descendants, from
`os.wait4`) of every Verilator front end, C++ build and run, sorted by cost with totals by kind,
and prints the totals and the costliest steps; `make mutants` prints each fault's CPU seconds
and their sum. Build settings: the top-level simulators keep Verilator's C++ optimization
(`-Os`: their runs are long); the unit testbench simulators are compiled unoptimized (`-O0`) in
one file group; the Verilator run-time and coverage libraries are compiled once per call and
copied into every simulator; every C++ compile goes through ccache in depend mode (a cache in
the build folder), which serves the run-time library and simulators whose generated C++ is the
same, but not a mutant's model, whose root header changes with the fault (test plan).

Measured on this revision: `.ci/run` on a clean clone of this revision with an empty HOME, on
the shared 8-core machine (load about 4 to 8): every target passed in 3,325 s, 22,244 CPU
seconds in all (user and system, GNU time). `make lint` 180 s, `make elab` 281 s and
`make formal` (8 proofs, 5 s) beside `make test` (2,000 s: of the 395 runs of the test list and
the unit testbenches, 384 passed and the 11 listed known failures ran and failed as listed; none
failed otherwise); then `make coverage` (856 s; the longer seeds added, 419 runs passed and 428
merged, 3,429 of 3,470 lines, 98.8%, and 1,698 of 1,714 branches, 99.1%, every unit at or above
94.8% of lines and 92.9% of branches, the cover goals met) beside `make mutants` (1,324 s: 28 of
the 30 faults killed by their listed tests, m14 proved equivalent by `eqy`, m30 waived as the
table gives). On a 2-core machine the 22,244 CPU seconds would take about 185 minutes if both
cores stay busy, above the 120 allowed; earlier revisions measured 16,593 and 13,443 on the
same machine; a run on two cores has not been made.

Documentation: `doc/index.rst` (architecture, interfaces, registers, integration, units, test
plan).

## Measured results

Gateway, measured in cycles by the performance tests of `make test` on this revision (fixed
seeds: 1, and 3 for the miss bandwidth as well, 1 to 8 for the prefetch figure; `.ci/run` on a
clean clone; the prefetch figures with `dv/run_tests.py` on the test-list lines named):

| Figure | Target | Result | Measured by |
|---|---|---|---|
| Read-hit latency, unloaded, AR to first R | <= 9 cycles | 9 cycles | `make test` (`perf_latency`) |
| Read-miss latency, unloaded, 100-cycle memory, AR to first R | <= 120 cycles | worst 115, mean 114.0 (8 before the memory AR, 100 memory, 6 mean / 7 worst after it) | `make test` (`perf_miss_latency`) |
| Hit bandwidth, random line reads, 4 ports | >= 3.4 beats/cycle | 4.000 beats/cycle | `make test` (`perf_hit_bw`) |
| Write bandwidth, full-line writes to resident lines, 4 ports | >= 3.4 W beats/cycle | 4.000 W beats/cycle | `make test` (`perf_write_bw`) |
| Miss bandwidth, 100-cycle memory, per manager port | >= 0.9 beats/cycle | 1.000 and 0.974 (seed 1), 1.000 and 0.966 (seed 3) | `make test` (`perf_miss_bw`) |
| Miss bandwidth, every victim dirty, per manager port | >= 0.9 beats/cycle | 0.995 and 1.000 (W beats 0.991 and 1.000) | `make test` (`perf_dirty_miss_bw`) |
| Demand misses beside a whole-cache clean of a dirty cache, worst AR to first R (memory write channel at 100%; 20%) | the test plan's schedule bound, which does not grow with the clean: 266; 468 | 186; 331 (Controller 268 and 390 against 460 and 580, Midpoint 206 and 422 against 314 and 468) | `make test` (`maint_miss` seeds 1 and 2) |
| Two ports hitting beside two missing: per hitting port; per manager port | >= 0.85; >= 0.9 | 1.000 and 1.000; 0.900 and 0.881 (missed) | `make test` (`perf_mixed_bw`) |
| Prefetch: demand reads hitting after each stream's first 4 lines, 8 streams, 4 KiB boundary, hint 0 | >= 90% | missed: 78.5% with each stream at the start of its region (363 of 2016 late, 71 misses; reserve 1); 76.7%, 66.5% and 67.5% with the streams at random pages | `make test` (`perf_prefetch` seed 1; seeds 3, 4 and 5 with `+PF_PLACE=1`) |
| The same with AxUSER hint 3 (streams cross the boundary) | >= 90% | missed at one placement of four: 96.0% at the start of each region (77 late, 3 misses); 96.1%, 76.7% and 95.8% at random pages | `make test` (`perf_prefetch` seed 2; seeds 6, 7 and 8 with `+PF_PLACE=1`; all `+PF_HINT=3`) |
| Demand miss bandwidth with prefetching, reset reserve (1) | >= 0.9 beats/cycle | 0.942 | `make test` (`pf_throttle`) |
| List prefetch: replayed demand reads that hit, 512 random lines read one at a time | >= 80% | 100.0% (512 of 512) | `make test` (`lpf_replay` seed 1) |
| The same with 5% of the addresses removed and 5% inserted | >= 60% | 93.0% (495 of 532; the 37 inserted lines miss) | `make test` (`lpf_perturb` seed 1) |
| 64 same-address AtomicLoad-adds, first to last completion | <= 252 cycles (one per 4) | 192 (missing line first) | `make test` (`perf_atomic`) |
| Bandwidth regulation, hard limit (MAX 231 lines per 4,096-cycle window), 100-cycle memory: limited partition's lines per window | within 5% of MAX | mean 232.0, no window outside 5% (7 windows) | `make test` (`bw_limit` seed 1) |
| The same: unregulated partition beside it; a port hitting resident lines | >= 0.8 of a manager port's share (0.180 lines/cycle); >= 0.85 beats/cycle | 0.242 lines/cycle; 1.000 beats/cycle | `make test` (`bw_limit` seed 1) |
| Bandwidth regulation, soft limit (the same MAX): the limited partition only loses priority | more than 5% above MAX | Gateway 924.6 lines per window (MAX 231; the other partition 0.232 lines/cycle, the hitting port 1.000 beats/cycle); Controller 197.1 (MAX 118), Midpoint 337.6 (MAX 235) | `make test` (`bw_limit` seed 2, `+BW_SOFT=1`) |
| Bandwidth regulation, minimum (MIN 703 lines per window) against three ports of unregulated misses | >= 95% of MIN in every window | mean 766.4, no window below (496.0 without MIN) | `make test` (`bw_min`) |
| MSHR quota per bank and partition: 0 (acts as 1), 4 and 12, 12 and 12, 15, 31 | never above the quota; reached where the quotas fit | never above (assertion and counters), reached in every bank | `make test` (`bw_quota`) |
| Bandwidth regulation, one port mixing partitions in one bank: hits of an unregulated partition beside a hard-limited partition's misses (MAX 8 lines a window) | >= 0.8 of the same hits alone | Gateway 0.077, Controller 0.024, Midpoint 0.039 with six misses open (known failure); Gateway 0.992, Controller and Midpoint 0.996 with three (1.000 R beats per cycle alone) | `make test` (`bw_mixed` seeds 1 and 2) |
| Timing at 500 MHz, ASAP7, slow corner, before placement | no negative slack | unit by unit, see below | `make synth SYN_TOP=<unit>` |

Synthesis (`make synth SYN_TOP=<unit> SYN_PRESET=gateway SYN_CORES=2`, Gateway configuration,
unit constraints `syn/axl_unit.sdc`, cells after mapping, worst setup slack in ps against the
2,000 ps period; Integration chapter, section "Synthesis results"): `axl_port_fe` 30,936 cells,
+85.4, within its budget of 40,000 cells (on its tree before the units were merged);
`axl_req_xbar` on this revision (write heads that age) 38,916 cells timed (40,186 in the Yosys
statistics, over the 40,000 budget), -15.0 ps on 159 endpoints (`bank_bw_stop_i` to
`bank_req_o`, input to output; -36.2 ps, 38,114 cells on this revision's starting tree);
`axl_prefetcher` 24,622 cells after mapping (25,060 in the timed netlist), +274.5 (budget
25,000; this revision's starting tree); `axl_mshr_file`
36,530 cells, +95.9; `axl_bank_rspq` 6,648 cells, +690.9; `axl_resp_xbar` 3,437 cells, +408.3;
`axl_mem_mgr` 3,343 cells, +699.1; `axl_regs` 9,077 cells, core clock +627.9, APB clock
+6,783.2 (earlier trees). The bank (`make synth SYN_TOP=axl_bank`, its submodules kept, an upper
bound of the flat count; budget 120,000 cells, Controller's 60,000): Controller 116,671 cells,
-93.0 ps on the revision before (119,337 cells, -505.8 ps on the one before that; this
revision's eviction entry order in S2 not synthesized); Gateway 164,619
cells, -442.3 ps on an earlier tree. The whole Gateway (`make synth`, hierarchical) on this
revision's starting tree, with the way power gating and bank sparing: 1,275,912 cells, -833.8 ps
(Known issues; 1,142,366 cells, -678.0 ps on the revision before, without them).

Tests that require their stimulus to have happened (`make test`): `race`, `maint_race`,
`merge`, `hammer`, `stress` and the feature cover goals (`dv/tests/cover_goals.txt`, summed into
`build/coverage/summary.txt`) fail when the counted events fall below their minimums. Each
stress configuration runs 50,000 cycles per bank (200,000 on Gateway, 100,000 on Midpoint,
50,000 on Controller).

## Release

There is no release 1.0 yet. What it still misses (details below, under Known issues):
- two performance figures: the prefetch figure over stream placements (hint 0 66.5% to 78.5%,
  hint 3 76.7% at one placement of four and 95.8% to 96.1% at the others, against 90%) and the
  miss bandwidth beside hitting ports (0.900 and 0.881 against 0.9);
- the request crossbar's budget and timing (40,186 cells against 40,000, -15.0 ps);
- the bank's cell budgets and timing: Controller 116,671 cells against 60,000 and -93.0 ps on
  the revision before (this revision's S2 change not synthesized), Gateway 164,619 against
  120,000 and -442.3 ps on an earlier tree; the whole Gateway's -833.8 ps (synthesized on an
  earlier tree, before the path changes since);
- passing layouts of every Controller part under the constraints that check hold at the
  ports: eight of the twelve units of `PNR_UNITS` pass; the register block (stopped for memory,
  and timed with the test mode bypass open before the unit constraints held it low), the
  request crossbar and the port front end (not ended; the front end 66.1 ps short of setup) and
  the bank's four parts (the arrays failed in the clock tree step, the other three not started)
  do not yet, and the list prefetcher, bandwidth regulation, way power control and bank map are
  not yet layout units;
- a CI run measured on a two-core machine (the six targets, mutants included, took 22,244 CPU
  seconds on the shared 8-core machine: about 185 minutes on two if both stay busy, above the
  120 allowed; 16,593 and 13,443 on earlier revisions);
- timing of the way power gating (its idle clock gate's enable, -723.3 ps in the whole
  Gateway), and the isolation of a port that mixes partitions under a hard bandwidth limit
  (`bw_mixed` seed 1).
The next-release snoop filter is specified (Snoop filter chapter) and not built: it is not part
of release 1.0, whose features are the first release's.
The known failures hold no unanalysed correctness failure.

## Known issues

Failing tests, listed in `dv/tests/known_fail.txt` (they run and are reported as known
failures):
- `perf_prefetch` (Gateway, eight ascending streams, reset PF_MSHR_RESERVE of 1, target 90%),
  the figure is missed with hint 0 at every placement measured and with hint 3 at one of four:
  seed 1 (hint 0, each stream at the start of its own region) 78.5%; seeds 3, 4 and 5 (hint 0,
  each stream at a random page of the first MiB of its region, `+PF_PLACE=1`) 76.7%, 66.5% and
  67.5%; seed 7 (hint 3, random pages) 76.7%, where seeds 2, 6 and 8 (hint 3) pass with 96.0%,
  96.1% and 95.8%. Hint 0: a page crossing costs 11 to 16 lines a stream at the own layout and 8
  to 30 at random pages (first half page after it), against the first line and the about four
  lines whose refill cannot land before their demand that the Architecture chapter allows; the
  eight streams cross together and need more MSHRs at once than the banks have above the
  reserve. Both hints: the late lines of a stream's start (and crossings) each raise its depth;
  the pool is soon empty, and every further raise takes a line from the least recently hit
  stream, which stays least recently hit until its own next demand, so the raises of one
  demand period all drain that one stream. Its next lines then miss and come late (a run of up to
  two misses and 6 to 18 late lines in the traces), and its own raises drain the next stream: at
  the failing hint 3 placement such a run passes from stream to stream in index order every
  about 190 cycles to the end of the test, with no boundary crossed; at the passing placements
  the start settles without it (only the start's 8 to 14 lines are lost). Changing which late
  hits raise a depth, or which stream gives the line, changes the stream table that the
  requirements' adaptive-depth rule and the unit testbench's model fix (Stream prefetcher
  chapter, Measured); no attempt was made on this tree.
- `perf_mixed_bw`: the missing ports reach 0.900 and 0.881 beats per cycle per manager port beside
  two
  hitting ports, target 0.9: each missing port delivers about 0.89 beats per cycle, its 32 read
  trackers over about 143 cycles from AR to the last R beat of a line under this load
  (architecture decision: listed with that analysis). Two attempts made.
- `gateway/perf_hit_bw/12` and `gateway/perf_miss_bw/12`: degraded Gateway (fuses disable
  physical banks 1 and 3, two banks in use, 512 KiB) reaches 3.381 hit beats per cycle and
  0.549 miss beats per cycle on each manager port, against the requirement's 3.4 and 0.9, which
  are stated for four banks: two banks' response links carry the four ports' hits, and a
  manager port has one bank's 16 MSHRs. With one spare in use the figures are those of the full
  configuration (Test plan, Bank sparing).

Bandwidth regulation:
- A port that mixes partitions still has its other partitions' requests to a bank wait behind
  a partition held by its hard limit, against the rule that a held partition never blocks the
  others (`bw_mixed` fails: the other partition's hits at 0.024 of their rate alone on
  Controller, 0.039 on Midpoint and 0.077 on Gateway, bound 0.8). The request crossbar's queues
  now pass
  requests of stopped partitions (oldest request not stopped whose line no older one has;
  Crossbars chapter, Passing; unit testbench passing), but the queue has four entries and the
  bank stops the held partition only once two of its misses are parked: held misses that arrive
  one at a time park two, then fill the port's queue to that bank with four, and the port (its
  line requests issue in order) stops for the window; with three held misses open the hits keep
  0.996 of their rate on Controller and Midpoint and 0.992 on Gateway (`bw_mixed` seed 2,
  `+BW_MISS_OPEN=3`). A fix needs the bank to park more held
  misses before it stops the partition (the stop rule and hold room, bank pipeline), or the
  port front end to keep a queue entry per bank for other partitions; deeper queues only move
  the limit.
- An access to the same line as a miss held by its partition's limit waits behind it whatever
  its partition (same-line order; kept).
- A boosted partition (under its minimum) keeps strict priority over demoted and normal
  requests, up to its MIN lines a window: a MIN that cannot be reached starves the others for
  the whole window (Bandwidth regulation chapter, Priority).
- Hits beside misses on Midpoint (no specification figure there): `bw_limit`'s hitting port
  gets 0.448 R beats per cycle (0.379 with the soft limit): the unregulated port's misses beyond
  Midpoint's 16 MSHRs fill the replay queue, each bank takes a new request only when an entry
  frees, and the crossbar's round-robin grants the hitting port about as often as the missing
  one (with QOS_WEIGHT 8 for the hitting port it reaches 0.974).
- The replay queue's six extra entries for held partitions (`AXL_BW_HOLD_ROOM`) are the largest
  fixed cost of Controller's bank (its replay queue 9.4k to 24.8k cells); they do not scale with
  the configuration.

Way power gating:
- Synthesized only in the whole Gateway of an earlier tree: the power controller
  `axl_pwr_ctrl` 7,290 cells, each bank's `axl_bank_pwr` 1,159; the bank's S1 and S2 records
  into the idle clock gate's enable and quiet counter fail by up to 723.3 ps (Budgets and
  timing); no unit synthesis of its own.
- With the shipped RAM macros one macro holds eight ways on Gateway and all four on Controller,
  so a macro's retention or power-down pin is set only when all its ways are in that state; in
  the ASAP7 mapping's simulation an OFF way's contents are not randomized.
- A maintenance clean waiting on a gated way retries every cycle; the wake event is shared by
  all ways, so parked accesses of other ways take one extra pass each; a drain to RET waits for
  the way's merge buffer entries to drain in idle S3 cycles (not measured under saturating
  partial writes).
- Not tested: protection of the ways a running split moves; idle timers while a split runs; a
  software WAY_PWR write in the cycle of a hardware change; an aimed clean of a RET way; reset
  under traffic with ways in RET or OFF; the cycle-for-cycle equality of gating on and off
  (checked through latencies and a burst's duration).

Bank sparing:
- Synthesized only in the whole Gateway of an earlier tree (its five physical
  banks; the fuse sample and map 323 cells, the per-bank selects of the links 21,866 cells in
  four bank maps); Gateway's stored tag codeword is 41 bits, so it no longer
  matches the 2048x39 macro width (the tag RAM's mapping changes).
- In degraded operation a line can go to the other manager port than at full capacity, so both
  manager ports must reach the same memory (Integration chapter, Fuse interface); the request
  crossbar's write-data owner rotation still cycles through banks not in use (throughput only).
- Tests that loop over the configured banks (`atomic_poison`, `valid_any`, `valid_tag_ue`,
  `excl_poison`, `poison_events`, the regulation tests' ID-to-bank mapping) run with one spare
  in use but do not follow degraded operation; they are not run degraded.

Budgets and timing (Integration chapter, section "Synthesis results"):
- The port front end (30,936 cells, +85.4 ps) is within its budget of 40,000 cells; the
  prefetcher has 24,622 cells after mapping against 25,000, its timed netlist 25,060 (+274.5 ps,
  this revision's starting tree). The request crossbar
  is not: 40,186 cells in the Yosys statistics (38,916 timed) and -15.0 ps, from the bank's
  regulation stop input through the pairwise arbitration to the request output (815 ps of
  logic against the 800 ps the boundary budgets leave); not fixed.
- The bank on the revision before (`make synth SYN_TOP=axl_bank`, submodules kept):
  Controller 119,337 cells and -505.8 ps, most of the growth over the revision before in the
  replay queue's hold entries; Gateway not synthesized on this tree (164,619 cells, -442.3 ps on
  the tree before). Neither budget is met. After the replay queue's in-flight atomic hold was
  registered: Controller 116,671 cells, -93.0 ps, 3 violating endpoints (the bank's grant outputs
  `scrub_ready_o`, `mnt_ready_o`, `pf_req_ready_o`, from a replay entry's age stamp through the
  range guard and the S0 grant, against the 30% output budget); the replay queue 21,618 cells
  (25,668 before) with its six hold-room entries for partition waits unchanged in depth (not
  parked in a RAM); Gateway's bank not synthesized again.
- The whole Gateway (`make synth`, hierarchical, `SYNTH_HIERARCHICAL=1`) on the revision
  before: 1,142,366 cells, -678.0 ps, 19,281 violating endpoints (from the bank's S2
  operation register into the scrubber's pass counter and the response queue, and from the list
  prefetcher's register fields into its packer). The three families were changed in the RTL
  (the replay queue's hold registered, the scrubber's step completion registered, the list
  window's end registered and the packer's capacity from its registers). The whole Gateway of
  the tree before those changes (with the way power gating and bank
  sparing): 1,275,912 cells (each bank about 189,000, its replay queue 33,926), -833.8 ps,
  23,409 violating endpoints; worst paths from the bank's S2 record into the scrubber's pass
  counter (-833.8 ps, changed since) and, new, from the bank's S1 and S2 records into the idle
  clock gate's enable and quiet counter of `axl_bank_pwr` (-723.3 ps: the gate opens in the
  cycle a request arrives, decided from the pipeline's occupancy); not fixed. The trees since
  have not been synthesized whole: this revision's run (`make synth SYN_PRESET=gateway` without
  `SYNTH_HIERARCHICAL=1`, so flat) was still in the flat technology mapping after 3 hours and
  was stopped, with no figures.

Layout (`make pnr`, Integration chapter, section "Layout results"): Controller is laid out unit
by unit (its whole netlist, made by `make gls`'s synthesis, has 208,563 cells, above the 40,000
for a whole layout), each unit with `make pnr-one PNR_ONE=<unit> PNR_PRESET=controller`, figures
from `syn/pnr_report.py` as `make pnr-report` calls it. The constraints check hold at every port
(minimum input and output delays of 0, a driving cell and a load; a path between two units is
hold-checked at the receiving unit's input) and the sign-off reads setup and hold at both
corners. Eight of the twelve units of `PNR_UNITS` have passed under them (every net routed, no
router DRC violation, no setup or hold violating endpoint at the slow or fast corner, no
electrical violation): on this revision's starting tree, which this revision's RTL changes do
not touch in them, `axl_prefetcher` (5,005 cells, setup +590.4 ps, hold +44.5 ps slow and +17.9
ps fast), `axl_resp_xbar` (2,171 cells, +246.1, +9.1, +0.9) and `axl_part_ctrl_track` (6,612
cells, +307.4, +43.3, +9.7); on the revision before, `axl_part_ctrl` (542 cells, +943.7, +7.3,
+1.1), `axl_scrubber` (508 cells, +849.0, +10.0, +2.0), `axl_err_log` (2,262 cells, +602.9,
+15.3, +5.1), `axl_maint_engine` (5,669 cells, +306.2, +26.4, +9.1) and `axl_mem_mgr` (3,222
cells, +451.2, +19.4, +6.7; before this revision's arbiter port for masked waits, which its
paths tie to the requests). Three placement and routing settings of `syn/config.mk` came from
these runs: the clock pin placed first with no pin on the two tracks beside it (the clock net's
routing rule asks twice the minimum spacing; the response crossbar kept 2 M5 spacing violations
without it), the request crossbar's global routing reserve at 12% of the tracks (10 tracks of
overflow at 25%) and the bank arrays' RAM macros kept 5 um inside the core (11 buffers between
two macros on an edge could not be placed). Not passing or not ended:
- `axl_regs`: stopped by the machine's out-of-memory handler in detailed routing (6.7 GB); its
  timing after global routing failed (-908.2 ps setup, -173.7 ps hold) on paths from
  `presetn_i` through the reset synchronizers' test mode bypass into core-side registers,
  because the unit constraints did not hold `test_en_i` low as the top-level ones do; they do
  now (functional mode), and the unit has not been laid out again;
- `axl_req_xbar` (this revision's aging change not in it) and `axl_port_fe` were in detailed
  routing when this revision was closed; the front end's repair left -66.1 ps of setup (an input
  into the reorder buffer's start flags), which routing does not repair;
- the bank's parts: `axl_bank_arrays` stopped in the clock tree step (8 hold buffers could not
  be legalized, -4.5 ps left); `axl_bank_miss`, `axl_bank_back` and `axl_bank_front` (21,000 to
  44,000 cells, about 10 GB each in detailed routing) were not started;
- the list prefetcher, the bandwidth regulation unit, the way power controller and the bank map
  are not yet layout units. `make pnr` has not run as one command to its end.
`make gls` (Controller, this revision's starting tree; the bank, arbiter and crossbar changes
of this revision not in it): passes. Its synthesis (208,563 cells, 43 minutes), the four-state
reset X check in Icarus (15 control output groups, the way power requests among them, known
from 4 cycles after the reset assertion to 2,000 core cycles after the release) and `smoke` on
the netlist (Verilator; 229 reads and 65 writes on each port checked by the scoreboard, 0
errors).

Coverage and mutants:
- `make coverage` (in CI, after `make test`): passes. It merges the coverage of every run of
  `make test` and of the longer stress seeds (`dv/tests/testlist_long.txt`): 3,429 of 3,470 lines
  (98.8%) and 1,698 of 1,714 branches (99.1%) over 428 runs, every unit at or above 94.8% of lines
  and 92.9% of branches against the 90% target, 211 of 211 cover goals met. The
  exclusions are the 15 elaboration-only constant functions (`dv/coverage/exclusions.txt`); the
  lines and branches not hit are listed in `build/coverage/report.txt` and were not analysed on
  this revision (table per unit in the test plan, section Code coverage).
- `make mutants` (in `.ci/run`, beside `make coverage`): passes in CI on this revision: 28 of the
  30 faults killed by their listed tests, m14 proved equivalent by eqy, m30 waived (equivalent
  for every legal transfer size; reason in the table); 1,324 s wall and 3,543 CPU seconds in
  the faults' builds, runs and proofs beside `make coverage` (section "Build and test"). m29 was
  redrawn by the table's rules on an earlier revision (its file left the design). The whole CI
  run is 22,244 CPU seconds, above the 11,500 aimed at to leave room for the next features'
  tests.

Weaknesses found by tests or by reasoning:
- A secondary write merges into the MSHR line buffer at once even while read targets of the
  entry wait; a read recorded before the write can then return the write's bytes in a half
  read for it after the merge (ordering rule 1; AXI does not order the two). No read of a line
  returns older bytes than any read of the line that reached S2 before it, since each half of
  the line is read for the entry's reads in the order they reached S2 (MSHR file chapter,
  Targets), so two reads of one port to a line keep their order (ordering rule 2). A write whose
  bytes span both halves can be seen in one half of a read and not in its other half.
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
- Over the coding standard's about 600 lines of logic: `axl_l2c.sv` (706 lines; the control units
  moved into `axl_l2c_ctrl`, the banks into `axl_l2c_banks`, but the power and sparing wiring
  came in), `axl_pkg.sv` (675) and `axl_bank.sv` (643, the power ports); all three are to
  be split further.
- List prefetcher on Controller (no specification figure there): `lpf_replay` 31.2% of the
  replayed reads hit by PART_HIT_COUNT (52.3% by latency, 244 late) and `lpf_perturb` 56.5%
  (75.9%): with four MSHRs and a reserve of one, a list prefetch waits in the bank for an MSHR
  instead of being dropped, and more demand reads meet it in flight. Gateway and Midpoint reach
  100% and 93.0% / 94.0% (measured on the revision before).
- List prefetcher, not tested: a list write answered with an error (LPF_STATUS.WR_ERR): list
  writes complete in the cache (full-line write allocation), so no DRAM model error reaches
  them. The random mixed test's list context swap under traffic is exercised on Controller only.

Not built: the next-release snoop filter for hardware-coherent requesters (ACE snoop channels).
Its decisions, links and configuration are fixed (Snoop filter chapter; Interfaces chapter,
section "Next-release links: snoop filter and ACE ports"), and the shared definitions are in
the design (`axl_ace_pkg`, `axl_snoop_pkg`, the configuration fields, the request's coherent
kind, the Evict operation, the read data's IsShared bit, the fifth error source); the
directory, the trackers, the ACE port logic, the top-level ACE ports, the SF registers and the
tests are not.
