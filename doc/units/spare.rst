Bank sparing
============

Fuse-selected bank sparing lets a part with a defective bank ship at full capacity, and a part
with more defective banks than spares ship at a smaller capacity. The configurations with a
spare carry one more physical bank than logical banks: Gateway five physical banks for four
logical ones, Midpoint three for two (``axl_cfg_t.num_spare`` 1, ``axl_pbanks(Cfg)``
physical banks). Controller has no spare (``num_spare`` 0): it elaborates no sparing logic, and
its one bank is wired to the units as before. The fuse controller of the SoC tells the cache
which physical banks are defective; the cache samples that once after reset, maps its logical
banks onto the good physical banks and never uses the others. The links are those of the
Interfaces chapter (Next-release links: way power gating and bank sparing); the registers are the
group 0x500 to 0x53F of the Registers chapter; the fuse ports' timing is in the Integration
chapter (Fuse interface).

Files (``rtl/spare``):

=====================  ============================================================================
module                 function
=====================  ============================================================================
``axl_fuse_sample``    fuse synchronizers and the one-time sample after reset release: sampled
                       flag, fuse valid flag and disabled-bank mask, held in registers
``axl_bank_map``       the map computed from the sampled mask and registered: banks in use, the
                       physical bank of each logical bank, the select matrices of the request,
                       response and memory-side links, the run enable of each physical bank
``axl_bank_xmap``      static select of one link group between logical and physical (or
                       memory-side) indices: an AND-OR multiplexer under a registered one-hot select
=====================  ============================================================================

``axl_fuse_sample`` and ``axl_bank_map`` sit in ``axl_l2c_banks`` (the bank array) with the
physical banks, their clock gates and their reset registers. The register block's part is
``axl_regs_spare`` (``rtl/regs``). The units around the bank array (port front ends, crossbars,
memory-side managers, prefetchers, maintenance engine, scrubber, partition control, error log,
bandwidth regulation, register block) see logical banks only; what they learn of the map is the
number of banks in use, through two fields of the configuration record (below).

Terms
-----

* **Physical bank** ``p``: one of the ``P`` = ``axl_pbanks(Cfg)`` bank instances,
  ``gen_bank[p].u_bank`` in ``axl_l2c_banks``, 0 to ``P-1``.
* **Good bank**: a physical bank whose bit of the sampled disabled-bank mask is 0.
* **Logical bank** ``n``: element ``n`` of every per-bank link array of the top level, 0 to
  ``B-1`` with ``B`` = ``Cfg.num_banks``.
* **Banks in use** ``U``: the number of logical banks the cache runs on (below). ``b`` =
  log2(``B``) is the configured bank-index width, ``u`` = log2(``U``) the width in use.
* **Running bank**: a physical bank that serves a logical bank in use. Every other physical bank
  (disabled by the fuses, or good but not needed) is **idle**.

Fuse sampling
-------------

The fuse ports are ``fuse_valid_i`` (1 bit) and ``fuse_bank_dis_i`` (``P`` bits, bit ``p`` = 1:
physical bank ``p`` is defective). They may be asynchronous to ``clk_i``: each bit passes through
a two-flop synchronizer (``axl_sync``, reset to 0). They are quasi-static: the Integration chapter
requires them stable over the sampling window, so the parallel synchronizers cannot capture a
mix of old and new bits.

After the core reset is released inside the block (the reset synchronizer's output ``rst_n``
rises), a three-bit counter counts core cycles from 0. At the clock edge at which it reaches
``AXL_FUSE_SAMPLE_CYC`` (4), the fourth edge after the release, the synchronized values are
written into the sampled registers:

* ``fuse_valid_q`` = synchronized ``fuse_valid_i``;
* ``dis_q`` = synchronized ``fuse_bank_dis_i`` when ``fuse_valid_i`` was 1, else all zero (an
  unprogrammed fuse block disables no bank);
* ``sampled_q`` = 1.

