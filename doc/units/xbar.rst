Crossbars and bank hash
=======================

This chapter describes ``axl_bank_hash``, ``axl_line_addr``, ``axl_req_xbar`` and
``axl_resp_xbar`` (rtl/xbar). Port lists and link formats are in the Interfaces chapter.

Bank hash and address split
---------------------------

``axl_bank_hash`` splits a line address LA into (bank, set, tag); ``axl_line_addr`` rebuilds LA
from them. With b bank bits and s set bits::

  h[i] = parity(HASH_MASK[i] & LA[b+31:b])     (LA bits above 33 read as zero)
  bank = LA[b-1:0] ^ h
  set  = LA[b+s-1:b]
  tag  = LA[33:b+s]

The hash uses only bits above the bank bits, which are stored as (tag, set); the inverse
recomputes h from them and gets LA[b-1:0] = bank ^ h. Both modules are combinational: one
32-input parity tree per bank bit. On one bank the bank is zero and the masks are unused. The
shipped points need tags of 24 (Gateway), 28 (Controller) and 26 (Midpoint) bits; a parameter
set whose tag exceeds ``AXL_MAX_TAG_W`` is rejected at elaboration.

Request crossbar
----------------

Requesters. Both crossbars serve ``axl_num_reqs(Cfg)`` requesters: the subordinate ports
``0`` to ``NumPorts-1`` and, when the configuration has list contexts, the list prefetcher's
internal requester at ``axl_lpf_req_idx(Cfg)`` (List prefetcher chapter). The internal
requester is one more port everywhere below: its own queues per bank, its credits, its write
line buffer read port (served from the list prefetcher's record flops), its read data and
completion outputs. Its weighted round-robin weight is fixed at 1 (``QOS_WEIGHT`` has fields for
the subordinate ports only) and its requests carry ``qos`` 0, so the aging limit is what bounds
its wait under heavy port traffic. "Port" below means any requester.

Structure
~~~~~~~~~

* One queue of ``AXL_VOQ_DEPTH`` (4) entries per (port, bank) (``axl_req_xbar_voq``), holding
  the command (``axl_req_t``) only: a write's line stays in its port's write line buffer, named
  by ``req.wslot``. Each queue offers its bank's arbiter one entry, its head: the oldest entry
  that is not of a partition the bank stops and whose line differs from every older entry it
  passes (Passing, below; without a stop the queue is a FIFO). The offer is chosen a cycle ahead
  and its key fields (partition, QoS, whether it carries a line) sit in registers, so the
  arbitration starts at flops (the head, through the QoS compare and the grant to the bank's
  command, is the crossbar's longest path). A request presented by a port in cycle t is written
  at edge t+1 and can be chosen in cycle t+1. Queue storage below.
* Per bank one ``axl_wrr_arb`` over the port queue heads. An aged head wins first: a head
  whose port has waited more than ``cfg.aging_limit`` cycles at that bank, and of several aged
  heads the oldest, the one whose wait began first (ties, waits begun in the same cycle: the
  lowest port). A port's wait at a bank counts the cycles its head waits without a taken
  grant, whether it competes or is masked: a write head without a free landing slot or without
  its port's buffer read port (below) does not compete, but its wait goes on (the arbiter's
  ``pend_i``). The wait starts again after a taken grant and after every cycle in which the
  head does not wait: no head, a head of a partition the bank stops, every head without the
  boosted class while a boosted head competes. An aged head that competes waits for at most
  one grant of each other port; an aged write head is not kept from competing for long, since
  it holds its port's buffer read port (Read port conflicts, below), and once its bank has a
  free landing slot it wins like any aged head. Without an aged head the highest priority key
  among the heads wins,
  weighted round-robin among equal keys with ``cfg.qos_weight`` (a port keeps the grant for up
  to its weight of grants in a row; weight 0 acts as 1). The key is ``{not demoted, qos}`` (five
  bits): the AxQOS of the head below the bandwidth regulation class of its partition.
* Bandwidth regulation (Bandwidth regulation chapter, Priority), applied in front of the
  arbiter and in its key:

  - a head of a partition that its bank stops (``bank_bw_stop_i``: held or at its MSHR quota,
    with its waits parked in the bank) does not compete (its port's wait starts again), and
    from the next cycle its queue offers a younger entry of another partition if it has one
    (Passing);
  - while a head of a boosted partition (under its minimum) competes, only boosted heads
    compete: the minimum is a guarantee, strict priority that ends when the partition has its
    lines of the window;
  - otherwise every head competes; a head of a demoted partition (over a soft limit) ranks
    below every normal head whatever its QoS, but it ages like any head and, once aged, wins
    as any aged head does. A soft limit lowers priority and never masks: beside ports that
    always have normal heads waiting, a demoted head waits at most the aging limit, one grant
    of each port aged before it and the bank's next free input queue entry.

  With regulation off every head is normal and the key orders by AxQOS alone. The boosted
  class is the top bit of the arbiter's key, marked strict (``StrictTop``): while a competing
  head carries it, heads without it do not compete and their waits start again, which is the
  rule above. The arbiter's key is therefore ``{boosted, not demoted, qos}`` (six bits), and
  the set of heads that compete is the one ``axl_bw_prio`` gives (an assertion compares them).
* ``cfg.qos_weight`` and ``cfg.aging_limit`` are registered in the crossbar (a register write
  takes effect one cycle later), so the register block's outputs are not on the grant path.
  The queues store neither the port (known from the queue) nor the landing slot (set at the
  grant); the bank's command gets both at the output.
* Per bank one ``axl_credit_cnt`` of ``AXL_BANK_IQ_DEPTH`` (2) credits for the bank's demand
  input queue, and a free mask of the bank's landing slots (``axl_land_slots``: 16 on
  Gateway) with a register that says whether one is free, loaded from the next mask, so write
  heads compete from a flop rather than from a reduction of the mask.
* The bank's request (valid, command) is an AND-OR selection of the granted head,
  combinational in the arbitration cycle; the bank registers it. This is the request crossbar's
  one edge of the read-hit budget (edge 2 after the AR handshake). A write's command carries
  the lowest free landing slot of its bank in ``req.land``. How the arbitration fits in that
  cycle: Arbitration timing, below.
* ``port_req_credit_o[p][b]`` is a flop loaded with the pop of queue (p, b): a one-cycle credit
  pulse the cycle after the entry left.
* ``axl_req_xbar_wdata``: the write-data path (below).

Arbitration timing
~~~~~~~~~~~~~~~~~~

The arbitration, from the queue heads and the regulation inputs to the bank's command, is one
combinational cycle: a head that is eligible in cycle t is granted, selected and registered by
the bank at edge t+1, as the read-hit budget counts it (one crossbar edge). The regulation
inputs come from registers elsewhere (the banks' ``bw_stop`` and the regulation unit's
``bw_state``) and act in the cycle they arrive, as the Bandwidth regulation chapter times them;
under the unit constraints they are the latest signals of the cycle, so the logic is arranged
for them:

* Each head's partition is decoded one-hot from the head register; its stop, boost and demote
  bits are each one AND-OR of that decode with the input (no multiplexer over a partition
  index), and the stop enters the head's request as one AND term.
* The arbiter (``axl_wrr_arb``) compares the requests pairwise instead of searching for the
  highest key: requester j beats requester i when j requests and its key is higher, or equal
  with j earlier in round-robin order. The order comes from registers only (the last winner,
  its grants in a row and its weight: with room under its weight the last winner comes first,
  otherwise the order starts after it). The WRR grant is the request that no other beats, one
  AND-OR level over the pairwise terms. The key comparison runs from the least significant bit
  up, so the class bits at the top of the key, which arrive late, are its last two gate levels.
* The boost rule is the key's strict top bit: the pairwise comparison ranks boosted heads first
  by itself, so only the aged grant (and the age counters) apply the mask of competing heads.
  The aged grant is the aged request that no other aged request precedes in a registered
  order of the wait starts (one AND-OR level, no comparison of counters on the grant path).
* The granted head is selected by its one-hot grant, AND-OR over the heads (as before).
* A write head's eligibility is its owner register compare and the landing slot flag, both
  registers. The waits of masked write heads (``pend_i``) reach only the age counters and the
  order of the wait starts; the owner's next state takes the arbiters' registered ages, the
  offered heads and this cycle's grants and ends in the owner register. Neither is on the
  path to the bank's command.

* The queues' choice of their next offer (Passing) takes this cycle's stops and grant but ends
  in registers: the stops pass one AND-OR with each entry's partition decode and a four-entry
  oldest-first pick; the grant selects between the two picks made beside the arbitration (the
  offer popped or not). So passing adds nothing to the path from the stops to the bank.

Behaviour is cycle for cycle that of the search form (highest key, then round-robin from the
last winner, aged heads first). Measured with the waiting mask and the owner rule for aged write
heads (``make synth SYN_TOP=axl_req_xbar SYN_PRESET=gateway SYN_CORES=2``, slow corner, unit
constraints with 600 ps on each boundary): -15.0 ps worst setup slack on 159 endpoints,
38,916 cells in the timed netlist (40,186 in the Yosys statistics; budget 40,000) and 40
register file macros; the worst paths run from ``bank_bw_stop_i`` through the pairwise
arbitration and the grant's selection to ``bank_req_o`` (input to output, 815 ps of logic
against the 800 ps the boundary budgets leave): the timing target is missed on this path. The
tree before that change, by the same command: -36.2 ps on 113 endpoints (from the ``bw_state_i``
boost bits, the same path), 38,114 cells (39,478). An earlier run with passing gave +28.3 ps,
no violating endpoint, 38,060 cells (39,348); the 20 worst paths all ran from
the regulation inputs (``bw_state_i`` boost bits, ``bank_bw_stop_i``) through the pairwise
arbitration and the grant's selection to ``bank_req_o`` (input to output, 772 ps of logic). The
run before passing, with the head in a register and a FIFO behind it: +79.0 ps on the same
path, 24,551 cells; from a register (the arbiter's last winner) to ``bank_req_o`` +417.4 ps;
register to register +876.1 ps. Before the pairwise arrangement the same run gave -749.4 ps on
2,626 endpoints (the same input path through a multiplexed partition lookup, the boost mask,
the highest-key search and the grant), -311.5 ps from a queue head register.

Queue storage
~~~~~~~~~~~~~

A queue stores every field of the command but the port (known from the queue) and the landing
slot (set at the grant): 86 bits. The commands are stored by slot in an ``axl_ram_1r1w`` of
four words (344 bits; the wrapper's ``FlopMaxBits`` of 128 puts it on a pair of 32 x 46
register file macros on ASAP7, 40 macros on Gateway). A push takes the lowest free slot; an
entry frees its slot when it is granted, wherever it sits in the queue. Beside the RAM each
slot has flops for what the choice of the offer needs: a valid bit, the partition, the QoS, a
bit for a command that carries a line, and the line address (34 bits), and the queue has two
four-by-four matrices: an age matrix (entry j older than entry i) and a same-line matrix (entry
j, older than i, has i's line), both written at the push (the pushed line compared with the
line addresses present; the new entry younger than all) and masked by the valid bits, so an
entry leaving from the middle needs no compaction.

Each cycle the queue chooses the next cycle's offer from the entries after this cycle's push
and pop and from this cycle's stops, and registers it as a one-hot slot with its partition, QoS
and line bit; the arbiter reads those registers. The RAM is read every cycle at the slot chosen
for the next cycle, so the offered command is at the RAM output (valid in the cycle after the
read only, no hold register) while it waits, and the bank's command and the write slot are taken
from there. An entry written in this cycle is not readable until the next (the RAM returns the
old word for an address written in the cycle of the read); per port one register holds the
port's request of the previous cycle (a port pushes into at most one of its queues a cycle),
and an offer pushed in the previous cycle is taken from there. Without stops the queue's cycle
behaviour is that of a four-entry FIFO: a push into an empty queue is offered the next cycle
(as when the head was a register, so the read-hit latency is unchanged), one push and one pop a
cycle, a pop shows the next entry the cycle after it.

Passing
~~~~~~~

A port that mixes partitions must not have its other partitions' requests to a bank wait behind
a request of a partition that bank stops (Bandwidth regulation chapter, Isolation). A queue
therefore offers, of the entries it will hold in the next cycle, the oldest one that is

* not of a partition the bank stops in this cycle (``bank_bw_stop_i``), and
* of a line that no older entry of the queue has (every older entry is passed, and accesses to
  one line keep their order: the bank performs them in the order they reach S2).

Without a stop this is the oldest entry, so the order is kept. A stopped entry keeps its slot
and its port credit until it is granted. Requests of one ID to different lines may leave out of
order; the port's reorder buffer and write trackers already order the responses by ID, as they
do for requests of one ID to different banks. The write-data path is unchanged: the slot read
follows the grant of whichever entry was offered, and the owner rotation of the buffer read port
looks at the offered entries. The arbiter's key is the offered entry's; its aging and weighted
round-robin state are the port's, per bank, whichever entry it offers (Structure). The stops
reach the choice a cycle before the offer is used: in the cycle a stop changes, the arbiter
still masks an offer of a stopped partition, and an offer chosen under a stop just lifted may
pass the formerly stopped entry (of another line). The cost and the case of a queue full of
stopped entries are in the Bandwidth regulation chapter (Isolation).

Write-data path
~~~~~~~~~~~~~~~

A write or atomic granted to bank b in cycle G has its line moved from its port's write line
buffer to the bank's landing buffer in two registered steps:

* G: the grant. The bank's arbiter sees a write head only while the bank has a free landing
  slot and the head's port's buffer read port belongs to bank b this cycle, so the grant needs
  no second stage: every write granted has its landing slot and its buffer read port.
* G+1: per port one register pair (``port_wlb_rd_valid_o``, ``port_wlb_rd_slot_o``) drives the
  port's RAM read port with the command's ``wslot``; the read frees the slot in the front end.
  Per bank a register holds the port index and the landing slot.
* G+2: the port's RAM output is selected for the bank by the registered port (one bit per port,
  an AND-OR over the ports' RAM outputs rather than a multiplexer over a port index) and sent on
  ``bank_wdata_o`` with ``bank_wdata_valid_o`` and ``bank_wdata_land_o``: ``AXL_WDATA_LAG``
  (2) cycles after the command, before the command can reach the bank's S2. The port's RAM
  output is valid in that cycle only: the write line buffer has no hold register.

Read port conflicts. A port's buffer has one read port, so at most one bank may take a line of
a port in a cycle. Each port has an owner register naming the one bank whose arbiter may grant
the port's write heads. A write head of the port waits in a cycle when it is not granted in
it; it is aged when its port's wait at that bank has passed the aging limit (the bank
arbiter's registered age, ``old_o``, which counts the cycles masked by the owner register or
by a missing landing slot). Each cycle:

