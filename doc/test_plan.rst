Test plan
=========

We verify Okeechobee-RTR with self-checking simulations in Verilator, against
transaction-level models written from the interface and microarchitecture
notes. The router testbench runs the whole router. Three unit testbenches cover
the hardest units at their own pins: the input buffer with the ingress checker,
the route unit with an array of congestion slices, and one column of
subswitches with their output ports. A register testbench reads and writes the
registers of the whole router over APB.

A test is one line of a test list, named by configuration, test and seed, and
every test reports exactly one result line. ``make test`` runs
``dv/tests.list``, and ``make accept`` runs ``dv/accept.list``, whose runs are
all at radix 64, outside CI. A line marked ``xfail`` is expected to fail and
is listed as a known issue in the README. The configurations are:

.. list-table::
   :header-rows: 1

   * - Configuration
     - Testbench
     - Size
   * - ``df2x2``, ``clos2x2``
     - router (``tb_router``)
     - radix 4, 2 by 2 tiles
   * - ``df4x4``, ``clos4x4``
     - router
     - radix 16
   * - ``df8x8``, ``clos8x8``
     - router, ``make accept`` only
     - radix 64
   * - ``ibuf_df``, ``ibuf_clos``
     - input buffer and ingress checker of one port (``tb_ibuf``)
     - 2 by 2 array
   * - ``route_df``, ``route_clos``
     - route unit and congestion array (``tb_route``)
     - 4 by 4 array
   * - ``swout_df``, ``swout_clos``
     - one column of subswitches and output ports (``tb_swout``)
     - 4 by 4 array, 16 inputs and 4 outputs
   * - ``regs_df``, ``regs_clos``
     - registers of the router (``tb_regs``)
     - radix 4 dragonfly, radix 16 Clos

The prefix names the build (dragonfly or folded Clos). A few lines add a seed
on which a seed sweep once failed, and the comment above them in the list gives
the reason. At radix 4 these are ``link_down`` seeds 11, 20, 37 and 41 (Clos)
and 16 (dragonfly), ``random`` seeds 43 (dragonfly) and 41 (Clos), ``reset``
seeds 30 (dragonfly) and 31 (Clos) and ``hotspot`` seeds 21 and 31
(dragonfly). In the input buffer testbench they are ``random`` and
``random_records`` seed 18 (dragonfly) and ``random_sessions`` seeds 36 and 38
(Clos).

Every test starts from random register and RAM contents. The simulation model
behind the RAM wrappers leaves the read word undefined wherever the ASAP7
macros do: after a cycle without a read, after a write to a single-port RAM,
and on a two-port read of the address written in the same cycle. Verilator has
no X, so the model draws a new random word for each such read, and a unit that
uses one fails its checks. The two-port wrapper also asserts that no read
meets a write of its address. The ``make formal`` tasks that hold a RAM see
these words as free values.

Sign-off rests on three measures:

* ``make test`` passes, with failing tests only where they are marked
  ``xfail`` and listed as known issues in the README.
* ``make coverage`` reaches the line and branch targets and hits every cover
  point below.
* ``make mutants`` kills every mutant of the table that is not waived.

Router tests
------------

The router testbench drives each rx port from a link-layer model that keeps
its credit view and each tx port into a sink model that returns credits
by a policy the test sets. A scoreboard predicts each packet's legal outputs
and VCs, its fate and its counter. All router tests end with the same
checks:

* Each good packet is delivered exactly once, unchanged, at a legal output
  and VC, in order within its input VC and output VC, and an ordered flow
  keeps one path. In a test that takes links down, a packet may also be cut
  at the pins or drained, and those losses must equal the port's counts.
* The router returns all credits to the link models, and the sinks hold none.
* Over APB, each port's ``BUF_STATUS`` and ``TX_CREDIT_STATUS`` are back at
  their idle values, and all cause counters and ``RX_PKTS``, ``RX_FLITS``,
  ``TX_PKTS`` and ``TX_FLITS`` equal the model's.
* ``IRQ_STATUS`` shows the causes counted, and a test without faults
  also leaves the error log empty.

The link models also fail a test on a credit returned beyond what is
outstanding and on ``ready_o`` not back within 8 cycles of a session end.
Unless the table says otherwise, a test runs at radix 4 and 16 in both builds
on seed 1.

