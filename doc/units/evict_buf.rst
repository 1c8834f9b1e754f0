Eviction buffer (``axl_evict_buf``)
===================================

One per bank, ``Cfg.num_wb`` entries (8 on Gateway, 2 on Controller). An entry holds a line to
be written to memory: dirty victims read out at miss time, lines cleaned by maintenance, and
write-backs from requesters of lines the cache does not keep (possibly partial). The port list is
that of the Interfaces chapter (Bank-internal links, Eviction buffer).

Entry contents
--------------

``valid``, ``issued`` (control, reset); ``la``, ``part``, 512 data bits, a 64-bit byte mask and a
poison bit per 64-bit word (datapath, written with enables). ``valid_o``, ``la_o``,
``issued_o`` and ``free_cnt_o`` are these registers; bits above ``num_wb`` are zero.

Writes
------

``wr_valid_i`` with ``wr_merge_i`` low allocates the lowest free entry: data, mask, line and
partition are written, and a word is poisoned if ``wr_poison_i`` marks it and at least one of
its bytes is under the mask. With ``wr_merge_i`` high the bytes under the mask replace those of
entry ``wr_merge_idx_i``, the mask is ORed in, a word fully covered by the new write takes the
new poison bit and a partly covered word keeps its poison (ORed with the new one). A merge is
legal only into a valid entry whose ``issued_o`` is low in the cycle of the merge and that has
the same line; an assertion checks it. A merge in the same cycle as the entry's write-back
handshake is safe: the manager reads W beats from the following cycles on, so they carry the
merged bytes. Because the entry may be issued between the bank's S2 check and the merge in S4,
the bank must re-check ``issued_o`` in the merge cycle or keep the two apart (ordering rule 5).

Write-back requests
-------------------

A queue of entry indices in allocation order (``axl_fifo``, ``num_wb`` deep) gives the oldest
unissued entry; ``mem_wr_valid_o`` is "queue not empty" and ``mem_wr_o`` is its index, line and
partition, all from registers. The handshake pops the queue and sets ``issued``. Write-backs
therefore reach memory in allocation order, and two write-backs of one line cannot both be
pending, since a second write of the line merges or replays.

W beat read port
----------------

``wb_rd_idx_i`` and ``wb_rd_beat_i`` select combinationally the data of beat ``k`` (bytes
``k*bytes_per_beat`` up), its strobes from the byte mask (an all-zero strobe is sent as it is)
and the poison of the beat: any poisoned word in it. The manager reads one beat a cycle.

B responses
-----------

``wb_resp_valid_i`` frees entry ``wb_resp_i.wb``; its ``valid`` and ``issued`` drop at the next
edge and the entry can be allocated again a cycle later. SLVERR or DECERR raises
``wb_err_valid_o`` for one cycle, one cycle later, with the entry's line on ``wb_err_la_o``; the
bank reports it to the error log. The eviction entries also give the MSHR file the lines that
a refill must wait for (``valid_o``, ``la_o``).

Assertions
----------

No allocation while full; merge only into a valid, unissued entry of the same line; B only for
an issued entry; the queue head is valid and unissued; order queue never overflows; free count in
range; request payload stable while not taken; at most one allocation.
