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
- Link sessions: `ready_o` per port, tx credits reloaded at link-up, rx
  credits dropped at link-down, and a small tx queue that restarts a packet
  that sent nothing before the link fell, so a link outage never leaks
  credits.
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
| `make test` | Builds one testbench binary per configuration and runs `dv/tests.list`: the router tests at radix 4 and 16, the unit testbenches of the input buffer with the ingress checker, the route unit, and the switch with the output port, and the register header check, which reads and writes every register of `sw/okr_regs.h` at the header's address. Builds and tests share one job pool |
| `make elab` | Yosys reads the radix-64 tile, the radix-64 top with the tile as a black box, and the whole radix-4 router, and fails on latches, combinational loops, undriven or multiply driven nets and initial values |
| `make formal` | Runs every SymbiYosys task of `formal/` side by side and prints one line each. An undecided or timed-out task fails |
| `make mutants` | Applies each deliberate test bug of `dv/mutants/mutants.tsv` to a copy of the committed tree and runs its test. In CI every row runs except M24, see the known issues |

Other targets, outside CI:

| Target | What it does |
| --- | --- |
| `make coverage` | Runs the test list with line coverage and the cover points of `dv/cover/`, merges the data and reports lines, branches and cover points per unit (`doc/test_plan.rst`) |
| `make accept` | The radix-64 runs of `dv/accept.list`. The tile is verilated once as a library that serves all 64 instances |
| `make synth` | Radix-64 synthesis on ASAP7 in the OpenROAD flow (one tile, and the glue with every tile a black box), timed in OpenSTA at 400 MHz at the slow corner. The router is timed with 64 instances of the tile's timing model. Needs `FLOW_HOME` |
| `make pnr` | Layout of the unit blocks of the radix-16 tile on ASAP7 from one `syn/pnr.mk` and one SDC, at both corners, with a report of cells, area, slack, DRC and unrouted nets per block. Needs `FLOW_HOME` |
| `make gls_reset`, `make gls_test` | The radix-4 router synthesized by Yosys onto ASAP7 cells (ABC's default script, hierarchy kept) and simulated at gate level: from X in Icarus, checking that every control output is known after reset, and one test with traffic. Needs `FLOW_HOME` |

`ONLY=<regex>` selects tests by `config/test/seed`, for example
`make test ONLY='^df2x2/random'`, and `SEEDS=1-50` replaces the listed seeds
of the selected tests for a seed sweep. Tools: Verilator 5, slang, Yosys
with `read_slang`, SymbiYosys with Bitwuzla, ccache, Python 3, and for
`make synth` and `make pnr` the OpenROAD flow with ASAP7. `.ci/run` installs
what is missing and runs `make ci`, which took 24 minutes on 8 cores (135
CPU minutes) from a clean clone.

## Measured results

Every figure below names the make target that measured it. Targets are the
requirements' figures.

| Figure | Target | Measured | Where |
| --- | --- | --- | --- |
| Zero-load latency, header in to header out, 1 / 5 / 9 flits | at most 24 cycles | 17 / 17 / 20 cycles at radix 4, 16 and 64, both builds | `make test` and `make accept` (`latency`) |
| Accepted throughput, uniform random, 1/5/9 mix, full load, radix 64, 20,000 cycles after 2,000 of warm-up | at least 80% of port rate | 95.0% dragonfly, 98.1% Clos | `make accept` (`throughput`) |
| The same with all traffic on one VC | reported | 91.3% at radix 64, both builds | `make accept` (`throughput_1vc`) |
| Stuck output, first discard after the last credit | timeout + 64 = 320 cycles | 263 and 269 cycles at radix 4, 292 at radix 16, seen at `irq_o` | `make test` (`stuck_output`) |
| The same with the link held down, and with the neighbor resuming in mid-drain | 320 cycles | 263 to 271 cycles at radix 4 | `make test` (`stuck_link_down`, `stuck_resume`) |
| Stuck output, worst change of the other outputs' rate over 10,000 cycles | at most 5% | 0.8% or less at radix 4 and 16, 0.7% at radix 64 | `make test`, `make accept` (`stuck_output`) |
| Route around congestion, traffic for the slow group with adaptivity on against off | at least 2 times | 5.0 times at radix 4, 28 times at radix 16 (dragonfly) | `make test` (`adaptive_detour`) |
| Clos up-port load at full load, worst 1,000-cycle slice against the fair share | within the testbench's 40% | 4% at radix 4, 5% at radix 16 | `make test` (`up_balance`) |
| Line rate of one VC, back-to-back 1-, 5- and 9-flit packets | one flit every cycle | one flit every cycle | `make test` (`swout` `line_rate_*`) |
| Error log balance under a burst of bad packets | records + `LOG_LOST` = bad packets | exact for 64, 160 and 640 bad packets | `make test` (`log_lost`) |
| Deliberate test bugs caught | every mutant not waived | 30 rows are in play (M01 to M31 without the waived M16). The 29 that CI runs are killed. M24 survives every test and is skipped as a known survivor | `make mutants` |
| Formal proofs, radix 4 | every task proved | 14 properties proved by k-induction and 2 cover checks reached, see below | `make formal` |
| Worst setup slack at 400 MHz, slow corner, after synthesis | 0 ps or more | dragonfly: tile +445 ps, router +504 ps. Clos: tile +430 ps, router +451 ps. No wire delays or clock uncertainty | `make synth` |
| Layout, radix-16 blocks at 400 MHz, both corners | routed, no DRC, no negative slack | congestion: setup +532 / +916 ps, hold +26 / +60 ps (slow / fast), 0 DRC, 0 unrouted. Port CSR: setup +764 / +1,041 ps, hold +28 / +33 ps, 0 DRC, 0 unrouted. Other blocks not laid out yet | `make pnr` |
| Gate level, radix 4, from X after reset | every control output known | `ready_o`, tx valid, rx credit valid, `pready_o`, `pslverr_o` and `irq_o` known on all 200 cycles after reset (499,416 cells) | `make gls_reset` |
| Tile size at radix 64 | none set | 293,000 cells and 78 RAM macros (switch 121,000, input buffer 69,000, output 39,000, route 31,000, ingress 24,000, CSR 7,000) | `make synth` |

The formal tasks run at radix 4 with these depths and reductions:

| Task | Property | Induction depth |
| --- | --- | --- |
| `free_list:ownership` | the free list never hands out an owned slot, and free plus owned slots are constant (8 slots) | 3 |
| `tx_credit:pool` (3 pool sizes) | outstanding credits beyond the reserve never exceed the shared pool | 8 |
| `tx_credit:conservation` (3 pool sizes) | outstanding equals reserved but unsent plus sent minus returned, across link-down and link-up | 8 |
| `rx_credit:conservation` | per VC, received minus credited equals held plus pending plus credits on the wire, across sessions | 8 |
| `rx_credit:pool` | no overrun from an upstream that keeps the same accounting, shared pool within 184 (traffic on 4 VCs) | 8 |
| `sw_alloc:locks` | no interleaving within a column VC, column credits within depth | 4 |
| `sw_alloc:bound` | a request that stays eligible is granted within 62 cycles | 32 |
| `rr_arb:start_bound` | a held start request of the output is granted within 8 cycles | 10 |
| `row_buf:in_order`, `col_buf:in_order` | every flit is read once, in order per VC | 3 |

The radix-64 build of `make accept` takes about 19 minutes per build on a
loaded machine (tile library 11 minutes, top 8 minutes), with about 1.2 GB
resident at the sampled peak, and simulates 134 to 163 cycles per CPU
second on one core.

## Known issues

Failing tests, kept in `dv/tests.list` with the `xfail` mark so that CI
reports them without failing:

- `clos2x2` `bad_neighbor` seed 1 (use case 2): 541 good packets are drained
  at ports whose link went down. A port's own released packets can wait in
  row buffer VCs behind packets for its own output, which cannot move while
  its link is down, so `ready_o` and the link stay down until the watchdog
  drains that output (design review R3-7). With `WDOG_TIMEOUT` at 0 such a
  port stays not ready until software sets and clears its port reset. The
  fix needs a change of the session rule and is not made. At radix 16 the
  test (not in the list) lost 452 and 749 good packets on the tree before
  the output and ingress fixes of design review R3-1 and R3-2, mostly drains
  at ports that went down, and has not been rerun since.
- `df2x2` `hotspot` seeds 21 and 31, found by the seed sweep: one input gets
  565 flits of the converged output against the test's floor of half its
  fair share (666), or waits 305 cycles against the test's bound of 288. The
  specification states no fairness or end-to-end grant bound for
  convergence, and the cause has not been traced.

Other known issues:

- Mutant M24 (`okr_col_buf`, the drain arbiter's pointer never advances)
  survives every test, including the switch and output test `drain_shared`,
  which drains several VCs of one column buffer at once. The specification
  gives no fairness rule among draining VCs beyond the timeout plus 64
  bound, which the mutant still meets. CI skips it and prints it as a known
  survivor. M16 is waived in the table with its reason, and M31 was drawn
  beside it. Rows other than M17, M18 and M31 still name their whole unit
  testbench rather than one test.
- `make coverage` misses its targets and is not in CI. On a partial run
  (2x2 and unit configurations, part of it before the last merges) it
  measured 98.9% of lines and 91.5% of branches, with the CSR unit at 82.0%
  of branches, and 16 of 86 cover points missed: two CSR error responses,
  header faults on a discarding VC, bad VC and overrun on an open VC, three
  output VC states at link-down and port reset, and three tx queue points.
- `make formal` proves the input buffer's ownership only for one free list,
  because the slot count of `okr_inbuf` is a package constant with no small
  size. The output VC allocator's no-interleaving property is not proved
  yet. The tx credit proofs fix the pool sizes at three small pairs and the
  rx pool proof drives 4 of 8 VCs, because the solvers did not finish at the
  reset values.
- The router's random tests keep each sink from stalling past the watchdog
  timeout, so they never drain under random traffic, because the model
  cannot predict which packets a drain takes. Drains are covered by the
  directed stuck-output tests and by the switch and output testbench.
- The switch and output testbench's final check and `TX_CREDIT_STATUS` bit
  16 see only tx discards begun in port reset, not drain or link-down
  discards.
- The specification states a grant bound for the subswitch allocator only
  as proved by `make formal` at radix 4 (62 cycles). The `hotspot` test
  checks a testbench bound of its own.
- The seed sweep (50 seeds of every random router test) ran at radix 4 only,
  and on the unit testbenches of the input buffer. The radix-16 sweep and
  the route and switch unit sweeps on the final tree have not been run.
- Not all of `make accept` has run on the final tree: the use case tests
  added to `dv/accept.list` (`bad_neighbor`, `stuck_link_down`,
  `adaptive_detour`, `up_balance`) have no radix-64 figure yet. The radix-64
  figures above were measured on the tree before the output and ingress
  fixes of design review R3-1 and R3-2, except `latency`, which gave the
  same figures on the final tree. The radix-64 stuck-output figure (273 cycles) was seen by APB
  polling, before the test moved to `irq_o`.
- `make pnr` has laid out two of the radix-16 tile's blocks (congestion and
  port CSR), both in the dragonfly build. The partition comes from one
  synthesis of the radix-16 tile with its units kept, run by hand with the
  flow's synthesis step outside a make target: 209,000 cells and 62 RAM
  macros (input buffer 58,500, switch 55,400, route 39,900, ingress 23,700,
  output 23,000, port CSR 7,200, congestion 640). The port CSR run used 60 ps of credited sending clock tree in
  its minimum input delays, not the 80 ps now in the SDC. Ingress, route,
  output, input buffer and switch are not laid out, and the input buffer and
  switch must be split to stay under 40,000 cells.
- `make gls_test`, the netlist test with traffic, has not run to the end:
  its Verilator build of the 499,416-cell netlist passed 5.7 GB and was
  stopped. The gate-level netlist comes from Yosys with ABC's default script,
  because the flow's own synthesis ran its timing-driven mapping once per
  uniquified instance. The Clos build has no gate-level run.
- The input buffer (58,500 cells at radix 16) cannot be split into
  submodules under 40,000 cells, because most of it is its own logic, such
  as the 2,048-bit next-slot array in flops. Moving that array into a RAM
  behind a wrapper would allow it.
- `make synth` figures are from synthesis without wire delays or clock
  uncertainty, so layout will take some of the margin.
- The tile is far larger than the architecture's estimate of about 30,000
  cells for a radix-16 tile (209,000, see above). At radix 64
  the switch alone is 121,000 cells, mostly sideband and head registers of
  the row buffers.
- Verilator `-Wall` runs on the radix-64 tile and the radix-4 router rather
  than on the flat radix-64 router, which takes over 8 minutes and 6 GB.