.. list-table::
   :header-rows: 1
   :widths: 18 22 60

   * - Test
     - Runs
     - What it checks
   * - ``single_1``, ``single_5``, ``single_9``
     -
     - Three rounds of zero-load packets of one length (1, 5 or 9 flits) from
       each input through the random setup's tables, each delivered within
       4,000 cycles.
   * - ``random``
     - radix 4 (seeds 1 to 3) and 16 (seeds 1 and 2)
     - Uniform random traffic of random lengths (400 packets per port at
       radix 4, 150 at radix 16), a load of 20% to 100% per port, random
       gaps, and sink credit policies redrawn every 100 to 300 cycles
       (immediate, delayed, rate-limited or stopped). A sink does not stop for
       two windows in a row, so no stall reaches the watchdog timeout.
   * - ``latency``
     -
     - Zero-load latency from header at the rx pins to header at the tx pins,
       two samples per port for each of 1, 5 and 9 flits, at most 24 cycles.
   * - ``throughput``, ``throughput_1vc``
     -
     - Full offered load on all ports, uniform random destinations and a
       1/5/9-flit mix. Accepted throughput over 5,000 cycles after 1,000 of
       warm-up must be at least 80% of port rate. ``throughput_1vc`` puts
       all traffic on one VC.
   * - ``hotspot``
     -
     - All other inputs send to one output at full load. Over 4,000 cycles
       after 1,000 of warm-up, each input must get at least half of its fair
       share of flits, and the gap between two of its packets at the output
       may not exceed one maximum packet per (input, VC) pair.
   * - ``converge_share``, ``converge_vc``, ``stamp_wrap``
     - see Converging traffic
     - The share of a converged output, the wait of each stream and the rank
       of a late tail, against the interface notes (Sharing an output).
   * - ``adaptive_detour``
     - dragonfly only
     - Half the ports are terminals that send to one other group, whose entry
       names a global port credited at a quarter of line rate. All other
       ports are global. Over 4,000 cycles the group's traffic must get at
       least twice the throughput with adaptive routing on that it gets with
       adaptivity off in ``ROUTE_CTRL``, with the same offered traffic.
   * - ``up_balance``
     - Clos only
     - Half the ports are down ports at full load to destinations above this
       switch, and the rest are up ports. In each of five slices of 1,000
       cycles, each up port must carry within 40% of its fair share.
   * - ``faults``
     - radix 4 (seeds 1 and 2) and 16
     - Random traffic in which 8% of the packets carry a fault, each port
       taking the classes in turn: header check, poison, overlength,
       truncation, bad VC, destination range, framing, unknown destination,
       bad turn and, in the dragonfly build, a VC the route unit refuses.
       Two excess credits follow once the traffic has drained. Each class
       must occur, and each log record must name a port and cause the model
       counted.
   * - ``bad_neighbor``, ``bad_neighbor_links_up``
     - ``bad_neighbor_links_up`` at radix 4 only
     - Full load on all ports, with packets damaged in each class of the
       acceptance test (header check, poison, truncation, overlength, bad VC,
       unknown destination, excess credit, link-down mid-packet), each at
       1 in 50 at radix 4 and 16 and 1 in 500 at radix 64. Excess credits
       are returned on output VC 7, which no packet uses. A link-down lasts 5
       to 100 cycles at a port with a packet half sent. Every good packet
       (sent without a fault) must be delivered, cut at the tx pins of a port
       whose link the test took down (at most one per output VC and
       link-down), or cut at its own input by a link-down while half sent.
       Any other loss fails, and the test reports the count of each. All
       counters are checked, and each class must be injected as often as it
       was drawn, within 3. ``bad_neighbor_links_up`` leaves out the
       link-down class.
   * - ``csr``
     -
     - Reset values of the global and port registers, a one-byte write of
       ``WDOG_TIMEOUT``, and ``pslverr_o`` for a write to ``ID``, an
       unprivileged write, a read with strobes, an unmapped global address
       and a port beyond the radix, after which ``COORD`` is unchanged.
   * - ``csr_errors``
     - radix 4 only
     - With two records in the log, writes to all read-only registers,
       unprivileged writes and reads with strobes are refused, read as zero
       and change nothing, also where the access has a side effect (log pop,
       counter clear, W1C, port reset, commit). No link goes down.
   * - ``ecc_inject``
     - radix 4 only, seeds 1 and 2
     - A terminal entry written through ``ECC_INJECT`` with a single-bit
       error is corrected at each lookup and counted as corrected at the
       input that looked it up. An entry with a double-bit error discards its
       packets as uncorrectable.
   * - ``irq``
     - radix 4 only
     - A cause that is not enabled sets only its ``IRQ_STATUS`` bit, an
       enabled cause raises ``irq_o``, W1C of its bit lowers it, and enabling
       a pending cause raises it.
   * - ``log_lost``
     - radix 4 only
     - Bursts of bad packets at one port with the log left alone, with the
       log read as fast as APB allows, and at all ports at once. Records
       read plus ``LOG_LOST`` must equal the bad packets, no cause may have
       more records than packets, and ``LOG_LOST`` must set ``IRQ_STATUS``
       bit 31 and clear on a write.
   * - ``excess_credit``
     - radix 4 only
     - Excess returns on each VC of an idle port and on random ports are
       each clipped and counted once, with ``TX_CREDIT_STATUS`` left at zero.
       A stopped sink then fills with exactly the reserve and shared pool of
       VC 0, and an excess return on another VC lets no further flit out.
   * - ``excess_record``
     - radix 4 only
     - Eight excess returns, half of them on a VC of which a stopped sink
       holds credits. Each writes one log record with the outstanding count,
       the VC and the returned count.
   * - ``overrun``
     - radix 4 only
     - An input fills toward a stopped output on all its legal VCs, then its
       neighbor sends packets that find no free slot. Each is an overrun,
       counted once and not credited, ``BUF_STATUS`` does not change, and the
       other inputs carry good traffic meanwhile.
   * - ``reservation_boundary``
     - radix 4 only
     - One input VC holds its reserve and the whole shared pool toward a
       stopped output, and a second VC exactly its reserve. Packets sent on
       the second VC without credit are overruns, counted once and not
       credited, nothing is written, and a third VC carries good packets to
       another column meanwhile.
   * - ``reservation_faults``
     - radix 4 only
     - With a VC exactly at its reserve and 16 shared slots free, credited
       packets with a header-check, poison, overlength or truncation fault
       are discarded whole and credited in full, and the buffer is as before.
       With the pool then full, header faults sent without credit count under
       their cause and are not credited.
   * - ``commit``
     -
     - Tables rewritten and committed under random traffic. Packets near the
       commit may take either table, and later packets the new one.
   * - ``commit_race``, ``commit_rewrite``
     - radix 4 only
     - Each input streams to one destination across eight commits, whose
       entry names one output in the old bank and another in the new. In
       header order, no packet of an input takes the old output after one
       took the new, and each commit must see both. ``commit_rewrite`` also
       writes the old bank with a third output right after the commit, which
       no packet may take.
   * - ``link_down``
     - radix 4 (seeds 1 and 2) and 16
     - Links taken down under random traffic, most often with a packet half
       sent, held down 5 to 100 cycles and brought back within 5,000 cycles.
       Packets open at the link-down count once as link down, and at a port
       that went down the tx link-down count equals the packets cut at the
       pins.
   * - ``tail_lost``
     - radix 4 only
     - Six rounds in which one to three VCs of a port each lose a packet's
       tail and the link goes down within the open-packet timeout. Each
       packet counts once as link down and never as truncation, and each VC
       carries a good packet in the next session.
   * - ``tail_at_down``
     - radix 4 only
     - A packet's tail reaches the pins in the first cycle with ``link_up_i``
       low. It is ignored, the packet counts once as link down, and its VC
       carries a new packet in the next session.
   * - ``session_discard``
     - radix 4 only, seeds 1 to 3
     - Nine rounds at a random port and VC, with traffic at the other ports.
       A bad packet sets the VC discarding, and the link goes down 1 to 40
       cycles later, before the discard has ended. The bad packet is a header
       check fault or a poisoned payload flit whose rest the upstream holds, or
       a packet without its tail left past the open-packet timeout, after which
       1 to 5 more flits without ``first`` or ``last`` may arrive uncounted. In
       the next session 1 to 5 flits without ``first``, at least one of them
       poisoned, must count once as framing and never as poison, and the good
       packets that follow on the VC and on the port's other VCs must be
       delivered. Each round also sends such a poisoned run on a closed VC in
       mid-session, which counts the same way. Every cause counter of the port
       is checked against the model after each step.
   * - ``reset``
     - radix 4 (dragonfly seeds 1 and 2, Clos seed 1) and 16
     - Router reset 500 to 3,000 cycles into random traffic, with the link
       models reset too. In reset no tx flit, credit, ``ready_o``,
       ``pready_o`` or ``irq_o`` may be seen, an APB read in the first cycle
       after reset must answer with the reset value, and the router then runs
       random traffic again.
   * - ``ready_gate``
     - radix 4 only
     - No ``ready_o`` and no link for 500 cycles after reset, before the
       tables are loaded and port reset is cleared, then normal traffic.
   * - ``port_reset``
     - radix 4 only, seeds 1 and 2
     - Port reset set while the link is up and a packet is half sent into the
       port. No credit leaves the port and ``ready_o`` stays low in port
       reset, the open packet counts as link down, and 12 packets sent to its
       output are discarded whole and counted as tx port reset. After the
       release, ``STATUS`` shows the port ready in the first cycle of
       ``ready_o``, the link comes back and traffic runs both ways.
   * - ``port_reset_hold``
     - radix 4 only
     - An input that holds packets for a stopped output goes through port
       reset, and nothing is bound for its own output. ``ready_o`` must be
       low from the second cycle of port reset and high from the cycle
       before the ``pready_o`` of the clearing write on. No credit may leave
       from the cycle before the setting write's ``pready_o`` to cycle u + 5,
       where u is the first cycle of the new session with ``link_up_i``
       high, and the first owed credits must leave in cycle u + 6. While the output stays stopped, the returns must follow the
       pay order and pay exactly the free slots, and ``BUF_STATUS`` must
       still show the residue. The output then resumes 1 to 12 credits at a
       time. After each step, every slot freed must have paid one owed
       credit, and the upstream must be owed exactly the residue left, by
       the pay order. Every packet must be delivered, and the counters must
       match the model.
   * - ``port_reset_discard``
     - radix 4 only
     - The case of design review DR-2 at port reset, six rounds. One
       output's neighbor stops returning credits while the other inputs send
       it 9-flit packets on random VCs, with its watchdog off. Port reset is
       set, and the write that clears it is issued 0 to 17 cycles after the
       set has completed, later in each round, while the tx is still
       discarding that backlog. ``COUNT_CAUSE[17]`` must not rise after
       ``ready_o`` has risen, the link must come back, and the rest of the
       backlog must leave whole. In each stream the packets not delivered
       must be one run, in all equal to the count, and in some round a
       stream must resume after its run.
   * - ``port_reset_tail``
     - radix 4 only
     - The release of port reset at a discard's tail (design review DR-2),
       thirteen rounds. The stopped neighbor of one output holds every credit
       that 9-flit packets can take, and one 9-flit packet per output VC waits
       at the head of the column buffer of the next row, with its tail behind
       it. In the dragonfly build the output is a local port and one input of
       that row a global port, so that the packets take six VCs. Port reset
       is set and cleared a little later in each of the first ten rounds (by
       half the number of VCs per round), while ``TX_CREDIT_STATUS`` is read
       back to back and
       ``ready_o`` is watched at the pin in every cycle. Nothing else is bound
       for the output, so in a round where every packet is discarded a busy tx
       means a discard still running to its tail. ``ready_o`` must then be low
       in the sample cycle of every read that shows the tx busy, no read may
       show the tx busy after one that showed it idle, ``STATUS`` sampled
       before a busy read must show no ready and no session, and ``ready_o``
       must rise within 64 cycles (a testbench bound) of the first idle
       sample. The reads of a round keep one phase, picked from the previous
       round's rise, so that across the rounds they sample every cycle of a
       read period (8 cycles) around the rise of ``ready_o``. The test fails
       if a cycle is missed. In every round each
       packet is discarded whole or sent whole after the release, the
       discards equal the rise of ``COUNT_CAUSE[17]``, which must not rise
       after ``ready_o``, and each stream then carries its next packet. The
       clear must fall inside a discard in at least one round. In the last
       three rounds one stream sends another 9-flit packet after port reset
       is set, and the clearing write is issued as soon as its header is seen
       at ``rx_flit_i``, so that the packet is still on its way to the output
       at the clear. At least one round must keep a packet across the
       clear and send it whole after the release.
   * - ``port_reset_uturn``, ``port_reset_uturn_pair``,
       ``port_reset_uturn_wdog``
     - radix 4 only
     - A port's neighbor stops returning credits, the inputs of the other ports
       take all but 4 of its credits, and the port's own input sends 40 packets
       of 1 to 9 flits to its own output. After 1,200 cycles (at once in the
       ``wdog`` form) ``BUF_STATUS`` must show the slots that the upstream
       holds. Port reset is set, cleared 20 to 60 cycles later, and the
       neighbor resumes. ``ready_o`` must stay low in port reset and rise
       within 200 cycles of the clear (a testbench bound), and the link must
       come back. In each stream the packets not delivered must be one run that
       left the upstream before port reset, equal in all to the rise of
       ``COUNT_CAUSE[17]``, which must not rise after ``ready_o``. At least one
       packet must be discarded, and one held over the clear and delivered.
       ``port_reset_uturn_pair`` resets two ports together, each input sending
       to the other's output. ``port_reset_uturn_wdog`` keeps ``WDOG_TIMEOUT``
       at 1,024. Its link-up and the neighbor's first return must each come
       within the timeout of the return before them, so no packet may drain,
       before or after the link-up
   * - ``ds_credits_max``
     - radix 4 only
     - ``DS_CREDITS`` of one port is written in port reset to a reserve of 255
       and a shared pool of 511, and in a second round to 100 and 224, with the
       watchdog off. The sink has exactly those sizes and fails the test on any
       flit beyond what it advertised. The port's output takes traffic on every
       VC it can carry (six in the dragonfly build, where it is a local port
       with a global input). ``TX_CREDIT_STATUS`` bits 8:0 must show the
       credits in use, saturated at 511, with the advertisement unpaid, with 16
       to 495 credits of it unpaid, with a batch of 142 to 450 flits in the
       stalled sink and with the stalled sink full. A full sink must leave each
       VC that has a packet waiting less than a packet of its reserve, and less
       than a packet of the shared pool
   * - ``port_reset_stress``
     - radix 4 (seeds 1 to 3) and 16
     - Port reset under full load, 40 rounds (24 at radix 16), with every
       port a terminal or down port reached through one table candidate.
       Every port sends 1-, 5- and 9-flit packets, a quarter of them
       ordered, 30% to its own output and 30% to the ports of the current
       round. In each round one to three ports are set in port reset back to
       back, in most rounds while their neighbors pay no credits for 100 to
       600 cycles, so that their inputs hold packets for their own outputs
       and for each other's. Their senders pause two cycles before the first
       write, so that no flit reaches the rx in port reset. Port reset is
       held 1 to 100 cycles and cleared in a random order, back to back or
       apart. The link layer holds ``link_up_i`` for 0 to 60 cycles after
       ``ready_o`` falls, keeps it low for 1 to 20 cycles and then waits for
       ``ready_o``. ``ready_o`` must stay low from the second cycle of port
       reset to the clear and be high within ``100 * NumCols`` cycles (a
       testbench bound, 200 at radix 4) of the cycle in which the clear takes
       effect, which leaves room for a discard begun in port reset to reach
       its tail. A miss reports the port, that cycle and what ``STATUS``,
       ``BUF_STATUS`` and ``TX_CREDIT_STATUS`` read. A packet that never
       leaves must have reached the rx before the clear of a port reset of
       its output, and in its stream (input VC and output VC) the packets
       ahead of it must have left by that clear and those behind it from that
       port reset's first cycle on. Each such packet, and each packet cut at
       the pins, counts once as tx port reset. ``WDOG_TIMEOUT`` is 0 on odd
       seeds and at its reset value on even seeds, and no packet may drain.
       After the traffic every port's ``STATUS`` must show ready and both
       sessions with no VC in drain. In some round a reset input must hold a
       packet for its own output across the clear, and reset inputs packets
       for each other's outputs. The cycle watchdog ends the run after 2,000
       cycles per round plus 100,000.
   * - ``link_loss``
     - radix 4 only
     - The case of design review DR-1, thirteen rounds. A port's link loses
       a flit each way after its credit was taken. Toward the port it is a
       middle flit, whose upstream then holds the rest, or a tail lost in one
       of the last four cycles of the session. In four rounds it is a header,
       whose upstream holds the rest, sends the rest whole, or is cut 1 to 4
       cycles after the loss by ``link_up_i`` falling, and once a header that
       follows a packet of its VC whose tail was lost and which the
       open-packet timeout (256 cycles, left to run for 320) has cut. From
       the port it is a header, a payload flit or a tail, one tail again in
       the last four cycles, and each position comes up at least once. The
       link goes down within the open-packet timeout and comes back, and
       full load follows on every port. In one round ``link_up_i`` falls
       instead 1 to 4 cycles after a middle flit lost toward the port, while
       the upstream still sends the rest and before its tail, and in two
       rounds 1 to 4 cycles after a header or a payload flit lost from the
       port, before that packet's tail has left. The model settles the packet
       cut at the rx as one link-down count with the flits that arrived. The
       rest of a packet whose header was lost counts once as framing if a
       flit of it arrives on a closed VC, and not at all after the timeout,
       where the packet that lost its tail counts as truncation and the rx
       discards the headerless rest up to its last flit. Every flit that
       arrives counts in ``RX_FLITS``. The model settles the packet that
       left whole as counted in ``TX_PKTS`` and ``TX_FLITS`` but
       never delivered, and the packet cut at the pins as one tx link-down
       count with its flits that left in ``TX_FLITS``, while the sink credits
       the rest of a packet that lost a flit as a receiver credits what it
       drops. After the drain of each round every credit
       must be home on every VC at both ends of every link, and every
       port's ``BUF_STATUS``, ``TX_CREDIT_STATUS`` and counters must match
       the model. At the end, on one VC, 24 back-to-back 9-flit packets
       into the port must cross its ``rx_flit_i`` in 216 cycles, and 24 from
       another input must leave its ``tx_flit_o`` no slower than before the
       outages.
   * - ``link_flap``
     - radix 4 only
     - Full load on all ports for six rounds. One port's link goes down, and
       once a second port's input holds packets for itself and for the first
       port, the second link goes down for 10 to 90 cycles. It must be back
       within 4 cycles of the link layer asking, and no good packet may be
       lost other than one cut at the pins.
   * - ``link_residue``
     - radix 4 only
     - A port's input fills with 30 to 200 slots toward its stopped output,
       and the link goes down and up. The advertisement must hold back that
       residue in the stated pay order. The refill must take exactly what the
       credits allow with no overrun, and packets sent beyond the credits are
       overruns, counted once.
   * - ``downstream_residue``
     - radix 4 only
     - The neighbor behind one output comes back from a link-down holding 20
       to 200 slots. For three watchdog timeouts only another VC carries
       packets, then VC 0 as well. Nothing may drain and all packets must be
       delivered.
   * - ``stuck_output``, ``stuck_link_down``, ``stuck_resume``,
       ``stuck_output_full``, ``stuck_link_down_full``
     - ``stuck_resume`` at radix 4 only, ``stuck_link_down`` also on seed 24
       at radix 4, ``stuck_output_full`` also on seeds 3 and 8 of the Clos
       build at radix 4 (listed ``xfail``, because the other outputs gain
       more than 5%)
     - One output's neighbor stops returning credits (``stuck_output``), its
       link goes down and stays down (``stuck_link_down``), or it stops and
       resumes 1 to 24 cycles after the first drain (``stuck_resume``). With
       ``WDOG_TIMEOUT`` at 256, the first drain must show at ``irq_o`` within
       the timeout plus 64 cycles of the cycle in which the watchdog can
       start. That is the last credit if flits were still unpaid then, and
       otherwise the next flit at the tx pins or the header at the rx pins of
       the next packet for that output, whichever comes first. A packet that
       arrives after that limit must be discarded within 64 cycles of its
       header. In the first two forms
       each other output must carry within 5% of its flits in a fault-free
       window of 10,000 cycles with the same traffic. The load is 40% and
       the stuck output's packets all take VC 0.

       ``stuck_output_full`` and ``stuck_link_down_full`` repeat the first
       two forms at full offered load. Each input keeps 12 packets queued
       from a stream of its own, and the stuck output's packets take every
       VC the build gives them (eight in the Clos build, and six in the
       dragonfly build, where the stuck port is local and every other port
       in turn global). At full load two windows of the same traffic differ
       by up to about 5% at radix 4, so the run is first made from reset
       without the fault, from the same random state, and each output's
       flits in its second window are the reference. The limit is taken per
       output VC, and the first drain must come by the earliest limit of a
       VC with a packet to discard. With the link up, a VC's timer starts
       only at its last return or its next flit, because a packet can wait
       in its input far longer than its latency. ``STATUS`` is then read
       back to back, and each VC whose timer can start must show drain by
       its own limit, while no other VC may drain. With the link down these
       per-VC figures are only reported, because a VC can wait behind a
       packet kept by another VC.
   * - ``stuck_flap``
     - radix 4 only
     - A stuck output drains while its link goes down and comes back 3 to 5
       times, and another port's link flaps once. The neighbor pays nothing
       after a link-up, so nothing may start at the stuck output and its VC
       drains again. Once the neighbor resumes, every packet for another
       output is delivered, and every packet for the stuck output is
       delivered, cut at the pins or drained, with every counter exact.
   * - ``commit_port_reset``
     - radix 4 only
     - One port stays in port reset with its link down across a table
       commit, and another port's link falls near the bank switch. Every
       later packet, the reset port's included, must take an output of the
       new tables, and some of the reset port's packets can only be routed
       by them.
   * - ``tx_down_position``
     - radix 4 (seeds 1 to 3) and 16 (seeds 1 and 2)
     - see Link-down at the tx
   * - ``credit_round_trip``, ``wdog_neighbor``
     -
     - see Credit loop tests

