Memory-side manager (``axl_mem_mgr``)
=====================================

One per AXI4 manager port. Manager port ``m`` serves banks ``m*BanksPerMport`` to
``(m+1)*BanksPerMport-1`` (two on Gateway, one on Controller). The unit is split into a read
path (``axl_mem_rd_path``: AR and R) and a write path (``axl_mem_wr_path``: AW, W and B); the
top module only connects them. The port list is that of the Interfaces chapter. Every output of
the AXI4 manager port comes from a flop: AR, AW and W valid and payload from the output
registers of two-entry skid buffers (``axl_skid``), RREADY and BREADY from registers (the fixed
fields, such as ``AxLEN`` and ``AxCACHE``, are constants).

IDs
---

``ARID = {bank within the port [1:0], MSHR [3:0]}`` and ``AWID = {bank within the port [1:0],
eviction tracker index [3:0]}``. An MSHR has one refill out and an eviction tracker entry one
write-back, so no two outstanding transactions share an ID and memory may reorder and
interleave freely; R and B are steered by ID alone.

Read path
---------

A round-robin arbiter over the banks' ``rd_valid_i`` grants one a cycle (``axl_wrr_arb`` with
every weight 1). Bandwidth regulation (Bandwidth regulation chapter, Priority): while a request
of a boosted partition is present only boosted requests compete (``axl_bw_prio``); otherwise
normal requests rank above demoted ones, and a request that has waited more than
``AXL_BW_ISSUE_AGE`` (64) cycles is granted first whatever its rank (the longest waiting of them
first, ties by lowest bank), so a demoted refill is never starved. A request's wait counts the
cycles it competes without being taken (a stalled AR channel counts) and starts again after its
grant is taken and after a cycle in which it does not compete. With regulation off every request
is normal: a round-robin, in which a request that has waited more than 64 cycles (behind an AR
channel stalled that long) goes first, the longest waiting first. ``rd_ready_o`` is the grant
while the two-entry AR skid buffer is ready (a register), a function of registers and of the
valid inputs and their partitions only. The skid buffer entry holds the final ID, address, burst
and user fields; its output register drives AR, so ARVALID is high the cycle after the grant and
the payload is stable until the handshake. The grant does not drive AR in its own cycle, since
that would put the arbiter and the ID and address assembly between a flop and the port. The cost
is one cycle on every refill (grant to ARVALID); the throughput stays one AR a cycle.

AR fields:

* ``ARADDR = {la, crit_beat, zero byte offset}``, ``ARLEN`` = beats a line - 1,
  ``ARSIZE`` = log2(bytes a beat);
* ``ARBURST`` = WRAP, or INCR when the critical beat is beat 0 (the same beat order);
* ``ARCACHE`` = 4'b0011, ``ARPROT``, ``ARQOS``, ``ARLOCK`` = 0, ``ARUSER`` = partition.

``m_rready_o`` comes from a register that is low in reset and high from the first cycle after
it: every MSHR with a refill out has its line buffer. An R beat is
registered with its RID and steered to ``fill_valid_o`` of bank ``RID[5:4]`` with
``fill_hdr_o = {RID[3:0], RRESP, RLAST}`` and the data, one cycle after the handshake. One AR
and one R beat a cycle.

Write path
----------

A round-robin arbiter over ``wr_valid_i`` (with the regulation priority and aging of AR) feeds a
two-entry AW skid buffer whose output
register drives AW (``wr_ready_o`` = grant while the skid buffer is ready and the W burst queue
has room, below). AW: ``AWADDR = {la, 6'b0}``, INCR, ``AWLEN`` = beats a line - 1, ``AWSIZE`` =
log2(bytes a beat), ``AWCACHE`` = 4'b0011, ``AWUSER`` = the entry's partition (that of the
request or maintenance operation that caused the write-back, Interfaces chapter).

Each AW handshake pushes {bank, index} into a four-entry W burst queue. An AW enters the skid
buffer only while the W burst queue has room for it and for every AW already in the skid buffer
(a count of those is kept), so AWVALID, registered and never dropped, never waits for W and the
queue never overflows. W bursts therefore leave in AW order and never
ahead of their AW. The W engine reads the head burst's beats through the bank's ``wb_rd`` port
(``wb_rd_idx_o``, ``wb_rd_beat_o``), one a cycle, into a two-entry W skid buffer whose output
register drives W: data, ``WSTRB`` from the byte mask (a beat with no strobe is still sent),
``WUSER`` = poison of
the beat, ``WLAST`` on the last beat. One W beat a cycle and no bubble between bursts.

``m_bready_o`` comes from a register, high from the first cycle after reset. A B is registered
and steered to ``wb_resp_valid_o`` of bank
``BID[5:4]`` with ``{BID[3:0], BRESP}`` (the tracker index) one cycle later.

Ordering and errors
-------------------

The manager keeps no per-line state: a refill never overtakes a write-back of the same line
because the MSHR file requests the refill only after that write-back's B (MSHR file, Allocation).
Write-backs leave in the eviction buffer's allocation order. SLVERR and DECERR pass unchanged in
``fill_hdr_o.resp`` (every beat that had it) and ``wb_resp_o.resp``; the MSHR file keeps the worst
fill response and the eviction buffer reports write-back errors with their line.

Assertions
----------

One-hot grants and ready only to a requester; a request of a partition that is not boosted
granted only while no boosted one requests; R and B IDs name a bank of this port; AR, AW and W
payloads stable while not ready; W burst queue never overflows; control inputs known.

Verification
------------

``dv/unit/miss/tb_axl_miss`` connects each bank's ``axl_mshr_file`` and ``axl_evict_buf`` to one
``axl_mem_mgr`` and a behavioural AXI4 memory with random latency, reordering and interleaving of
R beats across IDs, backpressure on AR, AW and W, and SLVERR or DECERR on chosen lines; the test
plays the bank. It checks AR fields (WRAP from the critical beat), IDs unique while outstanding,
fill data in the right bytes and never over merged bytes, FWD of each half (critical half first)
and FILL after the last beat and both FWDs, no refill of a line before the B of every eviction
entry of that line that was valid at allocation, W data, strobes and WUSER poison against the
entry, W in AW order, B freeing the entry, error responses and the error pulse, and the
registered state against its model. A read stream and a write stream then measure beats per cycle
(Gateway: at least 0.9 required). It runs on the Gateway and Controller presets.
