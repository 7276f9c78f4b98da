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

The test command is `make ci`, which runs three targets:

| Target | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` on the radix-64 tile and the radix-4 router, and slang on the radix-64 router, in both builds. Waivers are in `lint/verilator.vlt`, each with its reason |
| `make test` | Builds the testbench per configuration and runs `dv/tests.list` |
| `make elab` | Yosys reads the design and fails on latches, combinational loops, undriven or multiply driven nets and initial values |

Tools: Verilator 5, slang, Yosys with `read_slang`, Python 3. `.ci/run`
installs what is missing and runs `make ci`.

## Measured results

Results are filled in from the runs named in each row.

## Known issues
