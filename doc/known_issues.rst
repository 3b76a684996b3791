.. ============================================================================
.. known_issues.rst: open deviations, missed targets and limits of checks
.. ============================================================================

##############
Known Issues
##############

.. sectnum::

Deviations
==========

The deviations below are part of the design and are stated in the interface specification.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Issue
     - Reason
   * - UDP/IPv4 egress insertion over a non-zero originTimestamp leaves with an invalid UDP checksum
     - In some layouts the last old originTimestamp bytes enter the delay line after the checksum has left,
       and no linear repair exists within six words. The frame is counted as errored and raises
       ORIGIN_NONZERO.
   * - A UDP/IPv4 frame whose originTimestamp is cut after its checksum has left keeps the checksum delta of
       the insert
     - The checksum leaves first and cannot be taken back. Only a frame that already carries a control
       character or ends early is affected.
   * - A UDP/IPv6 frame whose trailer is cut by a control character leaves with its UDP checksum wrong by
       the edits made before the trailer
     - The trailer is the last field written, so earlier edits have left when the control character is
       seen. The frame already carries a control character, and its FCS status is kept.
   * - A commit dropped after its request crossed into a stopped receive clock can show its late copy as
       valid for one receive cycle
     - The port copies the shadow at the first receive edge after the clock resumes, with whatever it then
       holds. When the port's settings were valid before, the invalid level raised by the drop is seen one
       receive cycle later, so an ingress frame sampled in that cycle uses settings that were never committed
       to the port, and the follower runs on the late follower values for that cycle. Closing the window needs
       a second copy of the settings in every port (about 126 flip-flops each) or a cycle without valid
       settings at every commit. This is a data corruption window for a frame, open only after software
       commits to a port whose receive clock has stopped.
   * - At receive-clock offsets close to zero the ingress time has a static error of up to ±1.28 ns
     - The compare cannot see where the receive edge falls within a core cycle, and without drift that phase
       does not average out. It stays within the 2.56 ns bound, and the mean-error target applies from
       20 ppm on.

Targets not met
===============

The targets below are missed. The budget per block and its measured figures are in the README, and every
figure here comes from the make target named with it.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - Status
   * - At most 60,000 cells for the default build (make synth)
     - Missed. make synth reports 72,425 cells. Two earlier attempts at the path split agr_edit, built the
       time operands in halves, gave the FCS unit one data matrix and the checksum unit one shared sum, and
       made the queue storage a latch array. This attempt clocked every register group that loads on a
       condition through a gated bank (agr_bank), moved the event counters into a latch array, took the
       follower settings through the commit handshake and shared the register decode of agr_phc and
       agr_event (75,880 to 69,867 cells). The timing repairs that followed added about 2,560 cells, most of
       them the CRC tree that the FCS unit now needs for lanes 0 and 1 of the word in R6. A gated bank saves
       one cell per bit, because the inverter behind the flip-flop's inverted output stays, and a bank with
       reset saves none, so gating could not close the gap. The eight paths take 53,381 cells against their
       budget of 40,000.
   * - At most 10,000 flip-flops for the default build (make synth)
     - Missed. make synth reports 11,171 flip-flops and, apart from them, 2,597 latches (2,048 of the queue
       storage, 384 of the counter storage and 165 of clock gates). The eight paths hold 7,369, of which
       3,488 are the delay lines and their fill flags. Gating removes no flip-flop, and the timing repair of
       the editor added 26 flip-flops per path.
   * - 2.56 ns on every clock with a tenth of the period to spare at synthesis (make synth)
     - The clock is met and the margin is missed. By ideal clocks before repair the worst slack is 0 ps, on
       clock-gate latches that borrow time from their open phase, and the worst flip-flop endpoint has 5 ps
       to spare (the residence counter of agr_phc). The synthesis tool's estimate of the layout meets the
       clock with 13 ps to spare, on the read of the queue's latch array into o_prdata, which gets half a
       cycle. Across runs of slightly different RTL the worst flip-flop endpoints moved by about 50 ps, so
       the result is not robust. The layout of the one-port build meets the clock at both corners
       (section 3).
   * - Budgets of the blocks (make synth, table in the README)
     - The path, the queue with its mailboxes, the followers and agr_phc are over their cell budgets, and
       every block but agr_regs with agr_rxcfg is over its flip-flop budget.

Limits of the checks
====================

