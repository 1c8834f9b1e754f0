MSHR file (``axl_mshr_file``)
=============================

One per bank, ``Cfg.num_mshr`` entries (16 on Gateway, 4 on Controller). Each entry holds one
line miss from its allocation in S3 to S3 of its FILL operation. The port list and the link
formats are those of the Interfaces chapter (Bank-internal links, MSHR file).

Entry contents
--------------

================= ========================= ================================================
field             width                     meaning
================= ========================= ================================================
``valid``         1                         entry in use (allocation to free)
``entry``         ``axl_mshr_alloc_t``      the allocation record, returned on ``rd_entry_o``
``line``          512                       line buffer: merged write bytes and fill beats
``merged``        64                        bytes written by the write primary
``rcvd``          beats a line              manager beats written into ``line``
``ptr``           log2(beats a line)        line position of the next fill beat
``resp``          2                         worst fill response so far
``wait``          ``AXL_MAX_WB``            eviction entries the refill waits for
``rd_req``        1                         refill still to be requested
``rd_sent``       1                         refill handed to the manager's request register
``fwd``           2                         FWD of each half granted
``fill``          1                         FILL granted
``busy``          1                         an operation of this entry is in the op register
================= ========================= ================================================

The line buffer, merged mask and record are datapath registers written with enables (at
allocation and per fill beat) and read only while the entry is valid; the control fields are
reset. Merged mask and line buffer are flops, not a RAM, because the read port is
combinational and each fill beat writes a quarter or an eighth of one entry.

Allocation
----------

``alloc_idx_o`` is the lowest free entry, from ``valid`` only (a priority encoder), so it is
stable through the cycle. An allocation writes the record, sets the merged mask to
``alloc_wline_i.mask`` for a write primary (zero otherwise) and copies the bytes under it into the
line buffer. A full-line entry starts with every beat marked received. ``free_cnt_o`` is a
register, decremented by an allocation and incremented by a free.

Ordering behind write-backs (architecture, Ordering rules, rule 4): the allocation compares its
line with every eviction entry (``wb_valid_i``, ``wb_la_i``) and keeps the matches as the wait
mask. Each cycle the mask is ANDed with ``wb_valid_i``; an eviction entry stops being valid only
after its B response, so the refill is requested only once every older write-back of the line is
in memory. The bank must not write a new eviction entry for a line that has a live MSHR, nor
allocate an MSHR in the same cycle as an eviction write of the same line (the compare sees the
registered ``valid_o``).

Refill requests
---------------

``mem_rd_valid_o``/``mem_rd_o`` come from an output register. It is loaded when empty or
taken, from a round-robin over entries with ``rd_req`` set and an empty wait mask; when no such
entry exists, a new allocation that needs a refill and matches no eviction entry is loaded
directly, so its request is valid the cycle after the allocation. The manager turns
``crit_beat`` into a WRAP burst from the critical beat.

Fill beats
----------

Fill beats arrive in WRAP order, one a cycle, always accepted. The beat of entry ``m``
(``fill_hdr_i.mshr``) goes to line position ``ptr``, which starts at ``crit_beat`` and
increments in log2(beats) bits, so it wraps like the burst without a modulo. Only bytes with a
clear merged bit are written: fill data never overwrites merged write bytes. The response kept is
the first SLVERR or DECERR of the line, else OKAY.

Operations to S0
----------------

Each entry offers at most one operation at a time, in this order:

1. a read primary: FWD of the critical half (``tgt.half``) once all beats of that half are in;
2. a read primary: FWD of the other half once the first FWD was granted and that half is in;
3. FILL once every beat is in and, for a read primary, both FWDs were granted.

A write primary or a prefetch only offers FILL; a full-line entry offers it the cycle after
allocation. A round-robin arbiter picks among offering entries into the ``op`` output register,
loaded when empty or taken, so one operation can be presented each cycle. An entry whose
operation sits in the register does not offer another until it is taken. Because the refill
starts at the critical beat, the critical half is normally complete first; with 128-bit beats
and a critical beat in the second position of its half, the other half completes first and
waits for the critical half's FWD, which keeps the bank's "critical half first" order.

The bank frees the entry with ``free_valid_i`` in S3 of the FILL; the entry may be allocated
again the next cycle. A downstream error does not change the sequence: the FWDs and the FILL
still happen, and the bank reads ``rd_resp_o`` to answer the read target with SLVERR and not
to allocate the line.

Read port
---------

``rd_idx_i`` selects an entry combinationally: ``rd_entry_o``, ``rd_data_o`` (line buffer),
``rd_merged_o`` and ``rd_resp_o``. S3 of a FWD uses the half it forwards; S3 of a FILL the
whole line.

Throughput and timing
---------------------

A refill request the cycle after allocation; fill beats one a cycle per bank; one operation
request a cycle per bank; all 16 entries can have a refill in flight. The longest paths are the
16-to-1 read mux of 512 bits (read port) and the round-robin over 16 candidates into the
output registers.

Assertions
----------

No allocation while full; no fill beat for an entry that is free, has no refill out or is already
complete; RLAST on exactly the beat that completes the line; free only after FILL was granted;
free count within range and equal to the number of free entries; at most one busy entry and one
allocation; grants only to candidates; request and operation payload stable while not taken.

Not in this unit
----------------

Secondary targets (architecture: up to four per entry, reads and writes merged into the fill
buffer) have no port in the current port list; they need an interface change (merge port and
a target index in ``axl_mshr_op_t``).
