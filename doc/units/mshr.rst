MSHR file (``axl_mshr_file``)
=============================

One per bank, ``Cfg.num_mshr`` entries (16 on Gateway, 4 on Controller). Each entry holds one
line miss from its allocation in S3 to S3 of its performed FILL operation, and is the point of
coherence of its line for that time: every access that reaches S2 while the entry exists is
recorded in it, merged into it, answered from it, or replayed. The port list and the link
formats are those of the Interfaces chapter (Bank-internal links, MSHR file).

Entry contents
--------------

================= ========================= ================================================
field             width                     meaning
================= ========================= ================================================
``valid``         1                         entry in use (allocation to free)
``entry``         ``axl_mshr_alloc_t``      the allocation record, returned on ``rd_entry_o``
``tgt``           5 x ``axl_mshr_tgt_t``    read target slots: port, reorder slot, half
``tv``            5                         read target slot valid
``tg``, ``td``    5 x 2                     FWD of each half granted (S0), read (S3)
``line``          512                       line buffer: merged write bytes and fill beats
``merged``        64                        bytes written by the primary and secondary writes
``rcvd``          beats a line              manager beats written into ``line``
``ptr``           log2(beats a line)        line position of the next fill beat
``resp``          2                         worst fill response so far
``wait``          ``AXL_MAX_WB_TRK``        eviction tracker entries the refill waits for
``rd_req``        1                         refill still to be requested
``rd_sent``       1                         refill handed to the manager's request register
``met``           1                         a demand access met the entry after allocation
``fill``          1                         FILL granted (cleared again by a retry)
``busy``          1                         an operation of this entry is in the op register
================= ========================= ================================================

The line buffer, merged mask, target records and allocation record are datapath registers
written with enables and read only while the entry (or slot) is valid; the control fields are
reset. They are flops, not a RAM, because the read port is combinational and each fill beat
writes a quarter or an eighth of one entry.

Targets
-------

An entry has ``AXL_MSHR_TGTS`` = 5 read target slots: the primary read and up to four secondary
reads. Writes take no slot: a write's bytes are merged into the line buffer at its decision and
the write is acknowledged at once (by S4 of its own pass), so nothing of it is left to do at
the FILL. Prefetches take no slot (a prefetch that meets an entry is dropped). So "primary and
four secondary targets" counts the reads; a sixth read replays (see the bank chapter) until a
slot is free.

The S2 decision of an access to a line with an entry (the bank chapter, Secondary accesses):

* read, both halves of the line in the buffer: answered in its own pass from the buffer (S3
  reads it through the read port, S4 sends the whole line, critical half first), within the
  bank's hit latency; no slot;
* read, otherwise, with a free slot: recorded in the lowest free slot (``tgt_add_i``);
* read, no free slot: replays until a slot is freed;
* write: its bytes are merged under its byte mask (``merge_i``, ``merge_wline_i``) and it is
  acknowledged OKAY (EXOKAY for an exclusive write whose reservation holds, decided as for
  hits), whether or not read targets wait (architecture, decisions: secondary writes merge at
  the decision and are acknowledged at once);
* prefetch: dropped; atomic: replays until the FILL.

Order within an entry: a read sees every write merged before it (the merge is in the buffer
the cycle after its S3, and a read reads the buffer in S3 of a later pass or a later FWD).
A read target is performed when its FWD reads a half from the buffer: a write merged after the
read was recorded and before that FWD is seen in that half. Such a write was accepted while the
read was outstanding, and AXI orders no read against a write in flight, so either value is
correct for the requester; writes among themselves, and every access against a write that was
acknowledged before it reached S2, keep the order in which they reached S2 (architecture,
Ordering rules, rule 1). Reads do not change the line, so their order among themselves does
not matter.

Allocation
----------

``alloc_idx_o`` is the lowest free entry, from ``valid`` only (a priority encoder), so it is
stable through the cycle. An allocation writes the record, sets the merged mask to
``alloc_wline_i.mask`` for a write primary (zero otherwise) and copies the bytes under it into
the line buffer; a read primary takes target slot 0. A full-line entry starts with every beat
marked received. ``free_cnt_o`` is a register, decremented by an allocation and incremented by
a free. A write primary is acknowledged at its own S4, as a secondary write is.

Ordering behind write-backs (architecture, Ordering rules, rule 4): the allocation compares its
line with every eviction tracker entry (``wb_valid_i``, ``wb_la_i``) and keeps the matches as
the wait mask. Each cycle the mask is ANDed with ``wb_valid_i``; a tracker entry stops being
valid only after its B response, so the refill is requested only once every older write-back
of the line is in memory. The bank must not write a new eviction entry for a line that has a
live MSHR, nor allocate an MSHR in the same cycle as an eviction write of the same line (the
compare sees the registered ``valid_o``); the bank's S2 line hazards keep both apart.

Refill requests
---------------

``mem_rd_valid_o``/``mem_rd_o`` come from an output register. It is loaded when empty or
taken, from a round-robin over entries with ``rd_req`` set and an empty wait mask; when no such
entry exists, a new allocation that needs a refill and matches no tracker entry is loaded
directly, so its request is valid the cycle after the allocation. The manager turns
``crit_beat`` into a WRAP burst from the critical beat. Reads of several ports to one missing
line all complete from this one refill.

Fill beats and merges
---------------------