* while the owner's own write head of the port is aged and waits, the owner stays;
* otherwise, if the port has aged waiting write heads, the owner moves to the next of their
  banks after the current one (in bank order, wrapping);
* otherwise it moves to the next bank after the current one that has a waiting write head of
  the port; if there is none, it stays.

The register is computed beside the arbitration from the queue heads, the arbiters' ages
(registers) and this cycle's grants; the arbiters see only a mask from a register, so the grant
path grows by one AND term. A write head does not compete in a cycle whose owner is another
bank, but it waits and ages. Once aged it gets the owner the cycle after it ages, or, if an
aged write head of the port at another bank holds the owner, the cycle after that head's grant,
and keeps it until its own grant. So the wait of a write head at a bank is bounded like that of
a read: the aging limit plus one cycle, the owner's visit (the residual wait of the port's
aged write heads at its other banks, each bounded the same way once it holds the owner), one
taken grant of each other port aged before it, and its own. The top-level test
``xbar_wr_aging`` (Test plan chapter) measures it against that bound.

Throughput argument. A port's W channel delivers at most one beat per cycle, so its write
lines arrive at most one per ``AXL_LINE_W / port_data_w`` cycles: a quarter line per cycle on
Gateway's 128-bit ports, an eighth on Controller's 64-bit ports. The buffer read port moves up
to one line per cycle. With writes of one port waiting for k banks, the owner visits each of
them at least once every k cycles and never stays on a bank whose write was just granted while
another waits, so the port's lines leave at up to one per cycle when its banks have input queue
credits and landing slots; a bank whose head does not win its arbitration loses that port at
most one cycle before the owner moves on. An aged write head holds the owner until its grant,
which costs the port's other banks their visits meanwhile: at most the aged head's residual
wait, and only after a write has waited past the aging limit (64 cycles at reset). Per bank
the landing slots bound writes in flight: a slot is held from the grant to the operation's S4
(six cycles unloaded plus the free register), so seven slots carry a write per cycle per bank;
the sixteen slots leave room for writes that wait in the replay queue holding theirs. The unit
testbench measures at least half a line per cycle from one port writing to two banks and to
four banks at once; the top-level ``perf_write_bw`` test measures the specification's 3.4 W
beats per cycle from four ports.

