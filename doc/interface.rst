Interface
=========

Okeechobee-RTR is seen from outside through one flit port per router port,
one APB4 slave and one interrupt line. Everything runs on ``clk_i``. The
units behind the pins are described in the microarchitecture notes.

Parameters
----------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Values
     - Meaning
   * - ``Build``
     - 0 (dragonfly), 1 (folded Clos)
     - Route unit and VC policy of the shipped build
   * - ``NumRows``, ``NumCols``
     - 8 x 8 (product), 4 x 4, 2 x 2
     - Tile array. The router has ``NumPorts = NumRows * NumCols`` ports

Port ``p`` sits in tile row ``p / NumCols`` and column ``p % NumCols``.

Pins
----

Per-port signals are packed arrays indexed by port number. The structs are
defined in ``okr_pkg``.

.. list-table::
   :header-rows: 1

   * - Signal
     - Direction
     - Type
     - Description
   * - ``clk_i``
     - in
     - logic
     - Core clock, 400 MHz
   * - ``rst_ni``
     - in
     - logic
     - Asynchronous reset, active low, released synchronously inside
   * - ``rx_flit_i[p]``
     - in
     - ``link_flit_t``
     - Received flit: ``valid``, ``first``, ``last``, ``vc`` (3 bits),
       ``poison``, ``data`` (256 bits)
   * - ``rx_credit_o[p]``
     - out
     - ``link_credit_t``
     - Credit return to the upstream: ``valid``, ``vc``, ``count`` (1 to 15)
   * - ``tx_flit_o[p]``
     - out
     - ``link_flit_t``
     - Transmitted flit, same fields as rx. ``poison`` is always low
   * - ``tx_credit_i[p]``
     - in
     - ``link_credit_t``
     - Credit return from the downstream
   * - ``link_up_i[p]``
     - in
     - logic
     - The link layer has a session up on this port
   * - ``ready_o[p]``
     - out
     - logic
     - The port can start a new session
   * - ``psel_i``, ``penable_i``, ``pwrite_i``
     - in
     - logic
     - APB4 control
   * - ``paddr_i``, ``pwdata_i``
     - in
     - 32 bits
     - APB4 address and write data
   * - ``pstrb_i``
     - in
     - 4 bits
     - APB4 write strobes
   * - ``pprot_i``
     - in
     - 3 bits
     - APB4 protection. Bit 0 set means privileged
   * - ``prdata_o``
     - out
     - 32 bits
     - APB4 read data
   * - ``pready_o``, ``pslverr_o``
     - out
     - logic
     - APB4 ready and error
   * - ``irq_o``
     - out
     - logic
     - Level interrupt

Every output is driven from a register. The link ports leave a fifth of the
2.5 ns cycle to the link layer in each direction, and the APB port and
``irq_o`` two fifths. Hold at every input assumes that data changes no earlier
than 100 ps after the clock edge at the pin (80 ps of the sender's clock-tree
delay and 20 ps clock-to-output). ``rst_ni`` is asynchronous.

Packets
-------

A packet is one header flit followed by zero to eight payload flits, so its
length is 1 to 9 flits. The header flit has ``first`` set and the final flit
has ``last`` set. A 1-flit packet has both. Flits of one packet travel on one
VC, and flits of different VCs may interleave on a link.

The header fields sit in the low 32 bits of the first flit:

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 19:0
     - ``dest``
     - Destination
   * - 20
     - ``mclass``
     - Message class
   * - 22:21
     - ``tclass``
     - Traffic class
   * - 23
     - ``ordered``
     - The packet belongs to an ordered flow
   * - 31:24
     - ``check``
     - Header check over bits 23 to 0

The header check is a CRC-8 with polynomial x^8 + x^2 + x + 1 (0x07), initial
value zero, no reflection and no final inversion. Bits 23 down to 0 are shifted
in, bit 23 first. The header flit and every payload flit are carried
unchanged.

The destination is split by the global ``ROUTE_CTRL`` fields ``term_bits`` and
``switch_bits``:

* terminal = ``dest[term_bits-1:0]``
* switch = ``(dest >> term_bits)`` masked to ``switch_bits`` bits
* group = ``(dest >> (term_bits + switch_bits))`` masked to 10 bits

The switch and terminal tables have 64 entries and are indexed by the low six
bits of their field.

Virtual channels
----------------

Dragonfly build. The VC is ``{mclass, level}`` with ``vc[2] = mclass`` and
``vc[1:0]`` the level. A port accepts the levels of its role: terminal 0,
local 0 to 2, global 0 and 1. A packet that arrived on a global port has its
level raised by one. It leaves on a local port at that level (at most 2), on a
global port at that level (at most 1) and on a terminal port at level 0. A
packet whose level would be too high is discarded as bad VC. The output VC
takes its level from the input VC and ``vc[2]`` from the header's ``mclass``,
so a packet whose input ``vc[2]`` differs from its ``mclass`` leaves on a VC of
its ``mclass``.

