# Agrimony-PTP

Agrimony-PTP is a PTP timestamping engine for up to eight 25GbE ports, written in SystemVerilog for ASAP7
at 390.625 MHz. It sits between the MAC and the 25GBASE-R PCS. Every 25GMII word passes through a six-word
delay line in each direction, and PTP event messages are stamped and edited on the way through: correctionField
and originTimestamp are rewritten, and the UDP checksum and the FCS are repaired by linear updates only. Least
area is the emphasis, so there are no frame buffers and no SRAM.

## Block diagram

```
                       i_clk (core and transmit)                       i_rx_clk[p] (receive)
                 +------------------------------------+         +-----------------------------------+
  MAC tx  ------>| agr_path egress  R1..R6 (6 words)  |-------->| PCS tx                            |
                 |  gmii parse tscalc edit place      |         |                                   |
                 |  csum fcs                ^ R, T    |         |                                   |
                 +---------------|----------|---------+         +-----------------------------------+
                         entries |          |
                 +---------------v--+  +--------------+         +-----------------------------------+
  APB4 <-------->| agr_tsq (queue,  |  |   agr_phc    | PCS rx  | agr_path ingress  R1..R6          |--> MAC rx
                 | latch array)     |<-| time of day, | ------->|  same units, operand F - L - H    |
                 +------------------+  | residence    |         +-----------------------------------+
  o_irq <--------| agr_regs         |  +--------------+         | agr_tfollow: follower counter F   |
                 | counters, shadow,|    | Gray 29:18, snapshot |  PI loop, lock, heartbeat         |
                 | commit, irq      |    +--------------------->| agr_rxcfg: ingress settings       |
                 +------------------+  +--------------+         | agr_tsq_mailbox: receive side     |
  o_pps, o_strobe <--------------------| agr_event    |         +-----------------------------------+
  i_event[1:0] ----------------------->| 1PPS, strobe,|           core side: agr_tfwatch (heartbeat,
                                       | captures     |           hold, RX_LOCKED), mailbox intake
                                       +--------------+
```

## Features

- Four ports by default (NUM_PORTS 1 to 8), each with an egress and an ingress path of fixed six-cycle latency.
- Ethernet II with up to two VLAN tags (MAX_VLAN 0 to 2), PTP over L2, UDP/IPv4 with options and UDP/IPv6
  with hop-by-hop and destination-options headers.
- Per-port, per-direction, per-messageType actions: pass, subtract, add, insert originTimestamp with
  twoStepFlag cleared, asymmetry, queue.
- RFC 1624 update of the UDP/IPv4 checksum and of the UDP/IPv6 checksum trailer, computed from a 16-bit
  residue of the correction add, and delta CRC-32 update of the FCS, so a frame's checksum and FCS status is
  preserved.
- Time-of-day clock with 48-bit seconds, 30-bit nanoseconds and 32-bit fraction, frequency adjust, phase
  step, load, capture and bounded-rate slew, and a 64-bit residence counter in correctionField units.
- One time follower per receive clock: a local copy of the residence counter, loaded from a snapshot and
  kept locked by a PI loop over the Gray-coded counter bits 29:18, with lock detect and a heartbeat watch.
- A two-step timestamp queue of TSQ_DEPTH entries (8 to 64) shared by every port and direction and by the
  two event inputs, with one-entry ingress mailboxes and an atomic tag and time read.
- 1PPS, an epoch-aligned periodic strobe and two event-capture inputs.
- APB4 register file with a shared settings shadow and commit, per-port edited, skipped and errored
  counters, and interrupts. The C register header is sw/agr_regs.h.

doc/known_issues.rst lists every open deviation, missed target and known test failure.

## Documents

| Document | Contents |
| --- | --- |
| doc/interface.rst | Ports, timing, frame rules, time arithmetic, followers, queue, event unit and register map |
| doc/design_review.rst | Faults found in the plan, in the path redesign and in the area change, their fixes and the tests that cover them |
| doc/verification_plan.rst | Features with their tests and the cover points that make coverage counts |
| doc/known_issues.rst | Deviations, missed targets, checks not run and failing tests |
| tools/README.rst | The team tools, their versions and which one runs each step |