Landing slot credits. The crossbar takes the lowest free slot of a bank at the grant (a
priority encoder over the free mask register) and sets it free again at the edge after the
bank's ``bank_land_free_i`` pulse (itself from a bank register), so a slot comes back into use
the cycle after the bank frees it. A write never enters a bank without a slot, and the bank
never waits for a line: the line reaches the landing buffer before its command can reach S2.

Credit loops and throughput
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A credit returned by a bank in cycle t (its pop was in cycle t-1, so its queue has room at edge
t+1) is usable by the crossbar in cycle t: the arbiter sees ``count != 0 or credit_i``. A send
and a return in the same cycle are not passed to the counter, which therefore only sees a take
while it holds a credit. The loop send - register - pop - credit register - send is two cycles,
so two entries sustain one request per cycle per bank.

The queues are four deep for miss bandwidth, not for this loop. The front end issues its line
requests in AR order, so a port whose queue to a bank is full stops sending to every bank; a
bank whose MSHRs are all busy admits no new miss and its queues fill. With two entries the
ports spend most cycles blocked behind such a bank while the other bank of the same manager
port runs short of misses, which costs that manager port its 0.9 beats per cycle under random
line misses (the miss-bandwidth test of the Test plan chapter). Four entries let each port park
four misses per bank and keep issuing to the others. The cost is two more command entries in
each of the ports x banks queues.