Folded Clos build. The VC is ``{tclass, mclass}`` with ``vc[2:1] = tclass``
and ``vc[0] = mclass``. All eight VCs are legal by role. The output VC comes
from the header alone, whatever the input VC.

In both builds the per-port ``legal_vcs`` mask also applies. A flit on a VC
that is not legal is dropped and counted as bad VC once per packet.

Routing
-------

A route table entry has 14 data bits: ``valid`` (13), ``second_valid`` (12),
``cand1`` (11:6) and ``cand0`` (5:0). Candidates are port numbers. An entry
with ``valid`` clear, or a chosen candidate at or above ``NumPorts``, gives the
unknown-destination cause.

Dragonfly build. A destination outside this router's group (``COORD.my_group``)
uses the group table. A destination in the group but at another switch
(``COORD.my_switch``) uses the switch table. Otherwise the terminal table
gives the port. A packet that enters on a local port and would leave on a
local port is discarded with the bad-turn cause.

With adaptive routing on, an unordered packet that enters on a terminal port
and whose destination is in another group may take a non-minimal path. It then
leaves on any port whose role is global, other than the minimal choice, on VC
``{mclass, 0}``. The choice depends on congestion levels and ``DF_BIAS`` by
the rule in the microarchitecture notes (Route unit), so a test predicts the
set of legal outputs rather than one port. With no global port besides the
minimal choice, the packet takes the minimal path.

Folded Clos build. The switch level ``ROUTE_CTRL.clos_level`` decides what is
below this switch. At level 0 a destination with this group and this switch
is below and uses the terminal table. At level 1 a destination with this group
is below and uses the switch table. At level 2 every destination is below and
uses the group table. Any other packet goes up, to one of the ports whose role
is up. A packet from an up port that would leave on an up port is discarded
with the bad-turn cause. A packet that would go up from a router with no up
port is discarded with the unknown-destination cause.

A role or level that the build does not use has this effect:

* Dragonfly, role up (3). No VC is legal at the port's ingress, so every
  packet that enters there is discarded as bad VC. As an output the port is
  treated like a terminal port, and it is never a non-minimal choice.
* Clos, roles local (1) and global (2). The port is treated as a down port.
* Clos, ``clos_level`` 3. The switch acts as at level 2.

Ordered packets take a fixed choice among the valid candidates (or the up
ports), from a hash of the input port, the destination and the traffic class.
With adaptive routing off (``ROUTE_CTRL`` bit 0), every packet takes that
hashed choice. Such a flow stays in order while its route does not change. A
table commit that changes its route can reorder it, so software quiesces an
ordered flow before such a commit.

Credits and link sessions
-------------------------

Each port's input buffer holds 256 flits. Every VC has 9 reserved slots, and
the other 184 are shared. A flit takes a slot of its VC's reserve first and a
shared slot beyond it. A slot returned to a VC with more than 9 slots in use
goes back to the shared pool. The upstream is expected to keep the same
accounting, so its view agrees with the buffer exactly. On the tx side the
reserve and shared sizes are per-port registers with reset values 9 and 184.

An rx session starts with the first cycle u in which ``link_up_i`` is high and
``ready_o`` is high in cycle u + 1. A session ends when ``link_up_i`` falls or
port reset is set. The link layer must bring a link up only while both ends are
ready, and take it down when either end drops ready. After taking ``link_up_i``
low, the link layer keeps it low for at least two cycles, so that a new link
never meets the dip of ``ready_o`` that ends the old session. It may take
``link_up_i`` low any number of cycles after ``ready_o`` falls, and no new
session starts until ``link_up_i`` has been low in at least one cycle since the
previous session ended. A link-down meets this already, but after a session
that port reset ended, the link layer must still take ``link_up_i`` low, for
the two cycles above, before the port can start another. The tx keeps the same
rule. Port reset ends its session in the first cycle of port reset, so
``STATUS`` bit 2 is low from the next cycle, while after a link-down it falls
two cycles after ``link_up_i``. Until a new session starts, the tx behaves as
with the link down, even while ``link_up_i`` stays high. It sends nothing,
ignores returns and runs the watchdog as outside a session. The tx does not
wait for ``ready_o``.

``ready_o`` rises when the router is out of reset, the port is not in port
reset, and no packet that the tx began to discard in port reset is still in the
middle. After a port reset it is high from the cycle before the ``pready_o`` of
the write that clears port reset, or, if such discards are still under way
then, two cycles after the tx has discarded the last of their tails, which
needs no link. It never waits for packets of an earlier session to leave the
buffer or for the ingress checker to decide them, because the credits of a new
session are advertised (see below). Once high, it stays high until port reset
is set or a session that has started ends. A watchdog drain that starts while
the link is down does not take it away. When ``link_up_i`` ends a session,
``ready_o`` falls two cycles later, stays low for exactly one cycle and then
rises again, whatever the buffer holds.

