# Amber-T2T

Amber-T2T is a cut-through tick-to-trade engine for one 10GBASE-R port pair, written as an
ASIC block in Verilog-2005 for ASAP7 at 312.5 MHz. It parses UDP multicast market data from
a 32-bit XGMII receive interface, keeps top-of-book state for 4,096 instruments, checks
every update against that instrument's rule and sends a pre-built order from one of 256
templates on the XGMII transmit interface, normally before the triggering frame has
finished arriving. Every message layout, rule and template is set at run time through APB.

This is release 1.0 of Amber-T2T, and its `VERSION` register reads 1.0. The release has
every feature of the requirements and every functional target met. Its layout is not
closed: of its twelve units, laid out alone at the layout sizes, eleven are routed with no
violation at either corner, and `amb_field_extract` misses BC hold by 2.06 ps in its last
routed layout (see Layout and Known issues).

The repository also holds the two companion blocks, the Amber risk gate and the Amber
order-entry engine, each described in its own section below. Each is usable alone, and
neither is part of release 1.0.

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
- Registers: APB with no wait states and a registered response, indirect table access
  through staging registers, 29 counters, cycle timestamps of both start characters, and
  a C register header in `sw/`.
- Unit boundaries: every unit output comes from a flop, a RAM or the unit's own logic
  behind them, except the one path listed in the microarchitecture (kill to the order
  handover), and `make elab` checks that list.

## Repository

| Path | Contents |
| --- | --- |
| `rtl/` | RTL, one module per file, with `amb_t2t.f`, `amb_rg.f` and `amb_oe.f` as the file lists of the three blocks |
| `rtl/include/` | localparam include files for sizes, encodings and the register maps |
| `rtl/common/` | RAM, synchronizer and reset synchronizer wrappers, a FIFO, fakeram models |
| `dv/` | reference models, testbenches, bound checkers, unit, top-level and gate-level tests, formal harnesses, Murphi protocol models, mutant table |
| `doc/` | interface specifications and microarchitectures of the three blocks, test plans of the first two, and the design review |
| `syn/` | OpenROAD flow configuration, constraints of the three blocks and the unit boundary budgets of the first two |
| `sw/` | C register headers |

## Building and testing

The tests need Verilator 5.052, Yosys with slang, slang, SymbiYosys, eqy and Python 3 with
`venv`. The Python packages (cocotb, cocotbext-eth, scapy, pytest, pytest-xdist, pytest-timeout) are installed into
`build/venv` by `make setup`. Verilator's runtime objects are compiled through ccache when
it is installed. `JOBS=N` sets the number of parallel tests, proofs and mutant runs (the
machine's core count by default). Each test has a wall-clock limit of 900 s, and 1,800 s
for the random, latency sweep and worst-delay tests, and a test that runs past it fails.

The test command is:

```
make lint elab test
```

| Target | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang over the three blocks' file lists, with and without the RAM macros |
| `make elab` | Yosys reads each block and fails on latches, loops, undriven or multiply driven nets, and on an input-to-output path of a unit of any block that its microarchitecture does not list |
| `make test` | every unit and top-level cocotb test of the three blocks and the model self-tests; with `AMB_COVERAGE=1` it also leaves the coverage data |
| `make coverage` | line and branch coverage of the RTL, per block and over `rtl/`, from the last coverage test run or a new one, and the cover points of both blocks' test plans |
| `make formal` | SymbiYosys proofs of both blocks and the deliberate test bugs of `dv/formal/run.py` (`dv/formal/README.rst`) |
| `make formal-mutants` | every proof's deliberate test bugs, each run against its proof |
| `make mutants` | runs every row of the three blocks' mutant table against the test named in it, and `make mutants MUTANT_ARGS=equiv` reruns the equivalence proofs |
| `make synth` | ASAP7 synthesis of Amber-T2T, the risk gate and the order-entry engine in turn, each at full size through the OpenROAD flow, then data-path timing of each netlist. It fails on negative setup slack, on a timing report line that is missing or does not parse, and on a unit without its worst path |
| `make -C syn synth-t2t`, `make synth-rg`, `make synth-oe` | the same for one block |
| `make model` | the Murphi models of the order-entry engine's protocol, outside CI (see Amber order-entry engine) |
| `make -C syn budgets` | the unit boundary budgets of Amber-T2T (see Layout) |
| `make pnr` | layout of every unit of the three blocks at their layout sizes, then one report of all of them that fails on any miss (see Layout) |
| `make -C syn pnr-t2t`, `make -C syn pnr-rg`, `make -C syn pnr-oe` | the same for one block |
| `make -C syn place-block` | global placement of the whole Amber-T2T block at the layout sizes and the worst paths between units |
| `make gate`, `make gate-x` | gate-level checks of Amber-T2T synthesized at the layout sizes (see Gate-level checks) |
| `make -C syn budgets-rg`, `make -C syn pnr-rg`, `make -C syn place-block-rg` | the risk gate's unit budgets, unit layouts and whole-gate placement at its layout sizes (see Amber risk gate) |
| `make gate-rg`, `make gate-rg-x` | gate-level checks of the risk gate synthesized at its layout sizes |
| `make -C syn budgets-oe`, `make gate-oe`, `make gate-oe-x` | the order-entry engine's unit budgets and gate-level checks at its layout sizes (see Amber order-entry engine) |

The mutant table `dv/mutants/mutants.tsv` holds the deliberate test bugs of all three blocks.
`make mutants` applies each row that is not proved equivalent to a copy of the RTL, fails
when an outcome differs from the row's result (a killed row that survives, or a waived or
survived row that is now killed), and prints each block's counts. A row leaves the table
only when its line leaves the RTL. Three killed rows left that way (M21, M90 and M97), and
their faults came back as M114 to M116 on the lines that now do those jobs, all killed.
Two rows had their fault moved to the line that took over its job, M11 when the register
unit came to register its order-ID write strobe, and M107 when descriptor positions came to
be stepped by one function in `rtl/include/amb_oe_pos.vh`. M03 and M20 once skipped one receive MAC case
and now run the whole test. No row was redrawn.

To run single tests with pytest, put `build/venv/bin` first on `PATH` as the Makefile does,
because Verilator's build scripts call `python3` and must get the virtual environment's.

`.ci/run` installs what it needs and runs `make setup`, the test command, `make coverage`,
`make mutants` and `make formal`. The last run on a clean clone with an empty `HOME` took
59 minutes with `JOBS=5` on this machine while layouts shared it and held most of its
memory: 35 minutes of lint, elaboration and tests (765 passed, and the one listed known
issue failing as listed), 11 of mutants (all 113 rows as the table says: 106 killed, 7
equivalent, none waived or survived), 5 of formal tasks (68 of 68), then the mutants'
equivalence proofs (7 of 7, 12 minutes). Its stages used about 9,040 processor-seconds,
which would be about 75 minutes on two cores, inside CI's limit of 120 minutes. The run
before it, on the idle machine with 10 fewer tests, used about 5,360.

## Layout

The whole block at the layout sizes (`FEED_AW` 3, `INSTR_AW` 8, `TMPL_AW` 4) synthesizes to
204,677 cells with 54 fakeram macros. The flow routes about 30,000 cells an hour on this
machine, so one run of the whole block would not finish in a working day. We therefore lay
out each of the twelve units alone, at the layout sizes, from the same `syn/config.mk` and
`syn/constraints.sdc`. Sizes that are not size parameters (fields per descriptor,
descriptors per feed, queue depths, 64-bit datapaths) are as shipped. The largest units
are `amb_instr_state` (about 57,000 cells, mostly the four waiting rows and four
write-buffer rows of 582 bits compared and forwarded at the merge) and `amb_field_extract`
(about 50,000, of which the 4,096-bit type table in flops is about 20,000). The type table
is held in flops because it is exactly 4,096 bits at 8 feeds, the most the flow keeps out
of macros.