## Building and testing

The test command is:

```
make lint test elab mutants coverage formal-ci
```

`.ci/run` installs the packages it needs (tshark, scapy, zlib) and runs that command. The targets are listed
below.

| Target | What it does |
| --- | --- |
| lint | Verilator -Wall and slang on the default build and at NUM_PORTS 1 and 8, MAX_VLAN 0, TSQ_DEPTH 8 and 64 |
| test | Unit testbenches in the simulator, the register header check, the model self-test and the top-level tests (also at NUM_PORTS 1 and 8, MAX_VLAN 0 and 1, TSQ_DEPTH 8 and 64) |
| elab | Synthesis reads the whole design and fails on a latch outside the latch register files and the clock gates, a combinational loop or an undriven or multiply driven net |
| mutants | Planted faults from dv/mutants/mutants.csv, each run against its test on a copy of rtl/ |
| coverage | Line and branch coverage of rtl/ under plain Verilator, from every unit testbench and top-level test, and the cover points of the verification plan, each of which must be hit |
| formal-ci | The unbounded proofs of the path, the queue and the ingress mailbox, the bounded path proofs at MAX_VLAN 0 and 2 at depth 20 (40 for the control-character data at MAX_VLAN 2), and the proofs that the flip-flop models of the gated bank and the latch bank, each with and without a reset value, and of the latch register file equal their RTL. The mailbox proof holds at the specified core reset of five cycles and at four |
| formal | Every proof, with the bounded path proofs at MAX_VLAN 0 at depth 30 (not in CI) |
| synth | Synthesis of the default build at the slow corner with a per-block report (not in CI) |
| synth-path | Synthesis of one egress path alone (not in CI) |
| pnr | Synthesis and layout of the NUM_PORTS=1 build by the stock OpenROAD flow on ASAP7 from syn/config.mk and the SDC of make synth, checked by syn/check_layout.py at the slow and fast corners (not in CI) |
| lec | Equivalence check of the routed NUM_PORTS=1 netlist against its RTL, making the layout first where it is missing or out of date (not in CI) |
| lec-fault | The check of make lec on two copies of the routed netlist, one with an inverted output and one with the inverted data input of the flip-flop behind an output, each of which the equivalence checker must refute within 900 s with that output named (not in CI) |
| gls | The top-level tests egress_udp4_add and ingress_actions on the default build's synthesized netlist with the ASAP7 cell models (not in CI) |
| gls-x | The same netlist in four states from X, which must leave reset with every control output known (not in CI) |

The commands of the team tools are kept in tools/, and tools/README.rst says which tool runs each step.

## Measured results

The figures below are for the default build (four ports, two VLAN tags, 32-entry queue) at the ASAP7 slow
corner with a 2.56 ns clock, except where a row names the one-port layout.