A session starts with every credit held by the downstream. The upstream's tx
sets the outstanding count of every VC to its reserve, and that of VC 0 to its
reserve plus the shared pool, as if the downstream buffer were full. The
downstream's rx owes those 256 credits back and returns them as the buffer
allows:

* The buffer's residue is the set of slots held at the start of the session by
  packets of earlier sessions. An owed credit is returned only while the owed
  credits not yet returned outnumber the residue, so the upstream never counts
  a residue slot as free.
* At the start of a session every free slot pays one owed credit, and later
  every residue slot pays one as it is freed.
* Owed credits are paid in a fixed order: the reserve of VC 0 (9 credits),
  the reserves of VCs 1 to 7 in turn (9 each), then the shared pool on VC 0.
  A payment covers at most 15 credits of one VC and never more than is
  payable. A residue of up to 184 slots therefore holds back only credits of
  VC 0's shared pool, and a larger one also holds back the reserves at the end
  of the order.
* An owed credit is returned like any other, coalesced with the credits
  pending on its VC.

If ``u`` is the first cycle of the session with ``link_up_i`` high,
``rx_credit_o.valid`` is low up to cycle ``u + 5``, and the first owed credits
leave in cycle ``u + 6`` when the buffer has a free slot.

The rx keeps the upstream's view of its buffer by VC. A VC's count starts at
what it owes on that VC, rises by each flit written in the session and falls
by each owed credit returned and by each slot of the session freed. The
reserve and shared pool below apply to these counts, not to where the residue
sits. The counts fall back to zero once the residue is gone and every credit
of the session is returned.

Within a session the credits are exact:

* Every flit received on any VC is credited back exactly once, when its slot
  is freed or, for a flit that is dropped, when it is dropped.
* A flit that finds no reserved or shared slot for its VC is an overrun. It is
  dropped and not credited. A flit sent before its credit was advertised is an
  overrun in the same way. A credit can be used from the cycle in which it is
  at ``rx_credit_o``.
* Credits are returned as (VC, count) pairs, at most one per cycle, with a
  count of 1 to 15. Credits pending for several VCs are sent round robin.

At the end of a session the rx drops its pending credits and the credits it
still owes, discards every open packet (one link-down count each) and lets
released packets drain through the router without credit. Their slots become
the residue of the next session. Flits received outside a session are ignored.
``rx_credit_o.valid`` can still be high in the first two cycles with
``link_up_i`` low, and it is low from the third such cycle until the next
session. When port reset ends the session, it is low from the cycle before the
write's ``pready_o``.

Transmit
--------

An output starts a packet on an output VC only when the downstream has credits
for its whole length. The VC then belongs to that packet until its tail, so
packets never interleave within an output VC. Flits of different VCs
interleave on the link, one flit per cycle. The dragonfly build serves the VCs
with a flit ready round robin. The Clos build uses deficit round robin in flits
over the four traffic classes, with the quantum of class t from byte t of
``CLOS_WEIGHTS`` (zero counts as one). A class that runs dry gives up the rest
of its quantum, and the two VCs of a class take turns.

The tx keeps an outstanding count per VC, which rises by the packet length at
the start and falls by each credit return. A VC uses its own reserve
(``DS_CREDITS`` bits 7:0) first, and the shared pool (bits 24:16) is used by
the sum over VCs of the outstanding count above the reserve. ``DS_CREDITS``
must not change during a session. At most one packet starts per cycle, round
robin among the VCs that may start. The shared pool has one waiter at a time:

* A VC whose next packet does not fit its unused reserve plus the free shared
  credits becomes the waiter, round robin when several do not fit.
* While a waiter exists, every other VC starts only packets that fit its own
  unused reserve, so that returned shared credits collect for the waiter.
* The waiter is released when its packet starts or when the VC stops asking
  for a start, for example in drain or outside a session.

A credit return beyond what is outstanding on that VC is clipped and counted
as excess credit. This includes a return on a VC with nothing outstanding. A
return is counted only in a cycle in which ``link_up_i`` is high and was high
in the cycle before. A return in the first cycle of a session is therefore
ignored, as is every return outside a session and every return with a count
of zero.

A flit is transferred in a cycle in which ``tx_flit_o.valid`` and
``link_up_i`` are both high. The link layer ignores ``tx_flit_o`` while
``link_up_i`` is low. Because ``tx_flit_o.valid`` comes from a register, it
can be high in the first cycle with ``link_up_i`` low (never later, and never
in the first cycle of a session). Such a flit has not left, and the router
handles it like any flit that had not been sent when the link fell. For the
same reason a flit can be shown in the first cycle of port reset. It is
transferred if ``link_up_i`` is high, and a packet that it leaves open is cut
and counted once as tx port reset. At link-down a packet with at least one
flit sent has the rest discarded and is counted once as tx link down. A packet
that had started but sent nothing is not lost. It starts again in the next
session against the new credits for its whole length, before any other packet
starts. Such a packet and the packets that had not started wait for the link,
and the watchdog drains them if the link stays down. At link-up every VC's
outstanding count is set to the ``DS_CREDITS`` reserve, and VC 0's to the
reserve plus the shared pool, so nothing starts before the downstream's
advertisement.