Converging traffic
------------------

All other inputs send to one output, and the router tests check the share,
the stream waits and the age rule of the interface notes (Sharing an output)
against the figures stated there:

.. list-table::
   :header-rows: 1

   * - Test
     - Traffic
     - What it checks
   * - ``converge_share``
     - 1/5/9-flit mix on random VCs, 2,000 cycles of warm-up, then a window
       of 20,000 cycles at radix 64 and 36,000 at radix 16
     - every input's packets over the window against its share, both ways
   * - ``converge_vc``
     - the same traffic for 5,000 cycles at radix 4 and 6,000 at radix 16,
       then drained
     - every packet's wait from ready to header out against the stream bound
   * - ``stamp_wrap``
     - 1-flit packets on VC 0 from the other inputs of one row and from one
       input of another row, ``OPEN_TIMEOUT`` at 0. These few senders keep
       their packets waiting a few hundred cycles, longer than a wrapped
       stamp's age and shorter than the hold. The remaining input of the row
       sends a 9-flit packet whose tail arrives 1,500 cycles after its
       header, and then another with 1,040 cycles
     - the packets of its row that pass the held packet after its tail and
       whose headers came later, against the bound

``make test`` runs ``converge_share`` at radix 16 and the other two at radix 4
and 16, in both builds. ``make accept`` runs ``converge_share`` at radix 64
on three seeds. Every run reports each input's count and share, so a
shortfall is seen before the check fails. ``converge_vc`` failed in
``clos4x4`` seed 1 before a header that waits on a column VC lock had a bound
of its own (design review, R5-3).