The port side has the same loop: the front end must treat a ``req_credit`` pulse as usable in
the cycle it arrives (count or pulse). A counter that made a returned credit usable only one
cycle later would lengthen the loop to three cycles, and one port streaming to one bank would
reach two requests in three cycles; the unit test measures one per cycle.

Each queue sustains one push and one pop per cycle (the FIFO allows both while neither is
illegal); each port sends at most one request per cycle and each bank receives at most one.
A busy bank stops only its own queues: a port keeps sending to other banks while it holds their
credits.

Ordering and hazards
~~~~~~~~~~~~~~~~~~~~

Requests of one port to one bank leave in the order they arrived, except that a request may
pass older requests of stopped partitions of other lines (Passing); requests of one port to
one line always leave in order. Requests of one port to different banks are not ordered against
each other; they address different lines, and the front end orders responses by its reorder
buffer. A port's wait at a bank also counts cycles without a bank credit (the credit gates the
grant after the arbitration), so a head waiting behind a stalled bank is promoted as soon as
the bank takes requests again.

Assertions
~~~~~~~~~~

No push into a full queue (the port spent a credit it did not have), no pop from an empty queue,
queue and credit counts within range, no credit return beyond the depth, a bank index below the
bank count, the grant one-hot and only to a requesting head, a grant to a head that is not
boosted only while no boosted head competes, and known valids; an owner register within the
bank count, that stays while its own write head of the port is aged and waits, and that moves
to a bank with an aged waiting write head of the port whenever there is one; the arbiter itself
asserts, with its own counters (which count masked waits too) and its own search for the
highest key, that an aged competing request wins first (the one that has waited longest, ties
by lowest index), that without an aged head the winner has the highest key, the weighted
round-robin runs, that with a strict top bit only requests of the top class are granted, that
every competing head waits and that its aged outputs are the waits past the limit.
Queue storage and passing: the port's last-request register equals the previous cycle's push;
the offer is one-hot, held and valid exactly when a slot is offered; the offer never has an older
entry of its line; every older entry it passes was of a partition stopped in the previous cycle
or itself had an older entry of its line; a queue with entries offers none only when every entry
is stopped or line-blocked; the offered command (from the RAM or the last-request register) has
the offer's partition, QoS, line bit and line address; a push into an empty queue of a partition
not stopped is offered the next cycle; a pop only of an offer; the landing slot availability
register equals the free mask's reduction; the line in flight to a bank names one port.

