Microarchitecture
=================

Okeechobee-RTR is a radix-64 virtual cut-through router built as an 8 by 8
array of identical tiles. Tile (r, c) owns input port r * 8 + c and the output
port of the same number. It also holds the row buffers for the eight inputs of
its row, an 8 by 8 subswitch, and the column buffers of its output. A packet
from input (ri, ci) to output (ro, co) crosses exactly three buffers:

#. the input buffer at tile (ri, ci),
#. the row buffer for input ci at tile (ri, co),
#. the column buffer for row ri at tile (ro, co).

No flat 64-way crossbar or allocator exists. The largest arbiter on the data
path is 8 to 1, plus the 64-queue input scheduler, which is local to one port.
The tile count is a parameter. Radix 64 is the product, radix 16 (4 by 4) is
the size for layout, and radix 4 (2 by 2) serves fast tests and formal.

::

   rx port (ri,ci)                                              tx port (ro,co)
        |                                                            ^
   +----v-----------+   row bus of input ci    +--------------+      |
   | ingress check  |------------------------->| row buffer ci|      |
   | input buffer   |   (one flit per cycle,   | at (ri,co)   |      |
   | route unit     |    to any tile of row ri)+------+-------+      |
   +----------------+                                 |              |
        ^ row credits (per output VC)         subswitch at (ri,co)   |
        +-----------------------------------------+   | column channel
                                                      v  toward row ro
                                             +------------------+    |
                                             | column buffer ri |----+
                                             | at (ro,co)       | output VC
                                             +------------------+ allocation

There is one clock, ``clk_i`` at 400 MHz, and one asynchronous active-low
reset. Every signal that crosses between tiles is registered at the
receiving tile, so the top level carries no data-path logic. It holds the
reset synchronizer, the CSR block with its APB slave, and the OR merge of the
tiles' register responses and error causes, which it registers once.

Reset assertion is asynchronous everywhere. The release is synchronized at
the top by two flops and then passes one flop per level. Each stage is a flop
with its input tied high and an asynchronous clear, in the same wrapper as
the synchronizer. There is:

* a stage at the input of each tile and one in front of the CSR block,
* a stage at the input of each unit: ingress checker, input buffer, route
  unit, congestion slice, output port, port registers, each row buffer, the
  switch allocator and the CSR block,
* a second stage for the registers that sit outside the units, which are
  the tile's timestamp and configuration register, the crossbar selects of
  the subswitch and the top's merge registers.

So every register leaves reset in the same cycle, which the copies of the
timestamp in the tiles rely on, and assertions in the tile and at the top
check the depth of every stage. Each segment of the release is a short path
that one timing run sees whole. The top's synthesis run times the
synchronizer to the tile stages through the tile's timing model, the tile's
run times the tile stage to the unit stages, and each unit's layout times its
own stage and the buffered tree behind it.

Packet path
-----------

.. list-table::
   :header-rows: 1

   * - Step
     - Unit
     - Action
   * - 1
     - ingress checker
     - per-VC framing and header checks, the flit is written or dropped
   * - 2
     - input buffer
     - the flit is linked into the open packet of its VC
   * - 3
     - route unit
     - the header is looked up while the payload arrives
   * - 4
     - input buffer
     - on the last flit and a finished route, the packet is released whole or
       discarded whole
   * - 5
     - input scheduler
     - a released packet goes to its row buffer one flit per cycle, against
       row credits
   * - 6
     - row buffer and subswitch
     - separable allocation onto the column channel of the output row
   * - 7
     - column buffer and output port
     - output VC allocation, then the packet starts once the downstream has
       credits for its whole length

A packet leaves the input buffer only after its last flit has passed the
checker and its route is known. That is how bad packets are discarded whole,
and a late fault such as poisoned payload, overlength or link-down never
leaves a stub downstream. After release the router is cut-through. Row and
column buffers forward a flit before the tail of its packet arrives, and an
output starts a packet before all of it is in the column buffer. Between
routers the flow control is virtual cut-through. An output starts a packet
only when the downstream VC has credits for the whole packet, whose length is
exact because it is known at release.