``TX_FLITS`` counts the flits that left at the pins, and ``TX_PKTS`` the
packets whose last flit left, so a packet cut at the pins is never counted
there.

Stuck-output watchdog
---------------------

Each output VC has a progress timer. In a session it runs while the VC has
flits sent at the pins and not yet credited, or a packet that asks to start
and does not fit the VC's unused reserve plus the free shared credits. A first
flit kept from the previous session counts as such a packet. Outside a session
it runs while the VC has credits taken by its packets and not yet returned, or
a packet waiting for it, so it runs while the link is down. A VC that waits
only for the port (for the link, for its turn to start, for the shared-pool
waiter, or behind a kept packet of another VC) does not run its timer, because
the downstream does not hold it back. The timer restarts on every credit
return on that VC, and on a return on any VC of the port while the VC has no
credit taken by its packets outstanding, because such a VC waits only for the
shared pool. A credit return pays for the VC's flits in flight and the credits
taken by its packets first, and then for what the downstream still owes from
its advertisement, so owed credits alone never run the timer. A VC whose timer
runs without a break enters drain ``WDOG_TIMEOUT`` + 2 cycles after the last
return at ``tx_credit_i`` that restarted it. ``STATUS`` bits 15:8 show the VCs
in drain.

Link-up restarts every timer, and the drain entry time above counts from the
first cycle with ``link_up_i`` high as if a return had come in it. At link-up
no VC has credits taken by its packets, so the first return of the session, on
any VC, restarts every timer again. A VC with a packet waiting at link-up
therefore enters drain if that return reaches ``tx_credit_i`` more than
``WDOG_TIMEOUT`` cycles after the first cycle with ``link_up_i`` high, and not
otherwise. ``WDOG_TIMEOUT`` must be at least the downstream's delay from
link-up to its first return, or good packets waiting at link-up are drained.
For the same reason it must exceed the downstream's credit round trip, which
includes the downstream's wait to send the return. A downstream that returns
one (VC, count) pair per cycle, round robin, can take a cycle for each VC with
credits pending, so a timeout near ``NumVcs`` can drain a VC while all VCs are
busy.

This router as a downstream returns, at zero load, the credit of flit i of a
packet (counted from 0) in cycle max(h + 11, t + 6) + i, where h and t are the
cycles in which the header and the tail were at ``rx_flit_i``. For flits back
to back that is 11 cycles per flit up to 6 flits and 14 for a 9-flit packet. A
pending credit waits for its turn one cycle for each other VC with credits
pending, at most 7 while its VC has no more than 15 pending. Because a packet
is released at its tail and read after the packets released before it, the
longest wait for a return on a VC with flits in flight depends on how the
upstream spreads its packets. When eight VCs share the link and each flit
follows the one before on its VC within eight cycles, the tail of a 9-flit
packet comes up to 64 cycles after its header, and up to 72 flits can be read
ahead of it. With 6 cycles to its release and 7 of return wait that gives 149
cycles, so ``WDOG_TIMEOUT`` must be at least 150 against this router as a
neighbor whose outputs are not congested. An upstream that spreads its packets
further, such as the Clos build with larger ``CLOS_WEIGHTS``, needs a longer
timeout in proportion. ``make test`` checks these figures
(``credit_round_trip`` and ``wdog_neighbor``).

While a VC drains:

* A packet that had started is still sent, because its credits are taken.
* Every packet of that VC that had not started is discarded whole and counted
  once as drain. This includes a packet kept from the previous session, so the
  other VCs of the port can start again.
* No packet starts on that VC.

Drain ends two cycles after a return at ``tx_credit_i`` that counts as the
VC's progress, and two cycles after the first cycle with ``link_up_i`` high.
A write of one to its bit of ``DRAIN_CLEAR``, or a write that sets port reset,
ends it in the cycle before the write's ``pready_o``, and no VC drains while
port reset is set. A packet discard that is under way finishes at its tail.

A ``DRAIN_CLEAR`` write that ends a VC's drain also restarts the VC's timer in
that cycle. A VC whose downstream still does not pay therefore enters drain
again exactly ``WDOG_TIMEOUT`` cycles after the cycle in which the write ended
its drain, if its timer runs without a break from then. If the VC's timer
expires so that the VC would enter drain in the very cycle in which the write
ends drain, the write wins, as if the VC had entered drain and been cleared at
once. The VC stays out of drain, nothing is discarded or counted, and its timer
restarts in the same way. A write for a VC that is
neither in drain nor entering it has no effect, and its timer runs on.

