# Amber-T2T

Amber-T2T is a cut-through tick-to-trade engine for one 10GBASE-R port pair, written as an
ASIC block in Verilog-2005 for ASAP7 at 312.5 MHz. It parses UDP multicast market data from
a 32-bit XGMII receive interface, keeps top-of-book state for 4,096 instruments, checks
every update against that instrument's rule and sends a pre-built order from one of 256
templates on the XGMII transmit interface, normally before the triggering frame has
finished arriving. Every message layout, rule and template is set at run time through APB.

```
 xgmii_rxd/rxc                                                     xgmii_txd/txc
 ---> rx_mac --> hdr_parser --> field_extract --+--> price_scale --+           ^
        |                                        |                  v           |
        |                                        +--> instr_lookup -> instr_state
        |                                                             |         |
        |  frame verdict, in order behind the frame's data       rule_engine    |
        +------------------------------------------------------> commit_ctrl    |
                                                                       v        |
                                                order_builder ---> tx_mac ------+
 APB ---> regs --- table_access --- host port of every table
```

## Features

- Receive MAC: XGMII decode, preamble and SFD check, CRC-32 at four bytes a cycle,
  abort, runt and over-length detection, one pass or fail verdict per frame.
- Header parser: Ethernet with one optional 802.1Q tag, IPv4 with header checksum and
  options, UDP, 64 feed entries matched on group and port, per-feed sequence numbers
  checked only on passing frames.
- Field extractor: messages of 8 to 512 bytes framed by a per-feed length field, 32
  message types per feed matched on their full 16-bit codes, 8 fields per type at any
  offset, 1 to 8 bytes, either byte order, optional sign, straddling words.
- Instrument lookup: two hashed key tables of 1,024 buckets by 4 ways with host seeds.
- Instrument state: speculative update per frame, discarded on a failed verdict, with
  forwarding for back-to-back messages and host access ordered in the state pipeline.
- Rules: per-feed 16-bit price multiplier into a common 64-bit scale, buy and sell
  limits, minimum quantity and an exact spread test, in two banks swapped hitlessly.
- Commit control: send-and-poison and wait-for-check per feed, token-bucket rate limit,
  kill switch (register and pin), an 8-order queue.
- Order builder and transmit MAC: template patching of price, quantity, order ID and
  IPv4 identification, incremental IPv4 and UDP checksums, padding, FCS, poisoning and
  the 1,518-byte cap, host frames at frame boundaries.
- Registers: indirect table access through staging registers, 29 counters, cycle
  timestamps of both start characters, and a C register header in `sw/`.

## Repository

| Path | Contents |
| --- | --- |
| `rtl/` | RTL, one module per file, with `amb_t2t.f` as the file list |
| `rtl/include/` | localparam include files for sizes, encodings and the register map |
| `rtl/common/` | RAM, synchronizer and reset synchronizer wrappers, fakeram models |
| `dv/` | reference model, testbench, bound checkers, unit, top-level and gate-level tests, formal harnesses |
| `doc/` | interface specification, microarchitecture, design review and test plan |
| `syn/` | OpenROAD flow configuration, constraints and the unit boundary budgets |
| `sw/` | C register header |

## Building and testing

