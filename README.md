# Okeechobee-RTR

Okeechobee-RTR is a 64-port, 8-VC virtual cut-through packet router with
256-bit flits at 400 MHz (102.4 Gb/s per port, 6.5 Tb/s in all), built for the
leaf and group switches of a scale-out training fabric. It is organized as an
8 by 8 array of identical tiles, so no arbiter on the data path is wider than
8 to 1, and it treats every flit, header and credit from a link as suspect.
Two builds ship from one parameter: dragonfly and folded Clos.

```
            row bus (one per input, to every tile of its row)
  rx ──► ingress ─► input buffer ─► ═══════════════╗
        checker     256 flits,                     ▼
           │        64 queues        ┌──── tile (r,c) ───────────────┐
      route unit ◄──┘                │ row buffers ─► 8x8 subswitch  │
      (tables, SECDED)               │  (8 VC x 8)     │             │
                                     │                 ▼ column      │
                                     │ column buffers ◄═ channels    │
                                     │  (8 VC x 8) ─► output port ───┼─► tx
                                     └───────────────────────────────┘
        congestion levels: gathered along columns, broadcast along rows
        APB4 ─► CSR root ─► pipelined tree to the 64 tiles, error log, irq
```

## Features

- Ingress checker per port: framing, header check (CRC-8), length, VC
  legality by port role, poison, destination range, link-down mid-packet,
  open-packet timeout and overrun. Bad packets are discarded whole and
  counted once, by cause.
- Input buffer of 256 flits in four single-port banks with 9 flits reserved
  per VC, per-bank free lists, an ownership bitmap with double-allocation,
  double-free and leak detection, and 64 queues per (output VC, output column).
- Route unit per port with group, switch and terminal tables, SECDED, a
  shadow-bank commit, minimal and non-minimal (Valiant) candidates, VC
  assignment that keeps the dragonfly VC order acyclic, and a fixed hashed
  path for ordered packets.
- Row buffers and subswitch with per-VC credits, column locks with handover
  at the tail, and separable allocation with age priority.
- Column buffers and output port with output VC allocation against
  downstream credits, one shared-pool waiter at a time, credit-overflow
  detection, link arbitration and a stuck-output watchdog that drains whole
  packets.
- Link sessions: `ready_o` per port, credits advertised by the receiver at
  each link-up (so a port comes back at once, even with packets of the old
  session still in its buffer), rx credits dropped at link-down, and a small
  tx queue that restarts a packet that sent nothing before the link fell, so
  a link outage never leaks credits.
- APB4 register block with per-port counters, an error log whose lost count
  covers every dropped record, a time-out for accesses no tile answers, and a
  level interrupt. The C register header is `sw/okr_regs.h`.

## Layout of the repository

| Folder | Contents |
| --- | --- |
| `rtl/` | RTL, one module per file, with `.f` file lists (`rtl/okr_common.f` then `rtl/okr_router.f`) |
| `dv/` | Testbenches, transaction-level models, BFMs, test lists, cover bind modules, mutant table |
| `formal/` | SymbiYosys proofs, one harness per property group |
| `doc/` | Interface, microarchitecture, design review and test plan |
| `syn/` | Synthesis, layout and timing configuration and constraints |
| `sw/` | Register header |
| `scripts/` | Test runner, coverage report, elaboration check, mutant tool |

## Use

The test command is `make ci`. It runs the targets below, in this order:

| Target | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` on the radix-64 tile and the radix-4 router, and slang on the radix-64 router, in both builds. Waivers are in `lint/verilator.vlt`, each with its reason |
| `make test` | Builds one testbench binary per configuration, with line coverage and cover points, and runs `dv/tests.list`: the router tests at radix 4 and 16, the unit testbenches of the input buffer with the ingress checker, the route unit, and the switch with the output port, and the register header check, which reads and writes every register of `sw/okr_regs.h` at the header's address. Builds and tests share one job pool |
| `make coverage` | Merges the line coverage and cover points of the tests that passed in the last `make test` (no second build) and reports lines, branches and cover points per unit against `doc/test_plan.rst`. It fails when a target is missed or a cover point is never hit |
| `make elab` | Yosys reads the radix-64 tile, the radix-64 top with the tile as a black box, and the whole radix-4 router, and fails on latches, combinational loops, undriven or multiply driven nets and initial values |
| `make formal` | Runs every SymbiYosys task of `formal/` side by side and prints one line each, with its wall and CPU seconds, then the totals. An undecided or timed-out task fails. A task tagged `manual` in its `[tasks]` line is listed as left out and not run |
| `make mutants` | Applies each deliberate test bug of `dv/mutants/mutants.tsv` to a copy of the committed tree and runs its one named test |

Other targets, outside CI:

| Target | What it does |
| --- | --- |
| `make accept` | The radix-64 runs of `dv/accept.list`. The tile is verilated once as a library that serves all 64 instances |
| `make synth` | Radix-64 synthesis on ASAP7 in the OpenROAD flow (one tile, and the glue with every tile a black box), timed in OpenSTA at 400 MHz at the slow corner. The router is timed with 64 instances of the tile's timing model. Needs `FLOW_HOME` |
| `make pnr` | Layout of the unit blocks of the radix-16 tile on ASAP7 from one `syn/pnr.mk` and one SDC, at both corners, with a report of cells, area, slack, DRC and unrouted nets per block. Needs `FLOW_HOME` |
| `make gls_reset`, `make gls_test` | The radix-4 router synthesized by Yosys onto ASAP7 cells (ABC's default script, hierarchy kept) and simulated at gate level: from X in Icarus, checking that every control output is known after reset, and one test with traffic. Needs `FLOW_HOME` |

`ONLY=<regex>` selects tests by `config/test/seed`, for example
`make test ONLY='^df2x2/random'`, and `SEEDS=1-50` replaces the listed seeds
of the selected tests for a seed sweep. Tools: Verilator 5, slang, Yosys
with `read_slang`, SymbiYosys with Bitwuzla, ccache, Python 3, and for
`make synth` and `make pnr` the OpenROAD flow with ASAP7. `.ci/run` installs
what is missing and runs `make ci`. A clean clone of commit 5ed39cb with an
empty `HOME` took 29 minutes 54 seconds and 154 CPU minutes (146 user, 8
system) with `JOBS=8`, on 8 cores that otherwise ran one radix-4 test build
at a time and, for its first 8 minutes, the last report step of a layout:
376 tests with no unexpected failure, coverage targets met, formal 138
seconds and 637 CPU seconds, and all 30 mutants killed. The radix-16
testbenches link one tile library per build variant instead of a flat
router with the tile's code emitted once per tile.

## Measured results

Every figure below names the make target that measured it. Targets are the
requirements' figures.

| Figure | Target | Measured | Where |
| --- | --- | --- | --- |
| Zero-load latency, header in to header out, 1 / 5 / 9 flits | at most 24 cycles | 17 / 17 / 20 cycles at radix 4, 16 and 64, both builds | `make test` and `make accept` (`latency`) |
| Accepted throughput, uniform random, 1/5/9 mix, full load, radix 64, 20,000 cycles after 2,000 of warm-up | at least 80% of port rate | 95.1% dragonfly, 98.2% Clos | `make accept` (`throughput`) |
| The same with all traffic on one VC | reported | 91.3% in both builds | `make accept` (`throughput_1vc`) |
| Bad neighbor at radix 64, 1 packet in 500 damaged in each class under full load | no good packet lost, every bad packet counted once | no good packet lost and every counter exact in both builds. Dragonfly 126,341 and Clos 126,294 packets delivered, 221 to 280 damaged in each class, with 274 and 262 link-downs mid-packet | `make accept` (`bad_neighbor`) |
| Stuck output, first discard after the last credit (the limit runs from the cycle the watchdog can start, see the test plan) | timeout + 64 = 320 cycles | 269 and 274 cycles at radix 4, 293 at radix 16, seen at `irq_o` | `make test` (`stuck_output`) |
| The same with the link held down, and with the neighbor resuming in mid-drain | 320 cycles | 263 to 274 cycles at radix 4 (both tests), 265 and 271 at radix 16 (`stuck_link_down`, which is the only one of the two at radix 16) | `make test` (`stuck_link_down`, `stuck_resume`) |
| Stuck output, worst change of the other outputs' rate over 10,000 cycles | at most 5% | 0.3% at radix 4, 0.7% at radix 16, 0.7% at radix 64 in both builds. With the link held down 0.6% at radix 4 and 1.8% at radix 16 | `make test`, `make accept` (`stuck_output`) |
| Stuck output at radix 64, first discard after the last credit | 320 cycles | 266 cycles dragonfly, 267 Clos, seen at `irq_o` | `make accept` (`stuck_output`) |
| The same with the link held down, radix 64 | 320 cycles, other outputs within 5% | 258 cycles and 0.8% dragonfly, 264 cycles and 0.8% Clos | `make accept` (`stuck_link_down`) |
| The same with the neighbor resuming in mid-drain, radix 64 | 320 cycles | 266 cycles dragonfly, 267 Clos | `make accept` (`stuck_resume`) |
| Route around congestion, traffic for the slow group with adaptivity on against off | at least 2 times | 4.97 times at radix 4, 28.0 times at radix 16 (dragonfly) | `make test` (`adaptive_detour`) |
| The same at radix 64, one of 32 global ports credited at a quarter of line rate | at least 2 times | 116 times (29.08 against 0.25 flits a cycle, dragonfly) | `make accept` (`adaptive_detour`) |
| All 63 other inputs converging on one output at radix 64, 4,000 cycles after 1,000 of warm-up | every packet delivered, no input starved (testbench floor of half the fair share, 31 flits, and at most 4,608 cycles between packets of one input) | output busy every cycle. Least-served input 42 flits dragonfly, 31 Clos (exactly at the floor). Longest gap 881 cycles dragonfly, 2,080 Clos | `make accept` (`hotspot`) |
| All 63 other inputs converging on one output at radix 64, 20,000 cycles, packets per input against the stated share P = T / (NumRows * n) | every input within 4 * sqrt(P) of P (about 62.5 +- 31.6 packets) | seeds 1 to 3 passed in both builds, output busy every cycle. Least and most of the share: dragonfly 0.876 and 1.131, Clos 0.734 and 1.211 | `make accept` (`converge_share`) |
| The same at radix 16, 36,000 cycles | as above | seed 1 (in `make test`) and seeds 2 to 5 (`make test SEEDS=1-5`) passed in both builds, every input between 0.911 and 1.128 of its share | `make test` (`converge_share`) |
| Clos up-port load at full load, worst 1,000-cycle slice against the fair share | within the testbench's 40% | 3% at radix 4, 4% at radix 16 and 64 | `make test` and `make accept` (`up_balance`) |
| Credit round trip of this router as a downstream, zero load, from a flit at `rx_flit_i` to its credit at `rx_credit_o` | as stated in the interface notes: flit i of a packet returned in cycle max(h + 11, t + 6) + i | 11, 11 and 14 cycles per flit for 1-, 5- and 9-flit packets, every flit exactly as stated, radix 4 and 16, both builds | `make test` (`credit_round_trip`) |
| Full load on every VC behind sinks that return credits as this router does, `WDOG_TIMEOUT` 150 | no VC drains, wait for a return at most 149 cycles | no drain, no packet lost. Worst wait 96 / 57 cycles dragonfly, 99 / 101 Clos (radix 4 / 16) | `make test` (`wdog_neighbor`) |
| Port ready again after a link-down under full load | none set (testbench bound 8 cycles) | 3 cycles after `link_up_i` falls, no good packet lost | `make test` (`link_flap`) |
| Line rate of one VC, back-to-back 1-, 5- and 9-flit packets | one flit every cycle | one flit every cycle | `make test` (`swout` `line_rate_*`) |
| Error log balance under a burst of bad packets | records + `LOG_LOST` = bad packets | exact for 64, 160 and 640 bad packets | `make test` (`log_lost`) |
| Deliberate test bugs caught | every mutant not waived | all 30 rows in play (M01 to M31 without the waived M16) killed by their one named test each in the `make ci` check of commit 5ed39cb. M31 is named against `slow_credit` since the lock handover of R5-3, because its old test `line_rate_1` no longer reaches it. M24 is also caught by `make formal` (`col_buf:drain_bound`) | `make mutants` |
| Line and branch coverage over the tests of `make test` | 90% of lines and of branches, design and each unit, every cover point | 99.8% of lines (2,865 of 2,872) and 98.0% of branches (199 of 203) for the design, every unit at 98.9% of lines and 94.1% of branches or more, 93 of 93 cover points hit, over the 376 tests that passed in the `make ci` check of commit 5ed39cb | `make coverage` |
| Formal proofs, radix 4 | every task proved | 21 properties proved by k-induction and 4 cover checks reached, see below, in 637 CPU seconds and 138 seconds with eight tasks at a time in the `make ci` check of commit 5ed39cb. The longest task took 112 CPU seconds (`rx_credit:pool`). The manual task `inbuf:chains_16` is left out | `make formal` |
| Worst setup slack at 400 MHz, slow corner, after synthesis | 0 ps or more | dragonfly: tile +445 ps, router +504 ps. Clos: tile +430 ps, router +451 ps. No wire delays or clock uncertainty | `make synth` |
| Layout, radix-16 blocks at 400 MHz, both corners | routed, no DRC, no negative slack | congestion: setup +532 / +916 ps, hold +26 / +60 ps (slow / fast), 0 DRC, 0 unrouted. Port CSR: setup +764 / +1,041 ps, hold +28 / +33 ps, 0 DRC, 0 unrouted. Global CSR block (dragonfly, 7,671 cells, laid out from commit 70e71a3, whose CSR RTL is unchanged since): setup +458 / +905 ps, hold +31 / +26 ps, 0 DRC, 0 unrouted. Global CSR block (Clos, 7,641 cells, commit 0ed3205): setup +484 / +914 ps, hold +28 / +27 ps, 0 DRC, 0 unrouted. Route (33,524 cells, 8 RAM macros, commit ca1edcb, whose route RTL is unchanged since): setup +56 / +674 ps, hold +52 / +20 ps, 0 DRC, 0 unrouted. Other blocks have no layout figure yet | `make pnr` |
| Gate level, radix 4, from X after reset | every control output known | `ready_o`, tx valid, rx credit valid, `pready_o`, `pslverr_o` and `irq_o` known on all 200 cycles after reset, in the dragonfly and Clos builds (552,483 and 554,131 cells, with 128 RAM macros each) | `make gls_reset` |
| Gate level, radix 4, one router test with traffic | the test passes | `df2x2` `random` seed 1 passed on the dragonfly netlist: 1,600 packets (7,817 flits) delivered in 6,529 cycles, 0 errors | `make gls_test` |
| Tile size at radix 64 | none set | 293,000 cells and 78 RAM macros (switch 121,000, input buffer 69,000, output 39,000, route 31,000, ingress 24,000, CSR 7,000) | `make synth` |

The formal tasks run at radix 4 with these depths and reductions:

| Task | Property | Induction depth |
| --- | --- | --- |
| `free_list:ownership` | the free list never hands out an owned slot, and free plus owned slots are constant (8 slots) | 3 |
| `inbuf:ownership` | on the whole input buffer at 16 slots, with every input free: each bank's free list holds distinct slots that are not owned, no slot is allocated while owned, free plus owned slots are 16, the occupancy counts the owned slots, and the residue is owned and counted | 2 |
| `inbuf:chains` | on the whole input buffer, for an ingress that writes each packet in order on its VC, releases and discards only closed packets it holds and writes only while a slot is free: every owned slot is on exactly one chain (an open packet, a closed packet, a queue or a garbage list) in next-pointer order or in the read stage, and the double-free count stays at zero (8 slots, traffic on all 8 VCs, releases to all 16 queues) | 2 |
| `output:glue` | the output port drives its tx credit unit as the `tx_credit` tasks assume: reload in the first cycle the link is seen up, returns and starts accepted from the next, the raw credit input and the `DS_CREDITS` sizes passed straight through, at most one start per cycle, only in a session out of port reset, and never for more flits than the VC's available credits (given the reserve bound of `tx_credit:pool`) | 3 |
| `tx_credit:pool` (3 pool sizes) | outstanding credits beyond the reserve never exceed the shared pool, every VC loaded at link-up, and the reserve left to a VC never exceeds its available credits | 4 |
| `tx_credit:conservation` (3 pool sizes) | outstanding equals unsent plus held downstream plus still owed plus returning, and the downstream's pool and buffer with its residue never overflow, for a downstream that owes its whole buffer at each link-up and pays only beyond its residue | 4 |
| `rx_credit:conservation_low`, `rx_credit:conservation_high` | per VC, the upstream's count equals held plus owed, paid, pending, dropped and wire credits, across sessions with any residue, and the per-VC count bounds. The low task proves VCs 0 to 3 and the high task VCs 4 to 7 | 2 |
| `rx_credit:residue` | owed credits equal the payable count plus the residue once the payable count is loaded (writes assumed to find a free slot) | 2 |
| `rx_credit:pool` | no overrun from an upstream that keeps the same accounting, shared pool within 184, no slot free in the start cycle (traffic on 4 VCs, owed on 8). Takes conservation and the per-VC count bounds of all eight VCs as proved by the two conservation tasks | 2 |
| `sw_alloc:locks` | no interleaving within a column VC, column credits within depth | 4 |
| `sw_alloc:bound` | a request that stays eligible is granted within 62 cycles (2 row buffers, 2 output rows) | 2 |
| `rr_arb:start_bound` | a held start request of the output is granted within 8 cycles | 10 |
| `out_vc_alloc:interleave` | every read of an output VC takes the next flit of the oldest claimed packet, from its own row, tail last | 8 |
| `col_buf:drain_bound` | a held drain request of a column buffer is picked within 8 cycles | 14 |
| `row_buf:in_order`, `col_buf:in_order` | every flit is read once, in order per VC | 3 |

The four rx credit tasks share one model of the upstream and the buffer. The
buffer model keeps the flits of the session per VC and in total, and the
residue of earlier sessions. The two conservation tasks prove conservation
and the count bounds (each VC's upstream count within 193, and the held,
pending and returning counts within it) for any upstream that stays below
193 per VC and any slot availability that is empty when a session starts.
`rx_credit:conservation_low` proves them for VCs 0 to 3 and
`rx_credit:conservation_high` for VCs 4 to 7. Neither task assumes anything
about the other's VCs, and both prove the shared helpers (the registered
drop, the load cycle, and all eight VCs idle outside a session).
`rx_credit:pool` assumes conservation and the count bounds on all eight VCs.
Its upstream keeps the buffer's accounting and sends on VCs 0 to 3, and its
accounting is empty at a session start (`start_full_p`, proved there), so
every run of the pool task is also a run of both conservation tasks.

The chain task of the input buffer keeps, beside the design, the chain that
owns each slot and a strict order on the slots of each chain, which the next
pointers must follow. When chains are joined, the slots that stay come
first, then the slots linked behind them, then a slot written in the same
cycle. The ingress model keeps the rules of the buffer's own assertions on
its inputs (`write_continues_a`, `write_first_on_open_a`, `closed_fits_a`,
`rel_has_packet_a`, `disc_has_packet_a`, `disc_open_has_chain_a`,
`rel_disc_distinct_a` and `write_has_slot_a`), and the double-free property
is the one of `free_read_owned_a`, `free_walk_owned_a` and
`free_distinct_a`. `inbuf:traffic` covers, with the same ingress model at 8
slots, traffic on one VC and releases to 2 queues, both frees in one cycle,
a release while the last slot of its queue is read, a write that joins a
discarded packet, and a link behind a queue that is being read, all within 6
cycles of reset.

The chain invariants are asserted at one slot, VC, closed entry and queue
that the solver picks freely (`anyconst`), and all of them are assumed at
every index for the cycle before the checked one. The argument is ordinary
induction over cycles. A step that holds for a free index holds for each
index, and its assumption never covers the cycle it checks, so when every
index meets the invariants in one cycle, each meets them in the next. The
step from a state in reset covers the first cycle after reset. The
assumption goes through two registers because sby checks a clocked
assumption one cycle earlier than a clocked assertion. We checked by hand
that the step still fails with a false invariant put in on purpose (no slot
ever owned, or a queue tail that is never a last flit) and with a copy of the
scheduler that follows the stale next pointer when a chain joins its queue
as the last slot is read.

The radix-64 figures come from one `make accept` with two jobs on commit
966075e, started on a clean clone, in which all 26 runs that `dv/accept.list`
then held passed. The six `converge_share` runs were added to the list later and ran
on a later commit. The bad-neighbor row comes from `bad_neighbor` run with the same
command line on commit 9981e1c, which changes only the testbench, so that
every fault class is injected at its drawn rate. The machine ran other work
at a load of 15 to 19 on 8 cores.

| Measure | `make accept`, commit 966075e |
| --- | --- |
| Whole target | 2 hours 54 minutes, 10,456 CPU seconds |
| Builds, shared compiler cache holding nearly every object | 86 s dragonfly, 91 s Clos (53 and 54 CPU seconds) |
| Dragonfly build with the cache off, one job, same RTL (commit 9981e1c) | 30 minutes, 726 CPU seconds |
| Largest build process (compile of the testbench top, cache off) | 1.16 GB resident |
| Simulation of one run | 18,795 to 63,801 cycles, 171 to 755 CPU seconds, 4 to 29 minutes, 18 to 22 MB allocated |
| Simulation speed, one core per run | 80 to 120 cycles per CPU second |

## Known issues

No test in `dv/tests.list` or `dv/accept.list` is marked `xfail`.

- Use case 2 at radix 64: the testbench of commit 966075e, which `make
  accept` ran, takes down the link of one port at a time, so its link-down
  class reached about 1 packet in 780 (166 of about 128,000 in the
  dragonfly run, which passed), not 1 in 500. The bad-neighbor row comes
  from commit 9981e1c, which injects every class at its drawn rate.
- Design review R5-3 is fixed: a header of saturated age that waits on a
  column VC lock is handed the lock within `NumCols` - 1 tails. Below
  saturated age it can still miss handovers for up to 511 cycles from its
  arrival, which the stream bound of the interface notes (Sharing an
  output) does not count. The router test `converge_vc` stays within that
  bound (worst 1,696 against 5,908 cycles in clos4x4 seed 1, and at most
  1,696 in seeds 1 to 5 of both radix-16 builds), but the bound is not
  proved for every case.
- The Clos `hotspot` at radix 64 (4,000 cycles) gave its least-served input
  exactly the testbench's floor of half the fair share, because each input
  sends only about 12 packets in that window. The share over 20,000 cycles is
  now stated in the interface notes and checked by `converge_share`, whose
  six radix-64 runs passed (see the results). `hotspot` keeps its floor.
- The radix-64 runs predate the change of the output watchdog that runs its
  timer in a session only for flits in flight and for starts that do not
  fit, except `stuck_output`, which `make accept` ran again on commit
  ffbe790 with the change in both builds, with the same figures (266 and
  267 cycles, 0.7%). Every radix-64 run, the `make synth` figures and the
  gate-level netlists also predate the registered tx valid, the split of
  the route tables into their own module, the open-age mark of the input
  buffer and the ingress release path that starts at flops. They will be
  measured again on the release tree.
- Design review R4-4: a packet kept in the tx queue across a link-down
  still stops its port while the downstream keeps a residue above 247 slots.
  The timers of the port's other VCs do not run meanwhile, so only the kept
  VC drains, at its timeout (switch and output test `kept_start`). With
  `WDOG_TIMEOUT` at 0 the port waits for the residue to fall, which the
  specification states as a limit.
- Design review R4-3 is covered by the switch and output test
  `link_up_timeout`: a VC with a packet waiting at link-up drains only if the
  downstream's first return comes more than `WDOG_TIMEOUT` cycles after
  link-up, a stated limit.
- The lowest safe `WDOG_TIMEOUT` against this router as a neighbor, 150
  cycles in the interface notes, rests on an upstream that sends each flit
  of a VC within 8 cycles of the one before. It is not a proven bound. Our
  own outputs can spread a 9-flit packet over up to 84 cycles, and the
  testbench's neighbor model reads released packets in tail order while the
  router serves its 64 queues round robin, so the router can hold a credit
  longer than the model. A seed sweep of `wdog_neighbor` (`make test
  SEEDS=...`) saw a worst wait of 106 cycles (radix 4, Clos, seed 4), above
  the 99 of the listed seed, and no drain at 146. At 21 cycles (the zero-load
  round trip plus the return wait) VCs drained under full load in both
  builds and good packets were discarded, as the watchdog specifies. The
  test polls `STATUS` one port at a time, so a drain that discards nothing
  and ends within a polling round can be missed.
- `port_reset_discard` sees that `ready_o` waits for a tx discard's tail
  only indirectly (no tx port reset count after `ready_o` rises), because
  the pins never show when a tail is discarded. `link_loss` loses an
  outbound flit only at a tail, never in the middle of a packet.
- In the dragonfly build a packet whose input VC's class bit differs from
  its header's `mclass` leaves on a VC of its `mclass`, and the mismatch is
  neither discarded nor counted. A bad neighbor can so move packets between
  message classes. Whether the mismatch should be a bad-VC fault is open.
  No test sends such a packet.
- The interface notes now state that `ready_o` falls two cycles after
  `link_up_i` and is low for exactly one cycle. The router tests still check
  their own bound of 8 cycles (they measure 3), not this exact timing.
- `make ci` has not been timed on a 2-core machine. Its 154 CPU minutes
  put one at an estimated 85 minutes (half the CPU time plus the serial lint
  and the longest formal task), which has not been measured. The switch and output testbench's compile takes 5 to 6 GB per build, so
  two of them beside a layout in detailed routing can run a 24 GB machine
  out of memory.
- `make formal` took 138 seconds and 637 CPU seconds with eight tasks at a
  time in the `make ci` check of commit 5ed39cb, within its share of about 3
  minutes and 900 CPU seconds. With `JOBS=6` on commit 28dcfec, beside
  layouts (load 9 to 13), it took 311 seconds and 762 CPU seconds. The largest tasks are `rx_credit:pool` (134 CPU seconds),
  `row_buf:in_order` (92) and `inbuf:chains` (81), and CPU times have varied
  by up to 1.9 times between runs at different load. Conservation of the rx
  credits is split by VC into two tasks of 34 CPU seconds each, against 164
  CPU seconds for the single task of all eight VCs. These did not help and
  are not used: abc pdr on `rx_credit:pool`, the single conservation task and
  `sw_alloc:bound` (no result after 278 to 340 CPU seconds), yices on the rx
  credit tasks (no result after 166 to 386 CPU seconds), Boolector, Yices and
  Z3 on one VC of the single conservation task (each slower than Bitwuzla), a
  symbolic VC in that task, a separate count per VC of the credits inside the
  unit, depth 2 for `row_buf:in_order` and depth 2 or 3 for
  `tx_credit:conservation`. No property was weakened or turned into a
  bounded check.
- The free-slot property of the rx (a write legal by the counts finds a free
  slot) is still assumed by `rx_credit:residue`, and only the simulation
  assertions of `okr_rx_acct` and `okr_inbuf` check it. We added the
  accounting to the residue task with helper invariants (the accounting's
  total equals the session's held flits plus the owed credits plus those
  being paid or freed, fewer than 256 are counted whenever a VC has a slot
  by the counts, the shared count, per-VC bounds) and ran it at depth 2
  twice. Neither run decided: 1,200 seconds wall and 850 CPU seconds with the
  owed-residue property proved in the same task, and 1,200 seconds and 790
  CPU seconds with that property taken from `rx_credit:residue`.
- That the input buffer never frees a slot it does not own is proved by
  `inbuf:chains` only at 8 slots, and its ingress model writes only while a
  slot is free, which is the rx free-slot property above. The same task at
  16 slots (traffic on all 8 VCs, releases to all 16 queues), run by hand
  on commit 28dcfec, proved in 337 CPU seconds (327 seconds at load 8 to
  10), which does not fit the share of `make formal`. It is kept as the
  manual task `inbuf:chains_16` (`sby -f inbuf.sby chains_16` in
  `formal/`). Before the chain invariants were checked at a free index, the
  task with traffic on 2 VCs and releases to all 16 queues took 234 CPU
  seconds at 8 slots, and these did not help it (load 6 to 19): Yices and
  Boolector (no result after 398 and 334 CPU seconds), Bitwuzla without
  incremental solving (no result after 262), abc pdr (8 of 19 properties
  after 245), the state encoded as bit vectors (no result after 270), the
  ingress model replaced by the buffer's own state (induction step proved in
  329), the chain ends checked per chain instead of per slot (no result
  after 300), and the head and tail rules stated as equivalences (no result
  after 276). Numbered positions along each chain instead of the order,
  bounded by a count of each chain's slots or by lengths that add up to the
  occupancy, gave no result for the earlier narrow task after 165 to 288 CPU
  seconds.
- The tx credit proofs drive `okr_tx_credit` from a copy of the output
  port's session glue. `output:glue` proves that `okr_output` drives it the
  same way and that a start never asks for more than its VC's available
  credits, given the reserve bound that `tx_credit:pool` proves at its three
  pool sizes. That a start is for 1 to 9 flits is still assumed by the tx
  credit tasks and checked only in simulation (for example by the column
  buffer's `first_len_a`), because a proof needs invariants on the lengths
  held by the column buffer, the output VC allocator and the tx queue.
- The tx credit proofs fix the pool sizes at three small pairs and the rx
  pool proof drives 4 of 8 VCs, because the solvers did not finish at the
  reset values.
- The router's random tests keep each sink from stalling past the watchdog
  timeout, so they never drain under random traffic, because the model
  cannot predict which packets a drain takes. Drains are covered by the
  directed stuck-output tests and by the switch and output testbench.
- The radix-16 seed sweep (50 seeds of each random router test in both
  builds) ran on the tree just before the output watchdog change, and has
  not run with it. The radix-4 sweep and the switch and output unit sweeps
  ran with it.
- `make pnr` has laid out four of the radix-16 tile's blocks (congestion,
  port CSR, route and the global CSR block) in the dragonfly build, and the
  global CSR block in the Clos build. The partition comes from one
  synthesis of the radix-16 tile with its units kept, run by hand with the
  flow's synthesis step outside a make target: 209,000 cells and 62 RAM
  macros (input buffer 58,500, switch 55,400, route 39,900, ingress 23,700,
  output 23,000, port CSR 7,200, congestion 640). The port CSR run used 60
  ps of credited sending clock tree in its minimum input delays, not the 80
  ps now in the SDC. The ingress, output, input buffer, row buffer and
  switch allocator blocks have no layout figure yet, nor have the Clos
  ingress, route and output blocks. The input buffer is laid out whole, as one unit.
- The route block failed at CTS in an earlier run, on a path from the bank
  select input to the busy flag output, which is now registered. Its layout
  figure comes from a `make pnr` run of commit ca1edcb that reached global
  routing, whose detailed routing was then resumed from the saved global
  route with the flow's own make at 3 threads, and whose figures were read
  by `syn/pnr_report.py` as `make pnr` reads them. The detailed routing took
  about 2 hours 50 minutes and 11.5 GB, on a machine where other work was
  kept small, and ended with no violation. The SDC has changed since only in
  a comment.
- The switch (55,400 cells) is laid out as its row buffer and its allocator,
  so `make pnr` lists `row_buf` and `sw_alloc` in its place. The allocator
  (`okr_sw_alloc`, 9,523 cells) stopped at CTS with setup -1,474 ps while
  the SDC gave its head and grant ports half a cycle each. The heads come
  straight from the row buffer's head registers and a grant passes about 10
  levels of the row buffer, so the SDC now gives the allocator 1,600 ps of
  the cycle between them. We ran the flow's synthesis and floorplan steps
  for `OKR_BLOCK=sw_alloc` by hand (`syn/pnr.mk`, outside a make target):
  the floorplan's STA at the slow corner gives a worst setup slack of +23
  ps, against -1,479 ps with the even split. The row buffer's floorplan,
  timed with the same budgets, gives +185 ps. A `make pnr` run of the allocator
  with them reached detailed routing and was stopped there, with 469 routing
  violations left in its third pass, so neither block has a layout figure.
- We ran the flow to global routing for the allocator by hand at 40%
  utilization. It had no overflow and used 16.5% of the routing resources
  (M2 36%, M3 31%), so the block is not congested as a whole. Its 1,170
  ports (498 of them connected) took half of the pin slots, on every second
  track along whole edges, with runs of up to 21 connected pins within 2 um.
  `syn/pnr.mk` now gives the allocator 20% utilization and a pin distance
  of four tracks. The same hand run with these settings gave 1,170 pins on
  1,648 slots, at most 11 within 2 um, no overflow, and setup +5 ps after
  repair at global routing (+9 ps at 40%). A `make pnr` run of the
  allocator with these settings stopped in the first pass of its detailed
  routing, at 90% with 1,809 violations, when the job that ran it ended. A
  later run with the lock handover of R5-3 (commit 5622516, 10,478 cells)
  met setup by 7 ps at the slow corner after global routing, and was
  stopped at 40% of the first pass of its detailed routing, with 2,559
  violations, to leave the memory to the route block. So whether these
  settings remove the routing violations is still not known.
- The ingress block's first `make pnr` run (commit 70e71a3, 29,105 cells
  after global routing) missed setup by 216 ps at the slow corner on all 33
  bits of `rel_o` (hold +35 ps, no routing overflow). The path ran from the
  release queue's head pointer through a read of the head entry, the release
  arbiter and the descriptor mux, about 25 levels. It was stopped in detailed
  routing to leave the memory to the route block. The release path now starts
  at flops (a copy of each VC's head entry and a registered release request),
  which the flow's floorplan timing puts at 801 ps against 1,180 ps before,
  with the ports unchanged cycle for cycle. The `cfg_i` paths to `rel_o.valid`
  and `disc_o` are the latest left (+150 ps and +41 ps at the floorplan). The
  second run (commit 77c250d, whose ingress RTL is unchanged since) met
  setup by 10 ps at the slow corner after global routing, the worst path
  now running from `cfg_i` through to `wr_o`. Its detailed routing has not
  run yet, and the work tree is kept to resume it from the global route.
- `make gls_reset` passed in both builds on the netlists of commit 966075e,
  before the output watchdog's timer was limited to flits in flight, so the
  output port's RTL has changed since. Each netlist took 30 to 51 minutes
  and 1.9 GB in Yosys, and each reset check 11 to 23 minutes and 7 GB in
  Icarus, on a machine shared with other builds. `make gls_test` passed on
  the same dragonfly netlist, now that its synthesis ties undefined
  constants to 0 (they had come up random in Verilator and set the error
  log's lost flag). It took 3 hours 17 minutes at one job, almost all of it
  to verilate the 24 units of the netlist, and 32 seconds to simulate. The
  Clos build has no `make gls_test` run.
- `make synth` figures are from synthesis without wire delays or clock
  uncertainty, so layout will take some of the margin, and they come from
  commit 655be39, before the RTL changes listed above.
- The tile is far larger than the architecture's estimate of about 30,000
  cells for a radix-16 tile (209,000, see above). At radix 64 the switch
  alone is 121,000 cells, mostly sideband and head registers of the row
  buffers.
- Verilator `-Wall` runs on the radix-64 tile and the radix-4 router rather
  than on the flat radix-64 router, which takes over 8 minutes and 6 GB.