A kept packet whose VC the downstream does not pay therefore holds the port
until its VC drains. With ``WDOG_TIMEOUT`` at 0 it holds the port until the
downstream has paid credits for its whole length. By the pay order above, that
can take as long as the downstream keeps a residue above 247 slots, because
the first 9 credits paid free that many shared credits at the tx.

Faults at ingress
-----------------

Each packet is classified once, by the first fault in arrival order, and
discarded whole. Its remaining flits are dropped without another count, and
still credited unless they are overruns.

.. list-table::
   :header-rows: 1

   * - Cause
     - Number
     - Condition
   * - header check
     - 1
     - The header check does not match
   * - poison
     - 2
     - ``poison`` set on any flit of the packet
   * - overlength
     - 3
     - A tenth flit arrives, with or without ``last``
   * - truncation
     - 4
     - A first flit arrives on a VC with an open packet (the open packet is
       counted), or an open VC sees no flit for ``OPEN_TIMEOUT`` cycles
   * - bad VC
     - 5
     - The VC is not legal at this port, or the level would overflow
   * - destination range
     - 6
     - ``dest`` is above ``DEST_LIMIT``
   * - framing
     - 7
     - Flits without ``first`` on a VC with no open packet, one count per run.
       A run ends at the next first flit on that VC or at the end of the
       session
   * - link down
     - 8
     - A packet is open when its session ends
   * - overrun
     - 9
     - A flit finds no slot for its VC
   * - unknown destination
     - 10
     - Invalid table entry or candidate out of range
   * - table uncorrectable
     - 11
     - Double-bit error in the table entry
   * - bad turn
     - 12
     - Local to local (dragonfly) or up to up (Clos)

When one flit shows several faults, the header's order is poison, header
check, bad VC, destination range, overrun, and a payload flit's order is
overlength, poison, overrun. A fault found at ingress takes precedence over a
cause from the route unit, which is counted only for a packet that reached
its tail intact. Only a header that passes the ingress checks is looked up.

A first flit on a VC that is discarding the rest of a bad packet ends the
discard and starts a new packet, which gets every check. After an open-packet
timeout the VC discards up to the packet's last flit or the next first flit,
without further counts.
The timeout counts from the last flit on the open packet's VC at
``rx_flit_i``. If that flit came in cycle ``f``, a flit on the VC in cycle
``f + OPEN_TIMEOUT`` still continues the packet, and a flit in any later cycle
finds it already cut.

A discard also ends with its session, whether it follows a counted fault or an
open-packet timeout. The VC starts the next session with no open packet, so
flits without ``first`` on it are a framing run and a first flit starts a new
packet.

A flit without ``first`` on a VC with no open packet belongs to no packet. It
is counted only as framing, whatever its ``poison`` bit.

Packets are delivered in order per input, input VC, output and output VC.
Packets from one input on different input VCs may leave in the order their
tails arrived.

Other counted events:

.. list-table::
   :header-rows: 1

   * - Cause
     - Number
     - Condition
   * - table corrected
     - 13
     - Single-bit error in a table entry, corrected
   * - excess credit
     - 14
     - Credit return beyond the outstanding count
   * - drain
     - 15
     - Packet discarded by the stuck-output watchdog
   * - tx link down
     - 16
     - Packet cut short at the tx by link-down
   * - tx port reset
     - 17
     - Packet discarded at the tx during port reset
   * - double allocation
     - 18
     - Input buffer slot allocated while owned
   * - double free
     - 19
     - Input buffer slot freed while free
   * - leak
     - 20
     - Input buffer idle for ``LEAK_TIMEOUT`` cycles with slots owned. Idle
       means no write, read, release, discard or walker step, and no
       released packet waiting in a queue, so an output that is merely
       stalled is not a leak. One count per idle period

Error log
---------

Software learns where faults happen from the error log, a FIFO of 16 records
read through ``LOG_DATA``. Each record carries the port, the cause and a
detail field. A record is written for:

* every count of causes 1 to 14 and 18 to 20, with the cause of the count,
* every lookup that reads a table entry with a double-bit error, with cause
  11 and the table and index as detail. Its packet, if it reached its tail
  intact, is counted once as cause 11 and writes a second record.

Causes 15 to 17 are counted but write no record. We call the records written
this way logged events.

The detail field (``LOG_DATA`` bits 15:0) depends on the cause. Fields not
listed are zero.

.. list-table::
   :header-rows: 1

   * - Cause
     - Detail
   * - 1 to 6, 8 to 10, 12, and 11 for a packet
     - [15:13] input VC, [12:0] bits 12:0 of the packet's ``dest`` as received
   * - 7 (framing)
     - [15:13] input VC
   * - 11 for a lookup, 13
     - [15:14] table (0 group, 1 switch, 2 terminal), [9:0] index
   * - 14 (excess credit)
     - [15:8] count outstanding on the VC before the return (255 if higher),
       [6:4] VC, [3:0] returned count
   * - 18 (double allocation), 19 (double free)
     - [7:0] slot number
   * - 20 (leak)
     - [8:0] slots owned when the leak is reported