The registers are reset by the core reset only and are written only in that cycle: they do not
change again until the next core reset, whatever the fuse ports do. A core reset samples again.
The map registers (next section) are written in the cycle after the sample, and the running
banks leave reset in the cycle after that: the first bank's reset is released 6 core cycles after
``rst_n`` rises (counter 4 cycles, map 1, bank reset register 1). Until then every bank is in
reset, no bank reports its tag walk done, and AR and AW are back-pressured as during the tag walk
(Integration chapter, Resets). The tag walk then takes its usual sets-per-bank cycles.

Bank map
--------

From ``dis_q``, let ``G`` be the number of good banks. The cache runs on

* ``U`` = ``B`` when ``G`` >= ``B`` (full capacity; the spare replaces a defective bank, or is
  idle when no bank is defective);
* otherwise ``U`` = the largest power of two not above ``G`` (degraded operation: Gateway runs on
  2 banks with 2 or 3 good banks and on 1 bank with 1 good bank; Midpoint on 1 bank with 1 good
  bank);
* ``U`` = 0 when ``G`` = 0 (no bank: the cache never leaves initialization; the register block
  works and reports it).

Logical bank ``n`` < ``U`` maps onto the ``n``-th good physical bank, counting from 0 in
increasing physical index: ``p(n)`` is the index of the ``(n+1)``-th zero of ``dis_q``. The map is
monotonic (``p(n) < p(n+1)``), so the order of logical banks is the order of their physical
banks. Good banks after the ``U``-th good bank are idle. Logical banks ``n >= U`` are **not in
use**: no physical bank stands behind them.

Examples (Gateway, ``P`` = 5, ``B`` = 4):

===============  ===  =====================================  ============  ===============
disabled mask    U    logical 0, 1, 2, 3 on physical         idle banks    capacity
===============  ===  =====================================  ============  ===============
``00000``        4    0, 1, 2, 3                             4 (spare)     1 MiB
``00100``        4    0, 1, 3, 4                             2 (disabled)  1 MiB
``00001``        4    1, 2, 3, 4                             0 (disabled)  1 MiB
``10000``        4    0, 1, 2, 3                             4 (disabled)  1 MiB
``00011``        2    2, 3, --, --                           0, 1, 4       512 KiB
``01010``        2    0, 2, --, --                           1, 3, 4       512 KiB
``01111``        1    4, --, --, --                          0 to 3        256 KiB
``11111``        0    --                                     all           0
===============  ===  =====================================  ============  ===============

(bit ``p`` of the mask is written rightmost for ``p`` = 0). Midpoint (``P`` = 3, ``B`` = 2):
mask ``000`` runs on 0, 1 (2 idle); one disabled bank runs on the other two at 128 KiB; two
disabled run on the remaining one at 64 KiB; three disabled: none.

``axl_bank_map`` registers, in the cycle after the sample: the banks in use ``U`` (as the
bank-index width ``u`` and a mask ``use[B-1:0]`` of the logical banks in use), the physical bank
``p(n)`` of each logical bank, the one-hot select ``sel[p][n]`` (physical bank ``p`` serves
logical bank ``n``), the memory-side select ``msel[p][m]`` (below) and the run enables
``run[p]`` (physical bank ``p`` is running). All are static after that cycle.

Links through the map
---------------------

Every per-bank link of ``axl_l2c_banks`` goes through the map; the bank array's ports stay arrays
over logical banks (Interfaces chapter). For an input link (toward the banks), physical bank
``p`` receives ``OR over n of (sel[p][n] AND link[n])``; for an output link, logical bank ``n``
receives ``OR over p of (sel[p][n] AND link[p])``. Valid, ready and credit signals go through the
same select as their payloads. The links so mapped:

* request crossbar: ``req_valid``, ``req``, ``req_credit``; its write-data path ``wdata_valid``,
  ``wdata_land``, ``wdata``, ``land_free``, ``land_free_idx``;