Link-down at the tx
-------------------

The sink model behind each tx port of the router testbench takes a flit only
in a cycle with ``link_up_i`` high, as the link layer does. A flit shown in
the first cycle with ``link_up_i`` low is ignored, and a first flit there keeps
its packet for the next session. The model fails the test in these cases:

* A flit is shown in any later cycle with ``link_up_i`` low, or in the first
  cycle of a session.
* A packet whose first flit was shown at the link-down continues in the next
  session without it, or starts after another packet of that session.
* ``TX_FLITS`` differs from the flits the sink took, or ``TX_PKTS`` from the
  packets it took whole.

A packet cut at the pins never counts in ``TX_PKTS``, which counts a packet at
its last flit. At a port whose link went down, ``COUNT_CAUSE[16]`` must
equal the packets cut at the pins, and a good packet that never came out must
have been drained.

The router test ``tx_down_position`` drops ``link_up_i`` of one output in the
cycle its tx register shows a flit, aimed in turn at each position below, three
rounds each, at radix 4 and 16 in both builds. Only other inputs send to that
output, and its own input sends nothing, so each round checks the change of
``TX_FLITS``, ``TX_PKTS``, ``COUNT_CAUSE[16]`` and ``COUNT_CAUSE[15]`` at the
port exactly.

.. list-table::
   :header-rows: 1

   * - Flit shown at the link-down
     - Expected fate of its packet
   * - First flit of a longer packet
     - Kept, delivered whole as the first packet of the next session
   * - Middle flit
     - Cut, counted once as tx link down
   * - Last flit
     - Cut, counted once as tx link down
   * - 1-flit packet
     - Kept, delivered whole as the first packet of the next session

The test fails when a position was never shown at the pins as ``link_up_i``
fell, which is what a router does that gates ``tx_flit_o.valid`` with
``link_up_i``. After drain every packet is delivered or cut, and buffers,
credits and counters are checked as in every router test.

Credit loop tests
-----------------

Two router tests check the figures that the stuck-output watchdog section of
the interface notes gives for this router as a downstream. Both run at radix 4
and 16 in both builds. They take their credit times at the pins, where a flit
waits for a return on its VC, oldest first, and a VC with flits in flight waits
from its oldest flit or its last return to the next return, as the output's
timer does.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``credit_round_trip``
     - Zero-load packets of 1, 5 and 9 flits from every input, each credit
       returned in exactly cycle max(h + 11, t + 6) + i, so that a credit a
       cycle early or late fails, as does one before its packet's tail.
       Then full load on every VC the
       input accepts (six at a local port of the dragonfly build, eight in the
       Clos build), each input to an output of its own, where 1-flit packets
       must be returned within the round trip plus the 7-cycle return wait.
       The figures of 9-flit and mixed
       packets under full load are reported and not checked, because the
       testbench's rx model interleaves its VCs at random and so spreads a
       packet over more than 64 cycles
   * - ``wdog_neighbor``
     - Every sink returns credits as this router does as a downstream
       (release at max(h + 11, t + 6), one flit read per cycle in tail order,
       one round-robin return per cycle), which is first checked against the
       zero-load round trip. ``WDOG_TIMEOUT`` is 150 on every port, and full
       load runs on every VC (dragonfly roles global, terminal, local, local in
       turn). No VC may enter drain, seen by polling ``STATUS`` and by
       ``irq_o`` for drain counts, no packet may be lost, the longest wait for
       a return at the tx pins must stay within 149 cycles, and the outputs
       together must carry the rate of the same packet streams with credits
       returned at once, within 1%

The sink model reads released packets in tail order, while the router serves
its 64 queues round robin and lets a read yield to a write, so the router can
hold a credit longer than the sink does. ``STATUS`` is polled one port at a
time, so a drain that discards nothing and ends within a polling round can be
missed.

Register, drain and reset tests
-------------------------------

These router tests check register and drain rules of the interface notes that
the tests above leave open. They run at radix 4 in both builds, with the
expected counts and log records taken from the model, and for the three race
tests from the cover bind modules.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``counter_clear``
     - N header faults at one port read back as N, a write (also one of a
       single byte lane) clears that counter and no other, and M more faults
       read as M. ``RX_PKTS``, ``RX_FLITS``, ``TX_PKTS`` and ``TX_FLITS`` are
       cleared the same way. Saturation takes 2^32 counts and is not reached
   * - ``drain_clear``
     - A sink stops, 9-flit packets on VC 0 of its output take 189 of its 193
       downstream credits, and the VC drains. Before the drain
       ``TX_CREDIT_STATUS`` shows the credits in use and tx busy, in the drain ``STATUS`` bit 8 is set, busy is clear and
       every packet that had not started is counted as drain. With the
       watchdog turned off the drain stays, ``DRAIN_CLEAR`` of the other VCs
       leaves it and of VC 0 ends it, and the next packet waits for credits
       and is delivered when they resume. In a second round port reset ends
       the drain, packets that reach the port then count as tx port reset, and
       the first packet of the next session is delivered
   * - ``log_silent``
     - Drained packets, packets discarded in port reset and a packet cut at
       the pins write no record (``LOG_COUNT`` and ``LOG_LOST`` stay at zero),
       then two header faults write one record each
   * - ``reset_release``
     - Reset under traffic with flits at the tx pins, for 12 cycles and for a
       single cycle. In reset, in the four cycles of its release and for 200
       cycles after, with the link layer asking for every link, no tx flit,
       credit, ``ready_o``, link or ``irq_o`` is seen, and ``pready_o`` is low
       until the release. The router then runs traffic clean
   * - ``fault_order``
     - Headers with two or three faults (header check with bad VC or with
       destination range, bad VC with destination range, poison with header
       check or bad VC, and all four) are counted once, by the first in the
       interface's order. The model must give the same cause
   * - ``counter_race``, ``irq_race``, ``log_lost_race``
     - A header fault is sent at each of 49 offsets against a write of
       ``COUNT_CAUSE[1]``, a W1C of ``IRQ_STATUS`` bit 1 or a write of
       ``LOG_LOST`` (with the log full), and then a stream of 600 header
       faults meets repeated writes that stop 40 faults before its end. Each
       read must match the register kept by the stated rule (the clear wins,
       the set wins, the lost record counts after the clear) in the cover
       bind module. The counts at the unit's inputs must equal the faults
       sent, and the test fails unless its cover point was hit

The bind modules take the cycle of a W1C as the start of the APB access at the
root, and the cycle of a lost record as the one in which the error log adds
it. A port's counters take their events through one register, as the
microarchitecture notes place it, so the clear loses the increment that
reached the port register block in the cycle before its own and counts the
one of its own cycle after it. Its cover point asks for increments in both
cycles.

Timing rules
------------

