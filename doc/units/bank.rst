Bank pipeline
=============

``axl_bank`` is one bank of the cache: a five-stage pipeline that performs one operation a
cycle on its tag and data arrays, with the MSHR file, the eviction buffer, the write merge
buffer, a replay queue and the response queues around it. Its port list is the one of the
Interfaces chapter. Submodules (``rtl/bank``):

==========================  ====================================================================
module                      function
==========================  ====================================================================
``axl_bank_pkg``            package: operation kind and the operation record of S0 to S3 (the
                            S2 decision record and the S3 to S4 record, whose widths follow the
                            configuration, are declared in ``axl_bank`` and passed to
                            ``axl_bank_s2`` and ``axl_bank_s3`` as type parameters)
``axl_bank_front``          front end of the pipeline: ``axl_bank_s0``, the maintenance link
                            (``axl_bank_mnt``), the scrub grant, the prefetch hold,
                            ``axl_bank_s2`` and the landing buffer (``axl_bank_land``)
``axl_bank_back``           back end of the pipeline: ``axl_bank_s4``, the status
                            (``axl_bank_status``) and the prefetch refill error count
``axl_bank_s0``             S0: input queue and credit return, age stamps, replay queue,
                            arbiter, operation record of the winner (in ``axl_bank_front``)
``axl_bank_s0_arb``         S0 fixed-priority arbiter with slot checks and starvation guard
``axl_bank_arrays``         tag array, data array and PLRU with the S3 write and access
                            selection (initialization walk, FILL, S3 operation, merge buffer
                            drain)
``axl_tag_array``           1R1W tag RAM, all ways of a set in one word, a column per way
``axl_plru``                tree pseudo-LRU bits per set (flops), victim choice under a mask
``axl_bank_s2``             S1 and S2 stage registers, hazards, resource counts, tag check,
                            exclusive table, replay push, decision registered into S3 (in
                            ``axl_bank_front``)
``axl_bank_tag_check``      S2: tag SECDED check, compare, victim, decision (in ``axl_bank_s2``)
``axl_bank_hazard``         S2: set and line hazards, MSHR line table, eviction entry match
                            (in ``axl_bank_s2``)
``axl_bank_wb_share``       S2: share of the eviction entries between demand and maintenance
                            (in ``axl_bank_s2``)
``axl_bank_miss``           miss handling: ``axl_bank_s3``, the MSHR file and the eviction
                            buffer, the eviction-entry room of a FILL, the tracker status, the
                            prefetch pause
``axl_bank_s3``             S3: FILL tag and line write, MSHR allocation record and free,
                            response slots given back, S3 to S4 record and S4 registers (in
                            ``axl_bank_miss``)
``axl_replay_q``            replay queue: parked replays with wake-up events, age-ordered
                            line match
``axl_bank_land``           landing buffer: the lines of demand writes and atomics, by slot
                            (in ``axl_bank_front``)
``axl_data_array``          eight 72-bit single-port word columns, address {set, way}
``axl_bank_s4``             S4: correction, merge, write merge buffer, response queues, victim
                            line address, eviction buffer write with the merge re-check (in
                            ``axl_bank_back``)
``axl_bank_merge``          S4: SECDED correction, merge buffer forwarding, byte merge
``axl_atomic_unit``         atomic unit: set and line locks, operand words, ALU stage S5 after
                            S4 (in ``axl_bank_s4``; its own chapter)
``axl_atomic_alu``          8-byte atomic ALU (in ``axl_atomic_unit``)
``axl_wmb``                 write merge buffer
``axl_bank_rspq``           read data queue (line entries: head register and 1R1W RAM) and
                            ack queue, with reservations; takes the fill bypass
``axl_bank_init``           tag initialization walk after reset
``axl_bank_status``         sets holding a valid line, error events (one link per source),
                            prefetcher and counter events (in ``axl_bank_back``)
``axl_bank_excl``           exclusive access slot table (ports x 8 reservations, in
                            ``axl_bank_s2``)
``axl_mshr_file``           MSHR file (its own chapter; in ``axl_bank_miss``)
``axl_mshr_line``           MSHR line buffer: fill line and write line RAMs, merge on read (in
                            ``axl_mshr_file``)
``axl_mshr_refill``         MSHR refill requests: wait masks, round-robin, request register (in
                            ``axl_mshr_file``)
``axl_mshr_byp``            fill bypass: staging and output registers of a half line (in
                            ``axl_mshr_file``)
``axl_evict_buf``           eviction buffer (its own chapter; in ``axl_bank_miss``)
==========================  ====================================================================

``axl_bank`` itself declares the S2 decision and S3 to S4 records (their widths follow the
configuration) and holds four parts and their hookups: the initialization walk; the front end
``axl_bank_front`` (the sources of S0 and S0 itself, the maintenance link ``axl_bank_mnt``
with its replay queue and the scrub follow-up, the prefetch hold, S1 and S2 in
``axl_bank_s2``, which carries the operation from S1 into S3, and the landing buffer); the
arrays and ``axl_bank_miss`` (S3, the MSHR file and the eviction buffer); and the back end
``axl_bank_back`` (S4 and the status). Each part has one instance, so a new signal between
parts is wired in ``axl_bank`` and in the part that uses it. ``axl_bank_miss`` holds the
assertions on MSHR and eviction entry allocation and checks that the MSHR line buffer word in
S3 is the one of the S3 operation's entry. ``axl_bank_s2`` asserts that at most one valid way
of a set holds the line of a demand or prefetch operation (the hit vector of the tag compare
is one-hot or zero); ``axl_bank_front`` that S0 grants one source a cycle.

Pipeline
--------

::

    req (credited) ---> [input queue, 2] --+
    replay queue ------------------------+ |
    MSHR FWD / FILL ops ----------------+| |
    prefetch, drain slot -------------+ || |
                                      v vv v
   S0  arbitrate, reserve response slot, tag RAM read address
    |  edge 3
   S1  tag RAM access (all ways), pseudo-LRU bits of the set
    |  edge 4 (tag codewords and PLRU bits registered)
   S2  SECDED check || raw compare, victim, hazards, resources -> decision
    |  edge 5          (replay -> replay queue)
   S3  data array read or word write, tag write, MSHR alloc / free, merge buffer drain
    |  edge 6
   S4  correct 8 words, merge buffer forward, merge write bytes
    |  edge 7
       read data queue / ack queue / eviction buffer / merge buffer
    |  cycle 7-8: queue head on rdata_o / wack_o (from the queue storage)

Unloaded read hit (edges counted as in the Interfaces chapter): the input queue is written at
edge 2 from ``req_valid_i``; S0 arbitrates in cycle 2-3 and drives the tag RAM read address
combinationally; edge 3 loads S1; edge 4 registers the tag codewords; S2 decides in cycle 4-5;
S3 drives the data RAM in cycle 5-6; S4 corrects in cycle 6-7 and writes the read data queue at
edge 7; the head is presented in cycle 7-8 and the response crossbar registers it at edge 8.
``req_credit_o`` pulses from a register the cycle after the input queue pops.

Landing buffer
--------------

Write data is stored once: a write's line reaches the bank on the crossbar's write-data link
and waits in ``axl_bank_land`` (``axl_land_slots(Cfg)`` slots, section Depths: sixteen on
Gateway, eight on Controller; 512 data bits each in an ``axl_ram_1r1w``, on RAM macros on
ASAP7, byte masks and a valid bit per slot in flops). Seven slots let the bank take a write
every cycle (a slot is held from the grant to S4 and its free pulse); the rest cover writes
waiting in the replay queue. The command carries only the
slot (``req.land``) through the input queue, the replay queue and S1 to S4; no pipeline
register or queue holds a line for it, except the S4 line register, which S4 needs for the
MSHR line buffer data as well.