Response crossbar
-----------------

Per port, one ``axl_rr_arb`` over the banks for read data and one for write completions; bank
b requests port p when it presents a valid item whose ``port`` field is p. A bank's item names
one port, so at most one port grants a bank; ``bank_rdata_ready_o[b]`` (``bank_wack_ready_o``)
is the OR of the grants, combinational from the valids and payload port fields (a grant, as the
valid/ready link allows). The granted item is loaded into the port's output register (one half
line of read data and one completion per port per cycle) and is valid for exactly one cycle;
ports always accept. Latency: one edge (edge 8 of the read-hit budget). Every grant is taken,
so the round-robin pointer advances on every transfer and no bank is starved while it presents
an item.

Assertions: grants one-hot and only to requesters, a port with a requesting bank transfers in
that cycle, a bank's presented item stays stable until its ready, and its port field is below
the port count.

Verification
------------

``dv/unit/xbar/tb_axl_req_xbar.sv`` drives port models with credit counters and bank models
with an input queue and registered credit returns, and checks every cycle against its own model
of the queues: no credit over- or underflow, every request arrives exactly once at its bank with
its payload, order per (port, bank), a bank gets a request exactly when some head is eligible
and the bank has room (work conservation and full rate), the winner is an aged head if any,
else a head of the highest QoS. Phases: one port streaming to one bank (300 requests in 300
cycles), every port to its own bank, weighted round-robin shares (weights 1 to 4, shares within
four grants of the ideal), strict QoS with aging (low-QoS ports still served), 20 000 cycles of
random traffic with random weights, aging limits and bank back-pressure, then a drain that
checks every credit is back. Its commands are reads: the write-data path gates write heads.
Run for Gateway, Controller and Midpoint with ``-GPreset``. The passing rule is checked by the
bandwidth regulation's unit testbench ``dv/unit/bw/tb_axl_bw_xbar`` (Bandwidth regulation
chapter, Verification): its model offers per queue the oldest entry not of a partition stopped
in the previous cycle and of a line no older entry has, and checks every grant against it, with
ports that mix partitions on four lines while stops switch on and off (entries passing stopped
ones and entries kept back by an older stopped entry of their line must both occur).