| Result | Measured | Target | Make target |
| --- | --- | --- | --- |
| Added latency | 6 cycles for every word of every test | exactly 6 | test |
| Line rate | 64-byte frames at minimum gap on four ports, both directions, every frame checked | line rate | test (top.line_rate, top.time_line_rate) |
| Ingress timestamp error | worst 1.47 ns at -100 to +100 ppm (seeds 1 to 3); 1.73 ns with 250 ps on every Gray bit of the residence counter; 1.69 ns across PHC_INCR_NS steps of ±1,500 ppm | within 2.56 ns | test (top.time_accuracy_a, _b, _wander, tb_agr_tfollow, top.time_rate_step) |
| Mean ingress error over 200 µs at 20 ppm and more | at most 0.12 ns as a signed mean (0.54 to 0.70 ns as a mean magnitude); at most 0.475 ns with 250 ps on every Gray bit | under 0.5 ns | test (top.time_accuracy_a, _b, _wander, tb_agr_tfollow) |
| Residence invariant | exact modulo 2^64 for every frame, true residence within 1.45 ns | exact | test (top.time_residence) |
| Cells | 60,704 (missed) | at most 60,000 | synth |
| Flip-flops | 9,963, and apart from them 3,770 latches of the queue and counter storage, the latch banks and the clock gates | at most 10,000 | synth |
| Clock by ideal clocks before repair | 0 ps worst slack (latch borrow), 5.9 ps on the Gray bits within their 180 ps bound, 87 ps on the worst other flip-flop endpoint, tenth-of-period margin missed | 2.56 ns | synth |
| Clock by the synthesis tool's layout estimate | missed by 97 ps at the first stage of the Gray synchronizers, where the estimate applies the 180 ps Gray bound to the reset input of the same pin (known issues) | 2.56 ns | synth |
| Layout of the one-port build | 26,767 cells, 3,778.6 µm² of cells in 7,261.1 µm² of core (52.0%), every net routed, no router DRC violation | routed, no violation | pnr |
| Setup and hold after layout | no negative setup slack at the slow (WC) or fast (BC) corner; worst hold 46.2 ps (WC) and 12.1 ps (BC) | no negative slack | pnr |
| Clock crossings after layout | every crossing within its bound at both corners; Gray bits 126 to 149 ps (WC) and 60 to 70 ps (BC) against 30 to 180 ps, skew 23.4 ps (WC); Gray delay plus core-minus-receive clock latency 170 to 197 ps (WC) and 85 to 97 ps (BC) | at most 250 ps | pnr |
| Routed netlist against its RTL | equal (NUM_PORTS=1), in 63 s | equal | lec |
| Planted faults in the routed netlist | inverted o_pready refuted in 172 s, inverted flip-flop input behind o_rx_mac_ctrl[0] refuted in 201 s | refuted within 900 s | lec-fault |
| Synthesized netlist | egress_udp4_add and ingress_actions pass; from X every control output is known after reset | pass | gls, gls-x |
| Line and branch coverage | 96.9% of lines and 96.8% of branches of rtl/, no exclusions (most unhit lines are the constant functions of agr_fcs and agr_csum, which run at elaboration only) | 90% | coverage |
| Cover points of the verification plan | 101 of 101 hit | every point hit | coverage |
| Planted faults | 40 rows: 37 caught by their test, M055 proved equal to the product, M022 and M027 waived by reasoning | caught | mutants |

The layout is made at NUM_PORTS=1 from the same SDC as the default build's synthesis, with syn/config.mk,
because the default build is past 40,000 cells. The default build is synthesized and
timed by make synth. With several clocks the equivalence check runs without its control rule, so glitches
and crossings are then unchecked. The worst setup slack of the layout prints as -0.00 ps at both corners:
that is the clock-gate latches, which borrow time from their open phase, and the total negative slack is
zero.

The budget per block below sums to both area targets with every unit counted. The flip-flop budget was
rebuilt from one run of make synth, and every block is inside its flip-flop row. The measured figures are
those of the final make synth. The cell budget is the earlier one, and the paths, the queue with its
mailboxes, agr_phc and agr_tfollow are over their rows.

| Block | Instances | Cells, budget | Cells, measured | Flip-flops, budget | Flip-flops, measured |
| --- | --- | --- | --- | --- | --- |
| agr_path | 8 | 40,000 | 43,206 | 7,240 | 7,238 (and 96 latches) |
| agr_tsq and agr_tsq_mailbox | 1 and 4 | 5,000 | 5,578 | 715 | 710 (and 2,511 latches) |
| agr_tfollow | 4 | 4,000 | 4,054 | 625 | 624 |
| agr_phc | 1 | 3,000 | 3,235 | 570 | 567 (and 104 latches) |
| agr_regs and agr_rxcfg | 1 and 4 | 3,500 | 3,212 | 560 | 540 (and 1,005 latches) |
| agr_event | 1 | 1,500 | 1,125 | 180 | 176 (and 54 latches) |
| agr_top (watches, synchronizers) | 1 | 500 | 294 | 110 | 108 |
| Margin | | 2,500 | | 0 | |
| Total | | 60,000 | 60,704 | 10,000 | 9,963 |

The flip-flop target is met and the cell target is missed by 704 cells. doc/known_issues.rst gives the
attempts and the details. No release is declared while a target is missed.
