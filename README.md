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

## Layout

| Path | Contents |
| --- | --- |
| `rtl/` | RTL, one module per file, with `amb_t2t.f` as the file list |
| `rtl/include/` | localparam include files for sizes, encodings and the register map |
| `rtl/common/` | RAM, synchronizer and reset synchronizer wrappers, fakeram models |
| `dv/` | reference model, testbench, bound checkers, unit and top-level tests |
| `doc/` | interface specification, microarchitecture and design review |
| `syn/` | OpenROAD flow configuration and constraints |
| `sw/` | C register header |

## Building and testing

The tests need Verilator 5.052, Yosys with slang, slang and Python 3 with `venv`. The
Python packages (cocotb, cocotbext-eth, scapy, pytest) are installed into `build/venv`
by `make setup`.

The test command is:

```
make lint elab test
```

| Target | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang over the shipped file list |
| `make elab` | Yosys reads the whole design and fails on latches, loops, undriven or multiply driven nets |
| `make test` | every unit and top-level cocotb test and the model self-tests |
| `make mutants` | runs the mutant table against the tests named in it |
| `make formal` | SymbiYosys proofs |
| `make coverage` | line and branch coverage of the RTL |
| `make synth` | ASAP7 synthesis of the full-size design through the OpenROAD flow, then data-path timing of the netlist |
| `make pnr` | layout of the whole block at reduced sizes (`FEED_AW` 3, `INSTR_AW` 8, `TMPL_AW` 4) from the same configuration and SDC |

## Measured results

Each figure was measured by the make target named beside it. Targets are the
requirements' figures.

| Item | Target | Measured | Make target |
| --- | --- | --- | --- |
| Latency, deciding field's last byte on `xgmii_rxd` to the order's /S/ on `xgmii_txd` | at most 14 cycles | 13 cycles worst case, 12 best, over 192 cases (every start lane, type-byte offset 0 to 7, instrument field 8 bytes ahead) | `make test` (`test_performance[latency]`) |
| Throughput at line rate | no loss | no loss over 240 back-to-back minimum-size frames with a 5-byte gap, and over 1,518 and 1,522-byte frames of back-to-back 8-byte messages | `make test` (`test_performance[throughput_*]`) |
| Poisoning under send-and-poison | every order triggered by a failed frame | every order of a bad-FCS, aborted, runt or oversized frame was poisoned or dropped, and every order frame's FCS was inverted exactly when the model said so | `make test` (`failed_frames`, `max_frame_cap`, `max_inbound_poison`, `random_traffic`) |
| Hitless update | never half a rule | every frame used one bank for all of its decisions under a racing swap, and `SWAP_PENDING` is proved never to clear early | `make test` (`bank_swap_race`), `make formal` |
| Clock | 312.5 MHz (3.2 ns) on ASAP7 | 308,652 cells, 330,764 um2; worst data-path setup slack +1.21 ns at the slow corner before placement, with no wire load and with paths from the reset synchronizer left to layout | `make synth` |
| Line and branch coverage of `rtl/` | 90% | 98.1% of lines and 98.2% of branches, all 37 cover points of the test plan hit | `make coverage` |
| Mutants | 30, each killed or proved equivalent | 27 killed, 3 proved equivalent, none waived | `make mutants` |
| Formal | ordering, loss, duplication, progress | 18 of 18 tasks pass (queue, table commands, bank swap) | `make formal` |

## Known issues

| Issue | Reason |
| --- | --- |
| `make pnr` has not finished | A run at the reduced sizes was still in global placement after an hour on this machine and was stopped, so routed timing at both corners, hold, router DRC and the gate-level check from unknown values in Icarus are not yet measured. |
| Clock figure is before placement | The `make synth` slack has no wire load and excludes the unbuffered reset tree. It was measured before the last naming cleanups of the RTL, which changed no logic. The header parser's feed decision and the order builder's first word are the paths most at risk once wires are added. |
| Key hash is 10 bits | Sizes above 4,096 instruments (`INSTR_AW` over 12) are not supported. Smaller sizes use the low bits of the hash. |
| The reference model is not cycle-accurate | Queue-full and rate-limit drops depend on timing, so tests that provoke them declare the expected drops through the model's hooks (`queue_full`, `advance_cycles`). |
| Top-level gaps | Host transmit frames and queue-full drops are tested in the unit testbenches only, and the latency test uses 1-byte instrument and price fields. |
| Mutant rows with repeated text | `scripts/mutants.py` finds a moved line by its text. Five rows (M07, M10, M13, M17, M30) have text that repeats in their file, so their line numbers must be updated when lines above them move, or the run reports `line-gone` and fails. |
