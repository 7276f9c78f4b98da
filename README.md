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
  shadow-bank commit, minimal routing, VC assignment that keeps the dragonfly
  VC order acyclic, and a fixed hashed path for ordered packets.
- Row buffers and subswitch with per-VC credits, column locks with handover
  at the tail, and separable allocation with age priority.
- Column buffers and output port with output VC allocation against
  downstream credits, credit-overflow detection and link arbitration.
- Link sessions: `ready_o` per port, tx credits reloaded at link-up, rx
  credits dropped at link-down, so a link outage never leaks credits.
- APB4 register block with per-port counters, an error log and a level
  interrupt. The C register header is `sw/okr_regs.h`.

## Layout of the repository

| Folder | Contents |
| --- | --- |
| `rtl/` | RTL, one module per file, with `.f` file lists (`rtl/okr_common.f` then `rtl/okr_router.f`) |
| `dv/` | Testbench, transaction-level model, BFMs, test list, mutant table |
| `doc/` | Interface, microarchitecture and design review notes |
| `syn/` | Synthesis and timing configuration and constraints |
| `sw/` | Register header |
| `scripts/` | Test runner, elaboration check, mutant tool |

## Use

The test command is `make ci`. It runs the three targets below, then the
mutants of the units whose share has joined CI (ingress, input buffer, route,
switch and CSR):

