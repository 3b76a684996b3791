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

Features not built
==================

The functions below are specified but not built yet. Their registers (TF_GAIN, TF_LOCK_BOUND,
TF_LOCK_COUNT, TSQ_STATUS, TSQ_TAG, TSQ_TIME, TSQ_DROPS, PPS_WIDTH, STROBE_SEC, STROBE_NSEC, STROBE_PERIOD,
STROBE_CTRL and EVENT_CTRL) are decoded, read as their reset values and ignore writes. The interrupt causes
TSQ_PUSH, TSQ_DROP, STROBE_DISARM, LOCK_LOST, PPS and EVENT are never set.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Function
     - Effect today
   * - Time followers
     - The ingress time is always invalid, so every ingress candidate whose action subtracts, adds or
       queues is counted as errored, and one that subtracts or adds leaves with the error character.
       RX_LOCKED reads zero.
   * - Two-step timestamp queue
     - The QUEUE action bit pushes nothing. The queue registers read zero and TSQ_TAG answers as an empty
       queue.
   * - 1PPS, strobe and event capture
     - o_pps and o_strobe are held low and i_event is ignored.
   * - Switch-fabric loop in the top-level testbench
     - The residence invariant (subtract plus add equals residence time) and the ingress accuracy target
       need the followers and are not tested.

Targets and checks not yet met
==============================

The targets and checks below have not been met or not yet run.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Status
   * - At most 60,000 cells for the default build (make synth)
     - Missed. make synth reports 70,519 cells. The eight paths take 61,876 (7,360 an egress path and
       8,109 an ingress path), mostly the FCS matrices, the delay line and the correction and checksum
       adders.
   * - At most 10,000 flip-flops for the default build (make synth)
     - make synth reports 8,672 without the followers, the queue and the event unit, whose allocations
       add 2,650, so the target is expected to be missed. Each path holds about 425 flip-flops besides its
       delay line, against an allocation of 320.
   * - 2.56 ns on every clock (make synth)
     - Met with 0 ps to spare by the synthesis tool's layout estimate, on the L2 correction add of an
       egress path into R6. By ideal clocks before repair the worst endpoint is at -116 ps, on the
       checksum sum behind the descriptor select, and the L2 add is at -109 ps. A path built alone (make
       synth-path) has +21 ps by ideal clocks, on the same add. No layout has been run, so the slow and
       fast corners after routing are not known.
   * - coverage and pnr make targets
     - Not present. They join once every unit runs at the top level. Gate-level simulation and the
       equivalence check of a netlist have not been run.
   * - make formal (outside CI)
     - The control characters and the fixed latency of agr_path are proved unbounded in both directions
       at MAX_VLAN 0. The bytes outside the declared fields are proved only to depth 30 (about 23 words),
       only for frames that end with a terminate, and not at MAX_VLAN 1 or 2. The queue proof waits for
       the queue.
   * - Mutants M023 and M027 (reset values in agr_csum and agr_edit)
     - They survive their test and are accepted by an equivalence proof of agr_path bounded to 12 cycles
       after reset (dv/mutants/proofs), which covers a first frame starting up to six cycles after reset.
       An unbounded proof did not finish.
   * - Mutants M001 and M022
     - Waived as equivalent by reasoning, with the reasons in dv/mutants/waivers.txt. No waiver is left for
       later draws.