These router tests check the rules of the interface notes that name an exact
cycle or an exact edge. They run at radix 4 in both builds. A trace records
the pins of every port at each clock edge, with the setup and ``pready_o``
cycles of the last APB access, so that each rule is checked in the cycles it
names. A testbench hook holds ``link_up_i`` high, another places a return at
``tx_credit_i`` in the first cycle of a session without the sink model
counting it, and the sink model can make one return of one credit in a chosen
cycle. Where the stimulus itself misses its cycle (a gap, a return or a
link-down that did not land where the test wanted it), the test fails as a
testbench fault. In the port reset of ``session_edges`` and
``session_restart`` the hook holds ``link_up_i`` high after ``ready_o``
falls, which a link layer must not do, so that the rule that a new session
needs ``link_up_i`` low for a cycle can be seen.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``session_edges``
     - At the first session of every port, ``rx_credit_o.valid`` is low up to
       cycle u + 5 and carries the first owed credits (VC 0, 1 to 9 credits)
       in cycle u + 6, where u is the first cycle with ``link_up_i`` high.
       Then one port goes down twice under traffic while credits flow, the
       second time with packets for a stopped output in its buffer. In each,
       ``ready_o`` is high in the first two cycles with ``link_up_i`` low, low
       in the third, and high from the fourth through the next session start,
       and ``rx_credit_o.valid`` is low from the third cycle with
       ``link_up_i`` low up to u + 5 and carries the first owed credits in
       u + 6. Last, port reset is set and cleared while ``link_up_i`` is held
       high. ``ready_o`` is low from the cycle before the set's ``pready_o``
       to the last cycle of port reset, ``rx_credit_o.valid`` is low from
       that cycle on and while ``link_up_i`` stays high after ``ready_o`` is
       back, and ``link_up_i`` then goes low for 1 to 4 cycles. The session
       that follows pays its first owed credits in u + 6 and ``ready_o``
       stays high
   * - ``session_restart``
     - The port reset of ``session_edges`` with ``STATUS`` read while
       ``link_up_i`` is held high after ``ready_o`` is back. It must show
       ready and no rx or tx session, and after ``link_up_i`` has been low it
       must show both sessions
   * - ``first_cycle_credit``
     - Four link-ups of one port, each with a return in the session's first
       cycle (VC 0 with 15, another VC with 15, a random VC and count, and a
       count within the reserve), while the sink model pays its advertisement
       from the second cycle on. After the advertisement ``COUNT_CAUSE[14]``
       and ``TX_CREDIT_STATUS`` are zero, and the stopped sink then takes
       exactly 193 flits of one VC (the return's VC where that VC can carry
       the output's traffic). Traffic through the port follows
   * - ``open_timeout_edge``
     - Sixteen packets of 2 to 9 flits on one input, each with one flit held
       back so that it follows the flit before it on its VC after exactly
       ``OPEN_TIMEOUT`` cycles or one cycle more, at the reset value (256),
       at 4 to 40 and at 41 to 300. At the limit the packet is delivered. One
       cycle later it is cut, counted once in ``COUNT_CAUSE[4]``, its late
       flits count no framing fault, and the next packet on the VC is
       delivered. In about half the cases with a limit of 16 or more, a
       packet of 1 to 4 flits on another VC arrives inside the gap. The gap
       is measured at the pins
   * - ``drain_end``
     - The sink of one output stops between two flits of a 9-flit stream on
       VC 0, with ``WDOG_TIMEOUT`` at 500 to 700. The VC must be in drain
       from ``WDOG_TIMEOUT`` + 2 cycles after the last return, out of drain
       two cycles after a single return in a chosen cycle, in drain again
       ``WDOG_TIMEOUT`` + 2 cycles after that return, still in drain while
       the link is down and out of drain two cycles after the first cycle of
       the next session, and it must not drain again before the sink resumes.
       Packets arrive during the drains. ``COUNT_CAUSE[15]`` equals the
       packets that had not started, read after each entry, and the output
       then delivers again
   * - ``table_strobes``
     - Group, switch and terminal entries written with ``pstrb_i`` that
       leaves out at least one byte lane in which the entry changes, and with
       ``pstrb_i`` of zero, read back whole from the shadow bank. The terminal
       entries move every terminal to another port and make one invalid. After
       the commit every input sends to every terminal, and each packet must
       reach the new port or count as an unknown destination

A per-port read samples its register three cycles before its ``pready_o``
(interface notes, Registers), so ``drain_end`` knows the sample cycle of every
``STATUS`` read and checks each one against the stated entry and end cycles.
The reads run back to back across each edge, and one of them is held back so
that it samples either the edge's cycle or the cycle before it. Of the two
entries one is sampled each way, and so are the two ends, so a drain that
starts or ends a single cycle early or late fails. The ``STATUS`` reads of
``session_restart`` are made while nothing at the port changes. ``drain_end``
also takes the list of events that end a drain as complete, so it expects the
drain to hold while the link is down.

Acceptance runs
---------------

``make accept`` runs the router tests above at radix 64, most important first,
with the sizes that the tests give for radix 64. The throughput window is
20,000 cycles after 2,000 of warm-up, ``random`` and ``faults`` offer 60
packets per port, and ``bad_neighbor`` offers 2,000 packets per port.

.. list-table::
   :header-rows: 1

   * - Tests
     - Builds and seeds
   * - ``throughput``, ``latency``, ``bad_neighbor_links_up``,
       ``stuck_output``, ``hotspot``, ``throughput_1vc``, ``faults``,
       ``stuck_link_down``, ``stuck_resume``, ``single_9``, ``random``,
       ``bad_neighbor``
     - both builds, seed 1
   * - ``adaptive_detour``
     - dragonfly, seed 1
   * - ``up_balance``
     - Clos, seed 1
   * - ``converge_share``
     - both builds, seeds 1 to 3

Input buffer tests
------------------

The input buffer testbench (``tb_ibuf``) joins one port's ingress checker and
input buffer. It drives the rx pins as a link layer that keeps its credit
view, answers each route request five cycles later from entries the test
sets, and hands back a row credit for each flit on the row bus after a delay.
Its model is stepped each cycle and checks each write, release, discard,
free, row flit, credit return, count and error record. Each test ends with
the counts by cause, an empty buffer with all credits returned, and the
upstream's credit view equal to the rx's. Unless the table says otherwise, a
test runs in both builds on seed 1.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Test
     - What it checks
   * - ``hdr_check``
     - A bad header check with its payload and a 1-flit one, each counted
       once and the payload not counted as framing, with good packets behind
       them on the same VCs.
   * - ``poison``
     - Poison on a header, an early payload flit and the last flit of a 9-flit
       packet, each counted once.
   * - ``overlength``
     - A tenth flit carrying last, last on the eleventh flit, and a poisoned
       tenth flit, each counted as overlength, with a good packet straight
       behind each.
   * - ``truncation``
     - Packets cut after three of five flits, after the header only, and by a
       header that is bad itself, which counts under its own cause as well.
   * - ``open_timeout``
     - ``OPEN_TIMEOUT`` at 40. A packet that loses its tail while another VC
       keeps the link busy counts once as truncation, its late tail is dropped
       uncounted and a good packet follows on that VC. A timed-out VC takes
       the next header directly, and a slow packet within the timeout is kept.
   * - ``bad_vc``
     - VCs illegal by the port's role (dragonfly) and by the legal-VC mask,
       and level 1 on a terminal port (dragonfly), each counted once and
       credited on the VC it arrived on.
   * - ``dest_range``
     - Destinations above ``DEST_LIMIT`` are counted, and one at the limit is
       delivered.
   * - ``framing``
     - Payload flits on a closed VC, a run of them counting once, also
       interleaved with another VC and straight after a good packet.
   * - ``route_faults``
     - Each of the four route causes (unknown destination, uncorrectable
       table, bad VC, bad turn) on packets that are closed or still open when
       the result comes, at 1, 6 and 9 flits. A poisoned payload flit seen
       before the result keeps its own cause.
   * - ``priority``
     - A packet with two faults counts once, under the earlier in the order
       poison, header check, bad VC, destination range, route result.
   * - ``route_precedence``
     - A failed route result counts only for a packet that reaches its tail
       intact. A later poisoned flit, truncation, open-packet timeout or
       link-down of the same packet counts under its own cause.
   * - ``link_down``
     - Released packets wait behind a stalled column across a link-down and
       form the residue of the next session. An open packet and a packet
       whose tail is lost just before the link-down each count once as link
       down, and a flit in the link-down cycle itself is ignored. ``ready_o``
       must rise within 60 cycles with only the residue held, the next
       session runs with exact credits, a set tx discard flag holds
       ``ready_o`` low, and the residue drains in a third session.
   * - ``link_down_closed``
     - A packet whose tail arrives in the last cycle of a session is closed,
       so its route result decides it and nothing is counted.
   * - ``port_reset``
     - Port reset ends the session while the link is up. ``ready_o`` stays
       low, the open packet counts as link down, and the next session carries
       traffic.
   * - ``advertise``
     - The first session leaves 200 slots behind a stalled column, so the
       second is paid only the 56 free slots (VC 0's reserve, the reserves of
       VCs 1 to 5 and two credits of VC 6). A packet that VC 0 sends beyond
       what it was paid is an overrun. As the residue drains, the reserves of
       VCs 6 and 7 and then VC 0's pool are paid. After a port reset with
       slots still held, ``ready_o`` rises within 8 cycles, and the session
       that follows takes those slots as residue and is paid the free ones.
   * - ``start_free``
     - The link comes up while a backlog drains one slot per cycle, swept
       over 12 offsets so that a free meets the cycle the session starts.
       All owed credits are paid once the backlog has gone.
   * - ``discard_faults``
     - Header faults on a VC that discards the rest of a poisoned packet and
       on a VC with an open packet, which they truncate, and a VC made
       illegal by the mask while open and while discarding.
   * - ``overrun_open``
     - A header sent without credit truncates the open packet of its VC and
       is an overrun. A payload flit sent without credit is an overrun of its
       own packet.
   * - ``overrun_discard``
     - A VC exactly at its reserve with the shared pool full. Bad headers
       leave the VC discarding, and a header sent without credit ends the
       discard and is an overrun. No flit of this phase is written or
       credited, and another VC goes on through the other column meanwhile.
   * - ``reservation``
     - A VC exactly at its reserve with the shared pool held by another VC.
       Packets sent without credit count under their cause (header check,
       destination range, poison, framing) or as overruns. With one
       shared slot left, a header takes it and its poisoned payload finds
       none, and the slot later carries the next packet.
   * - ``leak``
     - ``LEAK_TIMEOUT`` at 64. Packets that wait 2,560 cycles for row credits
       in a stalled column do not count a leak, and nor does an empty, idle
       buffer. A true leak cannot be made from the unit's ports, so this is
       the only leak check.
   * - ``leak_open``
     - With the open-packet timeout off, an open packet that waits for its
       next flit leaves the buffer idle, and each such period counts one leak
       and writes one record.
   * - ``trunc_release``
     - A truncation swept over the cycles around a closed packet's route
       result. It must meet the cycle of the result and the cycle after.
   * - ``err_records``
     - Seeds 1 and 2. Bursts of mixed faults on four VCs, an open-packet
       timeout and three open packets at a link-down. Each count presents
       one record with its cause, VC and the low 13 bits of the destination,
       and two counts must meet in one cycle.
   * - ``hazards``
     - Appends to a queue around the read of its last slot at two read
       rates, discards on one VC in each cycle of a release on another, and
       walker frees beside reads. Each of the four same-cycle cases must
       occur.
   * - ``latency``
     - Zero-load release and row-bus header times of 1-, 5- and 9-flit
       packets, reported. No bound is checked beyond the model.
   * - ``reset_mid``
     - Reset in the middle of traffic. A flit in the first cycle after reset
       is ignored, the buffer is empty, and traffic then runs again.
   * - ``random``, ``random_records``
     - Seeds 1 to 3 (``random``) and 1 and 2 (``random_records``). 700
       packets, 18% of them with a random fault, under column backpressure.
       Truncation, framing, unknown destination and overlength must occur.
       ``random_records`` also checks the error records.
   * - ``random_sessions``
     - Seeds 1 to 3. As ``random`` with 1,600 packets, and link-downs 1,500
       to 3,000 cycles apart, half of them at random with the row side held
       so that residues form. At least three sessions, a link-down count, a
       session that starts with a residue and a residue free must occur.
   * - ``open_long``
     - ``OPEN_TIMEOUT`` at 0 and packets held open for 700 to 2,100 cycles.
       A header 512 or more cycles old must leave with a stamp in the old
       range, and any other with its true age.
   * - ``packet_sched``
     - The case of design review DR-9. One input sends 9-flit and 5-flit
       packets to two columns on one output VC, first behind held row credits
       that are then returned after a cycle, then with the credits of column
       0 returned 24 cycles late. The row bus may leave an open packet, or
       go idle in it, only while its queue has no row credit. A queue counts
       as having one while it has a credit even without the returns of the
       last 8 cycles, the length of the row credit loop, and an idle cycle is
       also allowed while the buffer holds 192 slots or more, where a read can
       yield to a write. Each phase must hold released packets in both queues
       for at least 100 cycles, and the second must leave a dry queue.
   * - ``ready_after_discard``
     - The ingress half of the rise of ``ready_o`` after port reset. Port
       reset is set, the tx discard flag rises, the link falls, and port
       reset is cleared 1 to 12 cycles before the flag falls, in a last round
       with 28 slots held behind a stalled column. ``ready_o`` must be low in
       every cycle up to the first one with the flag low, and high from the
       cycle after it, with the held slots still in the buffer.
   * - ``disc_flood``
     - One VC gets a first flit in every cycle for 600 cycles, each cutting
       the open packet before it. Meanwhile another VC holds a good 1-flit
       packet, first behind a packet with a failed route result, then ahead
       of a packet cut by poison whose discard is pending. Each good packet
       must be released within 64 cycles of its header. Every packet is
       counted and the buffer drains. Listed as ``xfail``
       (README, Known issues).

Route unit tests
----------------

The route unit testbench (``tb_route``) drives one route unit of a radix-16
router and a 4 by 4 array of congestion slices wired as in the tiles. Its
model predicts the set of legal results of each lookup. The monitor checks
each result at the unit's fixed latency, each raw table read, the corrected
counts and error records, and the busy flag of a lookup in flight across a
commit. With the congestion check on, it compares the level that each slice
sees with the model's. Unless the table says otherwise, a test runs in both
builds on seed 1.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Test
     - What it checks
   * - ``secded_single``
     - Each single-bit error of the codeword, in each of the three tables,
       is corrected at lookup and counted once with its record. An error in a
       table that the lookup does not use is not reported.
   * - ``secded_double``
     - Each pair of bit errors is found uncorrectable, and their count
       equals the lookups made.
   * - ``commit_race``
     - Lookups with the commit from 3 cycles before to 7 cycles after, and
       runs of 12 lookups with the commit in each position. The two banks
       name different ports, so each result shows the bank used, and both
       banks must be seen.
   * - ``roles``
     - Each input role and VC level against direct tables. In the dragonfly
       build a bad VC and a local-to-local turn must occur, and each VC
       level must be produced. In the Clos build up and down routes at each
       level and an up-to-up turn must occur.
   * - ``unknown_dest``
     - Entries that are invalid or name ports beyond the radix, from each
       input role, ordered and not, with adaptivity off and on, and in the
       Clos build a switch with no up port.
   * - ``unknown_mixed``
     - One candidate in range and the other not. Only the candidate chosen
       decides the result.
   * - ``hash``, ``hash_unordered``
     - Seeds 1 and 2 (``hash``). The same 160 flows are looked up in several
       passes under redrawn congestion and bias, with random roles. An
       ordered flow must take the same path with adaptivity off and on
       (``hash``), and an unordered one with adaptivity off the same path as
       when ordered (``hash_unordered``).
   * - ``adaptive``
     - Dragonfly: minimal choices under random congestion from each input
       role, non-minimal draws away from a congested global port that reach
       all other global ports, and minimal paths for ordered packets, local
       inputs, the own group and adaptivity off. Clos: a congested up port
       taken no more often than two draws allow, each up port chosen, an
       ordered packet on its hashed port, and an up input turned back.
   * - ``phantom_roles``
     - Ports beyond the radix are given global or up roles and the lowest
       congestion, and must not be chosen.
   * - ``random``
     - Seeds 1 and 2. Forty epochs of random configuration, table writes with
       zero, one or two bit errors, commits, reads and lookups. Corrected and
       uncorrectable entries must occur.
   * - ``reset_mid``
     - Nine resets in the middle of a stream of lookups, each followed in its
       first cycle by a lookup, a table read or a table write. No output may
       be active in reset.
   * - ``cong_levels``, ``cong_extreme``
     - 4,000 cycles of congestion inputs that land on a threshold, or one
       below or above it, a third of the time. ``cong_extreme`` also sets
       thresholds at zero and at their maximum and drives the largest credit
       and occupancy counts. Each level must be driven.

Switch and output tests
-----------------------

The switch and output testbench (``tb_swout``) joins the four subswitches of
one column of a 4 by 4 array and their four output ports. Row-bus drivers
feed the 16 inputs and follow the input scheduler's rule (they stay on a
packet to its tail and move to another VC only while the current one has no
row credit). A sink behind each output returns credits by a policy the test
sets and pays what it owes at link-up in a chosen order. The model checks
each row credit, column flit and tx flit. At the tx it requires whole
packets, no interleaving within an output VC, the flits unchanged and in
order, no packet start without credits, shared credits in use not above
the shared size, no flit after a cycle with ``link_up_i`` low, and the counts
and records. Each test ends with the column buffers empty, no downstream
credit in use, no discard or drain left, and the model's final check. Unless
the table says otherwise, a test runs in both builds on seed 1.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Test
     - What it checks
   * - ``line_rate_1``, ``line_rate_5``, ``line_rate_9``
     - One VC streams back-to-back packets of one length into one output.
       Each cycle from the first header to the last tail carries a flit on
       the column channel and on the link, and the zero-load time from row
       bus to tx is at most 8 cycles.
   * - ``two_flows``
     - Input A alternates 9-flit packets to two outputs, and input B of the
       same row sends to the first on the same VC. The contested output must
       be busy in at least 90% of a 600-cycle window.
   * - ``shared_credit``
     - Three VCs from three rows share a pool of 9 credits (reserve 2) while
       the neighbor returns credits in bursts, so starts on several VCs
       compete for the same free shared credits.
   * - ``slow_credit``
     - Reserve 9, no shared pool, one credit every third cycle. Other rows
       send 1-flit packets and one row 9-flit packets on the same VC. No
       9-flit packet may wait more than 196 cycles at the head.
   * - ``grant_bound``
     - The case of design review R2-1. A probe packet must be granted within
       124 cycles while its row buffer streams another VC backdated by up to
       600 cycles, and in the last phase also while the other row buffers
       stream older packets to the probe's row.
   * - ``lock_wait``
     - The case of design review R5-3. The other inputs of one row stream
       9-flit packets of saturated age to one VC of one output, and one
       input streams another VC while it sends 24 probe packets on the
       contested VC. At most ``NumCols`` - 1 headers of other row buffers
       may take the column VC lock between a probe's arrival at its row
       buffer and its grant, and every probe is delivered within 20,000
       cycles.
   * - ``converge``
     - All inputs send to one VC of one output for 5,000 cycles. Each input
       gets between half and one and a half of the fair share, no packet
       waits more than 412 cycles from the head of its row buffer, and the
       output is busy at least 95% of the time.
   * - ``excess_credit``
     - A return on an idle VC counts once, a return of zero does not count, a
       return beyond the outstanding count counts, the clipped credits cannot
       be used, and a return on an idle VC beside a busy one counts. Each
       writes one record.
   * - ``tx_link_down``
     - Five link-downs at an output with 9-flit and mixed packets, two of
       them in mid-packet. The tx session follows the link within 5 cycles,
       and at least two packets are cut.
   * - ``stuck_output``
     - ``WDOG_TIMEOUT`` at 300, with 9-flit packets in the traffic. After
       the neighbor stops, each VC with traffic must enter drain, and the
       first discard must come, within the timeout plus 64 cycles of the last
       credit. The neighbor resumes just after a discard starts, and drain
       must end within 64 cycles with nothing discarded after it.
   * - ``link_down_long``
     - ``WDOG_TIMEOUT`` at 150. The link goes down with the output idle and
       stays down for 800 cycles. Each VC with traffic enters drain within
       the timeout plus 64 cycles, and after link-up drain ends within 64
       cycles, nothing more is discarded and at least 500 flits leave in
       1,000 cycles.
   * - ``link_share``
     - Eight VCs saturate one output. The dragonfly build gives each VC an
       eighth of the link and the Clos build each traffic class its weight
       (1, 2, 4 and 0 taken as 1), each within 0.04, with the output busy at
       least 95% of the time.
   * - ``credit_starve``
     - Reserve 1 and a shared pool of 9 at a slow neighbor. One VC sends 25
       9-flit packets and three others 1-flit packets. Each 9-flit packet is
       delivered and none waits as long as the timeout of 1,024 cycles.
   * - ``drain_idle_vc``
     - VC 4 holds the shared pool when the neighbor stops, and a VC 6 packet
       then waits with nothing outstanding. Both drain, and after the
       neighbor resumes both leave drain within 200 cycles without software
       and carry packets again.
   * - ``drain_shared``
     - Three lower VCs of one column buffer drain and keep a packet start at
       its head in each cycle. An upper VC that enters drain later must
       still lose each flit within the timeout plus 64 cycles.
   * - ``advertise``
     - Six sessions in which the sink pays what it owes in another order and
       at another pace. No flit leaves before the first payment, and nothing
       is lost but packets cut by the link-downs.
   * - ``owed_drain``
     - Owed credits alone do not run the watchdog, with traffic on VCs 0 and 2
       while part of VC 0's pool is owed, and with no traffic while part of
       VC 5's reserve is owed. With all credits of VC 0 held, its four
       packets drain within the timeout plus 64 cycles of the last return,
       the payment ends the drain within 64 cycles, and only those four are
       discarded.
   * - ``drain_burst``
     - Four VCs drain together, each with eight 1-flit packets in one column
       buffer. Each waits at most 8 cycles for a discard, plus 6 cycles of
       pipeline, and each drains at least 100 packets in 800 cycles.
   * - ``link_down_sweep``
     - The link falls 0 to 13 cycles after a 9-flit or 3-flit packet reaches
       the column buffer, with another packet behind it. Each packet is
       either delivered whole or cut at the pins, and at least one is cut.
   * - ``port_reset_sweep``
     - The same sweep with port reset set while the link is up, the link
       dropped 3 cycles later and port reset cleared 10 to 19 cycles after
       that. The tx discard must end within 500 cycles, at least one packet
       must be cut and one discarded whole, and nothing may drain.
   * - ``reset_discard_tail``
     - The output half of the rise of ``ready_o`` after port reset, twelve
       rounds. The sink has paid nothing of its advertisement, so nothing
       starts, and each row sends two streams of a 9-flit packet and one of
       random length on eight VCs. Port reset is set, the link falls 2
       cycles later, and port reset is cleared 3 to 60 cycles after the set.
       Every column credit of the output is then a discard, and each packet
       whose flits leave must leave whole. A flit's column credit leaves the
       cycle after its discard, so the tx discard flag must be high from the
       cycle before the column credit of each such header to the cycle before
       that of its tail, and low from the column credit of the last tail on. A
       packet sent after the clear must not be discarded, every other packet
       must be discarded whole or delivered in the next session, the tx port
       reset count must equal the discards, and in some round the clear must
       come before the last tail. The interface notes do not say in which
       cycle a discarded flit's column credit leaves, so the test takes that
       cycle as the cycle of the discard. With ``ready_after_discard`` this
       gives the two cycles of the interface notes.
   * - ``link_down_discard``
     - Slow 9-flit packets are cut at the pins after 2 to 4 flits, and the
       link falls again while the rest is discarded. At least eight packets
       are cut.
   * - ``kept_start``
     - The case of design review R4-4 with a residue of 250 slots. Nothing
       leaves ahead of the kept VC 7 packet, only VC 7 drains, the others are
       then sent, and exactly one packet is discarded.
   * - ``link_up_timeout``
     - The case of design review R4-3 with ``WDOG_TIMEOUT`` at 8. With the
       first return 1 to 8 cycles after link-up all packets are delivered,
       and at 9 cycles each VC drains once and leaves drain within 64
       cycles of the first return.
   * - ``link_wait``
     - ``WDOG_TIMEOUT`` at 100. VCs 0 and 1 stream into one output, with a
       class weight of 200 against 1 in the Clos build, so a started VC 2
       packet waits about 200 cycles for each flit while each credit comes
       back within a few cycles. Nothing may drain, and in the Clos build the
       longest VC 2 packet must take at least 800 cycles.
   * - ``shown_at_down``
     - The link falls as a first, middle or last flit of a 9-flit packet or
       a 1-flit packet is at the pins. Exactly that flit is ignored, a packet
       that sent nothing leaves whole in the next session, a cut packet counts
       once as tx link down, the packet behind it leaves whole, and the tx
       flit events count only the flits taken.
   * - ``large_credits``
     - ``DS_CREDITS`` is written in port reset, first at reserve 255 and
       shared 511, then at reserve 100 and shared 224, and loaded at link-up.
       While the advertisement is owed, the credits in use read 511. The
       neighbor then stalls while eight VCs send 1- to 9-flit packets, and
       its buffer must fill to within 72 credits with no overrun, before it
       resumes and every packet is delivered with no drain.
   * - ``drain_clear_timer``
     - ``WDOG_TIMEOUT`` at 200. One VC streams into an output whose neighbor
       then stops paying. A ``DRAIN_CLEAR`` pulse halfway to the timeout
       leaves the entry at exactly the timeout plus 2 cycles after the last
       return. A pulse in drain must end it in the next cycle, and the VC must
       stay out of drain for exactly the timeout. A pulse in the cycle the VC
       would enter drain must keep it out for the cycle after and the timeout
       beyond it. In these two the flag is checked in every cycle.
   * - ``disc_turn``
     - VC 0 drains and keeps discarding from one column buffer while VC 1
       streams 9-flit packets from the same buffer and VC 5 from another. A
       VC 3 packet, 400 cycles old, from the discarding buffer must be
       delivered within 9 * ``NumVcs`` + 64 cycles, which allows each of its
       flits half the link bound with discard turns and 64 cycles for the
       rest of its path.
   * - ``random``, ``random_stalls``, ``random_sessions``
     - Seeds 1 and 2 (``random``, ``random_stalls``). One to three random
       flows per input with random lengths and gaps, random credit sizes per
       output and random sink delays. In ``random`` the sinks stall well
       under the watchdog timeout and nothing may be lost. In
       ``random_stalls`` they also stall past it and software clears drains.
       In ``random_sessions`` links also go down and come back with new
       ``DS_CREDITS`` sizes, and the sinks pay what they owe in random order.