| Target | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` on the radix-64 tile and the radix-4 router, and slang on the radix-64 router, in both builds. Waivers are in `lint/verilator.vlt`, each with its reason |
| `make test` | Builds one testbench binary per configuration and runs `dv/tests.list`: the router tests at radix 4 and 16 and the unit testbenches of the input buffer with the ingress checker, the route unit, and the switch with the output port, and the register header check, which reads and writes every register of `sw/okr_regs.h` at the header's address |
| `make elab` | Yosys reads the radix-64 tile, the radix-64 top with the tile as a black box, and the whole radix-4 router, and fails on latches, combinational loops, undriven or multiply driven nets and initial values |

Other targets, outside CI:

| Target | What it does |
| --- | --- |
| `make accept` | The radix-64 runs in `dv/accept.list` |
| `make synth` | Radix-64 synthesis on ASAP7 in the OpenROAD flow (one tile, and the glue with every tile a black box), timed in OpenSTA at 400 MHz at the slow corner. The tile is timed from its netlist, and the router with 64 instances of the tile's timing model, because 64 tile netlists would need about 64 GB in OpenSTA. Needs `FLOW_HOME` |
| `make mutants` | Applies each deliberate test bug of `dv/mutants/mutants.tsv` to a copy of the committed tree and runs its test |

`ONLY=<regex>` selects tests by `config/test/seed`, for example
`make test ONLY='^df2x2/random'`. Tools: Verilator 5, slang, Yosys with
`read_slang`, Python 3, and for `make synth` the OpenROAD flow with ASAP7.
`.ci/run` installs what is missing and runs `make ci`.

## Measured results

Every figure below names the make target that measured it. Targets are the
requirements' figures.

| Figure | Target | Measured | Where |
| --- | --- | --- | --- |
| Zero-load latency, header in to header out, 1 / 5 / 9 flits | at most 24 cycles | 17 / 17 / 20 cycles at radix 4 and 16, both builds | `make test` (`latency`) |
| Accepted throughput, uniform random, 1/5/9 mix, full load | at least 80% of port rate | 93.2% dragonfly, 96.9% Clos at radix 16 (5,000 cycles after 1,000 of warm-up) | `make test` (`throughput`) |
| The same with all traffic on one VC | reported | 88.6% at radix 16, both builds | `make test` (`throughput_1vc`) |
| Stuck output, first discard after the last credit | timeout + 64 = 320 cycles | 297 cycles at radix 16 (seen by APB polling, about 8 cycles of resolution) | `make test` (`stuck_output`) |
| Stuck output, worst change of the other outputs' rate | at most 5% | 0.7% at radix 16 | `make test` (`stuck_output`) |
| Line rate of one VC, back-to-back 1-, 5- and 9-flit packets | one flit every cycle | one flit every cycle | `make test` (`swout` `line_rate_*`) |
| Worst setup slack at 400 MHz, slow corner, after synthesis | 0 ps or more | dragonfly: tile +445 ps, router +504 ps. Clos: tile +430 ps, router +451 ps. No wire delays or clock uncertainty yet | `make synth` |
| Deliberate test bugs caught | every mutant not waived | 28 of 30 drawn are killed, M24 survives, M16 is waived | `make mutants` |
| Tile size at radix 64 | none set | 293,000 cells and 78 RAM macros (switch 121,000, input buffer 69,000, output 39,000, route 31,000, ingress 24,000, CSR 7,000) | `make synth` |

The radix-64 acceptance runs (`make accept`) have not completed yet, so the
throughput at radix 64 over 20,000 cycles is not measured.

## Known issues

Failing tests, kept in `dv/tests.list` with the `xfail` mark so that CI
reports them without failing:

- `swout_df` and `swout_clos` `tx_link_down` and `random_sessions`: the tx
  sends a flit in the first cycle that `link_up_i` is low, because its gate
  uses the registered link state, and the next packet of that VC can then
  be lost without a count.
- `swout_df` and `swout_clos` `credit_starve`, and `swout_clos` `random` seed
  2: 1-flit packets on other VCs take every shared credit as it returns, so
  a 9-flit packet never starts and the watchdog drains a healthy port.
- `swout_df` and `swout_clos` `drain_idle_vc`, and `swout_clos`
  `random_stalls`: a VC that entered drain with nothing outstanding never
  gets a credit back, so its drain never ends without software.

Other known issues:

- Mutant M24 (`okr_col_buf`, the drain arbiter's pointer never advances)
  survives the switch and output tests, which never drain two VCs of one
  column buffer at once under load. The output unit's mutants stay out of CI
  until a test for it exists. M16 is waived in the table with its reason.
- A fix for the three output port cases above exists but has not landed,
  because with it the router test `clos2x2` `random` seed 3 drains 25 good
  packets at port 0. That cause was not found in time.
- `clos2x2` `random` seed 4, which is not in the list, ends without a result
  line, so it counts as a failure. Its cause has not been looked at.

- The radix-64 acceptance runs of `make accept` have not been completed. A
  flat Verilator build of the radix-64 testbench needs more memory than the
  machine had free, and the build with the tile as a hierarchical block was
  still running at the time of writing.
- `make synth` met 400 MHz only on its second run. The first run missed by
  590 ps (dragonfly) and 482 ps (Clos), because the global configuration
  register drove all 64 tiles from one net into logic before the first
  register of each tile. The configuration is now registered at the CSR block
  and again at each tile. The figures are from synthesis without wire delays
  or clock uncertainty, so layout will take some of the margin.
- The tile is far larger than the architecture's estimate of about 30,000
  cells for a radix-16 tile. The switch alone is 121,000 cells at radix 64,
  mostly sideband and head registers of the row buffers. `make pnr` is not
  written yet.
- After a link-down, a port's `ready_o` can wait for the watchdog to drain
  packets of its own input that are queued in a row buffer VC behind packets
  for the down output. The link cannot come back before that drain, so even a
  short outage costs the good packets waiting for that output, which breaks
  use case 2. `clos2x2` `bad_neighbor` seed 1 loses 541 good packets, all
  drained at ports that went down, which fits this cause but has not been
  traced packet by packet. With `WDOG_TIMEOUT` at 0 such a port stays not
  ready until software sets and clears its port reset. No RTL fix is in place,
  because it needs a change of the session rule or of the output's link-down
  behaviour, and no test covers the port reset recovery yet.
- Verilator `-Wall` runs on the radix-64 tile and the radix-4 router rather
  than on the flat radix-64 router, which takes over 8 minutes and 6 GB.
- Not built or run yet: SymbiYosys proofs, coverage, `make pnr`, gate-level
  simulation, use case 2 at one fault in 500 per class at radix 64 (the
  `faults` test injects 8% at radix 4 and 16), use case 4 (adaptive routing
  against adaptivity forced off), the Clos up-port balance at full load
  (DR-10), a top-level overrun and reservation-boundary test and LOG_LOST at
  the top.