A record travels from its unit through a one-record slot in its port's tile
to the log, which takes one record per cycle from the ports, round robin. A
record that finds no room at any step is dropped and counted in
``LOG_LOST``. The rule that verification can check is:

* records read from ``LOG_DATA``, plus ``LOG_COUNT``, plus ``LOG_LOST``,
  equal the logged events since reset.

It holds once ``NumPorts + 16`` cycles have passed without a logged event,
because a record can be on its way that long. ``LOG_LOST`` saturates at
0xFFFFFFFF and then stays there until it is written, so the rule stops
holding once it saturates. A write clears ``LOG_LOST``, and records lost in
the cycle of the write are counted after it. Software that wants the rule to
hold after a clear writes ``LOG_LOST`` only while nothing is being logged.
Bit 31 of ``IRQ_STATUS`` is set in every cycle in which a record is lost.

Reset
-----

While ``rst_ni`` is low, and until its synchronized release four cycles after
it rises, no port accepts a transfer. The release reaches every port and the
APB slave in the same cycle. rx flits are ignored, no credits are sent,
``tx_flit_o.valid``, ``ready_o`` and ``pready_o`` are low, and ``irq_o`` is
low. Control state is reset and RAM contents are not.

Every port leaves reset in port reset (``CTRL.port_reset`` = 1), so no link
comes up before software has written and committed the route tables and
cleared the bit. Port reset on one port does not disturb the others. A write
to ``CTRL`` takes effect two cycles before its ``pready_o``, so a write that
sets the bit makes that cycle the first cycle of port reset. While it is set,
rx flits are dropped without credit, the tx discards whole packets that reach
it (after the flit shown in its first cycle, see Transmit), and ``ready_o`` is
low from its second cycle on. After it is cleared, ``ready_o`` rises as given
under Credits and link sessions.

Registers
---------

The APB4 slave decodes the low 18 bits of ``paddr_i``, and higher address bits
must be zero. Accesses are 32 bits wide and word aligned. ``pready_o`` is held
low while the request travels to the tiles and back, so every access has at
least one wait state. ``pslverr_o`` is set, read data is zero and nothing is
written for:

* an address that maps to no register, including a port at or above
  ``NumPorts`` and a table index beyond the table,
* an address that is not word aligned (``paddr_i[1:0]`` not zero),
* a write to a read-only register (access RO alone),
* a write with ``pprot_i[0]`` clear (unprivileged),
* a read with ``pstrb_i`` not zero,
* a per-port or table access that no tile answers within 64 cycles.

The last case only happens when a tile has failed, and such a write may still
have taken effect.

Read-write registers honour ``pstrb_i``. Registers marked "RO, write clears"
(the counters and ``LOG_LOST``) are 32 bits and saturate at the maximum, and
any write without an error clears them, whatever ``pstrb_i``. Reset values not
listed are zero. Bits outside the named fields ignore writes and read as zero.

A per-port read returns the register as it stood in the cycle three cycles
before its ``pready_o``, and a global read as it stood in the cycle before its
``pready_o``.

Global registers
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x4F4B5210
     - [31:8] 0x4F4B52 (``OKR`` in ASCII), [7:4] major version, [3:0]
       minor version. This release is version 1.0
   * - 0x004
     - ``BUILD``
     - RO
     - per build
     - [0] build (0 dragonfly, 1 Clos), [11:8] ``NumRows``, [15:12] ``NumCols``
   * - 0x008
     - ``TABLE_BANK``
     - RW
     - 0
     - [0] active table bank. Writing the other value commits the shadow bank
       (see Requests that meet for the lookups it applies to)
   * - 0x00C
     - ``ROUTE_CTRL``
     - RW
     - 0x00000001
     - [0] adaptive routing enable, [7:4] ``term_bits``, [11:8]
       ``switch_bits``, [13:12] ``clos_level``
   * - 0x010
     - ``COORD``
     - RW
     - 0
     - [9:0] ``my_group``, [21:16] ``my_switch``
   * - 0x014
     - ``DF_BIAS``
     - RW
     - 0
     - [3:0] bias against the non-minimal path
   * - 0x018
     - ``CLOS_WEIGHTS``
     - RW
     - 0x01010101
     - Byte t is the weight of traffic class t
   * - 0x01C
     - ``ECC_INJECT``
     - RW
     - 0
     - [19:0] mask XORed into every table codeword written
   * - 0x020 + 4i
     - ``CONG_THRESH0`` to ``6``
     - RW
     - 32 (i + 1)
     - [9:0] congestion threshold i
   * - 0x040
     - ``IRQ_STATUS``
     - W1C
     - 0
     - Bit n is set when any port counts cause n (1 to 20), bit 31 when an
       error record is lost
   * - 0x044
     - ``IRQ_ENABLE``
     - RW
     - 0
     - Same bits. ``irq_o`` is the OR over all bits of ``IRQ_STATUS`` AND
       ``IRQ_ENABLE``, one cycle after them
   * - 0x048
     - ``LOG_COUNT``
     - RO
     - 0
     - Records in the error log (depth 16)
   * - 0x04C
     - ``LOG_DATA``
     - RO
     - 0
     - [31] valid, [29:24] port, [20:16] cause, [15:0] detail. A read pops
       the oldest record
   * - 0x050
     - ``LOG_LOST``
     - RO, write clears
     - 0
     - Records lost on their way to the log, saturating
   * - 0x100 + 4k
     - ``ROLES0`` to ``3``
     - RW
     - 0
     - Port p's role at ``ROLES[p / 16]`` bits [2 (p % 16) + 1 : 2 (p % 16)]:
       0 terminal or down, 1 local, 2 global, 3 up. The bits of ports at or
       above ``NumPorts`` read as zero

