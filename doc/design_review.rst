Design review
=============

The architecture was reviewed before design work by reviewers who had no part
in it. They worked concrete cases through it and reported only faults they
could show. The cases marked DR come from that review and those marked R2 from
a second review of the architecture. Both sets were fixed in the architecture
before the RTL was written. The cases marked R3 were found in the RTL by the
seed sweep and the unit and router testbenches, and each changed the
specification. The cases marked R4 come from a review of the later change that
advertises a session's credits at link-up, and those marked R5 from a read of
the RTL, the testbench and the results after the radix-64 acceptance runs. The
cases marked R6 come from a read of the port reset rules, the assertions, the
reset constraints and the test builds after the tx session change. The case
marked R7 were found by directed tests written against the grant bound table of
the microarchitecture notes. The R3 to R7 cases are fixed in the specification
and the RTL unless the Fix column says otherwise.

The last column names the test or run that covers the case, which checks it
through an assertion or a compare with its model. Where no test covers the
case yet, the column says so.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - The tx keeps its credit state across a link outage. It reserves 9
       credits for a packet, sends 4 flits, and the link drops. The other 5
       flits are discarded, only 4 credits ever come back, and the VC leaks
       credits. A flit lost in the link or a router reset under a running
       neighbor does the same.
     - high
     - Link sessions. Each port has ``ready_o``, and the link comes up only
       while both ends are ready, which needs an input buffer empty of the old
       session (R3-7 later removed that wait). Tx credits reload at link-up
       and rx pending credits are dropped at link-down.
     - Router tests ``link_down`` (radix 4 and 16) and ``port_reset`` (radix
       4, port reset with the neighbor's link up and a packet half sent),
       both builds, and input buffer tests ``link_down``,
       ``link_down_closed`` and ``random_sessions``. Router test
       ``link_loss`` (radix 4) loses a flit inside the link each way after
       its credit was taken, then takes the link down and up
   * - DR-2
     - Drain stops in the middle of a packet. A credit returns after the
       header and two flits of a 9-flit packet were discarded, drain ends, and
       the fourth flit reaches the head of the column buffer with no header.
       It is never allocated and the column lock is never released.
     - high
     - Drain works in whole packets, with a discard-to-tail state per
       column-buffer VC, and starts and ends only at packet boundaries. The
       release of a port reset also waits for a tx discard to reach its tail.
     - Switch and output test ``stuck_output`` (the neighbor resumes in
       mid-drain with 9-flit packets) and router test ``stuck_resume``. The
       input buffer test ``link_down`` checks that ``ready_o`` stays low while
       the output's tx discard flag is set. Router test
       ``port_reset_discard`` (radix 4) clears port reset while the tx
       discards a backlog on several VCs, and ``port_reset_tail`` (radix 4)
       checks through ``TX_CREDIT_STATUS`` that ``ready_o`` stays low until
       the last discard has reached its tail
   * - DR-3
     - A 10-flit packet with last on the tenth flit passes the checker, and
       the payload of a packet with a bad header check is counted again as
       framing.
     - medium
     - Overlength is any tenth flit. A discard-to-last state per VC drops the
       rest of a bad packet uncounted and still credits it.
     - Input buffer tests ``overlength`` (tenth flit with last) and
       ``hdr_check`` (bad header followed by its payload)
   * - DR-4
     - A truncated packet on a VC that goes quiet is never closed. No first
       flit follows and the link stays up, so its slots and credits are held
       for good and it is never counted.
     - medium
     - An open-packet timeout closes it and counts it as truncation.
     - Input buffer test ``open_timeout``
   * - DR-5
     - The watchdog cannot see a dead link. With the link down and credits
       still available, packets wait for the link rather than for credits, the
       timer never starts and the column backs up.
     - medium
     - The watchdog timer runs while flits are outstanding or a packet waits,
       and no credit returns or the link is down.
     - Switch and output test ``link_down_long`` and router test
       ``stuck_link_down`` (link held down under load, first discard within
       the timeout plus 64, other outputs within 5%)
   * - DR-6
     - Two output VCs are granted in the same cycle against the same 9 free
       shared credits. 18 flits go into 9 slots, the downstream drops good
       flits as overrun and the shared pool leaks.
     - high
     - At most one packet start per cycle per output draws on the credit
       state, and an assertion checks that shared credits in use never exceed
       the shared size.
     - Switch and output test ``shared_credit``
   * - DR-7
     - A queue holding one packet has its last slot read in the cycle a new
       packet is appended through the tail's next pointer. The scheduler has
       already used the old pointer, so the new packet is lost or a freed slot
       is read.
     - high
     - Head, tail and empty of each queue are flops. An append to an empty
       queue, or in the cycle its tail is read, loads the head from the chain.
       A slot is freed only after its next pointer is used.
     - Input buffer test ``hazards``, which requires each same-cycle case
       to occur
   * - DR-8
     - The next output VC owner is chosen only after the tail leaves, so back
       to back packets on one VC lose a cycle each and run at 5/6 of line rate
       or less. The subswitch lock has the same bubble.
     - high
     - The output chooses the next owner while the tail is in flight, the
       subswitch hands the lock over at the tail's grant, and a header may
       follow its own row buffer's tail.
     - Switch and output tests ``line_rate_1``, ``line_rate_5`` and
       ``line_rate_9``
   * - DR-9
     - The input interleaves two queues flit by flit, so a packet that won an
       idle output trickles at half rate while another packet waits for that
       output.
     - medium
     - The input scheduler is packet-granular, and the row buffer gives
       weight to the VC that holds a column lock (see R2-1 for the order).
     - Switch and output test ``two_flows`` covers the row buffer and the
       subswitch (the contested output busy at least 90% of the window),
       whose row-bus drivers keep the packet-granular rule themselves. Input
       buffer test ``packet_sched`` covers the input scheduler
   * - DR-10
     - Every input of a Clos switch picks the up port that looked least
       congested a few cycles ago, so about 500 flits land on one port before
       they all move on together.
     - medium
     - Each input draws two up ports at random and takes the less congested.
     - Route unit test ``adaptive`` in the Clos build (a congested up port
       taken no more often than two draws allow, and every up port chosen),
       and router test ``up_balance`` (the load of every up port at full
       load, within 40% of its share)
   * - DR-11
     - The watchdog starts late. Credits stop while about 246 remain, no
       packet waits until they run out, and the first discard comes about 250
       cycles after the timeout plus 64.
     - high
     - The timer runs while flits are outstanding and no credit returns.
     - Switch and output test ``stuck_output`` and router test
       ``stuck_output``
   * - DR-12
     - Allocation gated by credits starves long packets. At a slow port a
       1-flit head always fits the one free credit, so a 9-flit head never
       sees 9.
     - high
     - The next owner of an output VC is chosen without regard to credits and
       keeps its claim until credits cover its length.
     - Switch and output tests ``slow_credit`` and, across VCs,
       ``credit_starve`` (see R3-3)
   * - DR-13
     - A flat radix-16 layout is about 500,000 cells and takes 16 hours or
       more to route. Flat synthesis of the full size is about 3 million
       cells.
     - medium
     - Layout runs unit by unit at radix-16 parameters, and full-size
       synthesis keeps the tile hierarchy.
     - ``make synth`` (tile synthesized once, glue with 64 instances) and
       ``make pnr`` (unit blocks of the radix-16 tile, see the sign-off notes,
       Layout)
   * - DR-14
     - The row and column credit loops close with no slack. One more register
       on a credit wire makes a loop of 10 cycles against a depth of 8, and a
       single VC gets at most 80% of line rate.
     - medium
     - The loop length may not exceed the per-VC depth. Timing registers go
       outside the loops, or the depth grows with the loop.
     - Switch and output tests ``line_rate_1``, ``line_rate_5`` and
       ``line_rate_9`` (a flit in every cycle on the column channel and the
       link). Router test ``throughput_1vc`` fails only below 80% of port
       rate
   * - DR-15
     - A dragonfly router fed from terminal ports with one message class puts
       all traffic on one VC, which caps throughput.
     - medium
     - DR-8, DR-9 and DR-14 remove the per-packet bubbles, and the acceptance
       run reports the single-VC figure beside the spread one.
     - Router tests ``throughput`` and ``throughput_1vc``
   * - R2-1
     - One row buffer streams VC a to output row 0 back to back, and VC b
       holds one packet for an idle row. Because the lock passes to the next
       VC a packet at each tail, VC a always holds a lock and always wins the
       input stage, so VC b waits as long as the stream lasts.
     - high
     - The input stage ranks eligible VCs by age first. Lock ownership only
       breaks ties, then round robin.
     - Switch and output test ``grant_bound`` and the allocator's
       grant-bound assertion
   * - R2-2
     - A link stays down longer than the watchdog timeout, every VC with
       traffic enters drain, and after link-up no credit can return because
       drain discards every packet before it starts. The port discards good
       traffic until software steps in.
     - high
     - Link-up ends drain on every VC of the port at a packet boundary and
       restarts the watchdog timers.
     - Switch and output test ``link_down_long``
   * - R2-3
     - After reset the links come up before software has written the route
       tables. Lookups read random RAM words, about a third of which pass
       SECDED, and good packets leave on random ports.
     - high
     - The port reset bit resets to 1, so ``ready_o`` stays low until software
       has loaded and committed the tables and cleared it.
     - Router test ``ready_gate`` (no ``ready_o`` and no link for 500 cycles
       after reset, before the tables are loaded and port reset is cleared)
   * - R2-4
     - A packet loses its tail and the open-packet timeout counts it. Its VC
       is in discard-to-last, so the next good packet on that VC is dropped
       whole without a count.
     - high
     - A first flit on a VC in discard-to-last ends the discard and starts a
       new packet with all the normal checks. The VC enters discard-to-last
       after an open-packet timeout.
     - Input buffer test ``open_timeout`` (a good packet follows the
       timed-out one on the same VC)
   * - R2-5
     - During a table update two routers of one group send a destination to
       each other over local ports at the same level. Each input fills with
       packets routed back, and the pair deadlocks until the watchdog
       discards good packets. An up-to-up turn in the Clos build does the
       same.
     - high
     - The route unit discards and counts (bad turn) any packet that would
       go from a local port to a local port, or from an up port to an up
       port.
     - Route unit test ``roles`` (local to local and up to up turns)
   * - R2-6
     - A neighbor built like this router debits every VC, including one that
       is illegal here. Flits dropped for an illegal VC are never credited, so
       its shared pool drains by one credit per such flit and its good VCs
       end up held to their reserve.
     - medium
     - Every flit dropped for an illegal VC is credited on the VC number it
       arrived on. A neighbor that never debited it clips the return as an
       excess credit. Only overrun flits go uncredited.
     - Input buffer test ``bad_vc``, whose model credits every illegal-VC
       flit
   * - R3-1
     - A link stays down while the watchdog drains its output. ``ready_o``
       rises once the input buffer is empty, then falls for a few cycles when
       a packet for the drained output starts its discard, just after the
       link layer has brought the link up. The flits sent in those cycles
       are ignored and never credited.
     - high
     - Outside a session ``ready_o`` does not fall once it has risen, except
       at port reset, and only a tx discard begun in port reset holds it low.
     - Router test ``link_down`` seeds 11, 20, 37 and 41 (Clos) and 16
       (dragonfly), found by the seed sweep
   * - R3-2
     - A packet has started on the tx and its header sits in the output
       register when the link falls. The header is sent in the first cycle
       of link-down and lost, or the packet is counted as cut although no
       flit left, and the next packet of that VC can be lost uncounted.
     - high
     - A flit counts as sent only in a cycle with ``tx_flit_o.valid`` and
       ``link_up_i`` both high, and the link layer ignores a flit while
       ``link_up_i`` is low (R5-1). Flits read for the link but not sent wait
       in a three-entry tx queue, and a packet that sent nothing starts again
       in the next session.
     - Switch and output tests ``shown_at_down`` (a first flit at the pins
       as the link falls), ``link_down_sweep``, ``tx_link_down`` and
       ``random_sessions``, router tests ``tx_down_position`` and
       ``bad_neighbor``
   * - R3-3
     - On a slow port, 1-flit packets on other VCs take each shared credit
       as it returns, so a 9-flit packet never starts and the watchdog
       drains a healthy port.
     - high
     - The shared pool has one waiter at a time. While it waits, every other
       VC starts only packets that fit its own reserve.
     - Switch and output test ``credit_starve``
   * - R3-4
     - A VC whose packet waits only for the shared pool has nothing
       outstanding, so no credit ever returns on it. After it enters drain,
       the drain never ends without software.
     - medium
     - A credit return on any VC of the port ends the drain of a VC with
       nothing outstanding and restarts its timer.
     - Switch and output test ``drain_idle_vc``
   * - R3-5
     - A burst of faults fills the ingress's four waiting error records, and
       further records are dropped silently, so software reading the log
       cannot tell that records are missing.
     - medium
     - Every record dropped between a unit and the log counts in
       ``LOG_LOST``.
     - Router test ``log_lost`` (records plus ``LOG_LOST`` equal the bad
       packets)
   * - R3-6
     - An APB access that no tile answers holds ``pready_o`` low for good.
     - medium
     - The CSR block ends such an access with ``pslverr_o`` after 64 cycles.
     - Register test ``tree_timeout``
   * - R3-7
     - Under full load a link goes down. The port's own released packets
       wait in row buffer VCs behind packets for its own output, which
       cannot move while the link is down, so ``ready_o`` and the link stay
       down until the watchdog drains that output, and good packets for it
       are discarded.
     - high
     - Fixed by the advertisement of a session's credits at link-up.
       ``ready_o`` no longer waits for packets of earlier sessions to leave
       the input buffer.
     - Router tests ``bad_neighbor`` and ``link_flap`` (the link back within
       4 cycles of the link layer asking)
   * - R4-1
     - A released packet of the earlier session frees its last slot in the
       cycle the new session starts. The residue bitmap is copied from the
       ownership bitmap as it stood at the start of that cycle, so the slot
       becomes residue that is never freed again. VC 0 keeps one owed credit
       for the whole session and the counts never return to zero. If the
       same free is taken as a free of the session, it also owes a credit on
       its VC (VC 3, say), so the upstream gets 10 credits against 9
       outstanding and counts an excess credit on a healthy link.
     - high
     - The residue bitmap is loaded with the ownership after that cycle's
       frees, and the checker counts a free in that cycle as neither a free
       of the session nor a residue free, because the slot already counts as
       free at session start. A slot's residue bit
       clears at its free, so that a residue slot allocated again in the
       session is freed as a slot of the session.
     - ``make formal`` tasks ``rx_credit:conservation_low``,
       ``rx_credit:conservation_high`` and ``rx_credit:residue``, which free
       slots in the start cycle, and input buffer test ``start_free`` (a free
       swept across the start cycle)
   * - R4-2
     - The downstream holds 20 residue slots behind one of its outputs that
       has stalled, with its own ``WDOG_TIMEOUT`` at 0 or above ours. It pays
       236 credits, and VC 0 of our tx keeps 20 outstanding. VC 0 has no
       packet for ``WDOG_TIMEOUT`` cycles and enters drain. Returns on other
       VCs do not end it, because VC 0 has credits outstanding. Every later
       VC 0 packet for that neighbor is discarded although 173 shared credits
       are free, and since none starts, no VC 0 return ends the drain until
       the residue frees. In the dragonfly build all traffic from terminals
       with one message class is on VC 0.
     - medium
     - A credit return pays for the credits taken by the VC's packets first
       and then for what is still owed, and owed credits alone never run the
       timer.
     - Switch and output test ``owed_drain``, router test
       ``downstream_residue``
   * - R4-3
     - ``WDOG_TIMEOUT`` is set to 8. At link-up every VC has credits
       outstanding, and VC 0 sees its first return only after the seven
       returns of VCs 1 to 7, both pipelines and the link. VC 0 enters drain
       at every link-up and discards the good packets waiting for it.
     - low
     - VC 0's reserve is now paid first (R4-4), and a VC with no credit
       taken by its packets restarts on a return on any VC (R4-2), so the
       first return of a session restarts every waiting VC. Link-up restarts
       the timers as a return does, so a VC with a packet waiting drains at
       link-up exactly when the first return comes more than
       ``WDOG_TIMEOUT`` cycles after link-up, which the specification states
       as a limit. Holding the timers until the first return was not chosen,
       because a neighbor that comes up and never pays would then keep the
       output's packets forever. The test of this case then put every VC of
       the Clos build into drain within 35 cycles of link-up, although every
       return came on time. Each VC had credits taken for flits that waited
       for the link behind seven other VCs, and those credits ran its timer.
       The timer now runs in a session only for flits sent and not yet
       credited and for a packet whose start does not fit, so a wait for the
       link never runs it.
     - Switch and output test ``link_up_timeout`` (``WDOG_TIMEOUT`` 8, every
       packet delivered with the first return 1 to 8 cycles after link-up,
       and every VC drained at 9)
   * - R4-4
     - The header of a 9-flit VC 0 packet is in the tx queue, unsent, when the
       link falls. At the next link-up the downstream residue is 190 slots, so
       it pays the 63 credits of VCs 1 to 7 and 3 on VC 0. VC 0 has 3 shared
       credits and no reserve left, so the packet cannot start again, and
       while it waits no other packet starts and no flit is read. VCs 1 to 7
       send nothing with their credits paid. After ``WDOG_TIMEOUT`` VC 0
       drains and drops the packet, and the waiting packets of VCs 1 to 7 are
       drained too unless a residue slot frees in that time. With
       ``WDOG_TIMEOUT`` at 0 the port sends nothing until the residue falls
       to 184.
     - medium
     - VC 0's reserve is now paid first, and the tx counts those credits as
       free shared credits while VC 0 holds the pool, so a kept packet of any
       VC starts again once 9 slots are free. A residue above 247 slots still
       stops the port. While a kept first flit waits for its start, the timer
       of every other VC whose packet fits its credits does not run, so only
       the kept VC drains, its packet is discarded and the port goes on. With
       ``WDOG_TIMEOUT`` at 0 the port waits for the residue to fall, which
       the specification states as a limit.
     - Switch and output test ``kept_start`` (a residue of 250 slots)
   * - R4-5
     - The residue at session start is 230 slots, so only 26 owed credits are
       paid and the reserves of VCs 1 to 7 are held as well, not VC 0 alone
       as the specification says. Round robin is not defined per credit or
       per VC, so a model cannot tell which of VCs 1 to 7 can send (4 or 3
       credits each, or 9, 9 and 8 on the first three).
     - low
     - The pay order is fixed: VC 0's reserve, the reserves of VCs 1 to 7 in
       turn, then VC 0's shared pool, at most 15 credits of one VC at a time.
       A residue above 184 holds back the reserves at the end of that order.
     - Input buffer test ``advertise`` (a residue of 200 slots), router test
       ``link_residue``
   * - R4-6
     - The downstream returns one credit too many on VC 0 while 193 are owed.
       The tx takes it as a payment. It is counted as excess credit only when
       VC 0's outstanding count would fall below zero, and never if the
       session ends first.
     - low
     - None in the design, because an extra credit can only be seen once it
       exceeds what is outstanding. A test must inject excess credits only on
       a VC with nothing outstanding, owed credits included.
     - Router tests ``excess_credit`` (returns on idle ports and on a VC the
       stopped sink holds nothing of) and ``bad_neighbor`` (returns on output
       VC 7, which no packet uses), and ``faults``, which returns them once
       the traffic has drained
   * - R5-1
     - The link layer drops ``link_up_i``. ``tx_flit_o.valid`` falls in the
       same cycle through logic, so the router has a path from an input pin
       to an output pin. The SDC gives the link layer a fifth of the cycle on
       each side of the pins, and the two halves of this path cannot both be
       met at the top.
     - medium
     - Every output comes from a register. A flit is transferred only with
       ``tx_flit_o.valid`` and ``link_up_i`` both high, and the link layer
       ignores the flit shown in the first cycle of link-down, which the
       router keeps or cuts as a flit not sent. A flit shown in the first
       cycle of port reset leaves if the link is up.
     - Router test ``tx_down_position`` (every packet position, radix 4 and
       16, both builds), switch and output test ``shown_at_down``
   * - R5-2
     - ``OPEN_TIMEOUT`` is 0. A header arrives and its tail comes 1,023
       cycles later. The packet is released at an age of 1,024 cycles with
       its 10-bit stamp wrapped to an age of 0, and the switch ranks it
       behind every packet that arrived after it.
     - low
     - Each input VC marks its open packet old once the top two stamp bits
       are three behind the current time, and the packet is released old.
     - Input buffer test ``open_long`` (held open 700 to 2,100 cycles),
       router test ``stamp_wrap`` (radix 4 and 16, both builds), in which a
       tail 1,040 cycles after its header was passed by 196 later packets of
       its row before the fix
   * - R5-3
     - All other inputs converge on one output. A header waits for the
       column VC lock that a row buffer of another input holds. It is not
       eligible meanwhile, so it never turns urgent, and at each handover its
       own row buffer may pick another VC in the one cycle the lock is free.
       In clos4x4 it waited 4,352 cycles while 26 later packets of its row
       took the lock.
     - medium
     - A header of saturated age whose lock another row buffer holds is a
       lock waiter. At a tail the lock goes to the first waiter after the
       holder in round-robin order, so a waiter sees at most ``NumCols`` - 1
       tails of other row buffers (assertion ``lock_wait_bound_a``).
     - Switch and output test ``lock_wait`` (both builds, fails on the old
       RTL with a probe never delivered), router test ``converge_vc``
       (clos4x4 seed 1 now waits at most 1,696 cycles against its bound of
       5,908), ``make formal`` tasks ``sw_alloc:locks`` and ``sw_alloc:bound``
   * - R6-1
     - All links are up and port p's watchdog is off. Its downstream stops
       returning credits while its upstream sends packets that route back to
       output p. Port reset is set and cleared. ``ready_o`` waits for the
       input buffer to empty, but the packets in it can leave only through
       p's tx, which needs a session, which needs the link, which needs
       ``ready_o``. The port never comes back. Ports reset together whose
       buffers hold packets for each other's outputs chain the same way, and
       with the watchdog on the port returns only after good packets drain.
     - high
     - After a port reset ``ready_o`` waits only for a tx discard begun in
       port reset to reach its tail, which needs no link. The new session
       takes the slots still held as residue, as after a link-down (R3-7),
       and pays only free slots (assertions ``ready_bound_a`` and
       ``residue_not_advertised_a``).
     - Router tests ``port_reset_uturn``, ``port_reset_uturn_pair`` and
       ``port_reset_uturn_wdog`` (radix 4, both builds, each fails on the old
       RTL) and ``port_reset_stress`` (radix 4 and 16, both builds, each line
       hung or drained good packets on the old RTL), router test
       ``port_reset_hold`` and input buffer test ``advertise`` (new rule)
   * - R6-2
     - ``DS_CREDITS`` is written to a reserve of 255 and a shared pool of 511
       in port reset, and the link comes up. The assertion ``load_range_a``
       demands that 8 times the reserve plus the pool fit in 10 bits and
       stops the simulation, although every count has room (each VC holds at
       most 766 credits in 10 bits, and the sums 2,551 in 13).
     - low
     - The assertion is replaced by ones that state what the storage needs:
       each VC's count at most reserve plus pool (``out_limit_a``), the sum
       at most the whole advertisement (``used_limit_a``), and an elaboration
       check of the widths at the largest ``DS_CREDITS``.
     - Switch and output test ``large_credits`` and router test
       ``ds_credits_max`` (both builds, each fails on the old RTL)
   * - R6-3
     - The synchronized reset reaches every tile from one synchronizer at the
       top. The synthesis timing run drops it as a false path, for the reason
       that layout times it, but layout runs unit by unit and never sees the
       net across the tile array. The tiles' copies of the timestamp rely on
       leaving reset in the same cycle.
     - medium
     - The release passes registered stages: the synchronizer, a stage per
       tile and a stage per laid-out unit, with second stages for the
       registers outside the units, so every register still leaves reset in
       the same cycle (four cycles after ``rst_ni`` rises). Each segment is
       timed by a run that sees it whole, and the only false path left is
       ``rst_ni`` into the synchronizer.
     - ``make synth`` and ``make pnr`` fail on a reset pin that no timed path
       reaches or that has negative recovery or removal slack; the old tree
       fails that check. Stage depth assertions in the tile and at the top
   * - R6-4
     - Without the macros, every test, proof and mutant build simulated a RAM
       that returned the old word on a read of the address written in the
       same cycle and held its read data after a cycle without a read. The
       macros that are taped out leave both undefined, so a design that
       relied on either would pass CI and fail in silicon.
     - medium
     - Every test, coverage, mutant, acceptance and proof build models both
       cases as undefined (a new random word per read in Verilator, a free
       value in the proofs), and the two-port wrapper asserts that no caller
       reads the address it writes. The runs found no caller that relied on
       the old behaviour.
     - Every test of ``make test`` and the proofs of ``make formal`` that
       read RAM data, with the new model
   * - R7-1
     - One column buffer of an output holds a VC in drain whose discards
       never run out, a VC that streams and a third VC with a packet ready,
       and a VC of another column buffer streams too. After each link read
       of the first buffer its VCs were masked for a cycle so that a discard
       could go ahead. The VC of the other buffer won each masked cycle and
       moved the round-robin pointer past the third VC, which the pointer
       never reached again. The link arbiter's grant bound did not hold, and
       its check restarted in every masked cycle.
     - high
     - The link arbiter decides on the unmasked request. A masked pick
       grants nothing and keeps the arbiter's state, and the cycle after it
       has no mask. Each bound in cycles is twice the grants it counts
       (microarchitecture notes, Grant bounds), checked by ``wait_bound_a``,
       which counts masked cycles too.
     - Switch and output test ``disc_turn`` (both builds, fails on the old
       RTL with the VC 3 packet undelivered after 2,000 cycles), ``make
       formal`` tasks ``link_arb:df_bound`` and ``link_arb:clos_bound``
   * - R7-2
     - Input VC b holds a failed packet and then a good one. The upstream
       then sends a first flit on VC a in every cycle, each cutting the open
       packet before it. Every cut takes the input buffer's discard port in
       its own cycle, so VC b's discard, and the good packet behind it, wait
       for as long as the cuts go on. Nothing is lost, and the wait ends
       within ``NumVcs`` cycles of the first cycle without a cut.
     - low
     - None yet. The wait is stated in the grant bound table. A fix would
       keep each cut chain aside per input VC (a head and a tail pointer)
       and send it through the discard arbiter like any pending discard.
     - Input buffer test ``disc_flood`` (both builds, listed ``xfail``), which
       holds a good packet 602 and 554 cycles behind a 600-cycle flood
