Eviction buffer (``axl_evict_buf``)
===================================

One per bank. A write-back is held in two parts: a **tracker entry** (line address,
partition, issued, B pending, same-line wait mask) from its allocation to its B response, and
a **data slot** (512 data bits, a 64-bit byte mask, a poison bit per 64-bit word) from its
allocation to the cycle the memory-side manager reads its last W beat. ``Cfg.num_wb`` data
slots (8 on Gateway, 2 on Controller, the requirement's eight dirty victims per bank) and
``axl_wb_trk(Cfg)`` = twice as many tracker entries, at most 16 (16 on Gateway, 4 on
Controller, 8 on Midpoint). An entry holds a line to be written to memory: dirty victims read
out at miss time, lines cleaned by maintenance, write-backs from requesters of lines the cache
does not keep (possibly partial), and the merged write bytes of a refill that failed or had no
way. The port list is that of the Interfaces chapter (Bank-internal links, Eviction buffer).

The partition of an entry (its ``AWUSER``) is that of the request or maintenance operation that
caused the write-back (Interfaces chapter, manager port fixed fields): the missing request's
for a victim, the command's PART for a line cleaned by maintenance, the request's for a write
that does not allocate, the MSHR's for merged bytes of a refill that is not kept. A write-back
merged into an entry that still holds its line keeps the entry's partition.

Why the split: a write-back's data is needed only until its W beats have left, a few cycles
after its AW, but the line must stay visible to new misses (ordering rule 4: a refill never
overtakes a write-back of its line) and to new write-backs (rule 5) until the B returns, a
memory round trip later. With eight entries held until B and a 100-cycle memory, dirty misses
could keep a manager port at only about 0.6 read beats a cycle; with the data slot freed at the
last W beat, eight slots cover the W time and sixteen tracker entries the B round trip.

The tracker index is the write-back's index on every link: ``mem_wr_o.wb``, the W beat read
port, ``wb_resp_i.wb``, the merge target. It is also the low part of the AXI ID
(``AWID`` = {bank within the port, tracker index}, four bits), so no two outstanding
write-backs share an ID.

Entry contents
--------------

Tracker entry: ``valid``, ``issued``, ``held`` (owns a data slot), ``wait`` (a mask over the
other tracker entries; control, reset), ``la``, ``part``, ``slot`` (its data slot; datapath).
Data slot: ``used`` (control, reset), data, mask, poison (datapath). Data and mask are one
word a slot of a one-read one-write RAM behind the common wrapper (8 x 576 bits on Gateway,
above the 4,096 bits that may stay flops; flops on Controller), a column of nine bits per
byte: the data byte and its mask bit. An allocation writes every column (mask bit from the
write's mask); a merge writes only the columns of its bytes, with the mask bit set, so the
stored mask is the OR of the masks without a read-modify-write. The poison bits (a word stays
poisoned unless a merge covers it completely) are flops. ``valid_o``, ``la_o`` and
``issued_o`` are the tracker registers, bits above the tracker depth zero. ``free_cnt_o`` is the
smaller of the free data slots and the free tracker entries (both registers): the number of new
write-backs that fit. ``release_o`` pulses when a data slot or a tracker entry frees (the
bank's replay wake-up event for write-backs).

Writes
------

``wr_valid_i`` with ``wr_merge_i`` low allocates the lowest free tracker entry and the lowest
free data slot: data, mask, line and partition are written, and a word is poisoned if
``wr_poison_i`` marks it and at least one of its bytes is under the mask (the bank marks the
uncorrectable words of a dirty victim, and every word of a victim whose line is poisoned). With ``wr_merge_i``
high the bytes under the mask replace those of tracker entry ``wr_merge_idx_i``'s data slot,
the mask is ORed in, a word fully covered by the new write takes the new poison bit and a
partly covered word keeps its poison (ORed with the new one). A merge is legal only into a
valid entry whose ``issued_o`` is low in the cycle of the merge and that has the same line (it
then still holds its data slot); an assertion checks it. A merge in the same cycle as the
entry's write-back handshake is safe: the manager reads W beats only after its AW handshake,
which is at least a cycle later, so they carry the merged bytes. The entry may be issued
between the bank's S2 check and the merge in S4; the bank re-checks ``valid_o``, ``la_o`` and
``issued_o`` of the merge target in the merge cycle and, if the target is issued, allocates a
new entry instead (the entry it reserved at S2). That new entry is then held as described
below.

Write-back requests
-------------------

A queue of tracker indices in allocation order (``axl_fifo``, as deep as the tracker) gives
the oldest unissued entry; ``mem_wr_o`` is its index, line and partition, all from registers. The
handshake pops the queue and sets ``issued``. Write-backs leave in allocation order.

Two write-backs of one line (architecture, Ordering rules: they reach memory in order). The
memory may reorder transactions with different IDs, and every entry has its own ID, so two
write-backs of one line must never be outstanding together. They can meet: a non-allocating
write that found an unissued entry of its line at S2 may find it issued at S4 and then takes a
new entry. The buffer therefore holds the later one:

* at allocation, ``wait`` of the new entry records every other valid tracker entry of the
  same line
  (compared against the registered ``la`` and ``valid``), leaving out an entry whose B frees it
  in that same cycle;
* each B clears its entry's bit in every ``wait`` mask;
* ``mem_wr_valid_o`` is "queue not empty and the head's ``wait`` is empty".

The recorded entries are older, so they are ahead in the queue: when the new entry reaches the
head they are issued, and it is offered the cycle after the last of their B responses frees
them. A head that waits also holds the younger entries behind it, so the order stays the
allocation order; the hold lasts one write-back round trip and arises only from the two-cycle
window above. ``mem_wr_valid_o``, once high, stays high until the handshake (``wait`` bits only
clear). Merging into a held entry is allowed: its bytes go out in its own, later write-back.

No window is left:

* a write whose target is issued at S2 replays at S2 (the bank's rule); one issued between S2
  and S4 takes a new entry, which is held; one issued in the merge cycle itself takes the merge,
  which reaches the W beats;
* writes of a line still in S3 or S4 are not yet visible in the buffer; the bank replays a
  younger access to the line in S2 until they are: a non-allocating write-back by its line
  hazard, a dirty victim by the set hazard (its tag was rewritten in S3), so each write sees the
  entries of all earlier writes of its line;
* the allocation compare uses the registered entries, which include every earlier write, since
  there is at most one write a cycle;
* an entry freed and allocated again is a new line; its old ``wait`` bits were cleared by its B
  before its new allocation.

Assertions check that no two issued entries hold one line and that the offered head's line has
no issued entry.

W beat read port
----------------

The manager reads the W beats of a bank's write-backs in the order they were issued (its AW
and W queues keep the order of the ``mem_wr`` handshakes), and the first beat of an entry no
earlier than two cycles after its handshake. So the buffer reads the RAM ahead: an issue queue
holds the data slots of the issued entries whose last beat is not yet read, in issue order, and
the RAM reads every cycle the slot that is at its head after the cycle's last-beat pop. The
word is at the RAM output when the manager reads that entry: the next entry's first beat comes
the cycle after the previous entry's last beat at the earliest, and an entry that reaches an
empty queue is read two cycles after its handshake, so a merge in the cycle of the handshake
is in it. ``wb_rd_idx_i`` (a tracker index) and ``wb_rd_beat_i`` then select, combinationally
from the RAM output, the data of beat ``k`` (bytes ``k*bytes_per_beat`` up) and its strobes
from the stored mask (an all-zero strobe is sent as it is), and through the entry's slot the
poison of the beat: any poisoned word in it. An assertion checks at every last beat that the
entry read is the queue head and that the RAM word is that slot's. The manager reads one beat a cycle and raises ``wb_rd_last_i`` in the cycle it reads the
last beat into its W queue; the data slot is free from the next cycle (the entry is issued, so
nothing merges into it any more), the tracker entry stays until the B.

B responses
-----------

``wb_resp_valid_i`` frees tracker entry ``wb_resp_i.wb`` (its data slot was freed before: B
follows the last W beat); its ``valid`` and ``issued`` drop at the next edge and the entry can
be allocated again a cycle later. SLVERR or DECERR raises
``wb_err_valid_o`` for one cycle, one cycle later, with the entry's line on ``wb_err_la_o``; the
bank reports it to the error log. The eviction entries also give the MSHR file the lines that
a refill must wait for (``valid_o``, ``la_o``).

Assertions
----------

No allocation without a free data slot and tracker entry; merge only into a valid, unissued
entry of the same line that holds its data; last-beat release only of an issued entry that
holds its data; B only for an issued entry that has released its data; free data slot count
equal to the unused slots; the queue head is valid and unissued; no two issued entries of one line and no
offer of a line that has an issued entry; order queue never overflows; free count in range;
request payload stable while not taken; at most one allocation; the issue queue never
overflows nor pops empty, and the last beat read is that of its head from the RAM word.

Verification
------------

``dv/unit/miss/tb_axl_miss.sv`` (Gateway, and Controller with ``+define+AXL_CONTROLLER``) checks
allocation order, payloads, merges, poison, W beats, the data slot release at the last beat read
and B steering against its own model (free count: the smaller of free data slots and free
tracker entries), fails if the tracker never held more write-backs than there are data slots,
and in the phase "same-line write-backs" allocates new entries for lines whose entry is issued: at
every write-back handshake it fails if an older entry of the same line is still issued and
unanswered, and it fails if no such entry was allocated.