Register tests
--------------

The register testbench (``tb_regs``) drives the APB port of the whole router,
with every link down, in both builds (radix 4 dragonfly, radix 16 Clos). Its
expected values come from the interface notes and the register header.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``map``
     - every register of the header at its address and reset value, a write of
       ones to each, and the first and last entry of each table
   * - ``errors``
     - each cause of ``pslverr_o`` (unaligned, no register in the global
       block, the port block or any block, a port at or above ``NumPorts``, a
       read-only register, an unprivileged write, a read with strobes), with
       read data zero and nothing written, on the register itself or on any
       other
   * - ``strobes``
     - each read-write register written one byte lane at a time, and with no
       strobe
   * - ``commit``
     - table writes and reads against the shadow bank across two commits, the
       16-cycle hold after a commit and none after a write of the active bank,
       and ``ECC_INJECT``
   * - ``tree_timeout``
     - port and table reads and writes that no tile answers end with
       ``pslverr_o`` after 64 cycles, and the next access gets its own answer
   * - ``reset``
     - reset in the middle of an access and with an access waiting, an access
       in the first cycle after reset, and ``pready_o`` low in reset and for two
       cycles after it

Coverage
--------

``make test`` builds every testbench with Verilator line coverage and the
cover properties built in, and each test writes its own data file.
``make coverage`` builds and runs nothing. It merges, with
``verilator_coverage``, the data of the tests that passed in the last
``make test`` and checks the result against the targets below, for the whole
design and for each unit (each folder of ``rtl/``). Failing and ``xfail`` tests
are left out of the figures. Coverage is collected over the RTL only, because
the testbench files are switched off in ``dv/cover/cover.vlt``. Uncovered
lines and branch arms are listed in ``build/test/coverage_misses.txt``.

