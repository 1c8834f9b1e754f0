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

Structure
~~~~~~~~~

* One ``axl_fifo`` of ``AXL_VOQ_DEPTH`` (4) entries per (port, bank), holding the command
  (``axl_req_t``) and its write line (``axl_wline_t``) together. A request presented by a port
  in cycle t is written at edge t+1 and can be chosen in cycle t+1.
* Per bank one ``axl_wrr_arb`` over the port queue heads: an aged head first (waited more than
  ``cfg.aging_limit`` cycles since it became the head, lowest port among aged heads), else the
  highest ``qos`` among the heads, weighted round-robin among equal QoS with
  ``cfg.qos_weight`` (a port keeps the grant for up to its weight of grants in a row; weight 0
  acts as 1).
* Per bank one ``axl_credit_cnt`` of ``AXL_BANK_IQ_DEPTH`` (2) credits for the bank's demand
  input queue.
* The bank's request (valid, command, write line) is an AND-OR selection of the granted head,
  combinational in the arbitration cycle; the bank registers it. This is the request crossbar's
  one edge of the read-hit budget (edge 2 after the AR handshake).
* ``port_req_credit_o[p][b]`` is a flop loaded with the pop of queue (p, b): a one-cycle credit
  pulse the cycle after the entry left.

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
four misses per bank and keep issuing to the others. The cost is two more entries of command
and write line in each of the ports x banks queues.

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

Requests of one port to one bank leave in the order they arrived (one FIFO). Requests of one
port to different banks are not ordered against each other; they address different lines, and
the front end orders responses by its reorder buffer. Aging is measured from the cycle a request
becomes its queue's head, including cycles without a bank credit, so a head waiting behind a
stalled bank is promoted as soon as the bank takes requests again.

Assertions
~~~~~~~~~~

No push into a full queue (the port spent a credit it did not have), no pop from an empty queue,
queue and credit counts within range, no credit return beyond the depth, a bank index below the
bank count, the grant one-hot and only to a requesting head, and known valids.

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
checks every credit is back. Run for Gateway, Controller and Midpoint with ``-GPreset``. The
response crossbar and the hash are exercised at the top level only.
