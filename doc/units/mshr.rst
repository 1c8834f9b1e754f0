MSHR file (``axl_mshr_file``)
=============================

One per bank, ``Cfg.num_mshr`` entries (16 on Gateway, 4 on Controller). Each entry holds one
line miss from its allocation in S3 to S3 of its performed FILL operation, and is the point of
coherence of its line for that time: every access that reaches S2 while the entry exists is
recorded in it, merged into it, answered from it, or replayed. The port list and the link
formats are those of the Interfaces chapter (Bank-internal links, MSHR file). Sub-modules:
``axl_mshr_line`` (the line buffer RAMs and the merge on read), ``axl_mshr_refill`` (refill
requests) and ``axl_mshr_byp`` (the fill bypass); the entry state, targets, operations and the
read port are in ``axl_mshr_file`` itself.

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
``older``         5 x 5                     per slot, the slots recorded before it
``fill line``     512 (1R1W RAM)            line buffer, fill beats (a column per beat)
``write line``    512 (1R1W RAM)            line buffer, merged write bytes (a column per byte)
``merged``        64                        bytes written by the primary and secondary writes
``rcvd``          beats a line              manager beats written into the fill line
``ptr``           log2(beats a line)        line position of the next fill beat
``resp``          2                         worst fill response so far
``wait``          ``AXL_MAX_WB_TRK``        eviction tracker entries the refill waits for
``rd_req``        1                         refill still to be requested
``rd_sent``       1                         refill handed to the manager's request register
``met``           1                         a demand access met the entry after allocation
``fill``          1                         FILL granted (cleared again by a retry)
``busy``          1                         an operation of this entry is in the op register
================= ========================= ================================================