The tests need Verilator 5.052, Yosys with slang, slang, SymbiYosys, eqy and Python 3 with
`venv`. The Python packages (cocotb, cocotbext-eth, scapy, pytest) are installed into
`build/venv` by `make setup`. Verilator's runtime objects are compiled through ccache when
it is installed. `JOBS=N` sets the number of parallel tests, proofs and mutant runs (the
machine's core count by default).

The test command is:

```
make lint elab test
```

| Target | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang over the shipped file list, with and without the RAM macros |
| `make elab` | Yosys reads the whole design and fails on latches, loops, undriven or multiply driven nets |
| `make test` | every unit and top-level cocotb test and the model self-tests; with `AMB_COVERAGE=1` it also leaves the coverage data |
| `make coverage` | line and branch coverage of the RTL, from the last coverage test run or a new one |
| `make formal` | SymbiYosys proofs (`dv/formal/README.rst`) |
| `make formal-mutants` | deliberate test bugs in instrument state, each run against its proof |
| `make mutants` | runs the mutant table against the tests named in it |
| `make synth` | ASAP7 synthesis of the full-size design through the OpenROAD flow, then data-path timing of the netlist |
| `make pnr` | layout of every unit at the layout sizes, then the figures of each (see Layout) |
| `make gate`, `make gate-x` | gate-level checks of the whole block synthesized at the layout sizes (see Gate-level checks) |

To run single tests with pytest, put `build/venv/bin` first on `PATH` as the Makefile does,
because Verilator's build scripts call `python3` and must get the virtual environment's.

`.ci/run` installs what it needs and runs `make setup`, the test command, `make formal`,
`make coverage` and `make mutants`. With `JOBS=2` the whole run took 45 minutes on this
machine while layout runs kept its load average above 20. Its stages used 2,660
processor-seconds, about 22 minutes of two idle cores.

## Layout

The whole block at the layout sizes (`FEED_AW` 3, `INSTR_AW` 8, `TMPL_AW` 4) synthesizes to
204,492 cells with 54 fakeram macros. The flow routes about 30,000 cells an hour on this
machine, so one run of the whole block would not finish in a working day. We therefore lay
out each of the twelve units alone, at the layout sizes, from the same `syn/config.mk` and
`syn/constraints.sdc`. Sizes that are not size parameters (fields per descriptor,
descriptors per feed, queue depths, 64-bit datapaths) are as shipped. Cell counts, largest
first:

| Unit | Cells | Largest consumers |
| --- | --- | --- |
| `amb_instr_state` | 57,192 | four waiting rows and four write-buffer rows of 582 bits, each compared and forwarded at the merge |
| `amb_field_extract` | 49,987 | the 4,096-bit type table in flops (about 20,000), nine capture multiplexers (about 11,000), the field context |
| `amb_order_builder` | 21,025 | template patching and the checksum update |
| `amb_price_scale` | 19,675 | three 64 by 16-bit multiplies in 16 by 16-bit partial products, with saturation |
| `amb_hdr_parser` | 18,803 | eight feed entries in flops and the header checks |
| `amb_rule_engine` | 14,854 | rule compares and the exact 66-bit spread test |
| `amb_commit_ctrl` | 11,158 | the order queue and 64-bit order IDs |
| `amb_regs` | 7,963 | counters, timestamps and the read multiplexer |
| `amb_table_access` | 5,990 | 512-bit staging and read-data selection |
| `amb_instr_lookup` | 4,450 | hashes and the 8-way compare |
| `amb_tx_mac` | 2,078 | CRC and lane alignment |
| `amb_rx_mac` | 1,679 | CRC and frame checks |

These are the unit runs' own synthesis counts. The type table is held in flops because it
is exactly 4,096 bits at 8 feeds, the most the flow keeps out of macros.

A unit's port delays come from `syn/unit_budgets.sdc`, which `make -C syn budgets`
generates with `syn/budgets.tcl`. It synthesizes the whole block hierarchically, times it,
and splits the slack of every path that crosses a unit boundary evenly between the unit
that drives the port and the unit that loads it. Ports that are block ports keep the
block's own delays (20% of the period, and 50 ps minimum), and every port has separate
minimum and maximum delays. Because the flops at the far end of a port share the clock
tree with the unit's own, port delays are counted from the clock pin of one of the unit's
flops. Without that, hold repair after clock tree synthesis added buffers worth the whole
insertion delay on every input and ran out of its buffer allowance.

Placement runs without its timing- and routability-driven passes on a core of 35%
utilization, and timing is repaired after placement and after clock tree synthesis.
Table access gets 7% utilization because its 4,211 pins need the die edge. The state and
rule RAM tiles are placed in rows by `syn/macro_rows.tcl` because the macro placer took
over 10 minutes on each without finishing. The top level's own logic (counter increment
wiring, the reset and kill synchronizers) is not part of any unit and is not laid out.

`make pnr` ends with `scripts/pnr_report.py`, which reads each unit's reports and prints
per corner the worst setup and hold slack, WNS and TNS, routed and unrouted nets, router
DRC violations, and cells and macros (times in ps). It fails when a report is missing, so
`make pnr` fails until every unit has been routed.

The layout was run on the RTL before the extractor's reset change and the transmit MAC's
lane-loop change, and `amb_rx_mac` was placed with the timing-driven pass still on. Two
units were routed to the end. Their `make pnr` figures:

```
design      WC setup WS     WNS       TNS  WC hold WS   WNS   TNS  BC setup WS   WNS   TNS  BC hold WS   WNS   TNS  routed  unrouted  DRC  cells  macros
amb_rx_mac       853.44    0.00      0.00       35.55  0.00  0.00      1139.97  0.00  0.00       32.12  0.00  0.00    2044         0    0   2200       0
amb_tx_mac       -22.02  -22.02  -1016.70       46.89  0.00  0.00         1.15  0.00  0.00       30.75  0.00  0.00    3130         0    0   3413       2
```