``dv/unit/xbar/tb_axl_req_xbar_wdata.sv`` tests the write-data path against its own model of
the Interfaces chapter: port models with a write line buffer whose slots are reused as soon as
they are read, bank models with input queue credits and landing slots held for a set number of
cycles. Every cycle it checks that a granted write names a landing slot the bank does not hold,
that its port's buffer is read in the next cycle at the command's slot (a second read of a
port in one cycle is an error: two banks pulling one port), that the line reaches the bank two
cycles after the command with its landing slot and the data the port model stored, and that no
other read or line transfer happens. Phases: one port's writes for two banks and for four banks
at once (at least half a line per cycle delivered, and cycles with writes of one port waiting
for two or more banks must occur), all ports to random banks with reads and atomics mixed in,
landing slots held 5 to 60 cycles with slow input queues, reset under traffic and traffic
after it, and drains that check every command, line and slot is accounted for. Its model of
the owner register follows Read port conflicts, from the testbench's own wait counter per
(port, bank) (cycles the queue head waited without a taken grant, masked or not): every write
granted must be granted at its port's modelled owner. A write aging phase (aging limits 0, 2
and 6) has port 0 at QoS 0 writing to banks 0 and 1, the other ports at higher QoS on bank 0,
whose input queue pops at half rate, landing slots returned at once: an aged write head at
its owner bank may be passed by at most ``N - 1`` taken grants of other ports, and write heads
that age after a wait masked by the owner register must occur. Gateway only.
The response crossbar and the hash are exercised at the top level only.
