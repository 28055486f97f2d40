# Meander-HDLC

A 1,024-channel HDLC controller for sixteen 8.192 Mbit/s TDM highways of 128
timeslots each, in SystemVerilog, for 80 MHz on IHP SG13G2.

```
 16 highways (own bit clocks)          Wishbone B4 pipelined slave (registers)
   |  frame pulse, rxd, txd                      |
 [highway bank] --afifo-- [rx engine] -- [rx map]|           [regs][cmd][evq] -- irq
   shifters, FP check  \-- [tx engine] -- [tx map]                    |
                            |        \                                |
                     [buffer manager: 16 KB rx + 16 KB tx pools]      |
                            |                                         |
                     [DMA engine + Wishbone B4 pipelined master] ----> host memory
                       descriptor rings, status, events               (rings, buffers,
                                                                       event queue)
```

## Features

- 16 x 128 timeslots (line-card) or 2 x 32 (minimal), Nx64 and Nx56 with a
  per-timeslot bit mask, hitless per-highway map swaps (shadow and active copies).
- HDLC per channel: flags, zero insertion and removal across timeslot and mask
  boundaries, aborts, FCS-16 or FCS-32, minimum flag count, flag or all-ones idle,
  shared flags and shared zeros.
- Receive status: length, FCS error, abort, non-octet frame, length violation,
  overrun; transmit underrun aborts only its frame.
- Per-channel descriptor rings in host memory with ownership, 16-byte pool units,
  bursts of up to 16 beats with four transactions outstanding, a status never
  before its data are acknowledged, a bus error stops only its channel.
- Per-channel start, stop, abort and reset; an event queue in host memory with
  count and time interrupt coalescing and counted overflow.

Documents: `doc/architecture.rst` (units, budgets), `doc/registers.rst`
(register map and host formats; `sw/include/mdh_regs.h`), `doc/verification.rst`
(test plan, model, harness), `doc/design_review.rst`, `doc/known_issues.rst`.

## Commands

```
make lint test elab     # CI: Verilator -Wall and slang per configuration, tests, Yosys checks
make sim                # the 30-channel reference case, both directions, line-card
```

A fresh machine needs Verilator 5.05x, slang, Yosys with read_slang, Verible and
Python 3.11 (standard library only); `.ci/run` calls `make lint test elab`.
Configurations are chosen by file list: `rtl/mdh_linecard.f`, `rtl/mdh_minimal.f`.

## Measured results

| Figure | Value | Command |
|---|---|---|
| receive engine unit test | see below | `make test` (`unit_rx_*`) |

Figures are filled in from the runs recorded in `doc/known_issues.rst` and below
as the tests that measure them pass.
