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

The targets and checks below have not been met or not yet run. The budget per block and its measured
figures are in the README.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Status
   * - At most 60,000 cells for the default build (make synth)
     - Missed after two attempts at the path. make synth reports 75,880 cells. The eight paths take 53,404,
       the queue with its mailboxes 7,174, the four followers 5,180, agr_phc 4,002, agr_regs with the four
       agr_rxcfg 4,449 and agr_event 1,261. The first attempt split agr_edit, accumulated the time operands,
       gave the FCS unit one data matrix and the checksum unit one shared sum (one egress path from 8,836
       to 6,921 cells in make synth-path). The second found no further saving that kept the behaviour and
       the timing. The queue storage became a latch array (3,574 cells fewer).
   * - At most 10,000 flip-flops for the default build (make synth)
     - Missed. make synth reports 11,595 flip-flops and, apart from them, 2,048 latches of the queue
       storage. The eight paths hold 7,286 (3,488 of them the delay lines and their fill flags), the
       followers 912, agr_regs and agr_rxcfg 1,296, agr_phc 655, the queue 596 and its mailboxes 556.
   * - 2.56 ns on every clock with a tenth of the period to spare at synthesis (make synth)
     - Missed. The synthesis tool's layout estimate meets the clock with 42 ps to spare, on the read of
       the queue's latch array into o_prdata, which gets half a cycle. By ideal clocks before repair the
       worst endpoint is at -209 ps, in an egress path into R6. A path built alone (make synth-path) is
       24 ps short from the input word into R6 and 55 ps short in the checksum sum. No layout has been
       run, so the slow and fast corners after routing are not known, and hold at the latch array is
       not timed.
   * - Budgets of the blocks (make synth, table in the README)
     - The path (5,000 cells and 682 flip-flops each), the queue with its mailboxes, the followers (1,000
       cells and 120 flip-flops each), agr_phc, agr_regs with agr_rxcfg and the flip-flops of agr_event
       are over their budgets. Within one path the time operands hold 205 flip-flops on egress and 199 on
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
     - make formal-ci proves in both directions that agr_path keeps every control character and its latency of
       six cycles, without a bound, at MAX_VLAN 0 and at MAX_VLAN 2. It proves that no byte outside the
       declared fields changes to depth 20 (about 13 words) at both settings, that the data of control
       characters and the early bytes are kept to depth 20 at MAX_VLAN 0 and to depth 40 at MAX_VLAN 2, and
       conservation and order of agr_tsq without a bound at two ports and depths 4 and 6. At MAX_VLAN 2 each
       proof of the bytes outside the declared fields took 5 to 17 minutes in make formal-ci, depending on the
       load of the machine, so it stays at depth 20. make formal-ci took 20 minutes with three proofs side by
       side. make formal also takes the MAX_VLAN 0 byte proofs to depth 30, and on the final design those of
       the bytes outside the declared fields were started and stopped unfinished. The path proofs hold only for
       frames that end with a terminate, and MAX_VLAN 1 has no proof. The ingress time arithmetic and the tag
       fields have no proof.
   * - Flip-flop models in the proofs
     - The proofs read a flip-flop model of agr_bank and of the latch array behind agr_ram. make formal-ci
       proves each model equal to its RTL, latches and clock gates included, without a bound in a
       multi-clock model: a 2-bit bank with and without reset, and 2-bit register files of 3 and 4 rows. The
       inputs of both change only with the rising clock, a register-file row is compared once it has been
       written, in the low phase that the next rising edge samples, and larger sizes are taken to repeat the
       same argument bit by bit and row by row.
   * - Mailbox crossing
     - The mailbox checker asserts no loss, no duplicate and order at the ports of every agr_tsq_mailbox in
       tb_agr_tsq, tb_agr_tsq_p1d8, tb_agr_tsq_p8d64 and the top-level tests (make test). It waives an entry
       offered during a reset of either side or within 16 cycles after it, and an entry still open at a
       reset. The crossing has no formal proof.
   * - Mutants M022 and M027
     - Both survive their tests and are waived as equivalent by reasoning (dv/mutants/waivers.txt), which
       uses both waivers. M023 is proved equal to the product without a bound. Every other row of
       dv/mutants/mutants.csv is caught by its test (make mutants).
   * - Late lanes of the FCS unit
     - The FCS unit takes the new bytes of lanes 2 to 7 from R6 a cycle late and those of lanes 0 and 1
       from the edited word. It relies on the editor to place a byte behind it only in lanes 2 to 7 of a
       word without FCS bytes, which agr_fcs asserts in simulation only.
   * - A UDP/IPv6 trailer at line offsets 2042 to 2046 makes the frame count as errored
     - The trailer and the FCS are written correctly, but the word index saturates at 255, so the trailer
       check runs again on the FCS word and fails on the idles after the terminate. The frame is counted
       errored instead of edited and offers no queue entry. Found by the review of the path redesign and
       not fixed. No test in make test covers it.
   * - tb_agr_path fails at seeds 21, 22, 32 and 51
     - Those seeds put an error character on domainNumber, which cuts no field. The testbench's reference
       expects the domain byte from before the error, and the path reports 0xFE from the line. The
       specification does not say which is right. make test runs seed 1 only.
   * - The event unit's rules assume an increment from 1 ns to 4 ns
     - Below about 0.33 ns a capture could read 10^9 ns. The increment register allows smaller values.
