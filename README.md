# Agrimony-PTP

Agrimony-PTP is a PTP timestamping engine for up to eight 25GbE ports, written in SystemVerilog for ASAP7
at 390.625 MHz. It sits between the MAC and the 25GBASE-R PCS. Every 25GMII word passes through a six-word
delay line in each direction, and PTP event messages are stamped and edited on the way through: correctionField
and originTimestamp are rewritten, and the UDP checksum and the FCS are repaired by linear updates only. Least
area is the emphasis, so there are no frame buffers and no SRAM.

## Block diagram

```
                       i_clk (core and transmit)                   i_rx_clk[p] (receive)
                 +------------------------------------+     +-----------------------------------+
  MAC tx  ------>| agr_path egress  R1..R6 (6 words)  |---->| PCS tx                            |
                 |  gmii  parse  tscalc  edit         |     |                                   |
                 |  csum  fcs               ^ R, T    |     |                                   |
                 +--------------------------|---------+     +-----------------------------------+
                                            |
                 +-----------+      +--------------+        +-----------------------------------+
  APB4 <-------->| agr_regs  |----->|   agr_phc    |  PCS rx| agr_path ingress  R1..R6          |--> MAC rx
  o_irq <--------| counters, |      | time of day, |  ----->|  same units, ingress operands     |
                 | shadow,   |      | residence    |        +-----------------------------------+
                 | commit    |<---->+--------------+        | agr_rxcfg: ingress settings,      |
                 +-----------+   settings and event toggles | counter toggles (receive domain)  |
                                 across agr_sync            +-----------------------------------+
```

## Features

- Four ports by default (NUM_PORTS 1 to 8), each with an egress and an ingress path of fixed six-cycle latency.
- Ethernet II with up to two VLAN tags (MAX_VLAN 0 to 2), PTP over L2, UDP/IPv4 with options and UDP/IPv6
  with hop-by-hop and destination-options headers.
- Per-port, per-direction, per-messageType actions: pass, subtract, add, insert originTimestamp with
  twoStepFlag cleared, asymmetry, queue.
- RFC 1624 update of the UDP/IPv4 checksum and delta CRC-32 update of the FCS, so a frame's checksum and
  FCS status is preserved.
- Time-of-day clock with 48-bit seconds, 30-bit nanoseconds and 32-bit fraction, frequency adjust, phase
  step, load, capture and bounded-rate slew, and a 64-bit residence counter in correctionField units.
- APB4 register file with a shared settings shadow and commit, per-port edited, skipped and errored
  counters, and interrupts. The C register header is sw/agr_regs.h.

The time followers, the two-step timestamp queue, 1PPS, the strobe and event capture are specified but not
built yet. doc/known_issues.rst lists them with every open deviation and failing test.

## Documents

| Document | Contents |
| --- | --- |
| doc/interface.rst | Ports, timing, frame rules, time arithmetic and the register map |
| doc/design_review.rst | Faults found in the plan, their fixes and the tests that cover them |
| doc/known_issues.rst | Deviations, features not built, missed targets and failing tests |
| tools/README.rst | The team tools, their versions and which one runs each step |

## Building and testing

The test command is:

```
make lint test elab
```

`.ci/run` installs the packages it needs (tshark, scapy, zlib) and runs that command. The targets are listed
below.

| Target | What it does |
| --- | --- |
| lint | Verilator -Wall and slang on the default build and at NUM_PORTS 1 and 8, MAX_VLAN 0, TSQ_DEPTH 8 and 64 |
| test | Unit testbenches in the simulator, the register header check, the model self-test and the top-level tests |
| elab | Synthesis reads the whole design and fails on a latch, a combinational loop or an undriven or multiply driven net |
| synth | Synthesis of the default build at the slow corner with a per-block report (not in CI) |
| mutants | Planted faults from dv/mutants/mutants.csv, each run against its test on a copy of rtl/ |
| synth-path | Synthesis of one egress path alone (not in CI) |
| formal | SymbiYosys proofs of the path invariant (not in CI) |

CI runs `make lint test elab mutants`. The commands of the team tools are kept in tools/, and
tools/README.rst says which tool runs each step.

## Measured results

The figures below are for the default build (four ports, two VLAN tags, 32-entry queue) at the ASAP7 slow
corner with a 2.56 ns clock. The followers and the event unit are not built, so the area figures leave
them out.

| Result | Measured | Target | Make target |
| --- | --- | --- | --- |
| Added latency | 6 cycles for every word of every test | exactly 6 | test |
| Line rate | 64-byte frames at minimum gap on four ports, both directions, every frame checked | line rate | test (top.line_rate) |
| Cells | 82,787 | at most 60,000 | synth |
| Flip-flops | 11,847 | at most 10,000 | synth |
| Clock | met with 9 ps to spare by the layout estimate | 2.56 ns | synth |
| One egress path | 8,836 cells, 940 flip-flops (432 in the delay line) | | synth-path |
| Queue alone | 9,502 cells, 2,645 flip-flops (2,016 in storage), 278 ps to spare by ideal clocks | at most 5,000 cells | synth TOP=agr_tsq SDC=syn/agr_tsq.sdc |
| Planted faults | 25 caught by their test, 3 accepted by a proof bounded to 12 cycles, 2 waived | 30 | mutants |

The cell, flip-flop and queue cell targets are missed. doc/known_issues.rst gives the details.
