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
     - The stop or the reset is seen only through synchronizers. RX_LOCKED can read 1 for those cycles. The
       path takes the time of a frame as valid only when lock holds through the sixth cycle after its
       sample, so no frame is edited or queued with that time.
   * - At receive-clock offsets close to zero the ingress time has a static error of up to ±1.28 ns
     - The compare cannot see where the receive edge falls within a core cycle, and without drift that phase
       does not average out. It stays within the 2.56 ns bound, and the mean-error target applies from
       20 ppm on.

Targets and checks not yet met
==============================

The targets and checks below have not been met or not yet run. The budget per block and its measured
figures are in the README.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Status
   * - At most 60,000 cells for the default build (make synth)
     - Missed after two attempts at the path. make synth reports 74,207 cells. The eight paths take 51,647,
       the queue with its mailboxes 7,142, the four followers 5,256, agr_phc 4,039, agr_regs with the four
       agr_rxcfg 4,450 and agr_event 1,266. The first attempt split agr_edit, accumulated the time operands,
       gave the FCS unit one data matrix and the checksum unit one shared sum (one egress path from 8,836
       to 6,921 cells in make synth-path). The second found no further saving that kept the behaviour and
       the timing. The queue storage became a latch array (3,574 cells fewer). In agr_edit the sampled
       settings and the descriptor moved aside became clock-gated banks, about 130 cells fewer a path.
   * - At most 10,000 flip-flops for the default build (make synth)
     - Missed. make synth reports 11,787 flip-flops and, apart from them, 2,064 latches: 2,048 of the queue
       storage and 16 in the clock gates of the path banks. The eight paths hold 7,478 (3,488 of them the
       delay lines and their fill flags), the followers 912, agr_regs and agr_rxcfg 1,296, agr_phc 655,
       the queue 596 and its mailboxes 556. The clock repair of agr_edit and agr_place added about 26
       flip-flops a path (field places, checks and enables registered a word ahead), and the banks remove
       none.
   * - 2.56 ns on every clock with a tenth of the period to spare at synthesis (make synth)
     - Missed. The synthesis tool's layout estimate meets the clock with 2 ps to spare, on the read of
       the queue's latch array into o_prdata, which gets half a cycle. By ideal clocks before repair the
       worst endpoint is at -101 ps, from the header pointer of a parser into its checksum offset. The
       correctionField add of the path, at -209 ps before its repair, is off the list. The input word
       reaches R6 at -72 ps through the start decode, the frame byte 63 decision at the edit lane masks
       and the FCS fold, of which the fold takes about 1.4 ns. An egress path built alone (make
       synth-path) meets the clock with 22 ps to spare by ideal clocks. An ingress path built alone (make
       synth-path SYNTH_PARAMS=INGRESS=1) is 12 ps short in the checksum sum and 1 ps short from the
       input word into R6. No layout has been run, so the slow and fast corners after routing are not
       known, and hold at the latch array and the bank clock gates is not timed.
   * - Budgets of the blocks (make synth, table in the README)
     - The path (5,000 cells and 682 flip-flops each), the queue with its mailboxes, the followers (1,000
       cells and 120 flip-flops each), agr_phc, agr_regs with agr_rxcfg and the flip-flops of agr_event
       are over their budgets. One egress path is 6,949 cells and 944 flip-flops in make synth-path (an
       ingress path 6,836 and 935 in make synth-path SYNTH_PARAMS=INGRESS=1), and
       agr_edit with agr_place 2,044 cells and 162 flip-flops of them (1,928 and 136 before the clock
       repair and the banks). Within one path the time operands hold 205 flip-flops on egress and 199 on
       ingress, where the ingress copy of the new correctionField (64) is kept because the next frame's
       sample can overwrite the operand before a UDP correction has left R5. Within a follower the
       counter (64), the coarse synchronizer (36) and the loop and lock registers remain after its second
       pass (1,229 cells and 228 flip-flops in make synth TOP=agr_tfollow SDC=syn/agr_tfollow.sdc
       SYNTH_BLOCKS=agr_tfollow).
   * - Mean ingress error under 0.5 ns over 200 µs at 20 ppm and more
     - Met as a signed mean (at most 0.12 ns in make test, tests time_accuracy_a, time_accuracy_b and
       time_accuracy_wander at seeds 1 to 3). The mean of the magnitude is 0.54 to 0.70 ns. Below 20 ppm
       the error has a static part of up to ±1.28 ns (deviations above). The tests run at the reset gains
       only, and do not bound the ingress time after an increment or follower setting write, for which
       the specification gives no bound.
   * - Lock of a follower at gains slower than the reset gains
     - The lock filter spans 512 cycles, matched to the reset gains. At KP_SHIFT 8 a beat of the clocks took
       the filtered error just past the 0.5 ns reset bound in simulation and lock was lost for one lock
       count. A larger TF_LOCK_BOUND is needed with slower gains.
   * - Follower settings written while locked
     - The take-up of a TF_GAIN, TF_LOCK_BOUND or TF_LOCK_COUNT write at a running follower is tested only
       by a simulation outside make test. The slice crossing of those settings has a multiplexer in front
       of its synchronizer, safe only because a copy is used after a full clean sweep.
   * - Cover points of a test plan (make coverage)
     - make coverage measures 98.1% of lines and 98.2% of branches of rtl/ (Verilator's line coverage,
       which counts blocks and branch arms) with no exclusion, against 90%. The project has no written
       test plan with cover points, so none are counted.
   * - make pnr, gate-level simulation and the equivalence check of a netlist
     - Not built and not run. No layout of the design exists, so no routed slack, DRC or hold figure is
       known.
   * - Formal proofs
     - make formal-ci proves the control characters and the fixed latency of agr_path unbounded in both
       directions at MAX_VLAN 0, the bytes outside the declared fields to depth 20 (about 13 words), and
       conservation and order of agr_tsq unbounded at two ports and depths 4 and 6. make formal takes the
       path proofs to depth 30. On the final design the depth-30 proofs of the bytes outside the declared
       fields were started and stopped unfinished. The proofs hold only for frames that end with a
       terminate and not at MAX_VLAN 1 or 2. The queue proofs read a flip-flop model of the register file
       in place of the latch array, and the ingress time arithmetic, the tag fields and the mailbox
       crossing have no proof.
   * - Mutants M022 and M027
     - Both survive their tests and are waived as equivalent by reasoning (dv/mutants/waivers.txt), which
       uses both waivers. M023 is proved equal to the product without a bound. Every other row of
       dv/mutants/mutants.csv is caught by its test (make mutants).
   * - Late lanes of the FCS unit
     - The FCS unit takes the new bytes of lanes 2 to 7 from R6 a cycle late and those of lanes 0 and 1
       from the edited word. It relies on the editor to place a byte behind it only in lanes 2 to 7 of a
       word without FCS bytes, which agr_fcs asserts in simulation only.
   * - The event unit's rules assume an increment from 1 ns to 4 ns
     - Below about 0.33 ns a capture could read 10^9 ns. The increment register allows smaller values.