The other ten reached clock tree synthesis and were stopped in global or detailed routing,
because the run had to end. Their figures after clock tree synthesis and its timing repair,
at the slow corner with placement wire estimates, are:

| Unit | Setup WS (ps) | TNS (ps) | Hold violations | Worst path |
| --- | --- | --- | --- | --- |
| `amb_instr_state` | +512 | 0 | 0 | |
| `amb_field_extract` | -41 | -335 | 0 | `hp_ctx_keyspace` to `fx_key_space`, a pass-through port |
| `amb_price_scale` | +3 | 0 | 0 | |
| `amb_hdr_parser` | +706 | 0 | 0 | |
| `amb_instr_lookup` | +304 | 0 | 0 | |
| `amb_rule_engine` | +642 | 0 | 0 | |
| `amb_commit_ctrl` | +10 | 0 | 0 | |
| `amb_order_builder` | -33 | -61 | 0 | `tx_ob_ready` to `ob_ord_ready`, combinational through the unit |
| `amb_regs` | +438 | 0 | 0 | |
| `amb_table_access` | -243 | -7,372 | 0 | `rg_tbl_addr` to `ta_tbl_rdata`, combinational through the unit |

Every failing path runs from an input port straight to an output port. The budget splits
such a path's slack between the units at its two ends and leaves the unit in the middle
no time for its own wires, so these are misses of the budget rather than of the logic. In
the whole block before placement the same paths have positive slack (the register read
path, for example, +675 ps at full size).

## Gate-level checks

`make gate` and `make gate-x` synthesize the whole block at the layout sizes
(`make -C syn synth-reduced`) and simulate the netlist in Icarus Verilog 13 with the ASAP7
RVT behavioural cell models of the OpenROAD flow platform and the fakeram models of
`rtl/common/fakeram`. `make gate` runs the top-level smoke test against it (register
read-back, the standard setup through the table registers, one frame in and one order out
matched byte for byte against the model with a zlib-checked FCS). `make gate-x` starts from
X everywhere, RAMs included, and checks that `xgmii_txc`, `xgmii_txd`, `pready` and
`pslverr` are known in every cycle of the 1,500 after reset and `prdata` from the first
access on. `dv/gate/README.rst` has the details.

## Measured results

Each figure was measured by the make target named beside it. Targets are the
requirements' figures.

| Item | Target | Measured | Make target |
| --- | --- | --- | --- |
| Latency, deciding field's last byte on `xgmii_rxd` to the order's /S/ on `xgmii_txd` | at most 14 cycles | 13 cycles worst case, 12 best, over 288 layouts (field widths 1 to 8 bytes, either byte order and sign, instrument field 8 to 495 bytes ahead, every start lane and type offset, 1 and 2-byte type and length fields, multipliers 1 to 1,000, every rule clause, deciding message first, middle or last). 51 cases tie at 13, those where the later of the length and type fields ends in the deciding field's last word, for example a side-coded 1-byte price ending at message byte 8 with the type byte at offset 7 and the message in start lane 1. The 192 cases of 1-byte fields also give 13 and 12 | `make test` (`test_latency_sweep`, `test_performance[latency]`) |
| Throughput at line rate | no loss | no loss over 240 back-to-back minimum-size frames with a 5-byte gap, over 1,518 and 1,522-byte frames of back-to-back 8-byte messages, and over 2,825 random frames on four seeds, about 40% of them at the 5-byte gap, with random layouts, failures and racing host writes | `make test` (`test_performance[throughput_*]`, `test_random_line_rate`) |
| Poisoning under send-and-poison | every order triggered by a failed frame | every order of a bad-FCS, aborted, runt or oversized frame was poisoned or dropped, including aborts 1 to 90 cycles after the order's /S/, and every order frame's FCS was inverted exactly when the model said so | `make test` (`failed_frames`, `max_frame_cap`, `max_inbound_poison`, `abort_after_order_start`, `random_line_rate`) |
| Hitless update | never half a rule | every frame used one bank for all of its decisions under swaps racing traffic on the same instrument and at random points of random traffic, and `SWAP_PENDING` is proved never to clear early | `make test` (`bank_swap_race`, `random_line_rate`), `make formal` |
| Clock, full size | 312.5 MHz (3.2 ns) on ASAP7 | 308,711 cells, 330,769 um2; worst data-path setup slack +675 ps at the slow corner before placement, with no wire load. The three worst paths run from `paddr` through the register read multiplexer to `prdata` | `make synth` |
| Clock, laid out | 312.5 MHz, no negative setup or hold slack at WC and BC, every net routed, no DRC violation | not met. `amb_rx_mac` is routed with no violation at either corner. `amb_tx_mac` is routed with no DRC violation and no hold violation but -22 ps WNS at WC on a pass-through port. The other ten units were not routed, and three of them end clock tree synthesis with negative setup slack on port-to-port paths (see Layout) | `make pnr` |
| Gate-level | one top-level test passes on the netlist, every control output known after reset from X | `make gate`: the smoke test passes on the 204,493-cell netlist in 5 minutes. `make gate-x`: `xgmii_txc`, `xgmii_txd`, `pready` and `pslverr` known in every cycle of the 1,500 after reset and `prdata` after every access, from X everywhere. Both ran on the netlist of the RTL before the extractor's loop-index change, which changes no logic | `make gate`, `make gate-x` |
| Line and branch coverage of `rtl/` | 90% | 98.1% of lines (1,848 of 1,883) and 98.2% of branches (2,172 of 2,211), all 37 cover points of the test plan hit | `make coverage` |
| Mutants | 30, each killed or proved equivalent | 27 killed, 3 proved equivalent, none waived; and 11 of 11 deliberate test bugs in instrument state caught by its proofs (`make formal-mutants`) | `make mutants` |
| Formal | ordering, loss, duplication, progress | 20 of 20 proof and cover tasks pass (order queue, table commands, bank swap, and instrument state against a model of the specified state, its queues and the rule FIFO, all unbounded), and the 9 deliberate faults of `dv/formal/run.py` are each caught | `make formal`, `make formal-mutants` |