Inside the router every flit carries the output row and column, the output
VC, first and last marks, the packet length and the arrival time of its
header (``okr_pkg::flit_side_t``). Row and column buffers are indexed by the
output VC. The input buffer's accounting stays by input VC, because the
upstream's credits are for input VCs.

Ingress checker
---------------

The checker keeps one state per input VC: closed, open, or discard-to-last. It
classifies each packet once, by the first fault found in arrival order, with
the causes listed in the interface notes (Faults at ingress). Once a packet is
found bad its VC enters discard-to-last, and the rest of the packet is dropped
without another count. A first flit on a VC in discard-to-last ends the
discard and starts a new packet with every check. A packet found bad before
its header is written writes nothing. A packet found bad later has its written
flits returned to the free lists by the discard walker.

The checker also owns the accounting of the input buffer by input VC (9
reserved slots per VC, then the 184 shared ones) and the coalesced credit
return. Every flit received in a session is credited exactly once, when its
slot is freed or when it is dropped. A flit dropped because its VC is not
legal is credited on the VC number it arrived on, because a neighbor built
like this router has debited that VC. Only overrun flits go uncredited.

The checker also owns the rx session and ``ready_o``, with the rules of the
interface notes (Credits and link sessions). An armed flag is set in every
cycle in which the registered ``link_up_i`` is low and cleared when a session
starts, and a session starts only while it is set. A link layer that is late
to drop the link after a port reset therefore cannot reopen the old session.
After a port reset, ``ready_o`` waits only for the tx discards begun in port
reset, as after a link-down. The output's discard flag is high from the
discard of such a packet's header and falls in the cycle after the discard of
the last tail, which is also the cycle in which that tail's column credit
leaves, and ``ready_o`` rises in the next cycle. It does not wait for the input buffer or the
checker's packet order, because a packet held there may be bound for this
port's own output, or for another port in port reset, and then leaves only in
a session that such a wait would hold off. The session that starts instead
counts every slot still owned as residue, including the slots on the walker's
garbage lists, and an open discard left pending by the old session is issued
at the latest with the next header on its VC. The assertion ``ready_bound_a``
checks that ``ready_o`` is high in the cycle after nothing holds it low, and
``residue_not_advertised_a`` that the upstream's count at the pins never falls
below the residue.

The accounting counts the upstream's view, not the slots. Outside a session
every VC's count sits at what a new session owes on it (9 on each VC, and 184
more on VC 0), so no flit finds a slot in the cycle a session starts. In a
session a VC's count rises by each flit written and falls by each session slot
freed and each owed credit paid. Frees reach the counts one cycle late, which
keeps the shared-pool sum off the free path. The count only stays high for one
more cycle, and the credit for the slot leaves later than that. The pool is
recomputed each cycle from the per-VC counts, and a write adds one to it when
its VC's reserve is already used.