The checks below are narrower than their names suggest, or were not run in full.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Check
     - Limit
   * - Layout (make pnr)
     - The one-port build is laid out, not the default build, as the README states. The worst setup slack
       prints as -0.00 ps at both corners. That figure is the clock-gate latches of the queue's register
       file and of the clock-gated banks, which borrow time from the open phase and report zero slack by
       construction, with no negative total. The first layout of this design missed hold by 0.49 ps at the
       fast corner, on the gating check of a bank's clock gate whose latch and AND gate sat on different
       leaves of the clock tree. With hold repaired to 15 ps beyond every check the worst hold slack is
       13.7 ps at the fast corner and 39.1 ps at the slow one.
   * - Equivalence of the routed netlist (make lec)
     - Proved in the checker's mode that lets registers move, with the control rule off because the design
       has several clocks, so glitches and crossings are unchecked. make lec-fault shows that the check can
       fail. It runs the same check on two copies of the routed netlist, one with o_pready inverted and one
       with the data input of the flip-flop behind o_pps inverted, and the equivalence checker refuted both
       with that output named, in 146 s and 197 s (144 s and 157 s in an earlier run), against 44 s of make
       lec on the unchanged netlist. The targets lec-fault-xor, lec-fault-and and lec-fault-stuck
       plant a fault at the data input of a receive-path flip-flop (XOR to XNOR, AND to OR, an input stuck
       at 0), and lec-fault-xor with LEC_FAULT_INSTANCE set changed a XOR gate ten gates deep in the
       transmit CRC tree to XNOR. Each ran once on one layout and was refuted in 192 to 261 s (table in
       section 4 of tools/README.rst). They are left out of make lec-fault because a gate picked by name is
       not certain to change the function. An earlier copy with another XOR gate changed to XNOR ran 16
       minutes without an answer, so a fault deep in the logic can still end undecided, which fails make
       lec but gives no counterexample.
   * - Gate-level runs (make gls, make gls-x)
     - Two top-level tests run on the default build's synthesized netlist, with no timing. The routed
       netlist is not simulated.
   * - Formal proofs (make formal-ci, make formal)
     - The control characters and the fixed latency of agr_path are proved without a bound at MAX_VLAN 0
       and 2. The bytes outside the declared fields are proved to depth 20 (about 13 words) at both settings,
       and the data of control characters and the early bytes to depth 20 at MAX_VLAN 0 and 40 at MAX_VLAN 2.
       The proofs hold only for frames that end with a terminate, and MAX_VLAN 1 has none. The ingress time
       arithmetic, the tag fields and the mailbox crossing have no proof. make formal also runs the MAX_VLAN
       0 byte proofs to depth 30, which did not finish on the final design.
   * - Flip-flop models in the proofs
     - The proofs read flip-flop models of agr_bank and of the latch array behind agr_ram. make formal-ci
       proves each model equal to its RTL, latches and clock gates included, without a bound, for a 2-bit
       bank with and without reset and for 2-bit register files of 3 and 4 rows, with inputs that change
       only after a rising edge. Larger sizes rest on the same argument repeated bit by bit and row by row.
   * - Mailbox crossing
     - The mailbox checker asserts no loss, no duplicate and order at the ports of every agr_tsq_mailbox in
       the queue testbenches and every top-level test. It waives an entry offered during a reset of either
       side or within 16 cycles after it. A multi-clock proof of the crossing did not finish in 20 minutes.
   * - Counter read latency
     - tb_agr_regs and tb_agr_regs_p8 check the bounds of 3 × NUM_PORTS + 1 and 6 × NUM_PORTS + 1 cycles.
       The top-level tests read the counters only after the traffic has settled, so none of them checks
       the bounds.
   * - Mean ingress error under 0.5 ns over 200 µs at 20 ppm and more
     - Met as a signed mean (at most 0.12 ns, tests time_accuracy_a, time_accuracy_b and
       time_accuracy_wander at seeds 1 to 3). The mean of the magnitude is 0.54 to 0.70 ns. The tests run at
       the reset gains only.
   * - Lock of a follower at gains slower than the reset gains
     - The lock filter spans 512 cycles, matched to the reset gains. At KP_SHIFT 8 a beat of the clocks took
       the filtered error just past the 0.5 ns reset bound in simulation and lock was lost for one lock
       count. A larger TF_LOCK_BOUND is needed with slower gains.
   * - Early copy of the FCS word
     - The FCS unit takes every new byte from R6 a cycle late, and the new bytes of the FCS word from an early
       copy that leaves out the late check of frame byte 63. That the copy equals the edit word in every FCS
       word is asserted in simulation only.
   * - Mutants M022 and M027
     - Both survive their tests and are waived as equivalent by reasoning (dv/mutants/waivers.txt), which
       uses both waivers. M023 is proved equal to the product without a bound.
   * - Two area changes of agr_phc
     - The rate-write compare and the seconds sum of agr_phc were changed for area and rest on tb_agr_phc
       and its assertions. The equivalence checker could not settle the rate-write change either way.

Failing tests
=============

No test of make test fails. dv/known_failures.txt lists none.