The route configuration (``ROLES``, ``ROUTE_CTRL``, ``COORD`` and ``DF_BIAS``)
is read live by every lookup, so software changes it only while traffic is
stopped. ``TABLE_BANK`` is the exception, because a lookup samples it once.

Per-port registers
~~~~~~~~~~~~~~~~~~

Port p's registers start at 0x10000 + 0x100 p.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x00
     - ``CTRL``
     - RW
     - 0x0000FF01
     - [0] port reset, [15:8] legal VC mask
   * - 0x04
     - ``DEST_LIMIT``
     - RW
     - 0x000FFFFF
     - [19:0] highest legal destination
   * - 0x08
     - ``DS_CREDITS``
     - RW
     - 0x00B80009
     - [7:0] downstream reserve per VC, [24:16] downstream shared pool.
       Reserve plus shared pool must be at least 9
   * - 0x0C
     - ``WDOG_TIMEOUT``
     - RW
     - 0x00000400
     - [15:0] stuck-output timeout in cycles, 0 disables
   * - 0x10
     - ``OPEN_TIMEOUT``
     - RW
     - 0x00000100
     - [15:0] open-packet timeout in cycles, 0 disables
   * - 0x14
     - ``LEAK_TIMEOUT``
     - RW
     - 0x00001000
     - [15:0] idle time before a leak is reported, 0 disables
   * - 0x18
     - ``STATUS``
     - RO
     - 0
     - [0] ready, [1] rx session, [2] tx session, [15:8] VCs in drain
   * - 0x1C
     - ``BUF_STATUS``
     - RO
     - 0x01000000
     - [8:0] input buffer slots owned, [24:16] slots on the free lists
   * - 0x20
     - ``DRAIN_CLEAR``
     - WO
     - 0
     - Writing a one to bit v ends drain on VC v. Reads as zero
   * - 0x24
     - ``TX_CREDIT_STATUS``
     - RO
     - 0
     - [8:0] downstream credits in use, saturating at 511, [16] tx busy (the column buffers hold
       flits, or a discard begun in port reset is under way)
   * - 0x40 + 4n
     - ``COUNT_CAUSE[n]``
     - RO, write clears
     - 0
     - Packets counted for cause n, n = 1 to 20
   * - 0xA0
     - ``RX_PKTS``
     - RO, write clears
     - 0
     - Packets released from the input buffer
   * - 0xA4
     - ``RX_FLITS``
     - RO, write clears
     - 0
     - Flits received in session
   * - 0xA8
     - ``TX_PKTS``
     - RO, write clears
     - 0
     - Packets whose last flit left
   * - 0xAC
     - ``TX_FLITS``
     - RO, write clears
     - 0
     - Flits sent

Route tables
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Address
     - Table
     - Entries
   * - 0x20000 + 4i
     - group
     - 1024
   * - 0x21000 + 4i
     - switch
     - 64
   * - 0x21100 + 4i
     - terminal
     - 64

A write sets bits [13:0] of the entry in the shadow bank of every port. The
entry is written whole, whatever ``pstrb_i``, because the RAM holds the entry
with its check bits and has no byte enables. The hardware adds the SECDED
check bits and XORs ``ECC_INJECT`` into the codeword. A read returns the
20-bit codeword ``{check[5:0], entry[13:0]}`` from port 0's shadow bank.

Sharing an output
-----------------

When many inputs send to one output faster than it drains, the buffers in
front of it fill and every waiting packet soon passes the saturated age of
511 cycles, so age no longer orders them. The output is then shared by the
round-robin stages of the path:

* The link gives the output VCs with a flit ready equal turns of one flit.
  The dragonfly build serves them round robin, and the Clos build runs
  deficit round robin over the classes, which with the reset value of
  ``CLOS_WEIGHTS`` is one flit per class, the two VCs of a class taking
  turns.
* Each output VC is claimed round robin among the source rows whose column
  buffer has a packet start at its head, one packet per claim.
