.. ============================================================================
.. known_issues.rst: open deviations, missing features and failing tests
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
   * - A follower reports lock with a stale time for a few receive cycles after its clock resumes from a
       stop (up to four) and after the core reset is asserted (up to three)
     - The stop or the reset is seen only through synchronizers. A frame that starts in those cycles gets a
       wrong ingress time while the time is valid.
   * - At receive-clock offsets close to zero the ingress time has a static error of up to ±1.28 ns
     - The compare cannot see where the receive edge falls within a core cycle, and without drift that phase
       does not average out. It stays within the 2.56 ns bound, and the mean-error target applies from
       20 ppm on.

Targets and checks not yet met
==============================

The targets and checks below have not been met or not yet run.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Status
   * - At most 60,000 cells for the default build (make synth)
     - Missed. make synth reports 81,076 cells. The eight paths take 53,404, mostly the FCS matrices and
       the correction and checksum adders, and the queue with its mailboxes 11,022 (agr_tsq 9,331, the
       four mailboxes 1,691).
   * - At most 10,000 flip-flops for the default build (make synth)
     - Missed. make synth reports 13,354. The queue holds 2,543 (2,016 of them storage) and the four
       mailboxes 556, of which 240 are the core registers that keep ingress entries at line rate. The eight
       paths hold 7,286, and each path about 480 besides its delay line, against an allocation of 250.
   * - At most 5,000 cells for agr_tsq (make synth TOP=agr_tsq SDC=syn/agr_tsq.sdc)
     - Missed. The block reports 9,287 cells and 2,543 flip-flops with 279 ps to spare. The storage
       wrapper, built as flip-flops at 32 entries of 63 bits, takes about 7,100 cells, because every stored
       bit needs a hold multiplexer and an output inverter besides its flip-flop. Only a latch array or a
       register-file macro behind agr_ram can reach the target. The rest of the block holds 527
       flip-flops: the egress and event holding registers (314), the grant and intake stages (131), TSQ_DROPS
       and TSQ_TIME (64), and the flags, pointers and count (18).
   * - Four ports at line rate lose no ingress entry (section 12.4 of the specification)
     - Not checked in make test. The unit testbenches send each port's random ingress entries 12 receive
       cycles apart, and the top-level test tsq_line_rate fails for the checker's reason given below. A
       simulation outside the test suite, of four mailboxes and agr_tsq with entries 9 receive cycles apart
       on every port at offsets up to ±100 ppm, lost no entry with ideal synchronizers and with every
       synchronizer resolving a cycle late, where the previous mailbox lost 43 of 348. The mailbox has no
       proof.
   * - 2.56 ns on every clock (make synth)
     - Met with 1 ps to spare by the synthesis tool's layout estimate, from the descriptor select of
       agr_edit into R6 of an egress path. By ideal clocks before repair the worst endpoint is at -338 ps,
       from the PTP header pointer through the field positions of agr_place and the FCS unit into R6 of
       an ingress path. The fan-out of the descriptor select alone takes about 0.6 ns. A path built alone
       (make synth-path) has -55 ps, in the checksum sum, and -24 ps from the input word into R6. No layout
       has been run, so the slow and fast corners after routing are not known.
   * - Time follower budget of 1,000 cells and about 120 flip-flops per port
     - Missed. Unit synthesis (make synth TOP=agr_tfollow SDC=syn/agr_tfollow.sdc SYNTH_BLOCKS=agr_tfollow,
       and the same for agr_tfwatch) reports 1,229 cells and 228 flip-flops for agr_tfollow and 84 cells
       and 23 flip-flops for agr_tfwatch, 1,313 cells and 251 flip-flops a port, with 375 ps to spare by
       ideal clocks. In make synth the four followers take 5,216 cells and 912 flip-flops. The counter
       (64), the coarse synchronizer (36), the loop and lock registers (error 18, increment 18, integral 9,
       filter 16, lock counter 16) and the settings copy with its slice crossing (39) remain. Only a
       change of the loop's pipeline or of the fixed crossings can reach the flip-flop figure.
   * - Time follower accuracy and lock time
     - The figures in the specification come from a simulation of agr_phc, agr_tfwatch and agr_tfollow
       alone, outside make test. The unit testbench (tb_agr_tfollow) checks lock time and accuracy at seven
       offsets, but changes the settings only during a receive reset, so a write while locked and the
       take-up time of the settings are not tested. The top-level tests check every ingress operand against
       R_cont and the mean over 200 µs at -100, -50, -30, -20, 0, 7, 20, 30, 50 and 100 ppm (make
       top-test-time_accuracy_a, time_accuracy_b and time_accuracy_wander, the last with ±3 ppm of
       wander), and they met the targets at seeds 1 to 3: a worst error of 1.47 ns, a mean of at most
       0.12 ns from 20 ppm on and RX_LOCKED read 11.83 to 11.89 µs after each reset and clock stop. They
       do not bound the ingress time after an increment or follower setting write, for which the
       specification gives no bound, and they run only at the reset gains.
   * - Lock of a follower at gains slower than the reset gains
     - The lock filter spans 512 cycles, matched to the reset gains. At KP_SHIFT 8 a beat of the clocks took
       the filtered error just past the 0.5 ns reset bound in simulation and lock was lost for one lock
       count. A larger TF_LOCK_BOUND is needed with slower gains.
   * - At most 1,500 cells and about 150 flip-flops for agr_event (make synth TOP=agr_event
       SDC=syn/agr_event.sdc SYNTH_BLOCKS=agr_event)
     - Cells met at 1,277. Flip-flops missed at 186, of which the event registers that software reads
       back hold 113 bits and the capture time and epoch 34. The timing is met with a tenth of the period
       kept spare.
   * - At most 3,500 cells and 1,150 flip-flops for agr_regs with the four agr_rxcfg (make synth)
     - Missed. make synth reports 3,447 and 1,000 cells and 964 and 332 flip-flops. Every flip-flop of
       the library has an inverted output and is followed by an inverter, so the flip-flops and their
       inverters take about 2,400 of the 4,447 cells. The shared counter adders saved about 600 cells and
       added 38 flip-flops of pending counts and rotation.
   * - coverage and pnr make targets
     - Not present. They join once every unit runs at the top level. Gate-level simulation and the
       equivalence check of a netlist have not been run.
   * - make formal (outside CI)
     - The control characters and the fixed latency of agr_path are proved unbounded in both directions
       at MAX_VLAN 0. The bytes outside the declared fields are proved only to depth 30 (about 23 words),
       only for frames that end with a terminate, and not at MAX_VLAN 1 or 2. The queue proof covers
       agr_tsq alone at two ports and depths 4 and 6, with the write data of the pipeline left as the
       design computes it but not checked against the sources. The ingress time arithmetic, the tag fields
       and the mailbox crossing have no proof.
   * - Mutant M027 (reset value in agr_edit)
     - It survives its test and is accepted by an equivalence proof of agr_path bounded to 12 cycles after
       reset (dv/mutants/proofs). An unbounded proof did not finish. On an egress path the value is read
       once, in the cycle after the first start reaches R5 and before the settings sample, when no field
       leaves. M029 (the frame status of agr_place) is cleared by one statement at reset and at a frame
       start, so its fault now reaches every frame and tb_agr_path catches it. M023 (a reset value in
       agr_csum) is proved equal to the product without a bound.
   * - Mutant M022
     - Waived as equivalent by reasoning, with the reason in dv/mutants/waivers.txt. One waiver is left for
       later draws.
   * - At most 5,000 cells and 682 flip-flops (432 in the delay line) for one path (make synth-path)
     - Missed. An egress path reports 6,921 cells and 918 flip-flops, and an ingress path (make synth-path
       SYNTH_PARAMS=INGRESS=1) 6,685 and 912. Besides the 436 of the delay line and its fill flags, the
       time operands hold 205 on egress (operand 64, time of day 78, rounding 25, hint 32) and 199 on
       ingress (operand 64, new correctionField 64, hint 32, queue share 34), the editor 136, the parser
       55, the FCS and checksum units 66 and the two trackers 20 (137, 65 and 20 on ingress). The ingress
       correctionField copy is needed because the next frame's sample can overwrite the operand before a
       UDP correction has left R5, and a sum formed again at R5 would have to pass the FCS fold in the
       same cycle.
   * - At most 1,100 cells for agr_fcs and 700 for agr_csum in one path (make synth-path)
     - Missed. make synth-path reports 1,384 cells for agr_fcs and 811 for agr_csum. The FCS unit holds
       three four-byte advances (one of them on two lanes), a two-byte and a one-byte advance, and the
       output lanes. The checksum unit holds one shared carry-save tree and end-around add.
   * - Paths into R6 through agr_edit and agr_fcs (make synth-path)
     - By ideal clocks before repair the egress path ends 24 ps short of the clock from the input word into
       R6 and 55 ps short in the checksum sum, and the ingress path (SYNTH_PARAMS=INGRESS=1) has 26 ps to
       spare, against an aim of 256 ps on every path. The FCS fold takes about 1.1 ns from the edited
       word to R6, mostly the four-byte, two-byte and one-byte advances of the FCS word's own bytes.
   * - Late lanes of the FCS unit
     - The FCS unit takes the new bytes of lanes 2 to 7 from R6 a cycle late and those of lanes 0 and 1
       from the edited word. It relies on the editor to place a byte behind it only in lanes 2 to 7 of a
       word without FCS bytes, which agr_fcs asserts in simulation.