A unit's port delays come from `syn/unit_budgets.sdc`, which `make -C syn budgets`
generates with `syn/budgets.tcl`. It synthesizes the whole block hierarchically at the
layout sizes, times it before placement, and shares the slack of every path that crosses
a unit boundary among the units on the path in proportion to their own delays. For each
unit port we take the latest arrival at the port and the earliest required time after it,
over all bits and both edges, as one path. The port's boundary time is that arrival scaled
by the period over the path's whole delay. For example, a port reached 100 ps after the
clock with 600 ps of logic after it gets a boundary time of 100 x 3,200 / 700 = 457 ps,
so the driving unit has 457 ps for its 100 ps of logic and the loading unit 2,743 ps for
its 600 ps. A unit in the middle of a path gets the difference of its two ports' boundary
times. Block ports keep the block's own delays (20% of the period). Every input has a 50 ps
minimum delay and every output a -50 ps one, so an output must hold for the 50 ps that
the input it drives assumes, at a unit boundary as at the block ports. Delays are counted from a clock pin of one of the unit's flops, since
the flops at the far end of a port share the clock tree with the unit's own. The committed
budgets were generated from the RTL with the registered unit boundaries, where the worst
slack of the whole block before placement is +1,593 ps.

Placement runs without its timing- and routability-driven passes on a core of 35%
utilization, and timing is repaired after placement and after clock tree synthesis.
Table access gets 7% utilization because its pins need the die edge. RAM tiles are placed
in rows by `syn/macro_rows.tcl`. The top level's own logic (counter increment wiring, the
reset and kill synchronizers) is not part of any unit and is not laid out.

