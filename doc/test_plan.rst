Test plan
=========

We verify Okeechobee-RTR with self-checking simulations in Verilator, against
transaction-level models written from the interface and microarchitecture
notes. The router testbench runs the whole router at radix 4 and 16 in both
builds. Three unit testbenches cover the hardest units at their own pins: the
input buffer with the ingress checker, the route unit, and one column of
subswitches with their output ports. Each test is one line of the test list
(``dv/tests.list``), named by configuration, test and seed, and every test
reports exactly one result line.

Sign-off rests on three measures:

* ``make test`` passes, with failing tests only where they are marked
  ``xfail`` and listed as known issues in the README.
* ``make coverage`` reaches the line and branch targets and hits every cover
  point below.
* ``make mutants`` kills every mutant of the table that is not waived.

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
     - ``ibuf`` ``link_down``, router ``link_down``
   * - Excess credit on a VC with nothing outstanding
     - ``okr_tx_credit_cover.excess_nothing_outstanding_c``
     - ``swout`` ``excess_credit``
   * - Table commit racing a lookup
     - ``okr_route_cover.commit_during_lookup_c``, ``commit_with_request_c``
     - ``route`` ``commit_race``, router ``commit``
   * - All other inputs converging on one output
     - ``okr_output_cover.all_rows_converge_c``, ``okr_out_vc_cover.all_rows_contend_c``
     - ``swout`` ``converge``, router ``hotspot``
   * - Bad packet with its VC exactly at its reservation boundary
     - ``okr_ingress_cover.bad_at_reserve_c``
     - ``ibuf`` ``reservation``

Ingress faults by VC state. Every header fault is covered with its VC closed,
open (which also truncates the open packet) and discarding:

* ``poison``, ``hdr_check``, ``bad_vc``, ``dest_range`` and ``overrun_hdr``,
  each as ``<fault>_closed_c``, ``<fault>_open_c`` and ``<fault>_discard_c``;
* ``truncation_c`` (a good header on an open VC) and
  ``truncation_timeout_c`` (the open-packet timeout);
* payload faults on an open VC: ``overlength_c``, ``poison_payload_c`` and
  ``overrun_payload_c``;
* ``framing_c`` (a payload flit on a closed VC) and ``discard_tail_c``;
* route faults as they return to an open or a closed VC:
  ``unknown_dest_open_c``, ``unknown_dest_closed_c``,
  ``table_uncorr_open_c`` and ``table_uncorr_closed_c``;
* link-down with a VC open, closed or discarding: ``link_down_open_c``,
  ``link_down_closed_c`` and ``link_down_discard_c``.

Input buffer accounting (``okr_rx_acct_cover``):

* ``write_crosses_reserve_c``, a write that takes the first shared slot of
  its VC;
* ``shared_full_c``, the shared pool full;
* ``shared_full_reserve_left_c``, a write into the reserve while the pool is
  full;
* ``vc_refused_c``, a VC with no slot left.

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
     - two or more VCs, all eight VCs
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
shortfall is seen before the check fails.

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

Link-down at the tx
-------------------

The sink model behind each tx port of the router testbench takes a flit only in a
cycle with ``link_up_i`` high, as the link layer does. A flit shown in the first
cycle with ``link_up_i`` low is ignored, and a first flit there keeps its packet
for the next session. The model fails the test when:

* a flit is shown in any later cycle with ``link_up_i`` low, or in the first
  cycle of a session;
* a packet whose first flit was shown at the link-down continues in the next
  session without it, or starts after another packet of that session;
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
       returned by max(h + 11, t + 6) + i. Then full load on every VC the
       input accepts (six at a local port of the dragonfly build, eight in the
       Clos build), each input to its own output: 1-flit packets within the
       round trip plus the 7-cycle return wait. The figures of 9-flit and mixed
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
       downstream credits, and the VC drains. Before the drain ``TX_CREDIT_STATUS`` shows the credits in use
       and tx busy, in the drain ``STATUS`` bit 8 is set, busy is clear and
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
       single cycle. In reset, in the two cycles of its release and for 200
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
it. A counter clear and an increment meet inside the port register block,
which its inputs do not show: the increment that the clear must lose is the
one of the registered request's cycle, or of the cycle before if the event
path has a register. The two cannot be told apart at the pins, so
``counter_race`` learns from the first sweep offset that lands in the clear's
cycle which of them the block counts, reports it, and holds every later read
to that one. Its cover point asks for increments in both cycles.

Mutants
-------

The mutant table (``dv/mutants/mutants.tsv``) holds 30 one-line faults drawn
with ``shuf`` across the units, half in control logic, plus any row kept with
a waiver. Each row names the one test that kills it. ``make mutants`` applies
each row to a copy of the committed tree and runs that test. A build error or
a wall-clock time-out is no kill, and the testbench's cycle watchdog is. A
row leaves the table only if it does not build or its line is gone, and new
draws only add rows.