* response crossbar: ``rdata_valid``, ``rdata``, ``rdata_ready``, ``wack_valid``, ``wack``,
  ``wack_ready``;
* prefetchers: ``pf_req_valid``, ``pf_req``, ``pf_req_ready`` (the stream prefetcher's and list
  prefetcher's per-bank queues), ``pf_evt_valid``, ``pf_evt``, ``dem_evt_valid``, ``dem_evt``,
  ``pf_pause``;
* maintenance engine and partition control: ``mnt_valid``, ``mnt_op``, ``mnt_ready``,
  ``mnt_done``, ``wb_trk_valid``, ``wb_trk_free``;
* scrubber: ``scrub_valid``, ``scrub``, ``scrub_ready``;
* error log: ``err_valid``, ``err`` (the event names its physical bank, below);
* status and event counters: ``init_done``, ``valid_any``, ``evt_hit``, ``evt_miss``,
  ``evt_evict``, ``evt_pf_issued``, ``evt_pf_useful``, ``evt_pf_late``, ``evt_pf_err``,
  ``inj_tag_done``, ``inj_data_done``;
* bandwidth regulation: ``bw_charge``, ``bw_stop`` (``bw_state`` and ``cfg`` go to every bank
  unchanged);
* memory-side managers: ``mem_rd_valid``, ``mem_rd``, ``mem_rd_ready``, ``fill_valid``,
  ``fill_hdr``, ``fill_data``, ``mem_wr_valid``, ``mem_wr``, ``mem_wr_ready``, ``wb_rd_idx``,
  ``wb_rd_beat``, ``wb_rd_last``, ``wb_rd_data``, ``wb_rd_strb``, ``wb_rd_poison``,
  ``wb_resp_valid``, ``wb_resp``: through ``msel`` (next section).

A logical bank not in use sees: every output valid 0, ``req_credit``, ``land_free``,
``pf_req_ready``, ``mnt_ready``, ``scrub_ready``, ``mnt_done``, ``wb_trk_valid``, ``wb_trk_free``,
every event and ``bw_charge`` 0, ``valid_any`` 0; ``init_done`` 1 once the map is registered with
``U`` >= 1 (so that the AND of the bank array's ``init_done`` outputs means "every bank in use has
finished its tag walk"), 0 before and with ``U`` = 0. The units never address it (below).

Memory-side manager assignment
------------------------------

The memory-side links of the bank array are indexed by **manager slot** ``m`` (0 to ``B-1``);
``axl_l2c_mports`` serves slot ``m`` on manager port ``m / (B / num_mports)`` as before, and
allocates its downstream IDs and routes refills and B responses by slot. Logical bank ``n`` in
use is on slot ``m(n)`` = ``n * (B / U)``: with ``U`` = ``B`` the slot is the logical bank itself;
with fewer banks the banks in use are spread over the slots so that they fall on different
manager ports. ``msel[p][m]`` = ``sel[p][n]`` for ``m`` = ``m(n)``.

Gateway (two manager ports, slots 0 and 1 on port 0, 2 and 3 on port 1): with four banks in use,
logical banks 0 and 1 use port 0, banks 2 and 3 port 1, whichever physical banks serve them; with
two banks in use, logical bank 0 is on slot 0 (port 0) and logical bank 1 on slot 2 (port 1); with
one bank in use it is on slot 0 (port 0, and port 1 carries no traffic). The physical bank of a
slot thus follows the map: both manager ports stay loaded whenever two or more banks are in use.
Midpoint and Controller have one manager port. Manager slots without a bank see the same idle
values as a logical bank not in use.

An idle physical bank
---------------------

An idle physical bank (disabled by the fuses, or good and not needed) is held in reset and its
clock is gated:

* Its reset input is ``rst_n AND run_q[p]``, where ``run_q[p]`` is a register of the bank array
  cleared by the core reset and loaded with ``run[p]`` in the cycle after the map is registered
  (so the reset asserts with the core reset, without a clock, and a running bank leaves it on a
  clock edge); with ``test_en_i`` high it is ``rst_n`` itself, so that a tester controls every
  bank.
* Its clock is the output of an ``axl_clk_gate`` (the common clock gate) on ``clk_i`` with
  enable ``clk_en_q[p]`` and ``test_en_i``: the whole-bank gate. ``clk_en_q`` is a register,
  set by the core reset and then loaded with ``run[p]`` in the cycle after the map is
  registered: every bank is clocked through the core reset and the fuse sample, so that its
  registers are reset by clocked reset cycles too, and an idle bank's gate closes for good two
  cycles after the map (a running bank's gate stays open; the power gating of way power domains
  and the bank's own idle gate are separate and inside the bank).
* No link reaches it: ``sel[p][*]`` and ``msel[p][*]`` are all 0, so its inputs are all 0 and its
  outputs (valid, events, errors, ready, credits) are ignored; its RAM outputs, whose contents
  are not initialized, are masked by the select.

A running bank leaves reset once, after the map is registered, and then runs as in a cache
without sparing.

Degraded operation
------------------

With ``U`` < ``B`` the cache runs on ``U`` banks of the configured geometry (sets per bank and
ways unchanged); its capacity is ``U * sets * ways * 64`` bytes (Gateway: 512 KiB on two banks,
256 KiB on one; Midpoint 64 KiB on one).

Configuration field. The top level overrides one field of the configuration record that every
unit reads (``axl_reg_cfg_t``, like the scratchpad split fields): ``bank_drop`` = ``b - u``
(``AXL_BANK_DROP_W`` = 2 bits), the bank-index bits not in use; the banks in use are the logical
banks 0 to ``(B >> bank_drop) - 1``. It is 0 at full capacity (and after reset, before the map is
registered, when no request can be accepted yet), static after the map is registered; on a
configuration without a spare it is the constant 0.

Hash. The bank of a line address is computed as in the Architecture chapter (Address map) with
``b`` bank bits, and then only its low ``u`` bits are kept (``axl_bank_hash``, input
``bank_drop_i``): bank = ``(LA[b-1:0] XOR h)[u-1:0]``, where bit ``i`` of ``h`` is the parity of
``HASH_MASK[i] AND LA[b+31:b]``. The hash masks of bank-index bits ``u`` and above have no
effect. The set is ``LA[b+s-1:b]`` in every mode (the set field does not move), so the lines of
two to four full-capacity banks share the sets of one bank in use. Every requester computes its
bank this way: the port front ends (reads, writes, atomics), the stream and list prefetchers and
the maintenance engine's line walk.

Tags. In a configuration with a spare, the stored tag keeps the bank-index bits of the line
address: the tag of line ``LA`` is ``{LA[33:b+s], LA[b-1:0]}``, ``axl_tag_bits(Cfg) + b`` bits
(``axl_tag_store_bits(Cfg)``: Gateway 26, Midpoint 27), checked at elaboration against the tag
field of the link structs, ``AXL_MAX_TAG_W`` (28). A line is rebuilt from its set and stored tag
without the hash (``LA = {tag[T+b-1:b], set, tag[b-1:0]}``), so the bank never needs its logical
index and the dropped bank bits of degraded operation are in the tag. The tag is the same in
every mode: with ``U`` = ``B`` the extra bits are a function of the others and cost only their
storage. Without a spare (Controller, ``b`` = 0) the tag is ``LA[33:b+s]`` as before.

Maintenance. Every scope keeps its semantics (Maintenance engine chapter) on the banks in use:
the walk loads operations only into the per-bank registers of banks in use (``bank_drop``), and a
command completes when those are done. A range walk by tags gives each set the exact range of
stored tags: a BY_TAGS operation (``axl_mnt_op_t``) carries, beside ``tag_lo`` and ``tag_hi``,
``low_lo`` and ``low_hi_n``, and covers the stored tags ``[{tag_lo, low_lo}, {tag_hi,
~low_hi_n}]`` (both extra fields 0: every line with a tag in ``[tag_lo, tag_hi]``). For set
``x`` of a range from line F to line L (``low`` = ``LA[b-1:0]``): ``tag_lo`` = F.tag + 1 for ``x``
below F's set, F.tag otherwise; ``low_lo`` = F.low at F's set, 0 otherwise; ``tag_hi`` = L.tag - 1
for ``x`` above L's set, L.tag otherwise; ``low_hi_n`` = ``~L.low`` at L's set, 0 otherwise. The
range is exact in every bank without the hash, whatever the banks in use. A set-and-way command (MAINT_SET_WAY) addresses
logical bank BANK; bits of BANK at or above ``u`` are ignored by the command (bank ``BANK mod
U``). The scratchpad split's walk by way (partition control) and the whole-cache scopes cover the
banks in use only.

Scrubber. A patrol step sends its set and way to the banks in use only (``bank_drop``); a pass
is still ``ways x sets`` steps.

Scratchpad window and partitions. The aperture and window follow the capacity in use, ``C`` =
``U * sets * ways * 64``: the aperture is ``[SP_BASE, SP_BASE + C)`` with the base aligned to
``C`` (SP_BASE bits below log2(``C``) read 0 and ignore writes); with ``k`` open scratchpad ways
the window is the first ``k * C / ways`` bytes of the aperture; an offset ``o`` in the window maps,
with ``L = o >> 6``, to logical bank ``L[u-1:0]``, set ``L[u+s-1:u]`` and way ``(ways-1) - (L >>
(u+s))``, without the hash. An access in the aperture and outside the window gets DECERR; an
access outside the aperture is cached. SP_WAYS, SP_STATUS and the way masks (PART_WAY_MASK) are
counted in ways and do not change; a way is ``C / ways`` bytes. With ``U`` = ``B`` all of this is
the Architecture chapter's mapping.

Error log
---------

A bank's error events carry its **physical** index in ``axl_err_evt_t.bank``
(``AXL_PBANK_IDX_W`` = 3 bits): each physical bank is built with ``BankIdx`` = ``p``. ERR_LOC
reports it in bits [2:0]. The error log takes its events as before, per logical bank; among events
of one cycle the lowest logical bank wins, which is the lowest physical bank since the map is
monotonic. The line address of a scratchpad word's data error is rebuilt from the event's logical
bank (its input index), set and way with the mapping of the banks in use. Error injection
(ERR_INJ.BANK, bits [5:4]) names a logical bank: the bank array passes the armed fields only to
the physical bank that serves it (every other bank sees them as 0), so an injection into logical
bank ``n`` is logged with physical bank ``p(n)``; its done pulse returns on logical bank ``n``. A
bank not in use injects nothing and the fields stay armed. With no bank disabled physical and
logical indices are equal. An idle bank reports nothing.

Status
------

The register group 0x500 to 0x53F (``axl_regs_spare``, Registers chapter) reports the
configuration (physical banks, spares), the sample (sampled, fuse valid, the disabled mask), the
map (the physical bank of each logical bank in use), whether a spare is in use (a fuse-disabled
bank is replaced at full capacity), whether the cache is degraded, the banks in use and the
capacity in bytes. The values are registers of the bank map, static after the sample; the group
reads them without synchronization (the register storage is in the core domain). STATUS
BANK_INIT_DONE bit ``n`` (logical bank ``n``) follows the bank array's ``init_done``: the physical
bank's tag walk for a bank in use, 1 for a bank not in use once the map is registered with
``U`` >= 1.

Timing
------

The map is a static select from registers written once after reset, so no path of the read hit
gains a cycle (Gateway ``perf_latency`` stays at 9 cycles): each mapped link is an AND-OR
multiplexer of at most ``B`` inputs (toward a physical bank) or ``P`` inputs (toward a logical
bank, or a manager slot) whose select comes from flops, placed in the wires between the units and
the banks; no register is added or moved. It adds one AND-OR level (two cell levels at five
inputs) to those wire paths, in the same cycle as before. The hash gains a select of the bank
bits (by ``bank_drop``) after its parity trees, the scratchpad decode a select of its shifts;
both select inputs are static registers. In a configuration without a spare the map, the
sampler and the clock gates are not elaborated and the links are wired straight through
(``gen_direct`` in ``axl_l2c_banks``).

Assertions
----------

In ``axl_l2c_banks`` (configurations with a spare):

* after the map is registered, no input valid reaches an idle physical bank: no request
  (``req_valid``), write data, prefetch, maintenance operation, scrub step, fill beat or
  write-back response;
* the map is static: ``sel``, ``msel``, ``run`` and ``bank_drop`` do not change once
  registered;
* each logical bank in use has exactly one physical bank (``sel[*][n]`` one-hot for ``n < U``,
  zero for ``n >= U``), each physical bank serves at most one logical bank, and that bank is good
  (``sel[p][*]`` zero where ``dis_q[p]``);
* the units send nothing to a logical bank not in use (no ``req_valid``, ``pf_req_valid``,
  ``mnt_valid`` or ``scrub_valid`` at its index).

In ``axl_fuse_sample``: the sampled registers change only in the sampling cycle.

Registers
---------

``axl_regs_spare`` decodes 0x500 to 0x53F (the four registers of the Registers chapter; the other
offsets of the group answer PSLVERR) and reads the map's status record ``axl_spare_status_t`` of
``axl_pkg``, which the top level passes in the field ``spare`` of the unit status record
(``axl_unit_status_t``). Every register of the group is read-only. On Controller the group reads constants:
one physical bank, no spare, sampled, fuse valid 0, logical bank 0 on physical bank 0, the
configured capacity.

Shared definitions and unit ports
---------------------------------

What the feature adds to the shared definitions (``axl_pkg``) and to unit ports:

* ``axl_err_evt_t.bank``: ``AXL_PBANK_IDX_W`` (3) bits, the physical bank; the error log no longer
  overwrites it with the event's input index.
* ``axl_reg_cfg_t.bank_drop`` (``AXL_BANK_DROP_W`` = 2 bits), ``axl_unit_status_t.spare``
  (``axl_spare_status_t``), ``axl_mnt_op_t.low_lo`` and ``low_hi_n`` (BY_TAGS), the functions
  ``axl_tag_store_bits``, ``axl_tag_of`` and ``axl_la_of_tag``, ``AXL_BANK_CNT_W``,
  ``AXL_BANK_DROP_W`` and ``AXL_FUSE_SAMPLE_CYC``.
* ``axl_bank_hash`` and ``axl_port_apdec``: input ``bank_drop_i``; so do the modules that hold a
  hash (``axl_port_rd``, ``axl_port_wr``, ``axl_pf_table``, ``axl_pf_issue``, ``axl_list_pf_req``,
  ``axl_list_pf_issue``, ``axl_maint_engine_walk``), their parents connecting
  ``cfg_i.bank_drop``.
* ``axl_l2c_banks``: inputs ``test_en_i``, ``fuse_valid_i``, ``fuse_bank_dis_i``; outputs
  ``bank_drop_o`` and ``spare_status_o``; its memory-side arrays are indexed by manager slot.
* ``axl_bank``: ``BankIdx`` is the physical bank (below ``axl_pbanks(Cfg)``); the stored tag is
  ``axl_tag_store_bits(Cfg)`` bits wide.
* ``axl_regs_core``: inputs ``spare_mapped_i``, ``spare_rdata_i``, ``spare_sp_shift_i`` from
  ``axl_regs_spare`` in ``axl_regs``.

Software
--------

``sw/axl_l2c_regs.h`` defines the offsets and fields; ``axl_l2c_spare_info()`` of the driver reads
the group into a record (banks in use, map, spare in use, degraded, disabled mask, capacity);
software sizes and aligns the scratchpad aperture (SP_BASE) to its capacity.