.. list-table::
   :header-rows: 1

   * - Measure
     - Target
     - Counted from
   * - Lines
     - 90% of the design and of each unit
     - lines of the merged lcov file, per ``rtl/<unit>/``
   * - Branches
     - 90% of the design and of each unit
     - arms of ``if`` and ``case`` statements that Verilator line coverage
       marks (an ``if`` without ``else`` has only its taken arm)
   * - Cover points
     - every point hit at least once
     - ``v_user`` points of the merged data

Exclusions are ``coverage_off`` lines in ``dv/cover/cover.vlt``, each with its
reason. A unit below 90% is listed with what it misses rather than excluded.
``get_coverage()`` returns 0 in Verilator, so the cover points are read from
the merged data file and never from the simulation.

Cover points
------------

The cover points sit in bind modules under ``dv/cover``, one per design
module, so the RTL is unchanged. A point counts over every instance of its
module and both builds. The round-robin arbiter serves many allocators, so its
points only show that contention occurs somewhere, and each allocator that
needs its own case has a point in its own module.

Corner cases of the requirements:

.. list-table::
   :header-rows: 1

   * - Case
     - Cover point
     - Expected from
   * - Tail lost just before link-down
     - ``okr_ingress_cover.link_down_open_c``
     - input buffer ``link_down``, router ``link_down``
   * - Excess credit on a VC with nothing outstanding
     - ``okr_tx_credit_cover.excess_nothing_outstanding_c``
     - switch and output ``excess_credit``
   * - Table commit racing a lookup
     - ``okr_route_cover.commit_during_lookup_c``, ``commit_with_request_c``
     - route unit ``commit_race``, router ``commit``
   * - All other inputs converging on one output
     - ``okr_output_cover.all_rows_converge_c``, ``okr_out_vc_cover.all_rows_contend_c``
     - switch and output ``converge``, router ``hotspot``
   * - Bad packet with its VC exactly at its reservation boundary
     - ``okr_ingress_cover.bad_at_reserve_c``
     - input buffer ``reservation``