* Arrival. The crossbar grants a write only with a free slot of the bank (the slots are its
  credits) and sends the line two cycles after the command. The command enters S0 one cycle
  after it was sent at the earliest and S2 two cycles later, so the line is in the buffer before
  any stage reads it: S0 never waits for write data, and a write in the input queue holds back
  nothing behind it.
* Reads. S2 reads the slot's byte mask from the flops (the tag check of a write needs it:
  full-line writes, word masks) and starts the RAM read; S3 receives the line (data array word
  write, MSHR allocation or secondary merge, and the S4 line register for the partial-word
  merge, the atomic operand and a non-allocating write-back in S4). An operation without a line
  sees zeros.
* Free. An operation that S2 did not replay marks ``land_rel`` in its S3 to S4 record; S4 frees
  the slot unless it retries the operation on an uncorrectable word, and the free is returned to
  the crossbar as a registered pulse (a slot is held six cycles unloaded, from the grant to S4,
  plus the pulse). A replayed or retried write or atomic keeps its slot while it waits in the
  replay queue and reads its line again on its next pass.
* Deadlock. A held slot never blocks its own release. A replaying write or atomic waits for an
  MSHR, a target slot, a refill, an eviction entry, a merge buffer drain, an unlock or older
  replays of its line (below); none of these needs a new write to enter the bank. Writes that
  find no landing slot wait in the crossbar's queues, not in the bank, so reads and MSHR
  operations keep flowing; a demand read behind such a write in the same (port, bank) queue is
  younger and is not awaited by any replay.

Stages
------

S0 arbitrate
  Priority: MSHR operations (FWD and FILL, from ``op_valid_o`` of the MSHR file), the replay
  queue head, a drain slot when the write merge buffer is full (not while one is already in S1
  or S2), maintenance, demand (input queue head), prefetch, scrub. A prefetch or scrub that has
  waited 16 cycles goes ahead of demand (starvation guard). A source is eligible only if its
  response slot can be reserved: a read data queue entry for reads, returning atomics and FWD;
  an ack queue entry for writes and atomics; a FILL needs none. A new demand request also needs
  room in the replay queue for itself and every demand operation in S1 and S2, and no queued
  replay whose age stamp nears ambiguity (below). A prefetch is held (not eligible, its
  request stays at the head of the prefetch queue) while an older operation could give it a
  set hazard at S2, where it would be dropped: a demand or prefetch of the same set in S1 or
  S2, a FILL in S1 or S2 (its line is read only in S3), or a tag write of the same set in S3.
  A write or atomic at the input queue head issues like a read: its line is in the
  landing buffer before the write reaches S2. Nothing issues before the initialization walk
  is done. Demand requests get a 12-bit age stamp when they leave the input queue. Only a woken
  replay (its event has happened) is offered; parked ones do not take S0 slots.

S1 tag read
  The tag RAM returns all ways of the set; the pseudo-LRU bits of the set are registered.

S2 check, compare, decide
  Every way's entry is checked by SECDED in parallel with the compare of the raw tag and state
  bits; a way hits only when its syndrome is zero. The victim is an allowed way (partition way
  mask, minus the top ``sp_ways`` scratchpad ways, minus fill-pending ways): an invalid allowed
  way first, else the pseudo-LRU walk that turns away from subtrees without an allowed way. No
  allowed way makes the access non-allocating. The decision takes, in this order: set hazard,
  uncorrectable tag, correctable tag, line hazards, then hit or miss with resource checks. This
  is the bank's serialization point.

S3 data access
  Reads the line (hit, partial write, dirty victim) or writes whole words by column (write hit
  without partial words, FILL); writes tag state (per-way enables); allocates the MSHR
  (``alloc_valid_i``, with the victim way and the primary target) and records its line in the
  hazard unit's MSHR line table; frees the MSHR of a FILL (``free_valid_i``) the cycle the fill
  writes; takes FWD and FILL data from the MSHR file's read port (the line buffer RAMs are read
  in S2 for the operation in S2, so the word is there in S3); gives back response slots
  of operations that will not respond. When the operation leaves the data array idle, the
  lowest write merge buffer entry drains into it.

S4 respond
  Corrects the eight words, forwards newer merge buffer words of the same location, merges the
  bytes of a partial write, and writes the read data queue (a whole line with the critical half
  first, or one forwarded half), the ack queue, the write merge buffer, or the eviction buffer
  (dirty victim with its line address rebuilt by ``axl_line_addr``, uncorrectable words marked
  in ``wr_poison_i``; or a non-allocating write-back).

Operations
----------

* Read hit: line to the read data queue, OKAY (SLVERR if poisoned); PLRU update; a tag write
  only to clear ``prefetched`` (first demand hit, reported to the prefetcher). An uncorrectable
  word found in S4 retries the read from S4 (ECC handling, below).
* Write hit: whole words written by column in S3 (their copies in the merge buffer are cleared);
  with a partial word, the line is read in S3, merged in S4 and put in the merge buffer. Dirty
  set by a tag write if not already (a whole-line write also clears ``poisoned``). Ack at S4.
* Read miss: an MSHR (free count minus an allocation in S3) and, for a dirty victim, an eviction
  entry (free count minus entries taken in S3 and S4), else replay. The victim's tag is
  rewritten {new tag, fill-pending, partition}; the dirty victim is read in S3 and written to
  the eviction buffer in S4; the merge buffer entry of the victim location is dropped (after
  forwarding). The reserved read slot is given back: data comes by FWD operations.
* Write miss, allocating: MSHR with a WRITE target and the write's bytes in its line buffer; a
  whole-line write sets ``full_line`` (no refill). Acknowledged at S4 of its own pass: from here
  the MSHR is the point of coherence of the line.
* Write miss, not allocating (``alloc`` clear or no allowed way): write-back into the eviction
  buffer, merged into an unissued entry of the same line, else a new entry. S4 re-checks the
  merge target (still valid, same line, not issued) in the cycle of the write; an entry is
  always reserved at S2, so a target issued between S2 and S4 falls back to a new entry, which
  the eviction buffer does not issue before the B of the older one. An issued entry of the line
  found at S2 replays the write. Ack at S4.
* Read miss, not allocating: MSHR with ``allocate`` clear (no victim, no tag write).
* Access to a line with an MSHR (MSHR line table match): a secondary access, below.
* FWD: S3 reads the target slot and the line buffer through the read port; S4 pushes the half
  with ``rd_resp_o`` to the slot's reorder buffer slot. S3 reports the FWD done to the MSHR.
* FILL: S3 writes the whole line and the tag {tag, valid, dirty = write target or merged bytes,
  prefetched = prefetch entry not met by demand, partition} and frees the MSHR; on an error
  response no data write and the way is invalidated, and the refill error is reported to the
  error log (``AXL_ERR_FILL`` with the line address); ``allocate`` clear writes nothing. Merged
  write bytes of a failed or non-allocating entry go to the eviction buffer as a partial
  write-back (S4, a new entry). The FILL is retried (the MSHR offers it again) while a read
  target recorded after its grant waits for its FWDs, or while those merged bytes find no
  eviction entry after the operation in S4.

Secondary accesses
------------------