The merged mask, target records and allocation record are datapath registers written with
enables and read only while the entry (or slot) is valid; the control fields are reset. The line
buffer (16 x 512 bits on Gateway, above the 4,096 bits that may stay flops) is two one-read
one-write RAMs behind the common wrapper, one word an entry: the fill line, written by fill
beats (a column per manager beat), and the write line, written by the allocation of a write
primary and by merges (a column per byte, under the write's byte mask). The RAMs need no
read-modify-write and no write mask beyond their columns: the two writers have their own
RAM, so a fill beat and a merge in one cycle do not compete for a write port, and the merged
mask, kept in flops, selects per byte on read (merged byte from the write line, else the fill
line). So fill beats never overwrite merged bytes, and a merge in the cycle of a fill beat of
the same bytes wins (the beat is older data), as before. On Controller (4 entries) the
wrapper keeps both as flops.

Targets
-------

An entry has ``AXL_MSHR_TGTS`` = 5 read target slots: the primary read and up to four secondary
reads. Writes take no slot: a write's bytes are merged into the line buffer at its decision and
the write is acknowledged at once (by S4 of its own pass), so nothing of it is left to do at
the FILL. Prefetches take no slot (a prefetch that meets an entry is dropped). So "primary and
four secondary targets" counts the reads; a sixth read replays (see the bank chapter) until a
slot is free.

The S2 decision of an access to a line with an entry (the bank chapter, Secondary accesses):

* read, both halves of the line in the buffer and no read target valid or being recorded:
  answered in its own pass from the buffer (S3 takes the word read in S2 through the read port,
  S4 sends the whole line, critical half first), within the bank's hit latency; no slot;
* read, otherwise, with a free slot and not the whole line in: recorded in the lowest free slot
  (``tgt_add_i``);
* read, no free slot, or the whole line in while a read target waits: replays until a FWD
  completes (State for S2);
* write: its bytes are merged under its byte mask (``merge_i``, ``merge_wline_i``) and it is
  acknowledged OKAY (EXOKAY for an exclusive write whose reservation holds, decided as for
  hits), whether or not read targets wait (architecture, decisions: secondary writes merge at
  the decision and are acknowledged at once);
* prefetch: dropped; atomic: replays until the FILL.

Order within an entry: a read sees every write merged before it (the merge is in the buffer
the cycle after its S3, and a read reads the buffer in S2 of a later pass or a later FWD; a
merge in S3 in the cycle of that S2 read is held one cycle and applied on top of the read
data, so the read sees it too).
A read target takes each half when that half is read for it: by its FWD's S2 read of the
buffer, or, for the primary read, when the fill bypass takes the half from the fill beats. A
write merged after the read was recorded and before that read of a half is seen in that half.
Such a write was accepted while the read was outstanding, and AXI orders no read against a
write in flight, so either value is correct for that read alone; writes among themselves, and
every access against a write that was acknowledged before it reached S2, keep the order in
which they reached S2 (architecture, Ordering rules, rule 1).

Reads among themselves keep their order too, because a write can merge between two reads of
one half: each half of the line is read for the reads of the entry in the order they reached
S2. The read targets get each half in the order they were recorded (the bypass and FWDs
alike, Operations to S0), and a read that S2 answers from the buffer reads it only once no
read target is left (State for S2). The line buffer only gains merged bytes, so a write seen
by one read of a half is seen by every later read of it: no read returns older bytes than a
read of the line that reached S2 before it, and two reads of one port, which reach S2 in the
order the port accepted them, are performed in that order (architecture, Ordering rules,
rule 2). A write may still be seen in one half of a read and not in its other half, when its
bytes span both halves and it merges between the two reads of that target.

Allocation
----------

``alloc_idx_o`` is the lowest free entry, from ``valid`` only (a priority encoder), so it is
stable through the cycle. An allocation writes the record, sets the merged mask to
``alloc_wline_i.mask`` for a write primary (zero otherwise) and copies the bytes under it into
the write line (under the mask); a read primary takes target slot 0. The bank's S3 does one
operation a cycle: an allocation never comes with a merge (assertion). A full-line entry starts
with every beat marked received. ``free_cnt_o`` is a register, decremented by an allocation and
incremented by a free. A write primary is acknowledged at its own S4, as a secondary write is.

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
increments in log2(beats) bits, so it wraps like the burst without a modulo. The beat is
written into its column of the fill line; the merged mask decides on read which bytes come
from the write line, so fill data never shows over merged write bytes. The response kept is
the first SLVERR or DECERR of the line, else OKAY.

Operations to S0
----------------

Each entry offers at most one operation at a time: the FWD of the lowest target slot that has
one (its critical half once both beats of that half are in, then its other half once that half
is in), else the FILL once every beat is in and every valid slot has had both FWDs granted. A
slot offers a FWD of a half only when every valid slot recorded before it has that half
granted (``older``: at a target's record its row is the valid slots, and its column is cleared
in every other row, since slots are taken lowest free first and a slot freed by the bypass can
be taken again while higher slots still wait). FWDs pass S0 to S3 in grant order and are never
replayed, so the S2 reads of a half follow the order in which the targets were recorded. The
oldest valid target may always take a half that is in, so the order delays a younger target's
half (until the older targets have had theirs) and never stops the entry. The primary read in
slot 0 is older than every other target while beats arrive, so the bypass keeps it first. A
beat written into the line buffer in the current cycle counts as in: the operation reads the
buffer in its S2, at least three cycles later, so offering it from the beat's cycle saves a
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

Fill bypass
-----------

The critical half of a primary read goes from the fill beats straight to the bank's read data
queue, not through a FWD and a pass of S0 to S4 (architecture, decisions for release 1.0:
fill bypass). The first beat of a refill claims the one staging register of the file if it is
free, the entry's slot 0 holds a read whose critical half has no FWD granted, and no byte of
that half is merged. The beats of the half are kept there as they land (in WRAP order the half
is complete after its second beat when the critical beat is the first of its half, else after
the last beat of the line). The beat that completes the half moves it, with the worst response
so far, into the bypass output register (``byp_valid_o``, ``byp_o``: port, reorder slot, half,
response, 256 data bits) if that register is free and the half still has no merged byte. In
that cycle the entry marks the half granted and read and offers no FWD for it; the target's
other half follows as an ordinary FWD, and the FILL waits for that as before. When the
register is busy or a write merged into the half meanwhile, the staging register is dropped
and the half is forwarded by a FWD as before; a second refill's critical half that finds the
staging register busy is forwarded too. The half is read for the primary read in the cycle the
bypass takes it: a write merged after that is not in it and is seen by every younger target's
FWD of the half, which is offered only once the bypass has taken it (the Targets section).
The bank's read data queue takes the bypass in a cycle without a read response of S4 and while
a slot is free; while the bypass waits, S0 may not take the last free slot, so it is not
starved. The response order within an ID is the port's reorder buffer's business, as for
every read response.

Latency: the half is presented to the read data queue the cycle after its last beat and is at
the queue head the cycle after that; ``perf_miss_latency`` (``make test``) measured 6 cycles
mean from the first memory R beat to the first R beat of the port, against 10 through a FWD
(operation register, S0 to S4, read data queue). Refill errors: the bypass carries the response
of the beats so far, as a FWD of the half would; every later read answer carries the worst response.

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
* the exclusive reservations recorded by exclusive reads that met the entry (the primary, read
  targets, answers from the buffer) end: the bank clears them at the performed FILL (Bank
  chapter, Operations, exclusives), so their exclusive writes fail;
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

``stat_o`` gives per entry, from registers: ``half_in`` (all beats of each half received by
the end of the previous cycle: a read that S2 answers from the buffer reads it in that same
S2 cycle, before a beat of the cycle is written), ``slots_free``, ``rd_pend`` and
``prefetch``. The bank's miss side (``axl_bank_miss``) passes it to S2 with the read order
applied: while a read target is valid, or S3 records one in that cycle, ``half_in`` is zero
(a read answered from the buffer would read both halves before that target does); and if the
whole line is in as well, ``slots_free`` is zero, so the read replays until a FWD completes
(the slot event) instead of being recorded. No target is recorded once the whole line is in,
so the targets drain and the FILL follows; a read that finds the line in and no target is
answered from the buffer. The bank's hazard unit selects the entry of the line and corrects
``slots_free`` and ``rd_pend`` for a target added in S3 in that cycle.

Read port
---------

The line buffer is read in S2: ``pre_op_i`` (a FWD or FILL in S2) with ``pre_idx_i`` (its
entry) selects that entry, else the valid entry whose line is ``pre_la_i`` (a secondary read
that S2 may answer from the buffer; a compare over the entries' lines). Both RAMs are read
every cycle; ``rd_data_o`` in S3 is the word read in S2, merged per byte: the bytes of a merge
into that entry in the S2 cycle (held one cycle), else the write line where merged, else the
fill line. ``rd_idx_i`` selects in S3, combinationally, ``rd_entry_o``, ``rd_merged_o``,
``rd_resp_o``, ``rd_pend_o``, ``rd_met_o`` and, with ``rd_tgt_idx_i``, ``rd_tgt_o``; it is the
entry read in S2 whenever S3 uses ``rd_data_o`` (an assertion in the bank checks this for FWD
and FILL). S3 of a FWD uses the half it forwards and the slot's target; S3 of a FILL the whole
line; S3 of a read answered from the buffer the whole line.

Throughput and timing
---------------------

A refill request the cycle after allocation; fill beats one a cycle per bank; one operation
request a cycle per bank; all 16 entries can have a refill in flight. The longest paths are the
round-robin over 16 candidates (each a priority pick over five slots) into the output
registers (the order check of each slot's halves is from registers only, beside the beat
decode), in S2 the line compare over 16 entries followed by the 16-to-1 state select (and,
beside it, the compare that gives the RAM read address), and in S3 the RAM outputs through the
byte merge into the data array's write data.

Assertions
----------

No allocation while full; no fill beat for an entry that is free, has no refill out or is already
complete; RLAST on exactly the beat that completes the line; free only after FILL was granted
and with no valid target; a retry never with a free; a target only into a free slot; at most
one S3 operation (target, merge, FWD done, free, retry) a cycle; free count within range and
equal to the number of free entries; at most one busy entry and one allocation; no allocation
with a merge; at most one entry of the S2 line; grants only to candidates; request and
operation payload stable while not taken; a FWD granted, and a half taken by the bypass, only
once every valid older target of the entry has that half granted.

Verification
------------

``dv/unit/miss/tb_axl_miss.sv`` plays the bank for the MSHR files and eviction buffers of one
manager port: it adds read targets to live entries (and checks that an entry with five offers no
sixth slot), merges write bytes into entries without waiting reads, retries FILLs as the bank
does, and writes back the merged bytes of failed or non-allocating refills; it checks every
FWD's slot, half order, target record and data, the FILL's data, merged mask, response and
``met``, and ``stat_o`` against its own model. Its half order is each target's own (critical
half first); the order of a half across the targets of an entry is checked by the file's
assertions above, in this testbench and every top-level run, and end to end by the top-level
``rd_order`` test (Test plan), some of whose writes land in the refill while reads wait.