A free of a session slot owes a credit on its VC. A free of a residue slot
owes nothing and adds one to a payable count instead. The payable count is
loaded in the cycle after the start with the slots that were free at the
start (256 minus the input buffer's residue count). From then on it equals
the owed credits minus the residue, so a write legal by the counts always
finds a free slot. Each cycle the credit return pays the next owed credits in
the order of the interface notes, up to 15 of one VC and never more than
is payable, and lowers the owed count and the VC's count by the same amount.
A payment joins the pending credits of its VC. A credit is owed for a freed
slot only when the session is active in the cycle of the free. At the
end of a session the pending, owed and payable counts return to their idle
values.

Route results come back a fixed number of cycles after their header, in
order. Several closed packets of one VC can wait for their results, for
example 1-flit packets back to back. The checker decides the packets of one
VC in arrival order and tells the input buffer to release or discard the
oldest closed packet of that VC.

The oldest packet of each VC is kept in flops beside the packet store and
takes the same writes, and each VC's release request is registered from the
next cycle's state. The release arbiter and the descriptor mux therefore start
at flops, which keeps the path to ``rel_o`` short.

Input buffer
------------

The buffer holds 256 flits of 256 bits in four single-port banks of 64. The
scheduler's read bank for a cycle is known from a register at the start of
that cycle, and the write goes to another bank with a free slot. If only the
read's bank has space, the read yields that cycle. Writes are never refused
for bank reasons.

Each bank has a free list, and an ownership bitmap covers all 256 slots.
Allocating an owned slot or freeing a free one is logged with the slot number.
A buffer that stays idle for ``LEAK_TIMEOUT`` cycles with slots still owned
reports a leak.

When a session starts, the buffer copies its ownership bitmap, as it stands
after that cycle's frees, into a residue bitmap, and loads a residue count
with the slots it holds. Every free reports whether its slot was residue and
clears the slot's residue bit, so a residue slot that is freed and written
again belongs to the new session. The checker owes nothing for a free in the
start cycle itself, because the new session already counts that slot as free.

The leak check counts idle cycles, in which nothing is written, read,
released, discarded or walked and no released packet waits in a queue. A
stalled output therefore never looks like a leak.

A next-slot array links the flits. The packet being received on each VC is a
private chain. At release the chain is appended to one of 64 queues, one per
output VC and output column, whose head, tail and empty flags are flops. An
append to an empty queue loads the head. An append in the cycle that the
queue's last slot is read also loads the head, from the chain rather than
through the next pointer of the slot being freed. A slot is freed only after
its next pointer has been used. A discarded chain goes to a walker that
returns one slot per cycle to the free lists beside the read side.

The scheduler is packet-granular. It picks one of the 64 queues, round robin,
whose head packet has a row credit for its output VC and column, and stays on
that packet until its tail so that it reaches the output at line rate. It
moves to another queue only while the current one has no row credit. Because
the queues are per output column and output VC, a packet blocked toward one
column never holds up a packet of the same VC toward another column.

A released packet can wait here longer than the 1,024 cycles its arrival
stamp takes to wrap. The buffer keeps the top two stamp bits of each released
header and marks the packet old once they are three behind those of the
current time, as the row buffer does. A packet released already 512 cycles
old is marked at its release. An old packet leaves on the row bus with a
stamp 512 cycles before the current time, so the switch ranks it with the
oldest.

A packet whose tail comes about 1,024 cycles or more after its header
(possible with ``OPEN_TIMEOUT`` above 1,023 or at 0) is released with a
wrapped stamp. Each input VC therefore keeps the top two bits of the time of
its open packet's header write, which is the time of the stamp, and marks the
packet in the same way while it is open. The mark goes with the closed
packet, and a marked packet is released old. A packet that is not marked by
its tail is less than 768 cycles old at that point, and the checker decides a
closed packet well within the 256 cycles left, so every packet released 512
cycles or more after its header leaves the buffer old.

Route unit
----------

Each port has its own copy of the group (1024 entries), switch (64) and
terminal (64) tables, so that every port can look up one header per cycle.
APB writes go to every copy. Each table has two banks. Lookups read only the
active bank, and APB reads and writes reach only the shadow bank, so each
bank is a single-port RAM. A lookup samples the bank select once, in its
first stage. After a commit the CSR block holds table accesses for 16 cycles,
longer than any lookup. The unit's busy flag, which only assertions read, is
registered. In each cycle it shows whether, in the cycle before, a lookup in
flight had sampled the bank that was then the shadow. A commit does not copy
the tables, so software rewrites the new shadow bank.

The tables, their APB access path and the busy flag are placed in
``okr_route_store``. The lookup pipeline in ``okr_route`` gives it the table,
bank and index of each lookup and the bank that each stage in flight sampled.

Entries carry six SECDED check bits. A single-bit error is corrected, counted
and logged, and a double-bit error discards the packet with its own cause.
Only the table that a lookup uses is read, so only its errors are reported.
The routing rules and the VC policy of both builds are in the interface
notes (Virtual channels, Routing).

The lookup takes five cycles from the request to a registered result:

.. list-table::
   :header-rows: 1

   * - Cycle
     - Work
   * - 1
     - request register, bank select sampled, destination split, table read
       from the active bank, flow hash
   * - 2
     - SECDED correction, port picks among the up or global ports
   * - 3
     - candidate checks, congestion reads, minimal choice, non-minimal
       candidate
   * - 4
     - adaptive compare, VC level, turn rule, cause priority
   * - 5
     - result valid

When several causes apply, the result carries the first of table
uncorrectable, unknown destination, bad turn and bad VC.

SECDED code. Data bits d0 to d13 take the Hamming positions 3, 5, 6, 7, 9,
10, 11, 12, 13, 14, 15, 17, 18 and 19. Check bit j (j = 0 to 4) is the XOR of
the data bits whose position has bit j set, which gives the masks over
d[13:0] of 0x2D5B, 0x366D, 0x078E, 0x07F0 and 0x3800. Check bit 5 is the
parity of the other 19 bits. On a read, s is the stored check bits 4 to 0 XOR
the recomputed ones and p the parity of all 20 bits. p = 1 with s at most 19
is a single error at position s (s = 0 is check bit 5), which is corrected.
p = 0 with s not zero, or p = 1 with s above 19, is uncorrectable.

Flow hash. The hash is a CRC-8 with polynomial 0x1D and initial value zero
over ``{input port, tclass, dest}`` (28 bits, most significant first). Bit 7
of the hash picks between two candidates, and among U up ports the hash picks
up port number (h * U) >> 8 in port order, with no divide.

Adaptive choice. A 16-bit Galois LFSR (taps 0xB400) per port advances 16 steps
per cycle and is seeded from the port number after reset. With adaptivity on,
an unordered packet picks the less congested of two valid candidates, with
ties going to the hash. A candidate beyond the array is never picked by this
comparison, so it only causes a discard when the hash names it. In the
dragonfly build a packet from a terminal port to another group may take a
non-minimal global port, drawn from the LFSR among the global ports other than
the minimal one. It takes it when the minimal port's level is above twice the
other's level plus ``DF_BIAS``. In the Clos build an unordered packet going up
draws two up ports from the LFSR and takes the second only if it is strictly
less congested.

The route configuration (roles, field widths, coordinates, bias and the
adaptivity bit) is read live by the pipeline, and the table bank is sampled
once per lookup.

The dragonfly VC order is local0 < global0 < local1 < global1 < local2. It has
no cycle as long as a packet never takes two local hops at one level, so the
route unit discards a packet that would turn from a local port to a local
port. Such a turn can only come from tables that disagree during an update.
The Clos build discards an up to up turn for the same reason.

Congestion state
----------------

Each output computes a 3-bit level, the number of the seven
``CONG_THRESH`` values that its downstream credits in use plus its
column-buffer occupancy exceed. Levels are gathered along each column and
then broadcast along each row through registers, so that every tile holds all
64 levels, at most 4 cycles old.

Row buffers and subswitch
-------------------------

Each tile has eight row buffers, one per input of its row, each 8 VCs by 8
flits in a two-port RAM. A flit reaches the allocator in the cycle it is in
the row-bus register, so an empty row buffer adds no cycle. A row credit goes
back to the input at the allocation grant that frees its entry.

A column buffer VC must not interleave two packets, so the subswitch locks
each (output row, VC) to one row buffer from header to tail. The lock passes
to the next packet in the cycle the tail is granted, and a header may follow
its own row buffer's tail with no gap.

A free lock goes to whichever header wins allocation in that cycle. A header
that waits on a lock is not eligible, so it gets one chance per tail, and its
own row buffer may spend that cycle on another VC. Without a further rule a
header could lose every handover to younger packets of its row. We therefore
keep the lock for a waiter once ages no longer decide:

* A waiter is a header of saturated age whose (output row, VC) lock is held
  by another row buffer. The waiters are found each cycle from the heads and
  the lock registers.
* When a tail is granted and the lock has waiters, the lock goes to the first
  waiter after the owner in round-robin order instead of being freed.
* A header that has been handed a lock ranks as a lock holder in its row
  buffer, so it is not held back by the bodies of another VC.

A waiter is passed over by at most one packet of every other row buffer,
counting the holder, as long as those packets take the lock. A 1-flit packet
never takes it, so the waiter's header stays eligible meanwhile and the
subswitch allocator bound covers it. Below saturated age the lock is taken by
age as before, and while no header waits the owner's next header still
follows its tail with no gap. The waiter pick reads registered lock state and
the heads only, so the head-to-grant path is unchanged and the lock owner
register gains one 2:1 mux level behind the grant.

A handed lock has no flit on its column VC until the new owner's header is
granted, so that header must not leave any other way. A row buffer head leaves
only at its grant, and the subswitch has no flush or reset of its own. Port
reset, link-down and the stuck-output drain act on whole packets before the
input buffer releases them or after the column buffer, so they never remove a
row buffer head. The assertion ``handed_head_a`` checks that the header stays.

Allocation is separable and input first. Each row buffer picks one eligible
VC by age, with lock ownership breaking ties and round robin after that. Each
column channel then picks one row buffer by age and round robin. Credits and
locks are updated at grant. Ranking by age before the lock keeps a VC that
streams back-to-back packets, and so always holds a lock, from starving the
other VCs of its row buffer.

The age of a flit is the time since its header's arrival stamp, saturated at
511 cycles. The stamp has 10 bits, and a flit can wait in the row buffer
longer than the 1,024 cycles it takes to wrap, for example at an output that
all inputs converge on. So the row buffer marks an entry old when the top two
bits of its stamp are three behind those of the current time, which happens
while its age is between 512 and 1,023, and an old entry keeps the saturated
age. An entry that arrives already 512 cycles old is marked at its write.

Column buffers and output port
------------------------------

Each output has eight column buffers, one per source row, each 8 VCs by 8
flits. The rules seen at the pins (start against credits, the shared-pool
waiter, link arbitration, link-down and the watchdog) are in the interface
notes (Transmit, Stuck-output watchdog).

Each output VC has an allocator with two slots. The head owns the VC, and the
next slot holds the packet claimed behind it. A claim goes round robin among
the column buffers whose head starts a packet, without regard to credits, and
it holds while the packet waits for credits, so a 9-flit packet is not starved
by 1-flit packets. The next packet may start once the head's tail is the next
flit to read, so the VC changes hands without an idle cycle.

All starts of an output pass one round-robin arbiter, so at most one start per
cycle draws on the credit state. The shared-pool waiter is a register beside
that arbiter. Without the waiter, 1-flit packets on other VCs would take each
shared credit as it returns, and a 9-flit packet on a slow port would wait
until the watchdog drained it. The credit unit registers each start and adds
it to the outstanding count a cycle later, which keeps the adders off the
allocation path. Its figure of available credits is a cycle old and corrected
for the registered start, so a return in the previous cycle only makes it
conservative. At link-up the unit loads the outstanding counts with the whole
downstream buffer and clears the available figure in the same cycle, because a
figure worked out from the previous session's counts would let a packet start
before the advertisement.

A VC can hold at most its reserve and the whole shared pool, 766 credits at
the largest ``DS_CREDITS``, so each outstanding count and available figure has
10 bits. The sums over the eight VCs have 13 bits, which hold eight full
counts, while the downstream buffer holds at most 2,551 credits. The
credits-in-use status has 9 bits and saturates at 511.

The link arbiter grants one flit per cycle among the owned VCs with a flit
ready. The grant reads the column buffer RAM, the flit is selected in the next
cycle and written to the tx queue, and the head of the tx queue is the output
register. The first flit of a packet leaves two cycles after its read.

The tx queue has three entries, which hold the output register and the two
flits read behind it when the link falls. A flit read for the link has already
left its column buffer and returned its column credit, so a packet that must
start again keeps its flits here rather than reading them again. A read is
issued only while the second entry is empty. An entry is live while its packet
holds credits of the current session, and it keeps or gains its live mark only
in a cycle with ``link_up_i`` high and port reset clear.

Every tx field, valid included, comes from a register. The valid register
holds whether the head is valid and live, so a head is shown only if the link
was up and port reset clear in the cycle before. A shown head is sent in a
cycle with ``link_up_i`` high, and only then is it popped, counted in
``TX_FLITS`` and ``TX_PKTS`` and added to the watchdog's flits in flight. A
head shown in the first cycle of link-down is ignored by the link layer and
stays in the queue like every other flit that was not sent. In the first
cycle of port reset the link is still up, so the head shown then is sent. In a
cycle with ``link_up_i`` low or port reset set, every entry loses its live
mark, and:

* A packet still open at the pins after that cycle's flit is cut and counted
  once. The queue drops its later flits up to the next first flit of that VC,
  and the allocator discards the rest from the column buffer.
* A first flit that was not sent stays in the queue with its packet length. In
  the next session it asks the start arbiter for its whole length, and the
  grant makes it and the flits of its packet behind it live. While such a flit
  waits, no other packet starts and no flit is read.
* In port reset, or when its VC drains, such a first flit is dropped instead.
  Its packet is counted once, as tx port reset or drain, and the allocator
  discards the rest.

Stuck-output watchdog
---------------------

The watchdog keeps a timer and a drain flag per output VC, with the rules of
the interface notes. Beside each VC's outstanding count the credit unit
keeps the part taken by the VC's own packets in this session. It is cleared at
link-up, rises at each start and falls by each return, clipped at zero. The
watchdog itself counts each VC's flits in flight, which rise by each flit sent
at the pins (tx valid and ``link_up_i`` both high) and fall by each return,
clipped at zero, and are cleared at link-up.

In a session a VC counts as busy while it has flits in flight, while its
allocator candidate does not fit its available credits, or while a kept
first flit of the VC does not fit. The fit test ignores the shared-pool waiter
and the tx queue's hold on starts, because both come from the port. Outside a
session a VC counts as busy while it has credits taken, owns or has claimed a
packet, holds a flit in the tx queue, or has a packet start at the head of any
column buffer. A credit return reaches the watchdog one cycle after the pins
and restarts the timer in the cycle after that, which gives the drain entry
time of the interface notes.

Counting flits in flight rather than credits taken keeps a VC that waits for
the link from running its timer. With eight VCs sharing the link, or a Clos
class waiting out other classes' quanta, a VC with credits taken can go longer
than the timeout without a flit sent, and so without a return, while the
downstream is healthy. A downstream that pays nothing still drains every VC
with packets for it at the timeout, because its flits in flight are never paid
and its next packet never fits.

In drain, the allocator turns a head that has not started into a discard and
counts it. Once the allocator holds no packet, every column buffer discards
whole packets of that VC in parallel, one packet start per column buffer per
cycle, and credits them internally. Each column-buffer VC counts the flits it
still owes to a discard, so drain works only at packet boundaries and leaves
no stub at a column head.

Drain also ends at link-up, because a link that stays down longer than the
timeout would otherwise keep every VC in drain until the advertisement of the
new session is paid back.

The output sees link-up one cycle after the pins, as it sees a return, and
restarts every timer in that cycle. The timers are not held until the first
return of the session, because a neighbor that brings its link up and never
pays would then keep the output's packets without limit. A timeout shorter
than the neighbor's delay to its first return therefore drains at link-up,
which the interface notes state as a limit.

Grant bounds
------------

Every arbiter of the router is built to grant a request that keeps asking
within a fixed bound. The link arbiter misses its bound while discards wait in
a column buffer, as described below the table. The table lists every arbiter,
from the input to the output, with its bound, the condition under which the
bound holds and the check that holds it. A bound is in cycles where the arbiter grants in every cycle it may, and
otherwise counts grants, tails or waiters. Each ``okr_rr_arb`` carries
``pass_bound_a``, which counts the grants that advance its pointer while a
request is held and fails at ``N``. It restarts its count in any cycle the
request drops, so it checks a bound only over cycles in which the request is
held. In the subswitch a request that has lost 16 * ``NumCols`` cycles in a
row turns urgent and beats every request that is not urgent, so age can delay
a request but never starve it.

.. list-table::
   :header-rows: 1
   :widths: 22 30 24 24

   * - Arbiter
     - A request that keeps asking is granted within
     - Condition
     - Check
   * - Ingress release (``okr_rx_order`` ``u_rel_arb``), per input VC whose
       oldest closed packet is routed and good
     - ``NumVcs`` cycles
     - Cycles in which a forced discard holds the granted VC's release are
       not counted. Such a cycle needs a first flit at the rx on that VC. The
       request drops for a cycle in which the VC's own open discard wins the
       discard arbiter
     - ``pass_bound_a``. It counts exactly the cycles of the bound
   * - Ingress discard (``okr_rx_order`` ``u_disc_arb``), per input VC with a
       failed routed packet or an open discard pending
     - ``NumVcs`` cycles
     - Cycles taken by a forced discard are not counted. An upstream that
       sends a first flit that cuts an open packet in every cycle holds the
       arbiter for as long as it does so
     - ``pass_bound_a``. It counts exactly the cycles of the bound
   * - Input buffer scheduler (``okr_inbuf_sched``), per queue with a packet
       at its head and a row credit
     - ``NumVcs`` * ``NumCols`` - 1 picks of other queues, which is 9 *
       ``NumVcs`` * ``NumCols`` cycles: 144 at radix 4, 288 at radix 16 and
       576 at radix 64
     - A pick reads at most one packet, up to 9 flits. Cycles in which the
       read yields its bank to a write are not counted. A read yields only
       when no other bank has a free slot for the write
     - ``pass_bound_a`` checks the picks. No check holds the figure in
       cycles
   * - Discard walker (``okr_inbuf_walker``), per input VC with a garbage list
     - ``NumVcs`` cycles
     - None. The walker frees one slot in every cycle
     - ``pass_bound_a``, and ``make formal`` (``rr_arb:start_bound`` proves
       this arbiter at 8 requests with the pointer advanced on every grant)
   * - Rx credit return (``okr_rx_credit``), per VC with credits pending
     - ``NumVcs`` cycles
     - In a session. One (VC, count) pair leaves in every cycle of a session,
       and pending credits are dropped when it ends
     - ``pass_bound_a``. It counts exactly the cycles of the bound
   * - Error record merge of a tile (``okr_port_csr`` ``u_err_arb``), per unit
       with a record
     - The cycle of the record. A record that loses the merge or finds the
       slot full is counted in ``LOG_LOST``. A unit that offers a record in
       every cycle wins within 4 cycles in which the slot is free
     - None
     - ``pass_bound_a``, and the balance of records and ``LOG_LOST`` in
       ``log_lost``
   * - Error log (``okr_err_log``), per port with a record in its tile slot
     - ``NumPorts`` cycles: 4 at radix 4, 16 at radix 16 and 64 at radix 64
     - None. The log takes one record in every cycle with a request
     - ``pass_bound_a``. It counts exactly the cycles of the bound
   * - Subswitch allocator, per row-buffer VC that stays eligible
     - (16 + 2 * ``NumVcs`` - 1) * ``NumCols`` cycles: 62 at radix 4, 124 at
       radix 16 and 248 at radix 64
     - The VC stays eligible, with a head, a column credit and its lock
     - ``okr_sw_alloc`` ``grant_bound_a``, and ``make formal`` at radix 4
   * - Column VC lock, per header of saturated age that waits on a lock held
       by another row buffer
     - ``NumCols`` - 1 tails on its column VC (1 at radix 4, 3 at radix 16
       and 7 at radix 64), the last of which hands it the lock
     - The header's age has saturated
     - ``okr_sw_alloc`` ``lock_wait_bound_a``
   * - Output VC claim (``okr_out_vc_alloc``), per column buffer with a packet
       start at its head
     - ``NumRows`` cycles in which the VC can take a claim
     - Counted are the cycles in which the VC is not in drain and its head
       slot is free, or its head has started and its next slot is free
     - ``pass_bound_a``, which restarts in every cycle the VC cannot take a
       claim. No check spans such a cycle
   * - Shared-pool waiter, per VC whose start does not fit
     - ``NumVcs`` - 1 other waiters
     - The start keeps not fitting and is not held by the tx queue
     - ``pass_bound_a``
   * - Packet start, per VC whose start fits
     - ``NumVcs`` cycles
     - None
     - ``pass_bound_a``, and ``make formal`` at radix 4
   * - Link, dragonfly build, per VC with a flit ready
     - ``NumVcs`` cycles in which the tx queue can take a read and holds no
       kept first flit
     - No discard waits in the column buffer that holds the VC's packet.
       With discards waiting there the bound does not hold (see below)
     - ``pass_bound_a``, which restarts in every cycle the VC is held back.
       No check spans such a cycle
   * - Link, Clos build, per VC with a flit ready
     - fewer than 2 * (q0 + q1 + q2 + q3) grants of other VCs, where qt is
       the quantum of class t
     - As in the dragonfly build
     - ``okr_link_arb`` ``grant_bound_a``, which restarts in every cycle the
       VC is held back while another asks
   * - Drain pick, per draining VC with a packet start at a column-buffer
       head
     - ``NumVcs`` cycles
     - None
     - ``okr_col_buf`` ``drain_bound_a``, and ``make formal`` at radix 4
   * - Discard read, per VC of one column buffer
     - 2 * ``NumVcs`` cycles
     - None
     - ``okr_output`` ``disc_bound_a``

The owed credits of an rx session are not arbitrated. They are paid in the
fixed order of the interface notes (Credits and link sessions), whenever
payable.

A header that waits on a lock becomes a lock waiter at the latest when its
age saturates, 511 cycles after its arrival stamp. Once handed the lock it is
eligible whenever its column VC has a credit, so the subswitch allocator
bound applies from there. The lock bound counts packets rather than cycles
because a holder's body flits wait for column credits, which the output port
bounds.

The Clos link bound follows from deficit round robin. A VC that keeps asking
sees at most two turns of each other class and one grant of the other VC of its
own class. The waiter's start is not bounded in cycles alone, because it
waits for downstream credits, which the watchdog bounds.

A discard read and a link read of one column buffer cannot share a cycle. The
link read goes first, and a discard it keeps off the buffer takes the buffer in
the next cycle, when the link arbiter does not see the VCs whose head is in
that buffer. Without this turn a VC streaming from one column buffer could hold
off its discards for as long as it streams. In the Clos build a class whose
VCs are all held back this way counts as dry for that cycle.

The turn breaks the link bound. Take VCs 1 and 3 with packets started from one
column buffer, VC 5 with packets from another, and a VC of the first buffer in
drain whose discards never run out. A grant to VC 1 gives the first buffer's
next cycle to a discard, so VCs 1 and 3 sit out that cycle. VC 5 is granted and
the pointer passes VC 3, and in the cycle after that the pointer wraps and VC 1
wins again. While VCs 1 and 5 have a flit ready in every cycle, VC 3 is never
granted. In the Clos build the same happens to class 1 between classes 0 and
2. Neither ``pass_bound_a`` nor the Clos ``grant_bound_a`` sees it, because the
turn drops VC 3's request in every other cycle. This is an open fault of the
link arbiter. The switch and output test ``disc_turn`` builds the case and
fails in both builds, with VC 3 asking in about 1,000 of 2,000 cycles and
granted 4 times.

CSR block and error log
-----------------------

The APB slave sits in the CSR block at the top. Global registers are answered
there. A per-port or table access goes out as one request, registered at the
CSR block and again in every tile, and the addressed tile answers. The
answers of all tiles are merged with OR and registered once at the top, so a
tile that does not answer must drive zero. APB has one access in flight, so
the tree never holds two requests. If no answer comes within 64 cycles, the
CSR block ends the access with ``pslverr_o``. A mapped access is answered
after a fixed few cycles, so the time-out only fires when a tile has failed.

Each port's counters take their events through one register at the port
register block. A clear therefore meets the events that reached the block in
the cycle before its own, and those are lost, while the events of the clear's
own cycle are counted after it.

Error records follow a fixed path, and every step that cannot take a record
counts it as lost instead:

* The ingress queues up to four records, because it can find a fault on the
  rx flit and on a discard in one cycle. A record that finds the queue full
  is lost.
* The input buffer reports one record per cycle, and any other fault of that
  cycle is lost.
* Each tile merges the records of its four units into one slot, round robin,
  and every record that finds the slot taken is lost.
* The error log takes one slot per cycle, round robin over the ports, and a
  record that finds the 16-entry FIFO full is lost.

Each record carries a small lost count beside it (``err_rec_t.lost``). A tile
adds its units' counts to the records its slot refused and sends the sum to
the CSR block every cycle. The CSR block adds the sums of all ports in two
registered steps (groups of eight ports, then the groups) before the
saturating add into ``LOG_LOST``, to keep that add alone in its cycle.

Budgets
-------

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
   * - Port rate
     - 256 bits x 400 MHz = 102.4 Gb/s per port
   * - Accepted throughput, uniform random, 1/5/9-flit mix, full load
     - at least 80% of port rate
   * - Zero-load latency, header in to header out
     - at most 24 cycles for every packet length
   * - Row and column credit loops
     - no longer than the per-VC depth of 8
   * - Stuck-output discard
     - within the timeout plus 64 cycles

The measured figures are in the results table of the README, each with the
make target and the commit that measured it.
