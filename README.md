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
- Per-channel start, stop, abort and reset, ordered per channel and direction
  (one running, one held, a further one refused), each answered by one
  CMD_DONE with a result code; an event queue in host memory, enabled by
  ``CTRL.EQ_EN``, with count and time interrupt coalescing and counted overflow.
- Robust at power-up and on the bus: highway clocks may start before, during or
  after reset, stop and return (a dead highway's channels see an all-ones line,
  so stops, aborts and swaps complete); the master takes answers in the
  accepting clock, and behind an interconnect that ends the cycle at ERR it
  ends the cycle after ``BUS_TIMEOUT`` silent clocks and re-issues the other
  channels' transactions. Bring-up sequence in ``doc/registers.rst``.

Documents: `doc/architecture.rst` (units, budgets), `doc/registers.rst`
(register map and host formats; `sw/include/mdh_regs.h`), `doc/verification.rst`
(test plan, model, harness), `doc/design_review.rst`, `doc/known_issues.rst`.

## Commands

```
make lint test elab     # CI: Verilator -Wall and slang per configuration, tests, Yosys checks
make sim                # the 30-channel reference case, both directions, line-card
make synth              # Yosys + OpenROAD buffering and STA, minimal (SYN_CFGS=linecard)
```

A fresh machine needs Verilator 5.05x, slang, Yosys with read_slang, Verible and
Python 3.11 (standard library only); `.ci/run` calls `make lint test elab`.
Configurations are chosen by file list: `rtl/mdh_linecard.f`, `rtl/mdh_minimal.f`.

## Measured results

Full load, line-card, 16 highways x 128 timeslots all carrying back-to-back frames,
host memory stalling each offered beat with probability 0.5 and acknowledging
1 to 3 cycles later, 100 map changes during the `fullload` runs (`make
fullload`, 317 s on this machine at `JOBS=4`; figures from `build/linecard/<case>/out/figures.txt`
and the checker's `out/latency.txt`). Master busy is given over the whole run
and over the loaded window, from the latest first frame to the earliest last
frame of any channel in either direction (`busy_pct_window`); latency is the
worst over every received frame, closing flag at the pin to the status write's
acknowledge.

| Case | Frames checked (in window) | Overrun / underrun / lost | Master busy, run / window | Worst closing flag to status | Limit |
|---|---|---|---|---|---|
| `fullload`: 464 channels (2 to 32 slots), 32..1,500 octets, window 5.1..17.5 ms | 729 (157) | 0 / 0 / 0 | 24.7 % / 31.1 % | 6.0 us | < 40 %, <= 250 us |
| `fullload_1024`: 1,024 channels of 2 slots, window 5.2..17.5 ms | 1,185 (102) | 0 / 0 / 0 | 31.9 % / 38.9 % | 37.6 us | < 40 %, <= 250 us |
| `fullload_bunch`: 1,024 channels, 32-octet frames, closes bunched in one 125 us | 9,216 (6,144) | 0 / 0 / 0 | 41.2 % / 52.1 % (not a target) | 165.6 us | <= 250 us |
| `fullload_bunch32`: 1,024 channels, 30 + 2 octets both ways at full line rate, each channel from frame 40 of its highway (highways at random phases), closes bunched, 20 ms | 9,216 (8,193) | 0 / 0 / 0 | 40.2 % / 51.6 % (not a target) | 148.1 us | <= 250 us |
| `ref30`: the 30-channel reference case, both directions (`make sim`), one output file per channel and direction | 120 | 0 / 0 / 0 | 1.1 % (stall ratio 0.50) | 4.6 us | - |

Each of these runs passes its check: every received ring and decoded transmit
line matches the reference model frame for frame, every event matches, the
checker checks overrun, underrun and lost = 0, busy < 40 % for the
requirement's loads and latency <= 250 us, and the harness checks at every
receive status write that all data words of its frame were acknowledged first.
Unchanged channels lose no frame across the map changes. The loaded window of
`fullload` and `fullload_1024` is about 12 of their 20 ms (`doc/known_issues.rst`).

`make lint test elab` on a clean clone (`.ci/run`): 17.0 minutes on this
8-core machine (the requirement aims at ten); 174 tests pass, no known failures
(`dv/tests/known_failures.txt`). `make test` runs every test from random
initial state (Verilator `+verilator+rand+reset+2`, a fixed seed per case and
configuration): model and BFM self-tests; unit tests of the receive and
transmit engines, highway bank (also with TxEnable = 0), maps, DMA and master (answers from
latency 0, ERR in both bus modes) and registers (ordered commands, late DMA
answers, `EQ_EN`); and every
top-level case of `doc/verification.rst` except the full-load runs, in both
configurations, among them power-up with highway clocks starting before, at
and after reset, a clock stopped under traffic, `rst_ni` pulsed in mid-traffic
then a full bring-up, both bring-up orders, every ordered pair of commands,
bus errors on data, descriptor, status and event writes (1,426 ERRs in
`bus_err_many`, line-card), the transmit line-down cases, aborts landing at
each request near a frame's end, starts on running channels, descriptors
re-armed at once behind a bus abort, a host memory that fails any access to
what software has taken back, DMA-status reads during long master stalls
(bounded at 80 clocks), every `THRESH` against small regions and one-unit
regions, a 3 ms stall with every lost event accounted for, a loss of alignment
whose event is dropped, `CTRL.ENABLE` cleared and set under traffic, a highway
clock that stops before its first word, and a transmit channel mapped on every
highway.

Synthesis (`make synth`, minimal; `make synth SYN_CFGS=linecard`: Yosys onto
IHP SG13G2 with the SRAM macros, then OpenROAD `repair_design` buffering and
STA at the slow corner, no placement; `syn/mdh_top.sdc`: one clock per highway,
every core-highway path bounded by `set_max_delay` of one core period), at
80 MHz, wire delay not included:

| Configuration | Cells | Area of standard cells | WNS / TNS | Worst path |
|---|---|---|---|---|
| minimal | 90.1 k | 1.86 mm2 | +2.27 ns / 0 | about +1.3 ns to count on: the transmit engine's T6 varies between syntheses (`doc/known_issues.rst`) |
| line-card | 233 k | 4.27 mm2 (SRAM macros besides) | +0.43 ns / 0 | receive map macro's read data into R3: thin for wires (`doc/known_issues.rst`) |

The core-highway crossings are constrained and met (minimal: 34 paths core to
highway, worst slack 11.50 ns, 91 highway to core, 9.33 ns; line-card: 272 at
11.50 ns, 380 at 7.49 ns). Line-card synthesis takes about 38 minutes here.
Not run yet: coverage, formal, mutants, layout.