An access in S2 whose line matches an MSHR entry (line table, or the allocation in S3) meets the
entry after the exclusive check. While that entry is allocated in S3 or is in its FILL in S3 the
access replays for one cycle. Otherwise (state from ``stat_o`` of the MSHR file, corrected for
a target added in S3; the line counts as in the buffer only while no read target is valid or
being recorded, and with the whole line in and a target waiting no slot counts as free, so the
entry's reads see each half in the order they reached S2):

* read with both halves in the buffer and no read target waiting: answered from the buffer in
  its own pass (S3 reads the line, S4 pushes it, critical half first), within the hit latency;
* read with a free target slot: recorded (``tgt_add``); its halves come by FWD operations as they
  land, critical half first; the reserved read slot is given back;
* read without a free slot (five reads waiting, or the whole line in with a target still
  waiting): replays, waiting for a slot;
* write: merged into the line buffer under its byte mask and acknowledged (OKAY, EXOKAY for an
  exclusive with its reservation), also while read targets wait (architecture, decisions:
  writes merge at the decision and are acknowledged at once); fill beats never overwrite merged
  bytes and the FILL writes the line dirty. A read target recorded before the write returns
  the write's bytes in a half that is forwarded after the merge (MSHR file chapter, order
  within an entry);
* prefetch: dropped; atomic: replays (the atomic branch of the decision).

Each demand access met in an MSHR allocated by a prefetch reports ``AXL_PF_EVT_HIT_INFL`` to the
prefetcher and pulses ``evt_pf_late_o`` once, at S3 of the pass that records, merges or answers
it; such a line is filled without ``prefetched``. ``evt_pf_issued_o`` pulses for a prefetch
allocation, ``evt_pf_useful_o`` for the first demand hit on a prefetched line. A secondary access
(recorded as a target, merged into the MSHR line buffer or answered from it) counts as a miss in
``evt_miss_o`` and is reported on the demand event ``dem_evt_o`` as a miss, so every demand access
counts once, as a hit or as a miss; the stream prefetcher's event of a secondary access is only
the ``AXL_PF_EVT_HIT_INFL`` above (none on a demand MSHR).

* Prefetch: a read with no target; a hit is dropped; a miss allocates only while free MSHRs
  (minus an allocation in S3) exceed ``pf_mshr_reserve`` and an allowed way (and an eviction
  entry for a dirty victim) exists, else it is dropped; it never replays.
  ``pf_pause_o`` = free MSHRs at or below the reserve.
* Atomics (Atomic unit chapter): a hit on a valid, not poisoned line reads the line in S3,
  returns it in S4 (AtomicLoad, Swap, Compare) with the ack, and writes the result into the
  merge buffer from the ALU stage S5; the tag is written only when the line becomes dirty or
  loses ``prefetched``. A miss allocates an MSHR with no target and replays; a refill of it
  that fails downstream wakes it with the refill's error, which it answers at its next pass
  without writing; a poisoned line answers SLVERR and writes nothing; an uncorrectable word found in S4 retries the atomic from
  S4 as it does a read (ECC handling).