Ingress faults by VC state. Every header fault is covered with its VC closed,
open (which also truncates the open packet) and discarding:

* ``poison``, ``hdr_check``, ``bad_vc``, ``dest_range`` and ``overrun_hdr``,
  each as ``<fault>_closed_c``, ``<fault>_open_c`` and ``<fault>_discard_c``
* ``truncation_c`` (a good header on an open VC) and
  ``truncation_timeout_c`` (the open-packet timeout)
* payload faults on an open VC (``overlength_c``, ``poison_payload_c`` and
  ``overrun_payload_c``)
* ``framing_c`` (a payload flit on a closed VC) and ``discard_tail_c``
* route faults as they return to an open or a closed VC
  (``unknown_dest_open_c``, ``unknown_dest_closed_c``,
  ``table_uncorr_open_c`` and ``table_uncorr_closed_c``)
* link-down with a VC open, closed or discarding (``link_down_open_c``,
  ``link_down_closed_c`` and ``link_down_discard_c``)

Input buffer accounting (``okr_rx_acct_cover``):

* ``write_crosses_reserve_c``, a write that takes the first shared slot of
  its VC
* ``shared_full_c``, the shared pool full
* ``shared_full_reserve_left_c``, a write into the reserve while the pool is
  full
* ``vc_refused_c``, a VC with no slot left

Input buffer ages (``okr_inbuf_cover``): ``release_wrapped_c``, a packet
released old only because it was held open past the stamp's wrap. The input
buffer test ``open_long`` hits it with packets held open for 700 to 2,100
cycles at an ``OPEN_TIMEOUT`` of 0.

Output VC states (``okr_out_vc_cover``). The head of an output VC is idle,
owned (claimed, no credits), started (credits taken, nothing issued),
sending (a flit issued to the tx queue),
or discarding. Link-down and port reset are covered in each state, as
``link_down_<state>_c`` and ``port_reset_<state>_c``, and link-down also with
a second packet claimed behind the head (``link_down_next_c``). Drain is
covered on an owned and on a sending head.

Allocator contention:

.. list-table::
   :header-rows: 1

   * - Allocator
     - Cover points
   * - Subswitch arbiter (``okr_sw_arb``)
     - two or more requests, every input requesting, an urgent request
       against others, two urgent requests, an age tie, an age tie broken by
       a lock holder
   * - Output VC claim and every round-robin arbiter (``okr_rr_arb``)
     - two or more requests, all requesting, contention while the grant is
       not taken
   * - Link arbiter (``okr_link_arb``)
     - two or more VCs, all eight VCs, a pick held because its column buffer
       is in a discard turn, a grant while another column buffer is in one
   * - Column buffer drain (``okr_output_cover``)
     - two VCs of one column buffer draining at once

Requests that meet in one cycle (``okr_port_csr_cover.count_clear_with_inc_c``,
``okr_csr_cover.irq_clear_with_set_c`` and
``okr_err_log_cover.lost_clear_with_loss_c``): a counter cleared in the cycle
it counts, an ``IRQ_STATUS`` bit cleared in the cycle it is set, and a
``LOG_LOST`` write in the cycle a record is lost. The router tests
``counter_race``, ``irq_race`` and ``log_lost_race`` each fail when their
point is not hit.

CSR error responses. Every cause of ``pslverr_o`` in the interface notes has
a point: an unprivileged write, a read with strobes, an unaligned address, an
unmapped global word, an address in no region, a write to a read-only global
register, an unmapped port register and a write to a read-only port register
(``okr_csr_cover`` and ``okr_port_csr_cover``). A table access held behind a
pending commit and the error response at the pins are covered too.

Mutants
-------

The mutant table (``dv/mutants/mutants.tsv``) holds 30 one-line faults drawn
with ``shuf`` across the units, half in control logic, plus any row kept with
a waiver. Each row names the one test that kills it. ``make mutants`` applies
each row to a copy of the committed tree and runs that test. A build error or
a wall-clock time-out is no kill, and the testbench's cycle watchdog is. A
row leaves the table only if it does not build or its line is gone, and new
draws only add rows.