## Known issues

| Issue | Reason |
| --- | --- |
| Layout not closed after two attempts | The first attempt laid out the whole block and did not leave global placement in an hour. The second laid out the units alone. `amb_rx_mac` is routed clean and `amb_tx_mac` is routed with -22 ps WNS at WC (`ob_ts` to `tx_ts_rx`, a pass-through port), both with no DRC violation. The other ten were stopped before the end of routing, so their routed timing, hold at BC and DRC are not measured. After clock tree synthesis `amb_table_access` has -243 ps WNS, `amb_field_extract` -41 ps and `amb_order_builder` -33 ps, each on a port-to-port path. The budget should give the unit in the middle of such a path its own share, and table access would gain most from a register on its read data. |
| Layout covers the units, not the whole block | The block is over 200,000 cells at the layout sizes, so each unit is laid out alone against budgets taken from the whole block's timing before placement. Wire delay between units and the top level's own logic are outside every layout, and a port that only passes a signal through a unit (the extractor's `fx_key_space` and `fx_key_bank`) gets no share of the cycle for that wire. |
| Full-size clock figure is before placement | The `make synth` slack has no wire load and excludes the unbuffered reset tree. It was measured on the RTL before the extractor's reset and loop-index changes, which add a reset to 40 flops and change no path. The APB read multiplexer (+675 ps) and the lookup index into the state RAM address (+871 ps, through the slot RAM row select) are the paths most at risk once wires are added. Registering the lookup outputs was tried and costs the spare latency cycle (worst case 14 of 14). |
| Key hash is 10 bits | Sizes above 4,096 instruments (`INSTR_AW` over 12) are not supported. Smaller sizes use the low bits of the hash. |
| The reference model is not cycle-accurate | The model predicts wait-for-check queue-full drops from an empty queue, but drops that depend on when orders leave the queue (send-and-poison frames with more than eight fires, fires while a host frame or earlier order holds the transmitter, a wait-for-check frame behind queued orders of earlier frames) and rate-limit drops are declared by the tests through the model's hooks (`queue_full`, `queue_free`, `advance_cycles`), after the test has checked the timing that makes them certain. |
| Mutant rows with repeated text | `scripts/mutants.py` finds a moved line by its text. Five rows (M07, M10, M13, M17, M30) have text that repeats in their file, so their line numbers must be updated when lines above them move, or the run reports `line-gone` and fails. |
| Tests have no wall-clock limit of their own | A hung simulation stops at the testbench's cycle watchdog, but a hang outside simulated time would only end at the CI time limit. Mutant runs stop after 900 s. |