* Within a source row, the column VC lock passes at each tail. Once the
  waiting headers' ages have saturated, the tail hands it to the next row
  buffer with a header waiting for it, in round-robin order after the
  holder.

Only the link counts flits, and every stage that chooses between inputs
grants whole packets, so inputs share an output VC in packets. Over a window
in which the output sends the headers of ``T`` packets, an input whose row
holds ``n`` senders to that output receives a share of

  ``P = T / (NumRows * n)`` packets.

A row holds ``NumCols`` senders, or ``NumCols - 1`` when the output sits in
it. The share holds whatever the VCs and packet lengths, as long as every
input spreads its packets alike over the same VCs and lengths. In flits it is
the packet share times the mean length of the input's own packets. With all
63 other inputs at radix 64, the 1/5/9-flit mix (5 flits on average) and the
output busy every cycle, a 20,000-cycle window gives ``T`` = 4,000 and ``P`` =
62.5 packets for an input of a full row and 71.4 for one in the output's row.

The input that takes a lock as it frees depends on where the round-robin
pointer stands, which other grants move, so we treat an input's count over a
window as a sum of independent draws. A measured count must lie within
``4 * sqrt(P)`` packets of ``P`` (31.6 packets at radix 64 over 20,000
cycles).

Each stream (the packets of one input on one input VC) also keeps moving. A packet is ready once its tail has
arrived and the packet before it in its stream has sent its header at the
output. It then sends its header within

  ``L * 9 * NumRows * (a + n + 10) + G + 24`` cycles,

where ``a`` is the number of packets of the other inputs of its row on its
output VC that are older than it and still in the router when it becomes ready, ``L`` is
the link turn of 8 cycles (``NumVcs`` in the dragonfly build, and twice the sum
of the unit quanta in the Clos build), ``G`` is the subswitch grant bound of
the microarchitecture notes and 24 cycles is the zero-load latency budget.
Ahead of the packet at its row's column VC are the older packets, one packet
of each other sender at an age tie, the lock holder, its own previous packet
and at most 8 packets in the column buffer. Each of these and the packet
itself can wait behind one packet of every other row at the output VC claim,
each of at most 9 flits, and each flit waits at most one link turn.

The bound above does not count the wait before the packet's age saturates.
Until then a header that waits on the lock can miss a handover while its own
row buffer serves another VC, and only a header of saturated age is handed
the lock, so that wait can last up to 511 cycles from the header's arrival.

The age of a packet is the time since its header arrived, however late its
tail comes, so a packet never ranks younger than it is. With
``OPEN_TIMEOUT`` at 0 or above 1,023 a tail can arrive more than 1,023
cycles after its header. Once the tail has arrived, packets of its row whose
headers arrived after its own take its output VC ahead of it at most ``24 +
8 + n`` times: one per cycle of the latency budget while it moves to its row
buffer, the 8 that the column buffer holds, the lock holder and one round of
the other senders at an age tie.

Requests that meet
------------------

* Table commit and lookups. A lookup samples the bank select once, in its
  first stage, and reads that bank to the end. After a commit every table
  access waits 16 cycles, so no write can reach a bank that a lookup still
  reads. A lookup that starts in the cycle the commit takes effect uses the
  new bank. A header that reaches ``rx_flit_i`` in or before the cycle of the
  ``TABLE_BANK`` write's ``pready_o`` is looked up in the old bank, and a later
  one in the new bank.
* Table write and read of the same entry. APB has one access in flight, so
  the two never overlap.
* Counter increment and clear in the same cycle. The clear wins, and that
  cycle's increment is lost.
* ``IRQ_STATUS`` set and W1C clear of the same bit in the same cycle. The set
  wins.
* ``LOG_DATA`` pop and a new record in the same cycle. Both happen.
* ``LOG_LOST`` write and a lost record in the same cycle. The record is
  counted after the clear.
* Port reset written while packets are in flight. Because rx flits are
  registered before they are checked, the rx drops every flit that reaches
  ``rx_flit_i`` from the cycle before the first cycle of port reset. The tx
  sends at most the flit shown in the first cycle of port reset.
  A packet that the tx has started continues to its tail as a discard,
  and every later packet is discarded whole. Each of these packets, including
  one cut at the pins, counts once as tx port reset, never as tx link down.
* ``DEST_LIMIT`` or ``CTRL`` written while headers arrive. Either write takes
  effect in cycle ``e``, two cycles before its ``pready_o``. A header that
  reaches ``rx_flit_i`` in cycle ``e`` or later is checked against the new
  ``DEST_LIMIT``, and one that reaches it in cycle ``e - 1`` or later against
  the new legal VC mask, because the mask is applied after the rx register.
* Link-down in the cycle a flit arrives. The flit is outside the session and
  is ignored.
* ``DRAIN_CLEAR`` write and the expiry of the same VC's watchdog timer. The
  write wins (Stuck-output watchdog).
