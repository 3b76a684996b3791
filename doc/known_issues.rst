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
     - Missed. make synth reports 82,787 cells. The eight paths take 63,773, mostly the FCS matrices and
       the correction and checksum adders, and the queue with its mailboxes 10,234.
   * - At most 10,000 flip-flops for the default build (make synth)
     - Missed. make synth reports 11,847 without the followers and the event unit. The queue holds 2,577
       (2,016 of them storage) and the four mailboxes 304. Each path holds about 430 flip-flops besides
       its delay line, against an allocation of 320.
   * - At most 5,000 cells for agr_tsq (make synth TOP=agr_tsq SDC=syn/agr_tsq.sdc)
     - Missed. The block reports 9,502 cells and 2,645 flip-flops. The storage wrapper alone, built as
       flip-flops at 32 entries of 63 bits, takes 7,137 cells, because every stored bit needs a hold
       multiplexer and an output inverter besides its flip-flop. Only a latch array or a register-file
       macro behind agr_ram can reach the target. The rest of the block holds 629 flip-flops: the egress
       and event holding registers (310), the intake pipeline (240), the drop count and TSQ_TIME (64) and
       the pointers.
   * - Four ports at line rate lose no ingress entry (section 12.4 of the specification)
     - Not met in the worst case. A mailbox is free again within 4 core cycles and 3 receive cycles after
       its capture, plus the arbiter wait of up to 3 cycles, while 64-byte frames at the shortest spacing
       give 9 cycles until the next capture. When all four mailboxes request in one cycle, port 3 waits 3
       cycles, and if both of its synchronizers then resolve a cycle late, its next entry is dropped and
       counted. Without that late resolution it is free within 8 cycles. The mailbox has no proof,
       and it was simulated only with ideal synchronizers, outside the test suite.
   * - 2.56 ns on every clock (make synth)
     - Met with 9 ps to spare by the synthesis tool's layout estimate, in a path. The margin is
       thin, and by ideal clocks before repair the worst endpoint is at -169 ps. No layout has
       been run, so the slow and fast corners after routing are not known.
   * - Time follower budget of 1,000 cells and about 120 flip-flops per port
     - Missed. Unit synthesis (make synth TOP=agr_tfollow SDC=syn/agr_tfollow.sdc SYNTH_BLOCKS=agr_tfollow,
       and the same for agr_tfwatch) reports 1,370 cells and 305 flip-flops for agr_tfollow and 84 cells
       and 23 flip-flops for agr_tfwatch, 1,454 cells and 328 flip-flops a port. The counter (64), the
       coarse synchronizer (36) and the settings crossing with its stability check (114) alone pass the
       flip-flop figure.
   * - Time follower accuracy and lock time
     - The figures in the specification come from a simulation of agr_phc, agr_tfwatch and agr_tfollow
       alone, outside make test. No unit testbench of the follower exists yet. The top-level tests check
       every ingress operand against R_cont and the mean over 200 µs at -100, -50, -30, -20, 0, 7, 20, 30,
       50 and 100 ppm (make top-test-time_accuracy_a, time_accuracy_b and time_accuracy_wander, the last with
       ±3 ppm of wander), and they met the targets at seeds 1 to 3: a worst error of 1.47 ns, a mean of at
       most 0.12 ns from 20 ppm on and RX_LOCKED read 11.83 to 11.89 µs after each reset and clock stop. They do not bound the
       ingress time after an increment or follower setting write, for which the specification gives no
       bound, and they run only at the reset gains.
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
   * - Mutants M023, M027 and M029 (reset values in agr_csum and agr_edit)
     - They survive their test and are accepted by an equivalence proof of agr_path bounded to 12 cycles
       after reset (dv/mutants/proofs), which covers a first frame starting up to six cycles after reset.
       An unbounded proof did not finish.
   * - Mutants M001 and M022
     - Waived as equivalent by reasoning, with the reasons in dv/mutants/waivers.txt. No waiver is left for
       later draws.