`make pnr` lays out every unit of the three blocks at their layout sizes: Amber-T2T's
twelve, the gate's seven and the three reused units at the gate's sizes, and the engine's
eight and its reused receive MAC at the engine's sizes. It then runs
`scripts/pnr_report.py` once over all of them, which prints per corner the worst setup and
hold slack, WNS and TNS, routed and unrouted nets, router DRC violations, and cells and
macros (times in ps), each row labelled with its block. Units are laid out one at a time,
each on all of the machine's cores (`NUM_CORES`), because detailed routing of the largest
units peaks at 15 to 20 GB. `PNR_JOBS=n` lays out n at once on a machine with more memory.
A unit whose flow fails does not stop the others, and the report always runs. The target
fails if any unit's flow failed, and the report fails on a missing or unparsable report, a
flow that did not finish, negative setup or hold slack at WC or BC, an unrouted net, a
router DRC violation, or a data port without both a minimum and a maximum delay at both
edges (the flow's final step lists such ports through `scripts/pnr_corners.tcl`). Every
layout recorded in this README ran before that port check was added, and `make pnr` makes
the final report of such a layout again, keeping the layout, before it reads it. So
`make pnr` fails until every unit of every block is routed clean. The recorded unit runs
add up to about 20 hours on two cores for the first two blocks, and a whole `make pnr` has
not been timed.

The units routed before were laid out again with the output minimum delays of -50 ps, against the
committed budgets, several at a time on one 8-core machine with 23 GB. `amb_regs`,
`amb_hdr_parser` and `amb_rx_mac` ran on the current RTL, which changed the `ORDER_ID`
read, the header fields that lie past a frame's end, the `TYPE_VALID` flops, the sequence
state and the per-frame `MAX_FRAME`. The others have not changed since the release.
`amb_table_access`, `amb_order_builder` and `amb_rule_engine`, which had not been routed
before, were routed to the end in the same way on the current RTL. The `make pnr` figures of the routed units (times in ps):

```
design      WC setup WS   WNS   TNS  WC hold WS   WNS   TNS  BC setup WS   WNS   TNS  BC hold WS   WNS   TNS  routed  unrouted  DRC  cells  macros
amb_rx_mac       268.88  0.00  0.00       35.78  0.00  0.00       351.59  0.00  0.00        3.99  0.00  0.00    2187         0    0   2348       0
amb_tx_mac       287.45  0.00  0.00       41.52  0.00  0.00       359.28  0.00  0.00        5.76  0.00  0.00    3165         0    0   3518       2
amb_price_scale  367.31  0.00  0.00       28.55  0.00  0.00       444.15  0.00  0.00        3.41  0.00  0.00   20862         0    0  21617       0
amb_instr_lookup  27.72  0.00  0.00       18.31  0.00  0.00       266.44  0.00  0.00       22.47  0.00  0.00    9316         0    0  11321       8
amb_hdr_parser    54.60  0.00  0.00       27.42  0.00  0.00       137.65  0.00  0.00        4.37  0.00  0.00   19700         0    0  20632       0
amb_commit_ctrl  204.81  0.00  0.00       36.14  0.00  0.00       297.62  0.00  0.00        3.37  0.00  0.00   12285         0    0  12846       0
amb_regs          32.20  0.00  0.00       49.68  0.00  0.00       193.88  0.00  0.00        4.40  0.00  0.00   12509         0    0  12486       0
amb_table_access  70.12  0.00  0.00       25.42  0.00  0.00       400.26  0.00  0.00       10.78  0.00  0.00   13819         0    0  11722       0
amb_order_builder 111.01  0.00  0.00       36.01  0.00  0.00       205.64  0.00  0.00        3.26  0.00  0.00   22487         0    0  23628       4
amb_rule_engine  305.15  0.00  0.00       28.25  0.00  0.00       375.08  0.00  0.00        3.43  0.00  0.00   18373         0    0  20140      16
```

A run took from 19 minutes (`amb_rx_mac`) to 86 minutes (`amb_price_scale`), with peaks
of 1.7 to 9.0 GB in detailed routing. The detailed routing of `amb_hdr_parser` and of
`amb_order_builder` was each killed once by the kernel's out-of-memory killer while other
layouts shared the machine, and a second run of that step finished it. The -50 ps output delays bind on outputs that leave
straight from flops, where the worst BC hold slack is now 3 to 6 ps. The flops' own
clock-to-output delay covers them, so hold repair inserted no buffer. The worst WC setup
path of `amb_regs` is now its `rg_oid_load` flop to the port of that name (+32.2 ps against
a port budget of 343 ps), because the flop also selects the `ORDER_ID` read value.

The other two units were routed to the end in a plain `make pnr` run of the current
Amber-T2T RTL, before the hold margin below, on another 8-core machine with 24 GiB, which
laid the units out one at a time on two cores each. Its figures for them, with the -50 ps output minimum delays and the
committed budgets (times in ps):

```
design            WC setup WS   WNS   TNS  WC hold WS   WNS   TNS  BC setup WS   WNS   TNS  BC hold WS   WNS     TNS  routed  unrouted  DRC  cells  macros
amb_field_extract       75.71  0.00  0.00       31.60  0.00  0.00       163.87  0.00  0.00       -2.06  -2.06  -57.16   54669         0    0  56664       6
amb_instr_state        416.56  0.00  0.00       59.42  0.00  0.00       507.78  0.00  0.00        2.95   0.00    0.00   61863         0    0  65335      18
```

`amb_instr_state` is clean. `amb_field_extract` misses BC hold by 2.06 ps, because the
parasitics of detailed routing differ a little from the global-routing estimates that hold
repair works on. `syn/config.mk` now gives this unit's hold repair after clock tree
synthesis and after global routing a margin of 20 ps (`HOLD_SLACK_MARGIN`), which tightens
the repair and relaxes nothing. Laid out again on this machine with that margin, the unit
reaches the end of global routing with the worst hold slack at +30.78 ps WC and +15.04 ps
BC, and WC setup +28.89 ps (read from the global-routing result with its parasitics). Its
detailed routing was stopped in the second pass, with 14,409 violations left and 19.2 GB in
use, because the machine, shared with other layouts, had run out of memory and the router
had stopped making progress. So the routed figures with the margin are not measured yet,
and the miss above stands until they are. `amb_instr_state` has not been laid out to the
end on this machine, where its detailed routing needs about 19 GB.

`make -C syn place-block` places the whole block to measure the wires between units. It
takes the `make -C syn synth-reduced` netlist, runs the floorplan with the RAM macros in
rows and global placement without its timing- and routability-driven passes, buffers
high-fanout nets and long wires in memory, and times setup at the WC corner with placement
parasitics. It lists the 20 worst paths whose start and end points lie in different units
and the worst slack of each pair of units. The target stops after two hours of run time
and says so.

The run on the release RTL finished the floorplan and global placement of the 204,677
cells in 1 hour 53 minutes of its two-hour limit. The report that follows placement (an
in-memory `repair_design` of 213,160 nets, then timing) was still running at the limit, so
the target stopped and failed as it should. `make -C syn place-block-run` then ran the
report alone on the placed design, which the flow found up to date. After the buffering,
at WC with placement parasitics, every path between two units has positive slack and the
worst path of the whole block has +28.9 ps. The tightest unit pairs:

| From | To | Worst slack (ps) | Endpoints |
| --- | --- | --- | --- |
| `u_instr_lookup` | `u_instr_state` | +98.6 | 3,141 |
| `u_hdr_parser` | `u_field_extract` | +239.0 | 4,873 |
| `u_instr_lookup` | `u_rule_engine` | +429.5 | 164 |
| `u_field_extract` | `u_price_scale` | +735.1 | 559 |
| `u_field_extract` | `u_instr_lookup` | +912.4 | 147 |

The worst is the lookup's key register into the state RAM's row address, the path the
full-size synthesis also names as the most at risk. This placement has no clock tree and no
routing, so these figures do not replace a routed whole block.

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

Each figure was measured by the make target named beside it, on the release RTL unless
the row says otherwise. Targets are the requirements' figures.

| Item | Target | Measured | Make target |
| --- | --- | --- | --- |
| Latency, deciding field's last byte on `xgmii_rxd` to the order's /S/ on `xgmii_txd` | at most 14 cycles | 13 cycles worst case, 12 best, over 288 layouts (field widths 1 to 8 bytes, either byte order and sign, instrument field 8 to 495 bytes ahead, every start lane and type offset, 1 and 2-byte type and length fields, multipliers 1 to 1,000, every rule clause, deciding message first, middle or last). 51 cases tie at 13, those where the later of the length and type fields ends in the deciding field's last word, for example a side-coded 1-byte price ending at message byte 8 with the type byte at offset 7 and the message in start lane 1. The 192 cases of 1-byte fields also give 13 and 12 | `make test` (`test_latency_sweep`, `test_performance[latency]`) |
| Throughput at line rate | no loss | no loss over 240 back-to-back minimum-size frames with a 5-byte gap, over 1,518 and 1,522-byte frames of back-to-back 8-byte messages, and over 2,825 random frames on four seeds, about 40% of them at the 5-byte gap, with random layouts, failures and racing host writes | `make test` (`test_performance[throughput_*]`, `test_random_line_rate`) |
| Poisoning under send-and-poison | every order triggered by a failed frame | every order of a bad-FCS, aborted, runt or oversized frame was poisoned or dropped, including aborts 1 to 90 cycles after the order's /S/, and every order frame's FCS was inverted exactly when the model said so | `make test` (`failed_frames`, `max_frame_cap`, `max_inbound_poison`, `abort_after_order_start`, `random_line_rate`) |
| Hitless update | never half a rule | every frame used one bank for all of its decisions under swaps racing traffic on the same instrument and at random points of random traffic, and `SWAP_PENDING` is proved never to clear early | `make test` (`bank_swap_race`, `random_line_rate`), `make formal` |
| Clock, full size | 312.5 MHz (3.2 ns) on ASAP7 | on the current RTL, 308,300 cells and 330,805 um2, worst data-path setup slack +866.9 ps at the slow corner before placement, with no wire load. The worst path runs from a row register of the lookup's slot RAM to the state unit's read index, where one gate takes 970 ps to drive its load (the netlist has 275 slew violations before placement). On the release RTL the worst slack was +1,247 ps, on the 64-bit cycle counter's increment | `make synth` |
| Clock, laid out | 312.5 MHz, no negative setup or hold slack at WC and BC, every net routed, no DRC violation | not met. `amb_rx_mac`, `amb_tx_mac`, `amb_price_scale`, `amb_instr_lookup`, `amb_hdr_parser`, `amb_commit_ctrl`, `amb_regs`, `amb_table_access`, `amb_order_builder` and `amb_rule_engine` are routed with every net routed, no DRC violation and no negative setup or hold slack at WC and BC, with the -50 ps output minimum delays and the current RTL of the changed units. `amb_instr_state` is routed clean as well in a `make pnr` run on another machine. `amb_field_extract` misses BC hold by 2.06 ps there (TNS -57.16 ps); with the hold margin now set for it, it reaches the end of global routing with +15.04 ps BC hold, and its routed figures are not measured (see Layout). Whole-block global placement on the release RTL: every path between units positive, +98.6 ps worst | `make pnr` |
| Gate-level | one top-level test passes on the netlist, every control output known after reset from X | `make gate`: the smoke test passes on the 204,677-cell netlist in 5 minutes. `make gate-x`: `xgmii_txc`, `xgmii_txd`, `pready` and `pslverr` known in every cycle of the 1,500 after reset and `prdata` after every access, from X everywhere | `make gate`, `make gate-x` |
| Line and branch coverage of `rtl/amb_t2t.f` | 90% | 98.2% of lines (1,915 of 1,950) and 98.3% of branches (2,265 of 2,304), all 37 cover points of the test plan hit | `make coverage` |
| Mutants | 30, each killed or proved equivalent | 32 rows, 29 killed and 3 proved equivalent, none waived. M07 and M10 are proved by a whole-module SymbiYosys miter of the header parser at `FEED_AW` 1 (2 feeds, where the shipped parser has 64), and M18 by eqy with k-induction to depth 5. M93 and M94 joined in a later draw, and M114 carries the fault of M21, whose line left the parser, on the line that now computes the next expected sequence number; and 11 of 11 deliberate test bugs in instrument state caught by its proofs (`make formal-mutants`) | `make mutants` |
| Formal | ordering, loss, duplication, progress | 20 of 20 proof and cover tasks pass (order queue, table commands, bank swap, and instrument state against a model of the specified state, its queues and the rule FIFO, all unbounded), and the 9 deliberate faults of `dv/formal/run.py` are each caught | `make formal`, `make formal-mutants` |

## Known issues

| Issue | Reason |
| --- | --- |
| Layout not closed | Eleven units are routed clean at both corners with the -50 ps output minimum delays, `amb_instr_state` in a `make pnr` run on another 8-core machine with 24 GiB. `amb_field_extract` misses BC hold by 2.06 ps (TNS -57.16 ps) in that run, its best routed figure. Its hold repair now has a 20 ps margin, which gives +15.04 ps BC hold after global routing, but its detailed routing with the margin did not finish on this machine (stopped at 19.2 GB with the machine out of memory), so no routed figure shows yet that the margin mends the miss. Detailed routing of `amb_field_extract` and `amb_instr_state` needs about 19 GB, so neither can share this 23 GB machine with another large job. |
| Layout covers the units, not the whole block | The block is over 200,000 cells at the layout sizes, so each unit is laid out alone against budgets taken from the whole block's timing before placement. The top level's own logic is outside every unit layout, and the wires between units are measured only by the whole-block global placement, without clock tree or routing. |
| Full-size clock figure is before placement | The `make synth` slack has no wire load and excludes the unbuffered reset tree. The lookup index into the state RAM address (through the slot RAM row select) is the path most at risk once wires are added: it is the worst path between units in the whole-block placement (+98.6 ps at the layout sizes), and `amb_instr_lookup` alone ends detailed routing at +27.7 ps. Registering the lookup outputs was tried and costs the spare latency cycle (worst case 14 of 14). |
| `amb_rx_mac`'s event outputs have no budget | `syn/unit_budgets.sdc` has no rows for the nine `rxm_ev_*` outputs, which reach the counters through the top level's increment wiring, so the unit's layout gave them the block ports' 640 ps. `amb_regs` takes them at 585 ps. They come straight from flops, so the receive MAC's part of those paths is a clock-to-output delay, but its layout did not check it against 585 ps. The gate's budget script follows such ports through the top's instances and gives them budgets of about 2,700 ps. |
| Model rules for cut frames not rechecked | The interface specification now says how trailing bytes of a cut frame and a withdrawn feed match count. The model was not compared against that text line by line, and no failing test points to a difference. The model also expects every `FEED` field to read 0 after reset, where the specification defines only `VALID` and `TYPE_VALID`, so the reset test compares only those two. |
| The parser's cut flag has no budget | `syn/unit_budgets.sdc` has no rows for `hp_cut`, which the field extractor now takes from the header parser, so both units give it the block ports' 640 ps until the budgets are regenerated. It leaves a flop in the parser and reaches a flop in the extractor through one gate and a 3-bit add. |
| Key hash is 10 bits | Sizes above 4,096 instruments (`INSTR_AW` over 12) are not supported. Smaller sizes use the low bits of the hash. |
| The reference model is not cycle-accurate | The model predicts wait-for-check queue-full drops from an empty queue, but drops that depend on when orders leave the queue (send-and-poison frames with more than eight fires, fires while a host frame or earlier order holds the transmitter, a wait-for-check frame behind queued orders of earlier frames) and rate-limit drops are declared by the tests through the model's hooks (`queue_full`, `queue_free`, `advance_cycles`), after the test has checked the timing that makes them certain. |
| Mutant rows with repeated text | `scripts/mutants.py` finds a moved line by its text. Rows whose text repeats in their file (M07, M10, M13, M17, M30, M34, M59, M80, M81, M83, M86 and M91) need their line numbers updated when lines above them move, or the run reports `line-gone` and fails. |

## Amber risk gate

The Amber risk gate is an inline pre-trade risk check on the order path of one 10GBASE-R
port, at 312.5 MHz on ASAP7. Every frame from an order source (an Amber-T2T engine, an
order-entry TCP engine or a host NIC) enters on a 32-bit XGMII receive interface and leaves
on a 32-bit XGMII transmit interface exactly `DELAY` cycles later (14 by default). While
the frame passes, the gate parses the order messages it carries and checks each against
per-instrument limits and the open exposure that earlier orders built up. A frame that
carries a rejected order leaves with a corrupted FCS, so the next MAC drops it. The gate
has its own top (`amb_rg`), file list (`rtl/amb_rg.f`), specification
(`doc/rg_interface.rst`), microarchitecture (`doc/rg_architecture.rst`), register header
(`sw/amb_rg_regs.h`), model (`dv/model/amb_rg_model.py`) and tests, and needs nothing from
Amber-T2T at run time. It reuses the receive MAC, instrument lookup, price scaler and the
common wrappers of Amber-T2T unchanged.

```
 xgmii_rxd/rxc --+--> rx_mac --> rg_parser --> rg_extract --+--> price_scale --------+
                 |                                          +--> instr_lookup --> rg_state --> rg_check
                 |                  frame facts                                                 |
                 |                 +-------------------------> rg_verdict <---- message results -+
                 |                 |                             |   commit or discard, tokens,
                 v                 |                             |   reject log, rej_* port
            rg_delay <---- frame action ---------------------------+
                 |
                 +--> xgmii_txd/txc
 APB ---> rg_regs (registers, counters, reject log, table access) --- host port of every table
```

### Features

- Delay line: a constant delay of 2 to 16 cycles for every word, frame and gap; its own
  frame tracking on the raw words and its own CRC of each frame as sent; a rejected
  frame's FCS replaced by that CRC inverted; frames that the receive MAC does not take or
  drops, and late verdicts, poisoned whatever `DEFAULT_ACTION` says; aborted frames passed
  as they arrived; idle during reset.
- Parser: Ethernet with one optional 802.1Q tag, IPv4 with header checksum, options and
  fragments, UDP and TCP; 32 sessions on destination address, destination port, source
  port and protocol, with the source-port wildcard for UDP only; `DEFAULT_ACTION`
  resetting to reject, ARP always passing, and forced rejects of a second tag, fragments,
  options past the frame, a bad header checksum and L4 lengths that disagree with IPv4.
- Message extraction: framing by the session's length field from its first-message
  offset, 16 type codes per session, classes NEW, REPLACE, CANCEL, PASS and BLOCK, an
  unknown-type policy, instrument, side, price and quantity fields at any offset 0 to 511
  of 1 to 8 bytes in either byte order, a signed price option, side by field or fixed by
  the descriptor, and the cap of 8 NEW and REPLACE messages per frame.
- State: limit and exposure RAMs of 4,096 rows, a pending-charge table with the hand-off
  of design review row RG-1, commit and discard in frame order, and the host exposure
  commands read, write, release and fill with the underflow floor, all in one ordered
  pipeline.
- Checks: kill, instrument found and enabled, side, quantity, price collar and notional
  (64 by 32 bits in 16 by 16-bit partial products), open quantity and position in
  saturating 48-bit arithmetic, and per-session token buckets with pending tokens counted
  as spent, each with its first failing reason. CANCEL and PASS always pass.
- Verdicts: frame order, the per-session TCP sequence register with SYN, RST, FIN and a
  host command, retransmissions checked but not charged, the 32-entry reject log with its
  overflow counter and interrupt, and the reject port `rej_*` in the verdict cycle.
- Registers: APB with no write wait state and one read wait state, 51 counters, the /S/
  timestamp, and indirect table access for sessions, descriptors, key tables, limits,
  exposure and TCP sequence commands, each entry written in one RAM write or flop load,
  and a table command busy for at most 544 cycles once initialization is done (509 measured
  against back-to-back 2,048-byte frames by `test_rg_busy`). `VERSION`
  reads 0.9, because the gate's release is not declared yet.
- Unit boundaries: every gate unit output comes from a flop, a RAM or the unit's own logic
  behind them, except three paths listed in the gate microarchitecture (the late pulse of
  the delay line, and `pready` and `pslverr` of APB writes). `make elab` checks that list.
- Counters: the specification gives the cycle of every counter and the exact rule for
  messages cut by a frame's end, and the tests compare all 51 counters with the model
  exactly.

### Measured results

Targets are the figures of the gate's plan, Amber risk gate architecture, Targets and
invariants.

| Item | Target | Measured | Make target |
| --- | --- | --- | --- |
| Delay | every word leaves exactly D cycles after it arrives, D at most 16, for every layout | `DELAY` 14. Every output word of every top-level test equals the input word 14 cycles earlier except the FCS of a poisoned frame. Over the 768 worst-case frames (the last field or message header ending in the last payload byte of a minimum frame, with the instrument last and with the price last, every start lane, field widths and both byte orders) no verdict is late, the verdict comes at most 13 cycles after the last field byte, and the worst margin between `rej_valid` and the first FCS byte on `xgmii_txd` is 1 cycle | `make test` (`test_rg_delay_worst`, every gate top-level test) |
| Throughput | no loss and no added gap at line rate with minimum frames at the minimum gap; 8 messages of 8 bytes in one frame all checked | no loss or added gap over 2,080 random frames on four seeds, about 80% at the minimum gap, frames of eight 8-byte orders all checked, and frames of 40 CANCELs passing at line rate | `make test` (`test_rg_random`, `eight_short_orders_per_frame`, `rg3_cancels_while_killed`) |
| Poisoning | good FCS if and only if the inbound FCS was good and the model passes every check | every frame's FCS checked with zlib against the model's decision in every gate top-level test, including every reason code, bad preambles and SFDs, frames during the sweep and late verdicts | `make test` |
| Exposure | matches the model after every frame and host command; no charge lost or counted twice | every touched exposure record read back and compared after every burst and at the end of the random test and of every directed test; the RG-1 test sweeps gaps of 2 to 40 words at limits where the second order passes only if the first counts once | `make test` (`test_rg_random`, `rg1_back_to_back_charges_every_gap`) |
| Hitless update | a check never sees half a limit record; a frame uses one session entry throughout | limit, session and descriptor writes racing traffic on the same instrument and session, with either entry accepted only inside the specified window | `make test` (`test_rg_top`) |
| Clock, full size | 312.5 MHz (3.2 ns) on ASAP7 | 230,293 cells, 186,037 um2 and 136 fakeram macros, with the descriptor table in RAM; worst data-path setup slack +917.4 ps at the slow corner before placement, with no wire load, and no path with negative slack, so none needed pipelining. The worst path is still the state unit's pending sum. Worst per unit: state +917.4, extract +939.4, check +996.9, verdict +1,034.0, regs +1,083.6, parser +1,760.2, delay +2,028.6 ps. With the descriptors in flops the gate was 450,009 cells (+861.7 ps) | `make synth-rg` |
| Line and branch coverage of `rtl/amb_rg.f` | 90% (the requirements' figure) | 98.3% of lines (1,982 of 2,017) and 98.3% of branches (2,321 of 2,360), with every gate unit and the FIFO at 100%. The 35 uncovered lines are the same in both blocks: 27 in the RAM wrapper's macro tiling and 8 in the instrument lookup. All 40 cover points of the gate's test plan (`doc/rg_test_plan.rst`) are hit, none waived | `make coverage` |
| Formal | ordering, exclusive ownership, nothing lost or duplicated, progress (the requirements' list) | 19 proof and cover tasks pass, every proof unbounded: the state unit at 4 instruments and 4 pending entries (every check counts each earlier charge exactly once, the RG-1 hand-off included; commits, discards and host commands in entry order; room under frame pacing; drained within 41 cycles), the verdict unit at its shipped sizes (frames decided in order, one action and one commit or discard each, one `rej_valid` per rejected frame, E changed only by the TCP sequence rules), the delay line at `DELAY` 2, 3 and 14 with the full CRC-32, and the registers (table commands within 544 cycles given the port bound, no reject log entry lost, duplicated or reordered, every overflow counted). 20 deliberate test bugs are each caught | `make formal`, `make formal-mutants` |
| Gate-level | one top-level test passes on the netlist, every control output known after reset from X | `make gate-rg`: frames through and one rejected with the inverted CRC, 1,303 transmit words and 5 FCS values matched against the model on the 206,484-instance netlist at the layout sizes, synthesized from the gate RTL before the verdict FIFO and the `VERSION` change (see Known issues). `make gate-rg-x`: `xgmii_txd`, `xgmii_txc`, `rej_valid`, `irq`, `pready` and `pslverr` known in all 1,500 cycles after reset and `prdata` after every access, from X everywhere, RAMs included | `make gate-rg`, `make gate-rg-x` |
| Mutants | 30, each killed or proved equivalent (the requirements' figure) | 32 rows over the seven gate units (30 drawn across them and 2 more over the delay line, which the first draw missed): 30 killed and 2 proved equivalent, none waived. M53 is proved by eqy with both RAMs as black boxes and sat induction to depth 5. M59, an initial value of a flag that is always loaded before it is read, is proved by a whole-module SymbiYosys miter with a lemma on the flag, proved in the same induction (it was waived until then) | `make mutants` |

### Layout

The gate is laid out unit by unit like Amber-T2T, from the same `syn/config.mk`, at its
layout sizes of 256 instruments and 8 sessions. The sizes are localparams of
`amb_rg_defs.vh`, so the flow reads a copy of that file with these four lines changed,
which `make -C syn rg-sizes` writes. Sessions are cut as well as instruments because the
session table, the TCP sequence state and the token buckets are flops for every session.
`make -C syn budgets-rg` synthesizes the gate hierarchically at these sizes (186,073
cells, 34 fakeram macros, +825.2 ps before placement) and writes the port budgets
`syn/rg_unit_budgets.sdc` with the same `syn/budgets.tcl`. The committed budgets come
from the RTL with the descriptor table in RAM, and every gate layout below used them.

The reused units need a gate layout only where a gate budget is tighter than their
Amber-T2T budget. `make -C syn rg-reuse` compares the two files port by port into
`syn/rg_reuse_budgets.txt`. All three are tighter at some port (`amb_rx_mac` at 12 ports,
`amb_instr_lookup` at 3, `amb_price_scale` at 1), so `make -C syn pnr-rg` lays out the
seven gate units and these three (`rg-amb_rx_mac` and so on) at the gate's sizes.

So far `amb_rg_delay`, `amb_rg_verdict`, `amb_rg_parser`, `amb_rg_check`, `amb_rg_regs` and the gate's
`amb_rx_mac`, `amb_instr_lookup` and `amb_price_scale` have been laid out to the end, on the current RTL and budgets and with the output minimum delays of -50 ps, each
with every net routed, no DRC violation and no negative slack at either corner (times in
ps). They took 32, 66, 50, 40, 66, 19, 45 and 91 minutes, with peaks of 3.4, 5.6, 7.2, 8.4, 16.1, 1.7, 7.5 and 6.7 GB in detailed
routing. `amb_rg_regs` also ends with 1,131 max slew violations (the worst 376 ps against
the 320 ps limit in `6_finish.rpt`), which the sign-off
figures do not include:

```
design          WC setup WS   WNS   TNS  WC hold WS   WNS   TNS  BC setup WS   WNS   TNS  BC hold WS   WNS   TNS  routed  unrouted  DRC  cells  macros
amb_rg_delay         368.60  0.00  0.00       37.47  0.00  0.00       439.34  0.00  0.00        0.07  0.00  0.00    3632         0    0   3958       0
amb_rg_verdict       210.16  0.00  0.00       37.29  0.00  0.00       279.55  0.00  0.00        1.18  0.00  0.00   16485         0    0  17370       0
amb_rg_parser         29.54  0.00  0.00       42.44  0.00  0.00       128.44  0.00  0.00        1.09  0.00  0.00   20923         0    0  21850       0
amb_rg_check         181.83  0.00  0.00       25.57  0.00  0.00       252.73  0.00  0.00        8.64  0.00  0.00   26771         0    0  27369       0
amb_rg_regs          131.60  0.00  0.00       39.40  0.00  0.00       335.22  0.00  0.00       12.24  0.00  0.00   46100         0    0  46688       0
amb_rx_mac           253.27  0.00  0.00       35.78  0.00  0.00       323.51  0.00  0.00        3.99  0.00  0.00    2187         0    0   2348       0
amb_instr_lookup     525.17  0.00  0.00       41.63  0.00  0.00       630.67  0.00  0.00        9.65  0.00  0.00    9213         0    0  11977       8
amb_price_scale       48.25  0.00  0.00       28.55  0.00  0.00       116.99  0.00  0.00        3.41  0.00  0.00   20862         0    0  21617       0
```

Both `amb_rg_state` and `amb_rg_extract` have their RAM tiles in rows along the bottom of
the die, and the pin placer used to put most of their ports on that edge, under the tiles.
In the state unit's first layout the output `rs_position[47]` left from the bottom edge,
its flop sat above the tiles with a long wire to the port, and the clock tree ran a branch
down under the tiles to reach it, so the bit arrived 38 ps after its 211 ps output budget
(-37.68 ps WC setup, four endpoints). In the extract unit's (a core utilization of 20% and
routability-driven placement, after a first attempt at 35% ran out of routing tracks
around the tiles) the payload input `rp_pl_data[13]` entered under the tiles and its paths
to the field capture flops crossed them (-61.78 ps WC setup, 40 endpoints). `syn/config.mk`
now keeps the pins of both units off the bottom edge and off the side edges beside the
tile rows (`PLACE_PINS_ARGS`), which moves nothing of the budgets, and the extract unit's
placement is timing-driven as well. Laid out again with these settings, both are routed
clean. `amb_rg_state` took 2 hours 18 minutes and `amb_rg_extract` 3 hours 34 minutes on
this machine while other layouts and a CI run shared it, with peaks of 18.2 and 17.1 GB in
detailed routing. They have 15 and 6 max slew violations, which the sign-off figures do
not include:

```
design          WC setup WS   WNS   TNS  WC hold WS   WNS   TNS  BC setup WS   WNS   TNS  BC hold WS   WNS   TNS  routed  unrouted  DRC  cells  macros
amb_rg_state          35.99  0.00  0.00       24.06  0.00  0.00       122.32  0.00  0.00        5.70  0.00  0.00   36750         0    0  39282      20
amb_rg_extract        38.43  0.00  0.00       30.77  0.00  0.00       144.50  0.00  0.00        6.24  0.00  0.00   30162         0    0  34129       6
```

So all ten gate layouts are routed clean on the current RTL and budgets.

Cells per unit after the hierarchical synthesis: `amb_rg_regs` 38,831, `amb_rg_state`
32,304, `amb_rg_check` 23,997, `amb_price_scale` 19,653, `amb_rg_parser`
17,281, `amb_rg_verdict` 15,050, `amb_rg_extract` 14,204 with 6 macros (about 69,300
with the descriptors in flops), `amb_instr_lookup` 4,464, `amb_rg_delay`
2,810 and `amb_rx_mac` 1,659.
`make -C syn place-block-rg` places the whole gate and reports the paths between units,
with the same two-hour stop as `place-block`. It has not been run.

### Known issues

| Issue | Reason |
| --- | --- |
| Gate not released | The closure checks pass and all ten of the gate's unit layouts are routed clean, but the whole-gate placement (`make -C syn place-block-rg`) has not been run and the gate-level checks were last run on an earlier netlist (see below). `VERSION` reads 0.9 until the release. |
| Table command bound rests on a port assumption | The register proof shows the 544-cycle bound given that every datapath port acknowledges within 543 cycles. The datapath units' own port bounds are not proved. Every gate top-level test checks the bound, and `busy_against_longest_frames` measures at most 509 cycles (a descriptor write) against back-to-back 2,048-byte frames, in steps of the 3-cycle status poll. |
| The state unit's no-overflow proof uses one charge per frame | Room in the pending table for eight charges per frame rests on the architecture's sizing arithmetic and on simulation, where no legal traffic has held more than 9 of the 24 entries. The table's limit is checked by an assertion, not a cover point. |
| Proofs leave some values to simulation | The state proof cuts the row arithmetic and checks two bits of rows and quantities, and the verdict proof leaves out reason codes other than `SYN_PAYLOAD` and `SEQUENCE` and the reject port's message fields. These are checked against the model by simulation. |
| Gate-level checks not rerun on the final RTL | `make gate-rg` and `make gate-rg-x` passed on a netlist of the gate RTL before the verdict unit's queues moved to the common FIFO (an equivalent change) and before `VERSION` became 0.9. On that netlist the smoke test now stops at its `VERSION` read, as it must. Both need a rerun on a new netlist, which was left out because the machine's memory was taken by layouts. |
| `RELEASE_UNDERFLOW` has no exact counting cycle | The specification gives it a window, so no test clears the counters while a `RELEASE` or `FILL` command is busy. |
| Gate budgets vary between syntheses | A second `make -C syn budgets-rg` on the final RTL moved most port budgets by under 300 ps, but split the `rr_kill_active` path between `amb_rg_regs` and `amb_rg_check` the other way round (484 and 2,716 ps became 2,301 and 899 ps), because each unit's own delay on a short path differs from run to run. The committed budgets are the first generation, which the gate layouts so far used. |
| Frames up to 2,048 bytes | Payload offsets on the check path are 11 bits, so `MAX_FRAME` stops at 2,048 and jumbo frames are rejected. |

## Amber order-entry engine

The Amber order-entry engine is the second companion block: a TCP engine that keeps up to
16 connections from the chip to an exchange's order gateways over one 10GBASE-R port
pair, at 312.5 MHz on ASAP7. Order sources hand it messages on the message port, and it
sends each message as one TCP segment, cut-through, so the segment's /S/ leaves four
cycles after the message's first beat. A source may start a message before it has decided
that the message must go and resolve it later: a committed message stays in the byte
stream, a cancelled one leaves with a poisoned FCS and gives its sequence numbers back.
The engine retransmits, follows the peer's window, acknowledges, delivers received data in
order to an on-chip consumer, and takes gate rejects from an Amber risk gate on its
transmit path. It has its own top (`amb_oe`), file list (`rtl/amb_oe.f`), specification
(`doc/oe_interface.rst`), microarchitecture (`doc/oe_architecture.rst`), register header
(`sw/amb_oe_regs.h`), model (`dv/model/amb_oe_model.py`), TCP peer (`dv/tb/oe_peer.py`) and
tests, and needs nothing from the other two blocks at run time. It reuses the receive MAC
and the common wrappers unchanged. Its `VERSION` reads 0.1: the engine is not released.

```
 msg_*, res_* --> oe_accept --rows--> TX buffer           rep_* <-- oe_accept
 gate_rej_* ---------^  |  ^ descriptors, groups, gate frame queue, report walker
                        v  |
 APB --> oe_regs --> oe_conn --state--> oe_sched --frame--> oe_tx --> xgmii_txd/txc
                        ^                                    |
                        +--------- segment events, frame ends+
 xgmii_rxd/rxc --> rx_mac --> oe_parser --> oe_receive --> RX buffer --> oe_deliver --> cons_*
                                  +--> frames of no connection --> oe_regs (raw receive FIFO)
```

### Features

- Message port: admission or drop at the first beat with five drop reasons, per-connection
  regions of a shared 64 KiB transmit buffer and 1,024 descriptors, the payload sum, the
  payload deadline and cut-through sending from the first beat.
- Speculative groups: 16 group numbers, one open group per connection, resolves that
  cover every message admitted so far and are not remembered, cancels that give the
  sequence numbers back, frames held with padding until their group resolves and
  poisoned on a cancel or at the maximum frame length.
- Gate rejects: a queue of data frames matched to rejects, rewinds of the rejected
  message and those behind it, and a data frame held behind a queued frame of its
  connection at or after its sequence number.
- Reports: one final report per admitted message, from a walker that frees a descriptor
  only when its report is taken, on the `rep_*` port or into the host report queue.
- Connections: the nine TCP states, active open with the MSS option, go-back
  retransmission with a doubling timeout and a retry limit, fast retransmit, persist
  probes, TIME_WAIT, RFC 793 acknowledgement and window rules, OPEN, CLOSE and ABORT.
- Scheduling of first transmissions, retransmissions, segments without data and raw
  frames, with a wait bound.
- Receive: Ethernet with one 802.1Q tag, IPv4 and TCP checks, connection match, in-order
  acceptance with front trimming into a 64 KiB buffer, commit at the frame's verdict,
  and a consumer port with one burst per segment and an end-of-stream beat.
- Registers: APB, connection entries written whole while CLOSED, live state, host
  messages, raw frames both ways, 35 counters and an interrupt.

### Measured results

Targets are the figures of the engine's plan (Amber order-entry engine architecture,
Targets and invariants). Each figure was measured by the make target named beside it.

| Item | Target | Measured | Make target |
| --- | --- | --- | --- |
| Latency, first beat to /S/ | at most 4 cycles when the transmitter is idle, the connection has no backlog and the window admits the message | 4 cycles in all 216 cases of the sweep: lengths 1 to 1,460 bytes, connections 0, 5, 10 and 15, VLAN on and off, first beats 0 to 7 cycles after the previous frame's /T/ | `make test` (`test_oe_perf[latency_sweep]`) |
| Throughput, send | back-to-back 8-byte messages on any mix of connections leave at line rate with the minimum gap while minimum-size frames arrive at line rate and every acknowledgement is processed | 240 messages on 6 connections at 100% of line rate with every gap 14 bytes, while 260 acknowledgement frames filled 99% of the receive port; every message ended `ACKED` | `make test` (`test_oe_perf[throughput_send]`) |
| Throughput, receive | received data reaches a consumer that is always ready at line rate | 35,544 bytes in 108 segments of 6 and 1,460 bytes on one and three connections, with the receive port 97% busy, all delivered in order; the smallest window advertised was 2,504 bytes | `make test` (`test_oe_perf[throughput_receive]`) |
| Message behind removed descriptors | found in a bounded time however many removed descriptors lie before it, and a connection still looking for its frame never holds the wire while other frames are due (Scheduling) | with 60 and with 400 cancelled descriptors before the message at SND.PTR: the message's /S/ 35 cycles after the previous frame's /S/ (its /T/ at 31, then the shortest gap), another connection's message 4 cycles from first beat to /S/, and an acknowledgement owed on that connection 34 cycles after its peer's segment began; the same figures for both | `make test` (`test_oe_removed_run`) |
| Throughput, one connection with the whole store (OE-1) | line rate with acknowledgements 20 us late | 440 messages at 100% of line rate, every gap 14 bytes, acknowledgements 6,250 cycles late, at most 290 outstanding, none dropped; with the equal split the first drop came at exactly 64 outstanding | `make test` (`test_oe_perf[oe1_whole_store]`, `test_oe_perf[oe1_equal_split]`) |
| Through the risk gate (OE-4, OE-5) | the peer's stream equals the committed messages minus the rejected ones and those behind them; the gate's exposure matches the gate model | the engine's transmit path runs through `amb_rg` with the reject port wired back, in 12 cases: rejects of first frames, of resends and of the first of three back-to-back messages with new messages reusing the numbers, a wrong supplied sum whose resend is rejected, speculative groups behind the gate, timeout resends that wait for the first frame's queue entry, an abort with a reject in flight, and an acknowledgement owed again after a gate reject. All pass, with every stream, report and exposure record matched | `make test` (`test_oe_system`) |
| Clock, full size | 312.5 MHz (3.2 ns) on ASAP7 | not measured. `make synth-oe` does not finish: with Yosys's resource sharing turned off for the engine, technology mapping stalls in ABC's choice computation (`&dch`) on `amb_oe_accept_desc`, which ran over ten minutes on that module alone without ending (see Known issues) | `make synth-oe` |
| Gate-level | one top-level test passes on the netlist, every control output known after reset from X | `make gate-oe`: a handshake and one 64-byte message whose 118-byte segment and FCS match the model, and its `ACKED` report, on the 186,900-instance netlist at the layout sizes (4 connections, 128 descriptors, 1,024-row buffers). `make gate-oe-x`: every control output known in all 1,500 cycles after reset from X, RAMs included, with traffic through both raw FIFOs, the transmit buffer and the consumer port. The first netlist dropped raw received frames (see Known issues, flops written only at reset) | `make gate-oe`, `make gate-oe-x` |
| Line and branch coverage of `rtl/amb_oe.f` | 90% (the requirements' figure) | 99.2% of lines (3,436 of 3,463) and 99.2% of branches (4,027 of 4,060); the engine has no cover points of its own yet | `make coverage` |
| Mutants | 30 drawn over the engine's units, each killed or proved equivalent (the requirements' figure) | 49 rows over the engine's units: M63 to M92 without M90, M95 and M96 of a later draw, M98 to M101 and M102 to M113, picked by hand on the persist look-up, descriptor positions, the wire status of a freed descriptor, rewinds after OPEN and the class 2 wait, and M115 and M116, the faults of M90 and M97 (whose lines left the RTL) on the lines that now clear a wait counter and take the look-up answer's found bit. 47 are killed by their unit tests (M63, M66 and M91 by new cases `ready_while_filling`, `rows_during_host_copy` and `control_not_first`), and 2 are proved equivalent by SymbiYosys (abc scorr and pdr): M85 by a whole-module miter of the parser, and M73, the row queue's write guard in `amb_oe_accept_fill` (`pq_push && !pq_overflow` made `pq_push || !pq_overflow`), by the gold and mutated fill side by side inside the accept unit, whose other sub-modules are black boxes with free outputs. That proof shows the queue never holds four rows, the only state where the extra write would land on a queued row. Run by hand, it fails on two copies of the fill that do differ (overflow flagged with one row left, row data inverted). None is waived and CI runs every row | `make mutants` |
| Stream, poisoning, reports, delivery, window | the invariants of the plan | checked in every engine top-level test by the TCP peer, which reassembles each stream against the model, the report scoreboard, zlib on every FCS, the consumer monitor and a window check on every data segment. Every drained test also fails if an acknowledgement or window update is still owed at its end. All 74 directed cases, the 4 random cases, the 12 system cases and the 6 performance cases (the 5 targets and a wait bound under a line-rate burst) pass | `make test` (`test_oe_top`, `test_oe_system`, `test_oe_perf`) |

### Layout

The engine is laid out unit by unit like the other two blocks, from the same
`syn/config.mk`, at its layout sizes of 4 connections, 128 message descriptors, 1,024-row
transmit and receive buffers and 64 receive segment descriptors, with each connection's
reset region a quarter of each store (256 rows and 32 message descriptors). The connection
unit holds TCP state for every connection and the accept unit flops for every descriptor,
so these two sizes set the unit sizes. The sizes are localparams of `amb_oe_defs.vh`, and
`make -C syn oe-sizes` writes a copy with the changed lines, each of which must be found
exactly once. Every width of the engine's RTL follows those localparams, and the engine
lints without a width warning at these sizes. When the accept unit's widths were changed
to follow them, a Yosys equivalence check against the former RTL at the shipped sizes
proved nine of the ten changed modules unchanged; the check of `amb_oe_accept_desc` was
stopped unfinished, with none of the 30,556 cells it had reached failing, and the engine's
unit and top-level tests pass. `make -C syn budgets-oe` synthesizes the
engine hierarchically at these sizes (16 minutes, worst slack +498.7 ps before placement)
and writes `syn/oe_unit_budgets.sdc` with `syn/budgets.tcl`. The engine's budget of the
reused receive MAC is tighter than Amber-T2T's at 10 ports (`syn/oe_reuse_budgets.txt`),
so it is laid out again as `oe-amb_rx_mac`. Resource sharing is turned off in the synthesis
of the engine and of `amb_oe_accept`, as at full size.

Cells per unit after the hierarchical synthesis: `amb_oe_accept` about 56,000 (64,869
synthesized alone), `amb_oe_conn` 45,279 (63,333 alone), `amb_oe_regs` about 25,000, `amb_oe_sched`
18,361, `amb_oe_receive` 11,656, `amb_oe_tx` about 7,700, `amb_oe_parser` 3,694 and
`amb_oe_deliver` 3,220.

Routed clean so far, each alone with `make -C syn <unit>` on two cores on a machine shared
with other layouts (times in ps):

```
design          WC setup WS   WNS   TNS  WC hold WS   WNS   TNS  BC setup WS   WNS   TNS  BC hold WS   WNS   TNS  routed  unrouted  DRC  cells  macros
amb_oe_parser        244.84  0.00  0.00       34.92  0.00  0.00       317.82  0.00  0.00        2.63  0.00  0.00    4631         0    0   4683       0
amb_oe_deliver       393.59  0.00  0.00       36.42  0.00  0.00       483.37  0.00  0.00        5.43  0.00  0.00    3952         0    0   4144       0
amb_oe_tx            171.46  0.00  0.00       42.21  0.00  0.00       249.44  0.00  0.00        2.35  0.00  0.00    9602         0    0   9370       0
```

They took 21, 25 and 45 minutes and peaked at 2.5, 2.4 and 3.6 GB; the detailed routing of
`amb_oe_deliver` and `amb_oe_tx` was ended by the kernel's out-of-memory killer while
larger layouts shared the machine, and resumed. The other six have not been routed to the
end, so `make pnr` fails on the engine:

| Unit | Cells | Stopped in | Figures at that stage (WC, ps) |
| --- | --- | --- | --- |
| `amb_oe_conn` | 70,853 after clock tree synthesis (63,333 synthesized alone) | detailed routing, ended by the out-of-memory killer | setup -38.71 (TNS -284.73), hold +4.31 after global routing. The worst path is the flop of `con_send_limit[24]` driving its port against a 3,065 ps output budget, which leaves the unit 135 ps for 175 ps of clock-to-output, inverter and port buffer |
| `amb_oe_accept` | 78,231 and 11 macros | global routing, stopped to free the machine | setup -33.73 (TNS -120.19), hold +0.21 after clock tree synthesis. The worst path is the flop of `acc_ready_desc[2]` to its port against a 2,955 ps budget, 245 ps left for 279 ps |
| `amb_oe_receive` | 15,569 and 8 macros | detailed routing, ended twice by the out-of-memory killer, then stopped | setup +43.34, hold +9.92 after global routing |
| `amb_oe_regs` | | placement, stopped to run one layout at a time | |
| `amb_oe_sched`, `oe-amb_rx_mac` | | not started | |

Both misses are outputs that leave a flop straight, against a budget that the budget
script took from the clock-to-output before placement, the pattern that the gate's state
unit showed before its pins were moved. `amb_oe_regs` last ran before the raw FIFO change
(see Known issues), and the three routed units have not changed since their runs.

### Protocol models

The send sequence rules were model-checked in Murphi before the engine's RTL was
integrated. `make model` runs the two models of `dv/murphi` (it is not part of CI and
installs the `rumur` package when it is missing):

| Model | Sizes | States | Run time |
| --- | --- | --- | --- |
| message model (`oe_messages.m`) | 1 connection, 3 messages, 2 descriptors, 2 groups, 3 gate queue entries, a lossy and reordering peer, a gate with late rejects | 3,001,589 | 140 to 170 s |
| pipeline model (`oe_pipeline.m`) | 1 connection, 4 admissions, 2 descriptors, 2 gate queue entries, cycle by cycle | 5,805,435 | 130 to 150 s |

The message model found that the plan's reject match (the oldest open queue entry with
the sequence number) lets a rejected retransmission remove a message the peer already
holds. A data frame now waits behind a queued frame of its connection at or after its own
sequence number. The pipeline model found ten cases where events meet on one connection
and the plain sender pointer rules fail. Both fixes are in the specification and the
microarchitecture, and review rows OE-6 and OE-7 list them. `dv/murphi/README.rst` says
what each model leaves out: among others a second connection, which ran past five
minutes in both models.

### Known issues

| Issue | Reason |
| --- | --- |
| Engine not released | The engine has every unit of its plan at the top level and meets its latency and throughput targets in simulation, but its closure is not done: no formal proofs, no cover points or test plan, no full-size timing, and unit layouts that are not all run or not all clean (see Layout). `VERSION` reads 0.1. |
| Flops written only at reset | The slang frontend of the synthesis flow reads a flop whose clocked assignment sits under a parameter test that is false, so that only its reset writes it, as a constant X. The raw receive FIFO's unused hold flag was such a flop, and the synthesized engine dropped every raw received frame because the FIFO's fill count adds the flag. The flop is now written on every edge, and a check that compares Yosys's Verilog frontend with slang on `amb_oe_regs_raw` proves the two equal. Every engine unit was read alone with slang and none has another register driven by X. The units of Amber-T2T and of the risk gate have not been checked for this. |
| Engine layout not closed | `make pnr` fails on the engine. Of its nine unit layouts `amb_oe_parser`, `amb_oe_deliver` and `amb_oe_tx` are routed clean. `amb_oe_conn` (-38.71 ps WC setup after global routing) and `amb_oe_accept` (-33.73 ps after clock tree synthesis) miss at outputs that leave a flop straight against output budgets of 135 and 245 ps, and neither was routed to the end. `amb_oe_receive` (+43.34 ps after global routing) was ended by the out-of-memory killer in detailed routing, and `amb_oe_regs`, `amb_oe_sched` and `oe-amb_rx_mac` have not been run. The budget script takes a registered output's time from its clock-to-output before placement, which leaves too little for the routed flop, its buffer and the clock tree's skew to the reference flop; the gate's state unit had the same miss and closed once its pins left the RAM tile edge, which is not the cause in the connection unit, which has no RAM. |
| Full-size timing not measured, `make synth` fails | `make synth` stops at the engine, because `make synth-oe` does not finish. Yosys's resource sharing, which ran for over an hour on the accept unit's descriptor vectors, is turned off for the engine, and technology mapping then stalls in ABC's choice computation on `amb_oe_accept_desc` (214,405 cells of the 258,000 of the accept unit going into ABC; `&dch` ran over ten minutes on that module alone without ending). Timing ABC on cut-down copies of the module shows two causes: three look-ups that read the descriptor state after the cycle's events (`lk_gate_live`, `lk_end_live`, `lk_sched_live`, each a 1,024-way multiplexer over the next state) and the resolve timeout, whose same-cycle read at `otx_timeout_desc` feeds back into every descriptor. A rewrite that takes those look-ups at their index from the flops and synthesizes the timeout read and the descriptor state as kept modules mapped the accept unit in 18 minutes, but it is not proved equivalent, not tested and not landed, and the rest of the engine, flattened, is a second ABC problem of about 400,000 cells. No path of the engine has been timed at full size. At the layout sizes the engine's hierarchical synthesis times at +498.7 ps before placement (`make -C syn budgets-oe`). |
| Wrong supplied sum poisons more than it must | Every first frame of a message whose supplied sum is wrong leaves poisoned and is resent with the computed sum, also a first frame sent from the backlog after the computed sum is known, whose checksum would have been right. The stream is unchanged, but such a message costs one frame more. |
| First transmissions beyond 16 wait in the class 2 round robin | Class 1 holds 16 admitted messages. A message admitted while 16 are held goes to class 2, and its wait counts only once no message of its connection is held in class 1, so its wait is bounded by the class 1 queue and the round robin rather than by `WAIT_BOUND` alone, as the specification states. |
| The engine model leaves some rules out | The model does not refuse a FIN while every segment descriptor is in use, does not abort at `RETRY_LIMIT`, does not restart the duplicate acknowledgement row on a non-duplicate acknowledgement equal to SND.UNA, and has no rule for a gate reject that matches no queue entry. Owed acknowledgements and window updates are bounded in time only by the tests written for them, and a frame that started up to 16 cycles before an owed event is taken as settling it. |
| Gate hold can last to the end of the window | A connection's hold ends when its newest queued frame leaves the gate frame queue. When a reject closes that entry early, or a full queue drops a push, frames wait the rest of `GATE_WINDOW`, longer than the rule needs. They never start too early. |
| A retransmitted peer FIN does not restart TIME_WAIT | The timer keeps its first count. |
| Acknowledged descriptors are passed one read each | After a go-back, `PTR.DESC` starts at the walker's head, and each descriptor before SND.UNA whose report has not yet been taken is live, so the scheduler passes it with a read of its own, about 5 cycles each, before the resend. The walker frees such descriptors one a cycle as their reports are taken, and `PTR.DESC` follows the head, so the walk is short while the report port is taken promptly. The connection holds nothing back while it looks. This follows from the design and has not been measured. |
| An acknowledgement owed by a segment can be cleared unsent | When a segment event is applied in the cycle in which a frame of its connection is chosen, the frame's header carries RCV.NXT from before the segment, but the frame's transmit event, one cycle later, clears the acknowledgement that the segment made owed. The segment then stays unacknowledged until another event of the connection owes one. `test_oe_removed_stress` seed 100 shows it on connection 14: an ACK chosen at edge 42292, in the cycle its peer's segment was applied, and the next ACK about 700 cycles later. Seen for an ACK frame only. The test is listed in `dv/tests/known_issues.txt`, and the fault is not mended. |
| Timeouts are checked within a range | A retransmission timeout that expires next to the acknowledgement that stops its timer shows nothing at the ports unless a resend follows, so the reference model in `dv/model/` counts such timeouts as possible. `test_oe_removed_stress` checks `FAST_RETRANSMIT` exactly and `RTO` between the model's certain count and its certain and possible count together. |
| Latency after a skip | A first transmission on a connection whose sender pointer still has a skip of a removed descriptor pending falls back to class 2 and leaves later than 4 cycles. The latency target's condition (no backlog) excludes this case. |
| Host messages are copied at one word every 3 cycles | The copy into the transmit buffer uses write cycles the message port leaves free. |
| CI is over half an hour on two cores | The last run's processor time gives about 75 minutes on two cores, inside CI's 120-minute limit but above the half hour aimed at. It was measured while detailed routing held most of the machine's memory, and the run before it, on the idle machine, gave about 45 minutes. |
| Protocol models are cut down | Neither model runs two connections within five minutes, and the pipeline model runs 2 descriptors, so a removed descriptor between two live ones is not reached there (`dv/murphi/README.rst`). |