* Scratchpad window accesses (``scratch``): served at ``sp_way`` of the set without tag compare.
* Exclusives: at S2 a performed exclusive read records its (port, slot) line, and one answered
  SLVERR (poisoned line, uncorrectable tag) clears that entry instead. One that S2 records at an
  MSHR of its line (the miss that allocates it, a read target, an answer from the line buffer)
  is answered with the refill's response, which is known only at the FILL: its entry is marked
  pending, and the performed FILL of the line clears the pending entries of its line when the
  refill failed downstream (SLVERR or DECERR: those reads were answered with the error) and
  clears only their pending mark otherwise (the FILL comes after every read recorded at its
  MSHR, and an access of the line in S2 during the FILL's S3 replays). An entry recorded from a
  resident line is not pending, so a failed refill of the line later does not end it; every performed
  write of the line (hit, allocating or non-allocating miss, scratchpad, and an atomic)
  clears every entry of its line; an exclusive write without a valid matching entry is dropped
  with OKAY, with one it is performed and acked EXOKAY (a miss is written back without
  allocation, so the EXOKAY ack comes from S4).

Depths
------

Every queue and buffer depth of the bank is a function of the configuration, evaluated at
elaboration and checked there (``axl_bank``): the replay queue and the landing buffer in
``axl_pkg`` (the request crossbar counts the landing slots as its write credits), the others in
``axl_bank_pkg``. Per-way and per-set structures (tag checks, victim choice, pseudo-LRU bits,
the valid set bits) and per-MSHR and per-eviction-entry structures follow ``num_ways``,
``sets_per_bank``, ``num_mshr`` and ``num_wb`` directly; the exclusive slot table has the
specification's eight reservations per port.

=====================  =====================================================  ===  ===  ===
depth                  function                                               GW   MP   CT
=====================  =====================================================  ===  ===  ===
replay queue           4 + min(6, max(2, num_mshr / 2))                       10   8    6
landing slots          min(16, ceil(7 x min(512, num_ports x port_data_w)     16   14   8
                       / 512) + replay queue)
read data queue        8                                                      8    8    8
ack queue              as the read data queue                                 8    8    8
write merge buffer     4                                                      4    4    4
maintenance replay     2 + min(2, max(1, num_wb / 2))                         4    4    3
scrub follow-ups       2 (the specification's two a bank)                     2    2    2
=====================  =====================================================  ===  ===  ===

(GW Gateway, MP Midpoint, CT Controller.) What each depth covers:

* Replay queue. It must always take every demand operation in S1 and S2 (either may replay) and
  in S3 and S4 (a read or atomic may be retried from S4 on uncorrectable data): four entries,
  ``AXL_RQ_INFLIGHT``, which S0 keeps free before it issues a new demand request. The entries
  beyond them hold parked replays, so that hits pass misses that wait. Replays wait mostly for an
  MSHR or a target slot, so the parked entries grow with the MSHR count, one per two MSHRs, at
  least two and at most six: with more, the MSHRs rather than the queue hold the misses back, and
  a request waiting in the input queue costs nothing.
* Landing slots. A write that does not replay holds its slot from the crossbar's grant to S4
  and the registered free pulse, seven cycles (``AXL_LAND_HOLD``). The write line bandwidth of
  all requester ports together is ``num_ports x port_data_w`` bits a cycle, at most a line a
  cycle (the bank takes one operation a cycle), so the flow needs that fraction of a line times
  seven slots (seven on Gateway, two on Controller). A write parked in the replay queue keeps
  its slot, so one more slot per replay queue entry keeps parked writes from cutting the flow.
  Sixteen is the slot index's limit. Fewer slots never deadlock: a write without a slot waits in
  the crossbar, and a held slot never waits for a new write.
* Read data queue. S0 reserves a slot for every operation with a read response, and the slot is
  held from S0 until the last half of the line has left: at least five cycles to the push at the
  end of S4 and two on the link, seven. Eight slots let S0 issue a read every cycle while the
  link drains, in every configuration: sized by the requester ports' R bandwidth instead (three
  slots on Controller), the reads are throttled at S0, S3 is left idle more often, and merge
  buffer entries drain before the reads that should take their words arrive (Controller's
  ``merge`` test then misses its goal). The entries behind the head are in a RAM on macros (from
  1,024 bits on), so the depth costs almost no cells; the head register and the counters do not
  depend on it.
* Ack queue. A write is answered at the same point of the pipeline as a read and its ack leaves
  in one link cycle where a line takes two, so the read data queue's depth covers it.
* Write merge buffer. An entry collects the partial writes (and in-place corrections and atomic
  results) of one location until a drain slot writes it into the array, and reads of the
  location meanwhile take its words from the buffer. Four entries in every configuration: with
  two (one per port on Controller), Controller drains its entries before the reads of the
  top-level test ``merge`` arrive (47 reads served from the buffer where the test asks for 64,
  and none of 24 in its strict part), so the buffer does not shrink with the ports. Fewer
  entries would cost drain slots and forwarding, never correctness: S2 reserves an entry for
  every partial write and atomic.
* Maintenance replay queue. It must take the maintenance operations in S1 and S2 (either may
  replay): two entries, kept free before a link operation is taken. Parked operations wait
  mostly for an eviction entry (a clean of a dirty way): one parked entry per two eviction data
  slots, at least one, at most two.
* Scrub follow-ups. The specification's two a bank in every configuration: each scrub step in S1
  to S4 keeps one, so more would only let a patrol at interval 1 run without waiting.

Line storage (MSHR line buffers, eviction data slots, landing buffer, read data queue, the
pseudo-LRU bits) goes onto RAM macros from 1,024 bits on (``AXL_BANK_FLOP_MAX_BITS``, the RAM
wrappers' ``FlopMaxBits``), not only above the flow's 4,096-bit limit on flop arrays: a flop
array costs about three cells a bit (the flop, its write enable and the read multiplexer), a
macro one cell, at about the same area for these shapes (a 4 x 512-bit array: 2,048 flops and
their multiplexers, or twelve 32 x 46 register files). The RAMs whose word is always taken in
the cycle after the read (tag and data arrays, landing buffer, MSHR line buffers, eviction data
slots, pseudo-LRU bits) have no hold register (``Hold`` = 0 of the wrappers); the read data
queue copies the RAM's head word into its head register when the head does not pop in that
cycle.

Configuration. The bank registers ``cfg_i`` once (``cfg_q`` in ``axl_bank``) and every part but
the MSHR file's prefetch reserve reads the register. The configuration is quasi-static: software
changes partition masks, hash masks (locked while a line is valid) and error injection fields
between accesses, and partition control changes the scratchpad ways with steps of several
cycles around each change (closing ways to allocation before the clean walk, whose first
operation reaches S2 at least four cycles later; shrinking the window four settle cycles before
its drain), so a change seen one cycle later changes no outcome. The register takes the
register block's wiring out of the S2 decision, whose partition way masks select the victim and
the replay queue entry.

Hazards and replay
------------------

An operation in S2 replays when:

* an older operation in S3, S4 or one cycle past S4 writes tag state of its set (its tag read
  was issued before that write took effect; the 1R1W RAM returns old data for a same-cycle
  read);
* an older operation in S3 or S4 puts a partial write of the line into the merge buffer or a
  write-back of the line into the eviction buffer (not yet visible in their state);
* the line has an older entry in the replay queue, or an older replayed operation is in S1;
* an MSHR holds the line;
* an atomic of the same set is in S3 (set lock, replayed as a set hazard), or the operation is a
  write of the line of an atomic in S4 (line lock, replayed until the line unlocked event): see
  the Atomic unit chapter;
* the operation is a write and an older demand read or atomic of the line that checks for
  uncorrectable data (``ue_chk``, ECC handling) is in S3 or S4: that older access may still be
  retried from S4, and the write must not be performed before it (one cycle). A younger atomic
  is not held: it reads the same uncorrectable word in its own S4 and is retried behind the
  older access, having written nothing;
* a needed MSHR, eviction entry or merge buffer entry is missing;
* it meets an MSHR of its line that cannot take it (above).

Replay with wake-up. A replaying operation is parked in the replay queue with the event it
waits for, chosen at S2: the next cycle (set hazard, tag correction, an older buffer write of
the line in S3 or S4, an MSHR in allocation or FILL), an older replay of its line leaving the
queue (order hazard), an MSHR freed, a target slot freed (FWD done or MSHR freed), the FILL of
its line performed, an eviction data slot or tracker entry released, a merge buffer drain, or
its line unlocked (``lock_rel_valid`` with the line, from the atomic unit). An event in
the push cycle counts. A read or atomic retried from S4 on an uncorrectable word (ECC handling)
is pushed by S4 with its own age stamp and the next-cycle event, beside a push from S2 in the
same cycle: the queue has two push ports, and the S4 entry, being older, is a predecessor of an
S2 entry of the same line pushed with it. Every entry also waits for the older entries of its
line in the queue (recorded at its push, and again when an older operation of its line is
pushed after it), and is not offered while an older replayed atomic of its line is in S1 or
S2: that atomic may replay again on the set lock, and the entry would only meet it and take an
S0 slot. Same-address atomics leaving the queue then follow each other at three cycles. The
hold is kept in two flags per entry (an older atomic of its line in S1, in S2), registered:
a replayed operation always leaves this queue, so the atomic entering S1 is the entry popped
in the cycle, and the entries it holds are those with it among their predecessors (or, for an
entry pushed in that cycle, in its line match); the S1 flag moves to the S2 flag at the next
edge, and an entry pushed beside an atomic in S1 compares its line and age with that atomic
(registers on both sides). The offer therefore depends on registers only, not on a compare
with the S1 and S2 records in the same cycle (that compare lay on the path from the S2 record
through the offer and the S0 grant into the response reservations and the scrubber).
Only woken entries are offered to S0 (round-robin among them) and they go ahead of new
requests; parked entries take no S0 slot, so hits to other lines pass them. A new request to a
line with an older queued replay replays behind it (order hazard), so a younger access never
overtakes an older one to the same line (ordering rules 1 and 2 of the architecture).

Partition waits (Bandwidth regulation chapter): a miss of a partition held by its hard limit
parks with ``AXL_WAIT_WIN``, woken by the window start or as soon as its partition is no
longer held; a miss of a partition at its MSHR quota parks with ``AXL_WAIT_QUOTA``, woken when
an MSHR of that partition is freed in the bank. S2 checks the hold and the quota in the miss
branch of its decision, after the hazards and before the MSHR count. Woken entries of boosted
partitions are offered first, those of demoted ones last; a demoted entry that
``AXL_BW_DEMOTE_AGE`` (16) younger demand requests have passed (age stamps) is offered as a normal
one, so a soft limit never starves a miss.

Queue depth: ``axl_replay_depth(Cfg)`` (section Depths): 10 entries on Gateway, 8 on Midpoint,
6 on Controller. S0 issues a new demand request only while the queue can take it, every demand
operation in S1 and S2, and every demand operation in S3 and S4 that may still be retried from
S4 (``ue_chk``), so a push always finds an entry; parked entries beyond that space make new
demand requests wait in the input queue, not replay. The queue does not need an entry per
MSHR target: an access that finds no slot replays again when woken.

Beyond that depth the queue holds ``AXL_BW_HOLD_ROOM`` (6) entries used first by partition
waits: up to six of them leave the demand depth to the other partitions (Bandwidth regulation
chapter, Isolation); the room check counts every entry against the physical depth.

No replay waits forever: each wait event is produced by work that does not depend on the
parked operation. An MSHR in use always completes: its refill returns (the manager accepts R
always), FWDs need only a read data queue entry (freed as the response links drain), and a
FILL retry needs only a FWD or an eviction entry, which frees after its W beats or B. Eviction
entries free by memory B responses; the merge buffer drains by S0 drain slots when full; a
lock is released when its atomic completes. The state an S2 decision reads is registered, so
an event that changes it is seen either by that decision or in its push cycle. The
oldest same-line entry waits for no other entry, so order waits end. Age stamps: a parked entry
whose stamp falls half the 12-bit range (less 64) behind the stamp counter stops new requests
from being stamped until it leaves, so age comparisons stay exact; the entry's event does not
depend on new requests.

A prefetch that meets a hazard is dropped.

Ordering
--------

Accesses to one line are performed in the order they reach S2; a read waiting as an MSHR target may
return the bytes of a write that reached S2 after it (MSHR file chapter, Targets). Tag state read
in S2 is never stale (set hazard). Data array accesses are in pipeline order, and S4 reads the
merge buffer after every older insert, so reads see older partial writes. A whole-word write that
follows a partial write to the same line still in S3/S4 replays, so no older merge buffer word can
later overwrite it. A miss's refill is held by the MSHR file behind a valid eviction tracker entry
of the same line (until its B); the window before the entry is visible is covered by the set hazard
(dirty victims) and the S3/S4 line check (write-backs). Two write-backs of one line reach memory in
order: the eviction buffer issues an entry only when no older entry of its line waits for its B
(its chapter).

Response reservation
--------------------

Each queue keeps a reservation count: queue entries plus operations between S0 and S4 that will
push. S0 takes a slot when it issues an operation that answers; S3 gives it back for one that
will not (a miss, a replay, a FILL without a write target); S4 gives back the slots of an
operation it retries (ECC handling); a pop gives it back. The read data
queue holds ``axl_bank_rdq_depth(Cfg)`` lines and the ack queue as many acks (section Depths:
8 in every configuration), so a push always finds room and the response links
never stall the pipeline.

ECC handling
------------

* Tag: a correctable entry is written back corrected and the access replays (TAG_CE); an
  uncorrectable entry invalidates its way and the access gets SLVERR (TAG_UE). Scratchpad ways
  are not checked.
* Data, correctable: the word is corrected in the response; for a read hit the corrected words
  are written back in place through the merge buffer when it has room no younger write needs
  (DATA_CE).
* Data, uncorrectable, met by a demand read hit or an atomic hit of a cached line that is not
  poisoned (S2 marks such an operation ``ue_chk``, with ``ue_dirty`` = the line's dirty bit in
  that pass). S4 finds the uncorrectable word (in the array or a poisoned merge buffer word),
  reports DATA_UE with the line address, the word and its syndrome, pushes nothing to the
  response queues, gives back the operation's response slots, writes no atomic result, and
  retries the operation: it goes into the replay queue with its age stamp and the flags
  ``ue_retry`` and ``ue_dirty``. When it reaches S2 again and still hits the line (not
  poisoned):

  - clean at the first pass (``ue_dirty`` clear): the way is invalidated (tag write) and the
    operation replays once more (next cycle) without the flag; that
    pass misses and the line is fetched from memory as for any miss, so the access is served
    with correct data and no error response. A clean line whose only change was the atomic's
    own dirty bit counts as clean: the result was never written.
  - dirty at the first pass: the line is marked ``poisoned`` (tag write) and the operation is
    answered SLVERR (read data and, for an atomic, the ack) without reading the array again, so
    the error is counted once. From then on every read and atomic of the line answers SLVERR
    and writes nothing, until the line is invalidated or wholly overwritten: a whole-line write
    clears ``poisoned``; a partial or whole-word write keeps it (a partial write merged over an
    uncorrectable word also keeps that word poisoned in the merge buffer).

  The words of a poisoned line are not checked again: an operation that reads a line which is
  poisoned at its S2 (a read, an atomic, a partial write, a patrol scrub, a maintenance clean,
  the line as a dirty victim) reports no data error from S4 and corrects nothing in place (S2
  marks it ``vic_poison``, the line read is poisoned). Every error event is counted (the error
  log's rule), and the event of a poisoned line is the one that poisoned it: the line is then
  known bad as a whole, its reads answer SLVERR whatever its words hold, and its write-back
  poisons every word, so finding its words bad again adds nothing but a count that grows with
  every access and every scrub pass and an error interrupt that returns after each log clear.
  A poisoned line therefore counts once, whatever is done with it until it is written whole or
  invalidated.

  A flagged operation that misses (the line was evicted meanwhile) or meets an MSHR of its line
  is served as any other access; one that meets a hazard replays with its flags. Writes of the
  line that reach S2 while such an access is in S3 or S4 replay for a cycle
  (hazards above), and later ones find the retried access in the replay queue (order hazard), so
  the retry keeps the order of the line's accesses; a younger read of the line may pass it
  (reads do not change the line) and is itself retried if it meets the same word.
  Reads answered from an MSHR line buffer and scratchpad accesses do not check: an
  uncorrectable word of a scratchpad way answers SLVERR.

  Events on a poisoned line. The specification's rule: a line with an uncorrectable error is
  marked so that reads return SLVERR until it is invalidated (requirements, ECC and scrubber),
  and a write of the whole line also clears it (architecture, ECC, scrubber, error log). It
  names no other event that clears the mark, so every other event keeps it, and the bank does
  what a user of that rule expects, line by line:

  - read, exclusive read: SLVERR on every beat; an exclusive read takes no reservation, so the
    exclusive write that follows fails (OKAY, nothing written);
  - exclusive write with a reservation taken before the line was poisoned (poisoning is no
    write, so the reservation stays): performed, EXOKAY; a failed one writes nothing; either
    way the line stays poisoned unless the write covers the whole line;
  - atomic: SLVERR on B and on every R beat, nothing written, the line lock not taken;
  - partial or whole-word write: performed (OKAY), the line stays poisoned; a partial write
    merged over an uncorrectable word keeps that word poisoned in the merge buffer and in the
    array after the drain;
  - write of the whole line (hit, or a miss that allocates without a refill): clears
    ``poisoned``, the line is good from that write on;
  - eviction (the line dirty): written back with every word poisoned (WUSER), so memory keeps
    the error; the line is then not in the cache;
  - refill of a line written back with poison: memory answers SLVERR on the poisoned beats
    (the DRAM model returns SLVERR for a beat that covers a poisoned byte), the refill fails
    downstream, every read target and an atomic waiting for it answer SLVERR and the line is
    not allocated (Memory-side manager chapter); a partial write that allocated the miss is
    written back with its strobes, which clears the poison of those bytes only, so the line
    still answers SLVERR; secondary writes merged into that MSHR go to memory the same way,
    and a whole line of them clears it there;
  - maintenance clean: written back with every word poisoned, the line stays valid, clean and
    poisoned (reads SLVERR; a later eviction writes nothing, memory already holds the poison);
  - maintenance invalidate or clean-and-invalidate: the tag entry is written invalid, which
    clears ``poisoned``; an invalidate discards the dirty data, so the next read returns
    memory's copy (SLVERR again only if memory holds poison from an earlier write-back);
  - scratchpad split: the way is cleaned and invalidated first (the line goes to memory
    poisoned), then zeroed with valid check bits; scratchpad accesses are not poisoned, an
    uncorrectable word of a scratchpad way answers SLVERR on its own;
  - patrol scrub: a poisoned line is not checked again and not reported.

  A long stress run (stress_err, seed 6 of the longer list, Midpoint) once answered
  exclusive reads, writes and atomics of a line of live traffic SLVERR from a point on, where
  the reference model expected EXOKAY or OKAY. The cause was in the test, not in the bank:
  while the test kept the bank free of traffic to inject an uncorrectable word into a line of
  its own, another port's write into the line of an exclusive pair, checked against the quiet
  bank before it waited for room on its port and sent after, reached the bank; its partial
  write was merged and drained from the merge buffer, the armed injection landed in that line
  (data array write, word 5), the next read found the word, the line was dirty and became
  poisoned. From then on the bank answered exactly as above (no write of the whole line and no
  invalidate followed; the eviction wrote it back poisoned; its refills failed), which is the
  specification's behaviour; the reference model had not been told of that poisoning. The
  stress test now checks a transaction against the quiet bank in the cycle it is sent. The
  directed test poison_events runs the same sequence (an injection taken by a merge-buffer
  drain of a live dirty line) and the events above on every bank.
* Victims: a dirty victim is written back with its uncorrectable words poisoned (WUSER on the
  beats that carry them, DATA_UE reported with the victim's line address); a victim whose line
  is ``poisoned`` is written back with every word poisoned, so that memory keeps the error
  until the line is written again, and reports nothing (its error was counted).
* Error events: one link per source (``err_valid_o[AXL_ERR_SRCS]``, ``err_o``, in
  ``axl_err_src_e`` order), registered in ``axl_bank_status``, so that every event of a cycle
  reaches the error log: tag check (S3: TAG_UE, or LOST_DIRTY when the uncorrectable entry's raw
  state bits read valid and dirty, else TAG_CE; set, way, line address, syndrome), data
  correction (S4: DATA_UE before DATA_CE, the first such word of the line with its syndrome;
  nothing for a line that is poisoned),
  write-back response (WB, line address) and refill response (FILL, line address).
* A correctable word is not written back in place when a younger whole-word write in S3
  writes that word of the same location in the same cycle: the corrected old value would
  later drain over the new data.
* Error injection for test (``cfg_i.inj_*``, the ERR_INJ register): while ``inj_bank`` names
  this bank and a field asks for one or two bits, the next tag write other than the
  initialization walk inverts the valid bit (and the dirty bit) of the entry of its lowest
  written way, and the next data array write data bit 0 (and 1) of its lowest written column
  (the codewords are {check, data}, so these are codeword bits); addresses, enables and timing
  are
  unchanged. ``axl_bank_arrays`` pulses ``inj_tag_done_o`` / ``inj_data_done_o`` the cycle
  after and injects nothing more until the field has been 0 (the register block clears it on
  the pulse), so one arming injects once.

Write merge buffer
------------------

``axl_bank_wmb_depth(Cfg)`` line entries (section Depths: four in every configuration) keyed
by data array location {set, way}: 64-bit words with a word mask.
S4 inserts merged words, coalescing into the entry of its location (an insert that meets the
entry draining in the same cycle takes a new entry); a second insert port takes the result word
of an atomic from S5 (the two never carry one location in a cycle). Reads, victims and partial writes get its
newer words in S4. S3's whole-word writes clear their words from the entry. An allocating miss
drops the entry of its victim location in S4. The lowest entry drains when S3 leaves the data
array idle; when the buffer is full, S0 issues empty drain slots. S2 reserves an entry for every
partial write and atomic (free entries minus partial writes in S3 and S4 and atomics in S3 to
S5).

Line unlocked event
-------------------

``lock_rel_valid`` with ``lock_rel_la`` (signals of ``axl_bank``, from ``axl_atomic_unit``):
a one-cycle pulse with the line address in the cycle after the last cycle of an atomic's line
lock (the atomic is in S5 and its result is written into the merge buffer at the end of that
cycle). Every write replayed on that line lock was pushed into the replay queue before the
pulse (in the cycle the atomic was in S4) with the line unlocked event; the pulse wakes it for
the next cycle, when the result is in the merge buffer. The set lock lasts one cycle and is a
set hazard for the replay queue (next-cycle event), so that same-address atomics keep their one
per four cycles.

Which wait a write of a locked line records: an atomic hit of a cached line is a read that S4
may retry on an uncorrectable word (``ue_chk``), so a write of its line in S2 while the atomic is
in S4 also meets the hazard of a write behind such an access, which the decision takes before
the lock (line hazards first) and parks with the next-cycle event: it re-enters S0 the cycle
after its push and reaches S2 three cycles later, after the result's write. In the cache the
line lock is therefore never the recorded wait. A scratchpad atomic is not retried from S4 (it
answers SLVERR on an uncorrectable word), so a window write two cycles behind it waits for the
line unlocked event; the top-level test ``sp_lock`` makes such writes (it counts the pushes with
this event and fails without one).

Initialization
--------------

After reset ``axl_bank_init`` writes every set with invalid entries carrying valid check bits,
one set a cycle (``sets_per_bank`` cycles); ``init_done_o`` then rises. The arbiter grants
nothing before. The walk also clears the pseudo-LRU bits of each set (they are in a RAM, written
under a bit mask: an update writes only the nodes on its way's path, so it needs no read).

Valid lines (``valid_any_o``, STATUS.VALID_ANY, which locks the hash masks). ``axl_bank_status``
keeps one bit per set, set while the set holds a valid cached line, and a count of the sets
whose bit is set; ``valid_any_o`` is that count not zero. The bits follow the tag writes, one a
cycle: a FILL that writes its line sets its set's bit; every other tag write is decided in S2
from the whole set, checked without a set hazard, so the S3 operation gives its set's state
after the write: a way written takes its new entry's valid bit, a way not written the valid bit
S2 checked (corrected where it was correctable). An uncorrectable entry is always written
invalid by that decision, so its set's bit never depends on what its lost bits held; scratchpad
ways, whose entries are not checked, do not count. A count of valid lines kept by adding fills
and taking off invalidated ways cannot follow an uncorrectable entry: its raw valid bit is what
the error may have inverted (the two-bit injection inverts exactly it), so the count would rise
by one for each valid line lost that way and fall by one for each invalid entry read back
valid, and a count that reached zero with lines still valid would let a hash mask write through.
The set bits are exact whatever the error: a set's bit is 1 exactly when a way of it holds a
valid line. Assertions: one update a cycle, the count within 0 and ``sets_per_bank`` and equal
to the number of set bits. Cost: ``sets_per_bank`` flops (256 on Gateway).

Maintenance operations
----------------------

Operations of the maintenance engine (``mnt_op``, Interfaces chapter) enter S0 through
``axl_bank_mnt`` and run through the pipeline as operations of kind ``MNT``, one tag access
each, decided at S2 by ``axl_bank_mnt_check`` (in ``axl_bank_s2``).

Source and arbitration. ``axl_bank_mnt`` offers S0 a woken entry of its maintenance replay
queue first, else the link's operation; ``mnt_ready_o`` is the grant of a link operation. A link
operation is offered only while the queue has room for it and for every ``MNT`` operation in S1
and S2, so a push from S2 always finds an entry. The S0 arbiter gives maintenance a guaranteed
share, not strict priority: when maintenance and a demand request are both eligible, they take
turns (maintenance after a maintenance grant yields to demand once); maintenance is below MSHR
operations, demand replays and drain slots, above prefetch and scrub. The eviction entries are
shared the same way (Share of the eviction entries, below). A maintenance operation
needs no response slot. The tag read address of a ``BY_LINE`` operation is the set of ``la``,
of the others ``set``.

Scope at S2. A way is in scope when it is not a scratchpad way and: ``BY_LINE``, it holds
``la`` (valid, tag match); ``BY_WAY``, it is way ``way``; ``BY_PART``, it is valid with
partition ``part``; ``BY_SET``, always; ``BY_TAGS``, it is valid with a tag within ``tag_lo``
to ``tag_hi``. A way **needs work** when it is in scope and valid and dirty (CLEAN), or valid
(INVAL, CLEAN_INV); for ``BY_WAY`` with INVAL or CLEAN_INV (the split), the way is always
written, whatever its state. The entries are checked by SECDED as for a demand access, with the
same precedence: a set hazard replays (next cycle); uncorrectable entries of the set are
invalidated and reported (TAG_UE, LOST_DIRTY) and correctable ones written back corrected
(TAG_CE); in both cases the operation replays to act on the corrected set.

Waits. The operation replays, parked until the event, when:

* the scope may hold a line whose refill is outstanding: ``BY_LINE``, an MSHR holds ``la``;
  the other selections, an MSHR holds a line of the set (the MSHR line table's set compare), or a
  fill-pending way is in scope. Event: an MSHR freed (a FILL performed). An MSHR allocated or
  filled in S3 is a set hazard (its tag write), retried next cycle. This covers write bytes merged
  into a refill that will be written back by its FILL (a non-allocating or failed refill);
* an atomic of the set is in S3 (the set lock, a set hazard), or, for the zero write, an atomic
  is in S4 or S5 (next cycle);
* the chosen way needs a write-back and no eviction entry is left for it after the operations
  in S3 and S4 (below). Event: an eviction data slot or tracker entry released, or a wake of
  the share (below).

Share of the eviction entries (``axl_bank_wb_share``, in ``axl_bank_s2``). Demand and prefetch
operations (the demand class) and maintenance operations take eviction entries at S2. Demand
replays win S0 over maintenance, and a clean of dirty lines waits for an entry almost always,
so either class left to take entries as they come, or given the last one whenever it waits,
would starve the other. A class *wants* an entry while one of its operations is parked for one
(in the replay queue or the maintenance replay queue, woken or not) and for three cycles after
it leaves its queue (its way through S0 to S2). Any entry but the last one left goes to
whichever class comes. The last one left, while the other class wants an entry, goes to the
class whose turn it is, and a class that takes an entry gives the turn to the other (a
register). So while both want entries they take the last one in turns, each at most once
between two grants of the other (assertions ``a_dem_run_bound`` and ``a_mnt_run_bound``), and a
command keeps at least every other contended entry beside a stream of dirty misses.

Within the demand class the entries go in age order, so that no miss waits for an entry taken
by a younger one (a new request that reaches S2 in the cycle after a release, or a woken replay
that the replay queue's round-robin offers first). The entries the class may take are those
left, less the last one while maintenance wants one and holds the turn; the S2 operation takes
one only if more of them are left than there are older demand operations waiting for one
(``a_dem_take_order``): those parked in the replay queue with ``AXL_WAIT_WB`` and those woken
and on their way to S2. The replay queue counts its entries parked for an entry whose age stamp
is older than that of the operation in S1 and registers the count (``wb_older_o``), so that it
is ready when that operation is in S2, without a compare on the decision path; the count
includes the entry popped in that cycle (in S1 while the counted operation is in S2). S2 adds
the operation it parked in the cycle before, when that one is older (a register). Assertion
``a_wb_older_exact`` (in ``axl_replay_q``) checks the sum against the count made with the S2
operation's own stamp. A prefetch takes an entry only while no demand operation wants one.

So a miss whose victim is dirty, with k older demand operations waiting for an entry, is passed by
at most k + 1 maintenance grants of the last entry, and by no younger demand operation: with entries
released one at a time it takes at the latest the (2k + 2)-th one released after it parks, whatever
the length of the command, and memory's responses alone release entries: while every tracker entry
is in use, each is released within one write-back round trip (its allocation after the release, the
AW, the W beats of at most the other data slots' lines and its own, the memory latency and the
largest B delay). This holds for every command of the engine: range, set and way, partition and
whole-cache cleans and clean-and-invalidates, the scratchpad split's walk and the way power-off
walk.

A refused operation is parked until an entry is released, until the class that had the turn
stops wanting one while an entry is left, or until a demand operation that younger ones left
entries to reaches S2 and neither takes an entry nor parks for one again (another hazard or
resource, or a victim no longer dirty) while one is left for the demand class (a register: the
cycle after its S2). Each of these wakes the parked operations, so a refusal never outlasts the
claim it was refused for.

Action, one way per pass. The lowest way that needs work is acted on:

* CLEAN of a dirty way: S3 reads the line; S4 writes it to the eviction buffer as a dirty
  victim is written (line address from tag, set and bank; newer merge buffer words forwarded;
  uncorrectable words poisoned); the tag entry is rewritten with ``dirty`` clear (the line stays
  valid, its merge buffer words stay and drain later).
* CLEAN_INV of a dirty way: the same write-back, and the tag entry is written invalid (all state
  bits clear, so ``poisoned`` too); the merge buffer entry of the location is dropped in S4
  after the forwarding. Of a clean way: only the invalidation.
* INVAL: the tag entry is written invalid and the merge buffer entry of the location dropped;
  dirty data is discarded; ``poisoned`` is cleared.
* ``zero`` (``BY_WAY`` with INVAL): in addition, S3 writes all eight words of the way zero with
  valid check bits (a whole-word write of every column, which also clears the merge buffer words
  of the location).

If another way of the set still needs work after this one, the operation replays for the next
pass (event: next cycle; the tag write just made is a set hazard for three cycles, so the next
pass finds it). The set's valid bit follows the tag write (Initialization, valid lines).
``mnt_done_o`` pulses, from a register, the cycle after S4 of the pass that leaves nothing to
do: the write-back of that pass (if any) then holds its eviction tracker entry.

Maintenance replay queue. ``axl_bank_mnt_depth(Cfg)`` entries (section Depths: four on
Gateway, three on Controller; ``axl_mnt_op_t`` and the event), separate from the
demand replay queue: maintenance operations are not ordered against demand requests by age
stamps (an access that reaches S2 before the operation is covered by the command's semantics,
one after it is served on the new state), and they carry no write data. A woken entry is
offered to S0 (lowest index first); the event of the push cycle counts. Every event is produced
by work that does not depend on maintenance (refills complete, eviction entries drain by
memory responses), so no operation waits forever.

Scrub operations. A patrol scrub (``scrub_i``, granted by the S0 scrub slot, ``scrub_ready_o``
is the grant) runs as a maintenance operation of the internal scrub kind on its set and way.
S2 checks every tag entry of the set as a demand access does (correctable entries written back
corrected, uncorrectable ones invalidated, both reported); without tag errors, a valid way or a
scratchpad way has its line read in S3 and checked in S4 like a read hit: correctable words
corrected in place through the merge buffer and reported (DATA_CE), uncorrectable words
reported (DATA_UE), the error's line address rebuilt from the way's tag (for a scratchpad way
the error log replaces it with the word's window address, Partition control chapter). An
invalid way has its
tag entry checked only. A scrub never replays and never pulses ``mnt_done_o``: one that meets
a set hazard or a tag error is dropped after the tag check's corrections, and the next pass
checks the way's data.

An uncorrectable word found by the scrub of a valid cached way (not a scratchpad way) applies
the uncorrectable-data policy of the ECC section to its line in a second pass, since the word
is known only in S4 and the tag is written from S2. S4 puts the line (address rebuilt from the
way's tag) and the way into a free entry of the scrub follow-up queue of the maintenance source
(``AXL_BANK_FIX_DEPTH``, two entries in every configuration, ``FixDepth`` of
``axl_bank_mnt``); S0 offers the lowest armed entry ahead of the maintenance replay queue and
the engine's link, as a scrub of kind ``BY_LINE`` on that line and
way, one entry at a time from its S0 grant to its S2 (so the S2 outcome always belongs to the
entry in flight). Its S2 acts on the way only when it still holds the line, valid and not
poisoned: a clean line is invalidated (tag entry written invalid, merge buffer entry of the
location dropped in S4), so the next access fetches it again; a dirty
line is marked ``poisoned`` (tag write), so reads and atomics answer SLVERR and its write-back
poisons every word. It reads no data and reports nothing (S4 of the scrub reported DATA_UE). A
follow-up that meets a set hazard or a tag error takes the tag check's corrections and is armed
again. Ordering: a demand write whose set is being scrubbed in S3 or S4 replays for a cycle
(it could overwrite the bad word after the scrub read it), and a demand write or performed
atomic of the line decided in S2, or a FILL of the line, while the follow-up is armed drops it
(the line was changed: the next patrol pass checks it again); so the follow-up never acts on
data newer than what the scrub read. Room: every uncorrectable line a scrub finds gets its
follow-up, in the pass that finds it. A scrub step may arm an entry in its S4, so S0 takes a new
step (the scrub slot is eligible) only while the free entries exceed the scrub steps in S1 to
S4 (``scrub_room_o`` of ``axl_bank_mnt``: the S0 scrub grants of the last four cycles against
the entries armed or issued); an entry is used from its arming to its follow-up's S2, so each
step in flight keeps one and an arming always finds it (asserted). A step that finds no room
waits at the scrub link, its valid held, like a step behind other work; since the scrubber
offers a step to every bank at once, the walk waits for that bank. Follow-ups are offered to S0
ahead of every other maintenance source and take at most a few passes through S0 to S2 (a set
hazard re-arms one), so the wait is short: with the scrubber at interval 1 and no error, two
steps are in S1 to S4 at most and a step waits one cycle at most for the older one's S4 (a pass
then takes about 2.5 cycles a step instead of 2); at interval 2 or more no step waits. Each
uncorrectable word is counted and logged once, by the S4 of the scrub that found it.
A maintenance clean (CLEAN or CLEAN_INV) of a poisoned line writes every word back poisoned,
as the eviction of a poisoned victim does.

Eviction tracker status. ``wb_trk_valid_o`` is the eviction buffer's ``valid_o`` (a register);
``wb_trk_free_o`` pulses for tracker entry ``wb_resp_i.wb`` in the cycle of its B
(``wb_resp_valid_i``); the entry's valid bit drops at the end of that cycle.

Unit test: ``dv/unit/bank/tb_axl_bank_mnt.sv`` (same file lists and presets as the other bank
testbenches) drives the maintenance link as the engine does: CLEAN of a set of dirty lines (all
written back, none a second time, all still hits), INVAL of a dirty line (data discarded),
CLEAN_INV of a tag range and of a partition (only their lines), the zero write read back
through the scratchpad window, and 120 CLEAN and CLEAN_INV operations beside 600 random reads and
writes, then memory compared with the line model; every operation must give one done pulse.

Miss latency and the fill bypass
--------------------------------

The refill of a read miss answers its primary read without a pass through S0 to S4: the MSHR
file's fill bypass (the MSHR chapter, Fill bypass) sends each half of the primary read, the
critical half first, to the read data queue the cycle after the beat that completes it, and
the queue takes it in a cycle without a read response of S4 (``axl_bank_rspq``: the bypass has
no S0 reservation; while it waits, S0 may not take the last free slot). Halves the bypass
cannot take (its registers busy, merged bytes in the half, the critical beat not first in its
half) and every secondary read target are answered by FWD operations as before. Ordering
within an ID is the port's reorder buffer's; refill errors answer every read target with the
error (the bypass carries the response of the beats so far, as a FWD would), and bytes merged
by writes still go to memory as a partial write-back at the FILL.

Unloaded read miss on Gateway, AR handshake to the first R beat (``make test``, test
``perf_miss_latency``: 100-cycle DRAM model, one-beat reads at each of the four beat offsets of
a line on every port, 32 reads), specification figure: the memory latency plus 20 cycles:

=============================================  ========  =========================================
part (edges after the AR handshake)            cycles    where
=============================================  ========  =========================================
port front end                                 1         line request to the crossbar
request crossbar                               1         bank input queue written (edge 2)
bank S0 to S3                                  4         MSHR allocated in S3, refill request
                                                         register loaded with it (edge 6)
memory-side manager (AR)                       2         grant into the AR skid buffer, its output
                                                         register drives AR (edge 8)
memory                                         100       DRAM model latency, AR to first R beat
fill to response (bypass)                      4         fill beat into the bank, the half's other
                                                         beat, bypass register, read data queue
response crossbar and R                        2         crossbar register, reorder buffer to R
=============================================  ========  =========================================

Measured (``perf_miss_latency``, which splits each read at the memory-side AR handshake and
the first memory R beat), on the tree with the block's registered outputs: before the memory AR
8 cycles on every read (the memory-side manager's AR now leaves from a skid buffer's register,
one cycle more than the table's first four rows); from the first memory R beat to the first R
beat 6 cycles mean and 7 worst (one more when the critical beat is not the first of its half).
Total 114.0 cycles mean and 115 worst over the 32 reads (target at most 120). Before the
registered outputs the same test measured 113 mean and 114 worst; through FWD operations, as
the refill answered its primary read before the bypass, 117 mean and 118 worst (10 mean, 11
worst after the first memory R beat): the FWD costs the operation register, S0 to S4 and the
read data queue, about four cycles more than the bypass.

Verification
------------

``dv/unit/bank/tb_axl_bank.sv`` (file list ``dv/unit/bank/files.f``) drives the bank alone
with a behavioural memory (random refill latency, WRAP beats, write-back data read through the
port from two cycles after the handshake on, as the memory-side manager reads it, B after a
delay): random reads, whole-line, whole-word and partial writes, allocating or
not, and prefetches over a few sets with more lines than ways, exclusive pairs, under random
response and memory back-pressure. The shared harness of the bank testbenches
(``axl_bank_tb_harness.svh``) plays the request crossbar's part of the write-data link: it
sends a write or atomic only with a free landing slot of its own copy of the free mask, puts
the line on the link in the command's cycle, and checks that the bank frees only slots it
holds.
Expected read data comes from a line model updated in issue order (exclusive reservations are
modelled per line); a read may also return, byte by byte, the bytes of writes of its line issued
while it is outstanding (a read waiting as an MSHR target sees writes merged into the MSHR). It checks every half, response code and ack, and the unloaded hit latency
(five edges from the input queue write to the response queue write), and reports how often a
write-back merge fell back to a new entry at S4. Gateway by default, Controller and Midpoint
with ``+define+AXL_CONTROLLER`` / ``+define+AXL_MIDPOINT`` (``files_controller.f``,
``files_midpoint.f``); 4,000 operations by default (``+ops=N``), seed from ``+seed=N`` or
``+SEED=N``. Run at the three points with seeds 1 to 3 (4,000 operations, each well under a
second) and seeds 1 to 4 with 20,000 operations.

``dv/unit/bank/tb_axl_bank_atomic.sv`` (same file lists and presets) tests the atomic unit
(its chapter).

``dv/unit/bank/tb_axl_bank_ecc.sv`` (same file lists and presets) is a directed test of error
injection and the ECC paths: it arms the injection fields as the register block does and checks
that the initialization walk and another bank's arming inject nothing, that one arming injects
once into the lowest written way or column, that a correctable data
error is corrected in the response, reported and corrected in place, that a correctable tag
error is corrected and the access replayed, that an uncorrectable data error answers SLVERR
until the whole line is rewritten, that an uncorrectable tag error answers SLVERR with the way
invalidated, a read hit correcting a word followed at once by a whole-word write of it, and that
an uncorrectable word in a clean line (injected into its refill) met by a read hit or an
AtomicLoad is fetched again and answered OKAY with correct data, reported once. The top-level
test race_ue_victim evicts a dirty line with an uncorrectable word and checks the poison in the
DRAM model, the error log and SLVERR on a later read.