Fill beats arrive in WRAP order, one a cycle, always accepted. The beat of entry ``m``
(``fill_hdr_i.mshr``) goes to line position ``ptr``, which starts at ``crit_beat`` and
increments in log2(beats) bits, so it wraps like the burst without a modulo. Only bytes with a
clear merged bit are written: fill data never overwrites merged write bytes. A merge in the
cycle of a fill beat of the same bytes wins (the beat is older data). The response kept is the
first SLVERR or DECERR of the line, else OKAY.

Operations to S0
----------------

Each entry offers at most one operation at a time: the FWD of the lowest target slot that has
one (its critical half once both beats of that half are in, then its other half once that half
is in), else the FILL once every beat is in and every valid slot has had both FWDs granted. A
beat written into the line buffer in the current cycle counts as in: the operation reads the
buffer in its S3, at least three cycles later, so offering it from the beat's cycle saves a
cycle of refill latency and of MSHR occupancy. A
write primary, a prefetch or an entry without reads only offers FILL; a full-line entry offers
it the cycle after allocation. A round-robin arbiter picks among offering entries into the
``op`` output register (``kind``, ``mshr``, ``tgt`` slot, ``half``), loaded when empty or
taken, so one operation can be presented each cycle. An entry whose operation sits in the
register does not offer another until it is taken. S3 of a FWD reports ``fwd_done_i`` with the
slot and half; a slot is free once both halves were read in S3, so a write in S2 sees it
valid until its data has left the buffer.

FILL and its retry. S3 of the FILL performs it (``free_valid_i``) only if no read target is
valid (``rd_pend_o``: a read recorded after the FILL was granted has not been forwarded) and, if
merged bytes must go to memory (below), an eviction entry is left after the operation in S4.
Otherwise the bank pulses ``fill_retry_i``: the entry clears ``fill`` and offers FILL again once
its new targets are forwarded. A performed FILL frees the entry; it may be allocated again the
next cycle. Every access to the line that reached S2 before the FILL's S3 has been recorded,
merged or answered; one in S2 during the FILL's S3 replays (the entry is busy) and finds the
line written by the FILL.

Refill errors
-------------

A downstream SLVERR or DECERR on any beat of the refill (``resp``):

* every read target is answered with that response: FWDs and answers from the buffer carry
  ``rd_resp_o``, and the sequence of FWDs and FILL is unchanged;
* the line is not allocated: the FILL writes the victim way's tag invalid and no data;
* bytes merged by writes (primary and secondary, all acknowledged OKAY already) are written to
  memory as a partial write-back: S3 of the FILL sends the line buffer with the merged mask as
  its byte mask to the eviction buffer (WSTRB from the mask, so only merged bytes are written),
  in a new entry; the FILL is retried until an entry is left;
* the error is reported to the error log (``AXL_ERR_FILL`` with the line address);
* an atomic that allocated the entry (no target) or waits for its FILL is answered with the
  refill's response, not performed: the performed FILL's event (``evt_fill``, with the error
  and the response) flags the atomics of the line in the replay queue (Atomic unit chapter,
  Misses, errors, scratchpad, exclusives), so none of them fetches the line again.

The same write-back is made for an entry allocated without a way (``allocate`` clear: a read
that may not allocate) when writes merged into it: the line is not kept, so memory takes the
merged bytes.

Prefetch events
---------------

``prefetch`` of the record marks an entry allocated by a prefetch. Each demand access that is
recorded, merged or answered in such an entry is reported once (at its S3) as
``AXL_PF_EVT_HIT_INFL`` and as a prefetch late pulse, and sets ``met``; the FILL writes the line
with ``prefetched`` set only when ``met`` is clear (a met line was already counted). A prefetch
allocation pulses prefetch issued.

State for S2
------------

``stat_o`` gives per entry, from registers: ``half_in`` (all beats of each half received),
``slots_free``, ``rd_pend`` and ``prefetch``. The bank's hazard unit selects the entry of the
line and corrects ``slots_free`` and ``rd_pend`` for a target added in S3 in that cycle.

Read port
---------

``rd_idx_i`` selects an entry combinationally, ``rd_tgt_idx_i`` a target slot:
``rd_entry_o``, ``rd_tgt_o``, ``rd_data_o`` (line buffer), ``rd_merged_o``, ``rd_resp_o``,
``rd_pend_o`` and ``rd_met_o``. S3 of a FWD uses the half it forwards and the slot's target;
S3 of a FILL the whole line; S3 of a read answered from the buffer the whole line.

Throughput and timing
---------------------

A refill request the cycle after allocation; fill beats one a cycle per bank; one operation
request a cycle per bank; all 16 entries can have a refill in flight. The longest paths are the
16-to-1 read mux of 512 bits (read port), the round-robin over 16 candidates (each a priority
pick over five slots) into the output registers, and in S2 the line compare over 16 entries
followed by the 16-to-1 state select.

Assertions
----------

No allocation while full; no fill beat for an entry that is free, has no refill out or is already
complete; RLAST on exactly the beat that completes the line; free only after FILL was granted
and with no valid target; a retry never with a free; a target only into a free slot; at most
one S3 operation (target, merge, FWD done, free, retry) a cycle; free count within range and
equal to the number of free entries; at most one busy entry and one allocation; grants only to
candidates; request and operation payload stable while not taken.

Verification
------------

``dv/unit/miss/tb_axl_miss.sv`` plays the bank for the MSHR files and eviction buffers of one
manager port: it adds read targets to live entries (and checks that an entry with five offers no
sixth slot), merges write bytes into entries without waiting reads, retries FILLs as the bank
does, and writes back the merged bytes of failed or non-allocating refills; it checks every
FWD's slot, half order, target record and data, the FILL's data, merged mask, response and
``met``, and ``stat_o`` against its own model.
