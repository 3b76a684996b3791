.. ============================================================================
.. design_review.rst: findings against the plan and their fixes
.. ============================================================================

######################
Design Review Record
######################

.. sectnum::

Method
======

Before design work the plan was given to reviewers who had no part in it, together with the requirements
only. They worked concrete cases through it step by step, recomputed its budgets and reported faults they
could show, each with its failing case. A second reading of the plan and the requirements later added the
cases of section 3. Nothing in that second reading was run, so each of its cases is settled here by a test,
an assertion or a rule in the specification.

Severity is serious when the fault corrupts time or data, hangs the block or misses a target, and minor
otherwise. The last column names the test or run that covers each case. Where no test of make test covers
it, the column says so and names the run that showed the case.

First review
============

The findings of the first review are listed below.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 32 26

   * - No
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A transparent clock takes a Sync on an ingress port whose follower is not locked, or whose edit is
       cut. The frame leaves ingress unedited with a good FCS, and the egress add on another port puts the
       whole residence counter into correctionField.
     - Serious
     - An ingress candidate with subtract or add that is not edited leaves with an error character in place
       of its last FCS byte and is counted as errored.
     - tb_agr_path (ingress error character), top-level ingress_actions, time_unlocked, time_rx_reset,
       time_control_chars and time_residence
   * - 2
     - UDP/IPv4 insertion with the checksum in lane 4 or 6 of its word. The last bytes of the old
       originTimestamp enter after the checksum has left, so a two-step Sync carrying an estimate leaves
       with a bad UDP checksum.
     - Serious
     - The update takes the old originTimestamp as zero in every layout. A non-zero old value is counted as
       errored with an interrupt cause, and the deviation stands in the known-issues list.
     - top-level egress_udp4_origin, tb_agr_path
   * - 3
     - Commit to a port whose receive domain is in reset. The ingress part waited with no limit while the
       shared shadow held the only copy, and a shadow write two cycles after a commit changed data that the
       receive side was still sampling.
     - Serious
     - The shadow is locked during a commit (PSLVERR), the handshake has a time limit, and a commit to a
       port in receive reset or timing out drops its ingress part at once with a status bit.
     - tb_agr_regs (commit during receive reset, shadow write after commit, stopped receive clock)
   * - 4
     - Software steps the time of day while an ingress entry is between arrival and queue intake. The
       converted time lands on the new scale while egress entries of the same cycle stay on the old one.
     - Serious
     - The step epoch is recorded at arrival and an entry converted after a later step carries a step flag.
       Steps and loads are at least 64 cycles apart so the 2-bit epoch cannot wrap.
     - tb_agr_tsq (STEP from the epochs), top-level tsq tests (STEP against the step history)
   * - 5
     - A Gray-coded event count crosses a one-sided reset. A receive reset turns count 5 into 0 in one cycle,
       so the core adds phantom errors, and a core reset alone shows old errors after reset.
     - Serious
     - Receive events cross as toggles, every crossing is re-baselined when the core leaves reset and while
       the other side's reset level is set, and each passes one more synchronizer stage than that level.
     - tb_agr_regs (counts exact across each one-sided reset, events up to the reset edge), top-level reset_core and reset_rx0 to reset_rx3
   * - 6
     - The flip-flop budget recomputed bottom-up comes to about 10,700 against the target of 10,000.
     - Serious
     - Egress queue entries are read from the operand and descriptor, event captures go to the queue, the
       follower increment is combinational, insertion is rounded to the nanosecond and fields are narrowed.
       The allocations still sum to 10,318, so the gap remains open (see section 3, case 4).
     - make synth
   * - 7
     - The IPv4 checksum fold took the new correctionField through a 64-bit add into the ones'-complement
       sum, about 3.4 ns.
     - Serious
     - The fold uses the word sum of the operand and the carry out of the add, or equivalent terms computed
       a cycle ahead, so no new correctionField is summed behind the adder.
     - tb_agr_csum (starts in lanes 0 and 4), make synth
   * - 8
     - Egress e+1 and e+2 had no slack. The hint went through a 64-bit add into a flop at e+1, and the FCS
       pattern of the first correction word needed the adder output and then a CRC matrix.
     - Serious
     - The hint is registered with no logic in front and joins at e+2 through one carry-save stage. The FCS
       takes old bytes from R5 and new bytes from R6 one cycle later.
     - tb_agr_path (egress L2 lane-0 add at e+2), make synth
   * - 9
     - The time-of-day update (carry-save, 62-bit add, compare with 10^9, load mux) came to about 2.7 ns.
     - Serious
     - The sum and the sum minus 10^9 are computed in parallel and selected on the sign, with seconds + 1
       precomputed.
     - tb_agr_phc (rollover during adjust, step and slew), make synth
   * - 10
     - The queue intake converter T_now − (R_now − arrival) with the wrap at 10^9 and the write fan-out came
       to about 3.0 ns.
     - Serious
     - The converter takes two cycles, within the queue allocation.
     - tb_agr_tsq (ingress times with borrow and carry into the seconds), make synth
   * - 11
     - For UDP/IPv4 the old correctionField reaches R1 at e+3, not e+2 as the schedule said.
     - Minor
     - Schedule text corrected.
     - tb_agr_csum, top-level egress_udp4_add
   * - 12
     - At eight ports the sixteen sources offer up to 1.6 queue entries a cycle against one write.
     - Minor
     - The limit is stated and the excess is dropped and counted.
     - tb_agr_tsq_p8d64 (every source at once, drops counted exactly)
   * - 13
     - At eight ports a 64-entry queue is 64 × 64 = 4,096 bits, not the figure given.
     - Minor
     - The entry width is given as a function of NUM_PORTS.
     - make lint (NUM_PORTS 8 and TSQ_DEPTH 64 builds), tb_agr_tsq_p8d64, top-level tsq_depth64
   * - 14
     - Software reads the time word of an empty queue, an entry is pushed, and the tag read pops it, pairing
       the wrong time with the tag.
     - Minor
     - A TSQ_TAG read pops and latches the time word, so one read sequence returns one entry.
     - tb_agr_tsq (reads in the write cycle, empty and full), top-level tsq_pop_race
   * - 15
     - The Gray-coded counter moves at most one step a cycle only while the increment is below 4 ns.
     - Minor
     - The increment has a 2-bit nanosecond field.
     - tb_agr_phc (largest increment, one-bit Gray change asserted)
   * - 16
     - An IPv6 frame with its trailer past byte 2047 wraps the position counter and writes into the payload.
     - Minor
     - The counter saturates and such a trailer counts as absent.
     - tb_agr_parse (trailer limit), model self-test
   * - 17
     - With the terminate in lanes 0 to 3 the FCS lane is known five cycles ahead, not six.
     - Minor
     - Text corrected.
     - tb_agr_fcs (every terminate lane and start lane)
   * - 18
     - An ingress action of insert had no defined meaning in a 2-bit operation code.
     - Minor
     - Insert is decoded as pass on ingress.
     - top-level ingress_actions, tb_agr_path
   * - 19
     - In a 34-byte frame the correctionField can share a word with the FCS, so the FCS fold would need the
       adder output in the same cycle.
     - Minor
     - Frames shorter than 64 bytes are never edited.
     - top-level runts, tb_agr_path
   * - 20
     - On ingress the last correctionField word of one frame loads R6 in the cycle of the next frame's
       sample, with no spare cycle.
     - Minor
     - Kept, with an assertion.
     - agr_path assertion, tb_agr_path (close ingress frames)

Second reading
==============

The cases of the second reading are listed below.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 32 26

   * - No
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - After a receive reset the port's ingress actions return to pass and its follower locks again. Until
       software commits, a Sync passes unedited with a good FCS and an egress add on another port puts the
       whole counter into correctionField.
     - Serious
     - Ingress settings carry a valid bit, cleared by receive reset, core reset and a dropped commit and set
       only by a completed commit. While it is clear every ingress candidate gets the error character.
     - tb_agr_regs (valid bit after receive reset and commit), top-level reset_rx0 to reset_rx3
   * - 2
     - A receive clock stops for exactly ten wraps of the compared counter bits (163.84 µs) without a reset.
       The phase error reads zero, lock never drops, and every ingress time is 163.84 µs early.
     - Serious
     - Each receive domain sends a heartbeat toggle to the core. When the core sees none for 4 µs it holds
       that follower in acquisition until a new snapshot is loaded.
     - top-level time_clock_stop (stops of ten wraps, one wrap and 1 µs)
   * - 3
     - A commit to a port whose receive clock is stopped times out. The request is already in the
       synchronizer, and when the clock resumes the port copies the shadow, which by then holds another
       port's settings.
     - Serious
     - On a drop the core holds an invalid level to that port, released only when a later commit to the port
       is acknowledged, so stale settings are never used.
     - tb_agr_regs (commit to a stopped receive clock, stale request after the clock resumes)
   * - 4
     - The plan's flip-flop total is 10,318 against the limit of 10,000, and its active-settings and
       follower rows are low, so the real total is nearer 10,500.
     - Serious
     - Open. The rows are recounted from field widths at the first synthesis of the whole design, and the
       queue storage is the candidate for the saving.
     - make synth
   * - 5
     - Four ports at line rate with every frame queued. A mailbox served last by round-robin is busy for
       about twelve cycles, so the port's next entry is dropped while the queue has room.
     - Serious
     - The intake serves mailboxes before egress and event entries, and each acknowledge is launched two
       cycles before its data is taken. The core side now copies a mailbox entry into a core register as
       soon as it sees the request and acknowledges at once.
     - top-level tsq_line_rate, tb_agr_tsq (an entry behind a waiting mailbox), and the mailbox checker
       (no loss, no duplicate, order) in tb_agr_tsq, tb_agr_tsq_p1d8, tb_agr_tsq_p8d64 and every
       top-level test

Review of the path redesign for area
====================================

The redesign splits the field checks and placement of agr_edit into agr_place, builds the time operands in
halves, resets only R5, R6 and the fill marks of the delay line, and moves the timestamp outputs onto the
counter event (branch edit at e2ac72e). It also rebuilds agr_fcs around one data matrix with late lanes
taken from R6, and agr_csum around one shared sum (branch fcs at 1400aea). The RTL of both branches was read
against the specification, and the cases of the review brief were worked through agr_place, agr_edit,
agr_tscalc, agr_csum and agr_fcs. The two branches were then merged without a commit (edit at 7153736 and fcs at 1bd6649, whose later
commits change only documents and one comment), and tb_agr_path was
run on the merged RTL in the simulator with directed cases added to a copy of it: a computed zero UDP/IPv4
checksum (four frames, both start lanes, add and insert), UDP/IPv6 trailers at line offsets 2040 to 2047,
L2 and UDP/IPv4 frames of 64 to 84 bytes with zero to two tags in both lanes and every second FCS wrong, and a
reset of five to nine cycles at eleven points in and after a frame with a start in the first cycle after it.
Seeds 1 to 61 were run with these cases. The unit testbenches of agr_fcs and agr_csum passed at seed 1. The
top-level tests, the formal proofs and the mutants were not run, and no layout was made.

The synthesis figures measured on each branch are listed below. The egress path alone is make synth-path,
and the default build is make synth. The worst slack is by ideal clocks before repair. The synthesis
estimate of the layout meets the clock on every line, with 16 ps (main), 0 ps (edit) and 1 ps (merged) to
spare.

.. list-table::
   :header-rows: 1
   :widths: 16 14 14 14 14 14 14

   * - Build
     - Path cells
     - Path flip-flops
     - Eight paths, cells
     - Eight paths, flip-flops
     - Default build, cells and flip-flops
     - Worst slack
   * - main
     - 8,836
     - 940
     - 64,229
     - 7,116
     - 90,583 and 13,534
     - −180 ps
   * - edit
     - 8,025
     - 919
     - 63,247
     - 7,304
     - 89,570 and 13,722
     - −297 ps
   * - fcs
     - 7,805
     - 939
     - not run
     - not run
     - not run
     - −48 ps (path)
   * - edit and fcs merged
     - 6,921
     - 918
     - 53,303
     - 7,285
     - 79,575 and 13,703
     - −338 ps

The figures that the branches state in the known-issues list agree with these runs: 89,570 cells, 63,247 in
the paths, 13,722 flip-flops and −297 ps on edit, and 1,368 cells of agr_fcs, 879 of agr_csum and −48 ps on
fcs. The findings are listed below.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 32 26

   * - No
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A UDP/IPv6 candidate with a trailer at line offset 2042, 2045 or 2046, with add and QUEUE, on either
       path. The trailer fits below 2047 and is written, and the FCS is right, but the frame is counted
       errored and offers no queue entry. The word index saturates at 255, so the trailer check of agr_place
       runs again on the FCS word and fails on the idles after the terminate. A trailer at 2040 passes, and
       main fails in the same way.
     - Serious
     - The trailer check has a passed flag, as the other fields have, so that a saturated word index
       cannot repeat it. The specification states the longest accepted frame (16,383 bytes).
     - tb_agr_path (UDP/IPv6 frames of 2,040 to 2,060 and 16,383 bytes in both start lanes, with the
       reference taking a trailer beyond 2047 as none)
   * - 2
     - tb_agr_path fails on edit at seeds 21, 22, 32 and 51. An error character sits on domainNumber
       (byte H+4), which cuts no field, and the reference expects the domain byte as it was before the
       error was placed, while the path reports 0xFE from the line. The reference takes sequenceId from the
       line.
     - Minor
     - The specification now gives the tag as the data bits of domainNumber and sequenceId as they enter,
       whatever their control bits, and says that a control character there cuts nothing. The reference
       takes the domain from the line as well.
     - tb_agr_path (control characters on both tag fields, seeds 1 to 4, 21, 22, 32 and 51)
   * - 3
     - The eight paths of the default build hold 7,304 flip-flops on edit and 7,285 merged, against 7,116
       on main, although an egress path alone falls from 940 to 919. Each ingress path now keeps its own new
       correctionField (64 bits) and the queue share of its operand and epoch (34 bits).
     - Serious
     - Open. The flip-flop limit of 10,000 was already missed on main, and the redesign moves it further
       away.
     - make synth
   * - 4
     - The specification on main, and on edit since its merge of main, holds four unresolved merge blocks
       where the event unit and the two-step queue sections meet, so parts of both are interleaved and the
       queue section is printed twice.
     - Minor
     - The blocks are resolved to one text.
     - No test of make test, because the documents have no check for merge markers. A search of doc/
       and the README for merge markers finds none.

Review of the area change
=========================

The second area change clocks every register group that loads on a condition through a gated bank
(agr_bank, a latch-based gate of agr_clock_gate and a plain flip-flop on the gated clock), moves the
per-port event counters of agr_regs into a latch array behind agr_ram, and takes the follower settings and the
synchronized core reset through the one held-data handshake of agr_rxcfg per receive domain. Before its RTL
the plan was given, with the requirements and the specification, to one reviewer who had no part in it. The
cases below were worked through the plan and its budget was recomputed. Rows 9 and 11 were backed by small
runs outside the repository. The last column names the test or run that covers each finding after the
change landed, and the rows that stay open are in the known-issues list.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 32 26

   * - No
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A core reset of minimum length under ingress candidates at line rate. The counter array is cleared
       by a sweep, and with the pending counts held at zero until the sweep ends, at least one errored
       event that crosses in that window is lost (two at eight ports).
     - Serious
     - The sweep is the ordinary read, add and write-back with the read word forced to zero, so pending
       counts collect from the first cycle after reset, and a row the sweep has not reached reads as zero.
     - tb_agr_regs and tb_agr_regs_p8 (a three-cycle core reset under events, with exact counts)
   * - 2
     - A counter or ID read in the first cycle after core reset would wait up to 12 cycles (24 at eight
       ports) for the sweep, although the specification gives zero wait states.
     - Minor
     - Removed by the fix of row 1.
     - tb_agr_regs (a counter read completing in the first cycle after reset), top-level reset_core
   * - 3
     - One pointer over all kinds visits a counter word once every 3 × NUM_PORTS cycles, and twice as
       rarely under back-to-back reads, so a read NUM_PORTS + 1 cycles after an event misses it, and a
       pending count of the ring's width overflows at eight ports.
     - Serious
     - Pending counts are sized for the longest visit interval at the specification's event spacing, and
       the read latency rule of the specification follows the array's visit interval.
     - tb_agr_regs and tb_agr_regs_p8 (events at minimum spacing against back-to-back reads, both latency
       bounds). No top-level test reads counters within the bounds.
   * - 4
     - A TF_GAIN write lands while a commit to that port is in flight, so the receive side can capture old,
       new or mixed settings bits without a synchronizer.
     - Serious
     - Follower settings may not change under an in-flight commit: they are refused while BUSY or copied
       at GO, and the specification says which values a commit carries. They are refused with PSLVERR.
     - tb_agr_regs (follower writes in the locked-shadow test), top-level time_follower_settings
   * - 5
     - A commit dropped by time-out still loads the follower when the stopped receive clock resumes and
       captures held data that was never committed to that port.
     - Serious
     - The follower's copy loads only under the condition that makes the port's ingress settings valid.
       The follower runs on the reset values whenever the port's settings are not valid.
     - tb_agr_regs (every valid ingress set and follower set must be a committed one)
   * - 6
     - After a core reset the follower registers read their reset values while the followers keep the
       last committed ones, so the lock time no longer follows the register map.
     - Minor
     - The synchronized core reset also returns the follower settings to their reset values, and the
       specification says which values are in use after every reset and after a dropped commit.
     - tb_agr_regs, tb_agr_tfollow
   * - 7
     - Registers with a reset value in the register map, or settings that core reset clears, are placed in
       data banks without reset. An egress Sync after core reset is then still edited by the old action,
       TSQ_TIME reads the word from before the reset and the time of day runs at a random rate after
       power-up.
     - Serious
     - Every field with a reset value and every setting that core reset clears uses a bank with reset or a
       reset flip-flop. Only registers that no read and no frame reaches before a qualified load are data
       banks.
     - tb_agr_regs and tb_agr_phc (every register read after reset from a random start state), top-level
       apb_basic and reset_core
   * - 8
     - The plan cuts byte placement to even offsets. That holds for correctionField and originTimestamp
       only, while an IPv6 trailer sits at an odd offset whenever the UDP length is odd and the FCS and
       the ingress error character can sit in any lane.
     - Serious
     - The cut is limited to the correctionField and originTimestamp placement. The trailer, the FCS and
       the error character keep all eight alignments.
     - top-level egress_udp6_add, udp6_trailer_chars and the cover point udp6.DIR.odd_trailer of make
       coverage
   * - 9
     - A C++ harness that changes inputs and raises the clock in one evaluation makes a reset bank load a
       cycle late in Verilator, because the gate's latch is in the clock path. With an evaluation between
       the input change and the rising edge, as the top-level bench does, no mismatch appears.
     - Minor
     - Every harness changes its inputs only after evaluating the rising edge, and the verification
       documents state the rule.
     - tb_agr_bank, and the load and hold assertions of agr_bank in every simulation
   * - 10
     - Gating removes no flip-flop. With the counter array (about −317 net) and the single crossing (about
       −80), the default build ends near 11,200 flip-flops against the limit of 10,000.
     - Serious
     - A further flip-flop lever is needed, and agr_path is 1,830 flip-flops over its budget.
     - make synth
   * - 11
     - A data bank saves one cell per bit, not two, because the inverter of the flip-flop's inverted output
       stays, and a bank with reset saves none. Sections 1 to 3 leave about 69,300 cells, and the
       multiplexer lever has no measured figure.
     - Serious
     - Data banks are used wherever row 7 allows, and the paths need about 1,160 cells fewer each beyond
       gating.
     - make synth, make synth-path

Reading of the area change's RTL
================================

After the RTL of the area change was written, its diff was read against the plan, its review and the
specification, unit by unit, for data banks read before a load, bank enables from another domain, changed
load conditions and the follower settings crossing. The one fault found is listed below.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 32 26

   * - No
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A commit to port p is dropped, then the core is reset. When the first stage of the core-reset
       synchronizer in port p's receive domain resolves late, the synchronized reset and the invalid level
       both fall one receive cycle before valid_r clears, so the copy of the dropped commit shows valid for
       that cycle.
     - Minor
     - The synchronized core reset masks the valid level of the settings in agr_rxcfg.
     - No test of make test, because the case needs a late resolution of a synchronizer. A testbench of
       agr_rxcfg alone with that resolution, run outside the repository, showed it and passed with the fix.

Review of the area closure
==========================

The area closure replaces the word-by-word checksum update with a residue of the correction operand, joins
every term known at the sample into one registered operand, removes the second CRC tree of the FCS unit, moves
held state into one-row latch banks (agr_latch_bank) and reads the framing of the leaving word from the
entering word's decode. Before its RTL the note of the change was reviewed against the requirements and
the specification alone, without the RTL, by one reviewer who had no part in it. The cases below were worked
through the note with short computations of the 64-bit and ones' complement arithmetic, and its budget was
recomputed. The last column names the test or run that covers each finding.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 32 26

   * - No
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - The note folds the operand from its terms but counts the wraps past 2^64 only at the field add.
       An ingress subtract with asymmetry −0x100, operand 0x40000 and C = 0x5000000 gives C' = 0x4FBFF00
       with one wrap and a word delta of 65,275, while the separate folds give 65,276. Every frame with a
       negative asymmetry would leave with its checksum off by one.
     - Serious
     - The fold is taken of the words that enter the field adder, and the wrap count comes from that
       adder, including the carry that a carry-save level drops at bit 64.
     - tb_agr_csum (independent sum of the words as sent), top-level arith_wrap_l2, arith_wrap_udp4,
       arith_wrap_udp6 (asymmetry at −2^27 and 2^27 − 1) and arith_random_1 to 3
   * - 2
     - The twoStepFlag delta is not a constant. An insert on a Sync whose twoStepFlag is already clear
       (flagField 0x0008) would leave with a UDP/IPv4 checksum wrong by 0x0200.
     - Serious
     - The flag term depends on the old bit, which has entered before the checksum leaves.
     - tb_agr_csum, top-level arith_insert (twoStepFlag set and clear before the insert)
   * - 3
     - The trailer's zero. The model's sum is zero only when every term is zero, so a trailer of 0xFFFF
       with correctionField written by pass and asymmetry 0 must become 0x0000. A residue path that forms a
       zero delta as 0x0000 writes 0xFFFF instead. Restating the trailer's zero in residue terms would
       change a rule that the change keeps.
     - Minor
     - The delta is an end-around sum that includes the complement of the wrap count, so it is never
       0x0000, and one compare (trailer 0xFFFF, old correctionField all ones, new zero, no insert) gives
       the single case in which the model's sum is zero.
     - top-level arith_ones (trailers 0xFFFF, 0x0000, 0x0001, 0x1234 and 0xFFFE with a field written with its
       own value and all ones to zero), tb_agr_csum
   * - 4
     - Latch rows have no reset value, but the register map gives reset values and a core reset clears
       every setting. SET_RX_LATENCY written as 0x123456 would read 0x123456 after a core reset, and a LOAD
       before any shadow write would load the old shadow time.
     - Serious
     - Banks with a specified reset value either stay flip-flops or are written with the reset value while the
       reset is held. In the change no such register went into latches.
     - No setting or shadow with a reset value went into latches. Top-level storage_reset_values (every
       register read in the first accesses after a core reset, then a LOAD and a commit before any write)
   * - 5
     - An APB write's data is not held in the cycle after the access. With back-to-back writes a bank that
       opens in the next cycle stores the next transfer's PWDATA.
     - Serious
     - APB-written banks take their data from a register loaded in the access phase. In the change no APB-
       written register went into latches.
     - No APB-written bank went into latches. Top-level storage_write_data (runs of writes with no idle cycle
       between transfers, each value read back and used)
   * - 6
     - TSQ_TIME as a latch bank shows the time of the next entry after the pop at the TSQ_TAG read, so one
       read sequence would return the tag and time of two entries.
     - Serious
     - TSQ_TIME stays a flip-flop bank.
     - Top-level storage_queue_reads
   * - 7
     - CAPTURE and the event captures take values of their access or event cycle, which are not held in the
       cycle after. As latch banks they would store the time of the next cycle, 2.56 ns late, beyond the
       event capture bound.
     - Serious
     - Captures stay flip-flops.
     - Top-level storage_capture (CAPTURE in every cycle across a second rollover and during a slew) and
       storage_event_step
   * - 8
     - The strobe target is an accumulator. As a latch bank its data would be its own output plus the period,
       a loop while the bank is open.
     - Serious
     - The running targets stay flip-flops.
     - Top-level storage_strobe_min (32 ns period, at least 100 pulses across a second rollover)
   * - 9
     - A receive reset in the cycle after a mailbox write. If the reset dropped a write whose enable had
       been registered, the row would keep the previous entry, which the core would then queue again.
     - Serious
     - agr_latch_bank drops a write only through its registered enable, so a write whose enable was registered
       before the reset completes. The latch banks of the change are the core copy of each mailbox, written
       from the receive copy while the handshake holds it, and part of the receive copy of the settings.
     - tb_agr_latch_bank, formal-latch_bank-data, formal-mailbox-prove and top-level storage_mailbox_reset
       (receive reset 0 to 40 cycles after a queued frame's start)
   * - 10
     - A late copy of a dropped commit may read the shadow while software writes it, so an assertion that a
       settings bank is never written while the other side reads it fails in a legal sequence.
     - Minor
     - The receive copy checks the real rule in place of the bank's data-hold assertion: a copy whose data
       changed while its latches were open is never used as valid beyond the bound of a late copy. The
       specification states that a late copy can hold a mixture of old and new bits.
     - Top-level commit_late_copy (16 mixed copies, each invalid within the bound), tb_agr_regs
   * - 11
     - The cell budget of the note relies on about 1,045 cells that no lever removes (the queue with its
       mailboxes, whose storage is already gated, and the followers), which puts the planned total at about
       60,545.
     - Serious
     - Each block's change was measured by synthesis before it was adopted. The measured figures are in the
       README and the misses in the known-issues list.
     - make synth
   * - 12
     - The flip-flop margin is used up once the handshake flip-flops of the mailboxes and agr_rxcfg, the
       captures, TSQ_TIME and a write-data register are counted, about 10,030 in all.
     - Serious
     - As for row 11.
     - make synth

Figures of the area closure
===========================

Each lever was measured by synthesis on its own branch before it was merged. The table below gives the
cells and flip-flops of the blocks it touched, from make synth-path (one egress path, units kept apart) or
make synth (default build), before and after. Synthesis draws every block anew when any block changes, so
blocks that a lever did not touch move by up to about 100 cells between runs.

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 22

   * - Lever
     - Make target
     - Before
     - After
   * - Checksum and trailer by residues (agr_csum)
     - make synth-path
     - 878 cells, 31 flip-flops
     - 582 cells, 39 flip-flops
   * - Egress hint in the operand, one carry-save level in the field add (agr_tscalc and agr_edit)
     - make synth-path
     - 2,245 cells, 335 flip-flops
     - 2,216 cells, 301 flip-flops
   * - Lanes 0 to 3 from the early copy of the edit word (agr_fcs)
     - make synth-path
     - 1,482 cells, 35 flip-flops
     - 1,284 cells, 36 flip-flops
   * - Field bytes from their few sources, one subtraction for the checksum positions (agr_place)
     - make synth-path, agr_place kept apart
     - 864 cells, 34 flip-flops
     - 675 cells, 32 flip-flops
   * - R6 held inverted, one subtraction for the UDP length checks (agr_path, agr_parse)
     - make synth-path
     - 842 and 659 cells
     - 798 and 605 cells
   * - Core copy of each mailbox in a latch bank, entries passed inverted (agr_tsq, agr_tsq_mailbox)
     - make synth
     - 5,564 cells, 1,144 flip-flops
     - 5,370 cells, 908 flip-flops, 240 more latches
   * - Settings held inverted (agr_phc, agr_regs, agr_event)
     - make synth
     - 7,052 cells
     - 6,891 cells
   * - Asymmetry, actions, lock bound and lock count of the receive copies in a latch bank (agr_rxcfg)
     - make synth
     - 1,008 cells, 436 flip-flops, 4 latches
     - 848 cells, 196 flip-flops, 248 latches
   * - Watch timer as a shift register (agr_tfwatch in agr_top)
     - make synth
     - 404 cells
     - 299 cells

The levers below were measured and not kept.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Lever
     - Reason
   * - Terminate of the leaving word carried from the entering tracker
     - It saved about 35 cells a path for 4 flip-flops, but the unbounded control proof of the ingress path
       did not finish in 19 minutes with it, against 100 s without it.
   * - Latency and gain shifts of the receive copies in latches (agr_rxcfg)
     - Behind latches they missed the clock by up to 41 ps, in the sample adder of the path and in the
       follower's loop.
   * - Receive copy of each mailbox, the queue's holding registers and TSQ_TIME in latches
     - The path changes its timestamp outputs in the cycle after o_ts_valid, and the head of the queue moves
       at the pop, so the data is not held while the latches are open.
   * - Shadows, captures and targets of agr_phc, agr_regs and agr_event in latches
     - CAPTURE and the event captures take values that change every cycle, the strobe target is an
       accumulator, APB write data is not held after the access, and the register map gives reset values.
       An egress latency in latches cost 580 cells in the paths because its adders got half a cycle, and a
       staging register for the event targets cost 1,430 cells.
   * - Follower counter held inverted, or its upper part as one carry chain or two incrementers
     - Each made the follower larger.
   * - Operand complete at the sample, including the asymmetry and the sign of the action
     - On egress the messageType, and with it the sign and the asymmetry, can arrive about 19 cycles after
       the sample (UDP/IPv6 with extension headers), so only the hint joins the operand.

Review of the held-source change
================================

The held-source change moves APB-written settings, the egress settings copies and the queue's holding
registers from flip-flops into latch banks (agr_latch_bank), whose data must stay at the input through the
cycle after the write. It gives the latch bank an optional reset value and adds one registered copy of the APB
write data (wdata_held), which holds through that cycle because APB writes are at least two cycles apart.
Before its RTL the note of the change was reviewed against the requirements and the specification alone,
without the RTL, by one reviewer who had no part in it. The cases below were worked through the note cycle by
cycle, and its flip-flop budget was recomputed from its own figures.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 32 26

   * - No
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - An egress or ingress frame gives o_ts_valid in cycle t, and the path changes its timestamp outputs in
       t+1. A holding latch that opens in t+1 would store the outputs of t+1, so the queued entry would carry
       another frame's sequenceId or time.
     - Serious
     - Only data that its writer holds went into latches: the time word and epoch of each egress hold, which
       the path changes no earlier than two cycles after the valid, and the event holds, once agr_event has
       one capture register per input. The egress tag and the receive copy of each mailbox stay flip-flops,
       because the path can change them in the cycle after the valid (the data-hold check fired in the
       line-rate queue tests when they were tried as latches).
     - a_data_held on every holding latch in every simulation, top-level meet_queue_next, tsq_line_rate,
       storage_mailbox_reset, formal-tsq-prove and formal-mailbox-prove
   * - 2
     - A commit in access cycle t and an egress frame sampled in t+1. Behind latches the latency reaches the
       sample adders in half a cycle, and with the latency loaded a cycle later than the latched actions and
       asymmetry the frame takes a mixture of the two sets.
     - Serious
     - The egress latency copies stay flip-flop banks, loaded at the GO edge. The actions and asymmetry are
       latches that open in t+1, and a frame sampled in t+1 reads both the new latency and, through the
       open latches, the new actions and asymmetry. Synthesis times the latch paths at half a cycle with
       no exception. A first version loaded the latency a cycle late, and top-level meet_sample_commit
       found the mixture.
     - Top-level meet_sample_commit (sample from four cycles before to four after the GO access),
       reset_rx1, make synth
   * - 3
     - PHC_SLEW_RATE is written while a slew runs. The rate feeds the remainder compare of every edge, so
       behind a latch that opens in the next cycle its path has half a cycle, and a missed path would let
       the time of day and the remainder take different amounts.
     - Serious
     - The rate enters the remainder difference as a third term, so it meets one carry chain, and synthesis
       times that half-cycle path with no exception. In the write cycle the compare takes the written data.
     - Top-level meet_slew_rate (rate writes 2 to 20 cycles after the SLEW and after each other, exact total
       at the end), tb_agr_phc, make synth
   * - 4
     - The note gave reset values only to the banks of agr_regs. PHC_INCR_FRAC, PHC_SLEW_TOTAL,
       PHC_SLEW_RATE, PPS_WIDTH and STROBE_PERIOD would keep their values through a core reset.
     - Serious
     - Every latch bank of a register with a reset value takes it while the reset is seen.
     - Top-level meet_reset_values_use, meet_reset_first_access, storage_reset_values,
       formal-latch_bank-reset, tb_agr_latch_bank
   * - 5
     - The note's assertion that the write word is stable in the cycle after a write fails on every write
       of new data, because the word changes at the write edge itself.
     - Minor
     - The word is asserted stable at the edge that closes the latches, and equal to the written data.
     - Assertions in agr_regs, agr_phc and agr_event, tb_agr_regs, tb_agr_phc
   * - 6
     - A hold waits, is granted in cycle g, and its source offers the next entry in g. The grant stage must
       take the old entry at the edge that ends g, before the latches open.
     - Minor
     - The grant stage samples at that edge, and the next entry opens in the low phase after it. The path
       from the holding latches into the grant stage is timed at half a cycle.
     - tb_agr_tsq (refills with a changed stamp), formal-tsq-prove, top-level meet_queue_next
   * - 7
     - Levers with nothing to act on: the strobe target is one register for start and running target, the
       PHC shadows are also loaded by CAPTURE, and the PPS count is a counter.
     - Minor
     - Struck. These stay flip-flops.
     - make synth
   * - 8
     - With every lever taken the note ends at about 9,519 flip-flops. Without the path holds of row 1 and
       with rows 2 and 3 fixed it ends above 10,000.
     - Serious
     - Further flip-flop levers were measured: the egress time-of-day operand as one nanosecond word (eight
       flip-flops an egress path), the event capture per input with the event holds in latches, and the
       egress time word and epoch in latches. The flip-flop target is met by a margin that the next
       change can use up (section 10).
     - make synth
   * - 9
     - The note does not say what the egress time-of-day operand lever changes. An operand derived after the
       sample from the moving time would take a LOAD or STEP between the sample and the insert.
     - Minor
     - The operand stays the time of the sample cycle. Its upper bits and the carried second are formed in
       the cycles after the sample from registers loaded at the sample.
     - Top-level meet_step_insert (STEP and LOAD effect edges from one cycle before to 15 after the sample),
       phc_step, arith_random_1 to 3
   * - 10
     - Only about 1,880 of the 3,384 cells needed are quantified in the note.
     - Serious
     - Every lever was measured by synthesis before it was adopted (section 10). The cell target is missed,
       and the known-issues list gives the best figure.
     - make synth

Figures of the held-source change
=================================

Each lever was measured by synthesis on its own branch before it was merged, in make synth (default build)
unless the row names make synth-path. Synthesis draws every block anew when any block changes, so blocks
that a lever did not touch move by up to about 100 cells between runs, and the eight paths by up to about
200.

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 22

   * - Lever
     - Block
     - Before
     - After
   * - Settings shadow, IRQ_ENABLE and the follower registers in latch banks with reset values, fed by the
       registered write word
     - agr_regs
     - 2,388 cells, 645 flip-flops
     - 2,402 cells, 521 flip-flops (28 of them the write word)
   * - Egress actions and asymmetry of each port in latch banks, latency in flip-flops
     - agr_regs
     - 2,402 cells, 521 flip-flops
     - 2,404 cells, 354 flip-flops
   * - Increment stage, slew total and slew rate in latch banks
     - agr_phc
     - 3,359 cells, 655 flip-flops
     - 3,367 cells, 566 flip-flops
   * - Strobe period and PPS width in latch banks, PPS count loaded with the width
     - agr_event
     - 1,150 cells, 186 flip-flops
     - 1,205 cells, 142 flip-flops
   * - Egress time word and epoch of each hold in a latch bank
     - agr_tsq
     - 4,761 cells, 596 flip-flops
     - 4,770 cells, 464 flip-flops
   * - One capture register per event input, event holds in latch banks
     - agr_event and agr_tsq
     - 1,195 and 4,827 cells, 142 and 464 flip-flops
     - 1,219 and 4,846 cells, 176 and 398 flip-flops
   * - Error and filter of the follower held inverted, last proportional shift merged with the reset-gain
       select
     - agr_tfollow (four)
     - 4,102 cells, 624 flip-flops
     - 3,977 cells, 624 flip-flops
   * - Egress time-of-day operand as one word of nanoseconds and upper fraction, wrap decided with the last
       carry, operand steps sharing one increment of the high half
     - agr_tscalc (make synth-path)
     - 1,191 cells, 171 flip-flops
     - 1,027 cells, 165 flip-flops
   * - Shared-term tables for the one- and two-byte CRC advances, rotation in two steps, frame end decoded
       a word ahead
     - agr_fcs (make synth-path)
     - 1,172 cells, 36 flip-flops
     - 1,111 cells, 37 flip-flops
   * - Field places from the open flag with the start joined last, seconds taking their carry at the wrap
       edge, kept selects in agr_place and agr_csum
     - agr_path (eight)
     - 45,245 cells, 7,237 flip-flops
     - 44,854 cells, 7,233 flip-flops
   * - Upper time-of-day sum in carry-select halves, kept slew compare and remainder half
     - agr_phc
     - 3,277 cells
     - 3,297 cells

The final run of make synth gives 62,508 cells, 9,970 flip-flops and 3,766 latches, against 63,384 cells,
10,577 flip-flops and 3,073 latches before the change. The levers below were measured and not kept.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Lever
     - Reason
   * - Egress latency copies in latches
     - The path's sample adders then start at the opening edge with half a cycle. Synthesis upsized the
       egress paths by about 24 µm² against 10 µm² saved in agr_regs, and the latch path missed by 11.8 ps
       in one draw.
   * - PHC increment in latches
     - The time-of-day sum reads it every cycle and missed the clock by 38.9 ps from the latch.
   * - Receive copy of the ingress latency and follower gains in latches (agr_rxcfg)
     - Measured again: the latency into the ingress sample missed by 38 ps and the gain shifts into the
       follower by 64 ps.
   * - Egress tag of the queue holds and the receive copy of each mailbox in latches
     - The path changes the descriptor, and on ingress every timestamp output, in the cycle after the valid,
       and a_data_held fired in the line-rate queue tests.
   * - EVENT_CTRL in a latch bank
     - Six more cells for three flip-flops.
   * - Correction add in 16-bit carry-select blocks, ingress operand without carry-select
     - Each saved cells in the path alone (about 39 and 66 a path) and missed the clock in the merged
       build, by 23 ps into R6 and by 76 ps into the ingress operand.
   * - Storage of the follower's integral, count, slip, lock or time inverted, one shared count decrementer
     - Each made the follower larger.
   * - Time of day, shadows or slew remainder of agr_phc held inverted
     - Each made agr_phc larger.
   * - Delay-line stages in other polarities, parser, checksum or CRC registers held inverted
     - R1 to R6 already alternate so that no stage needs an inverting copy. The other changes made the paths
       larger, the CRC register by 589 cells over the eight paths.
   * - Synthesis at higher effort, with the area goal or with several tries
     - Higher effort kept the build of the default effort, and the area goal gave the same netlist. Four
       tries gave 190 fewer cells by choosing among draws with a changed timing slack, which is no lever of
       the design.

Figures of the arithmetic rewrite
=================================

After the held-source change the units were reworked once more for cells, with no change of clocking,
storage kind or crossing, so no review was held. Each lever was measured by make synth on a branch of its
own unit, from the build of 62,508 cells, and kept only where its own block and the total went down without
a negative slack or a missed layout estimate. Synthesis draws every block anew on any change of logic, and in
builds of unchanged RTL the blocks moved by up to about 230 cells, so a lever below about 50 cells a path is
within that spread. The table gives the kept levers with the total of their branch after the lever.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Lever
     - Block
     - Block cells
     - Total cells
   * - Upper 8-bit blocks of the correction add make one sum and increment it by the block carry, taken from
       a kept all-ones flag, in place of a second sum and a select
     - agr_edit (make synth-path, egress and ingress)
     - 1,674 and 1,683 to 1,612 and 1,622
     - 62,052
   * - Byte-63 decision of the entering word no longer kept apart
     - agr_edit (make synth-path)
     - 1,612 and 1,622 to 1,601 and 1,610
     - 61,834
   * - One-byte fold step of the FCS by its gated first byte, which leaves bytes 1 to 3 in place, in place
       of a 32-bit select
     - agr_fcs (make synth-path, egress and ingress)
     - 1,090 and 1,228 to 1,068 and 1,219
     - 62,243
   * - Ingress operand high half reduced by two less the carries in one subtraction
     - agr_tscalc, ingress (make synth-path)
     - 680 to 671
     - 62,495
   * - Queue share of the ingress operand held inverted
     - four ingress paths
     - 21,281 to 21,213
     - 62,341
   * - Ingress correction register held inverted, after the egress seconds levers below
     - four ingress paths
     - 21,248 to 21,098
     - 61,947
   * - Upper 32 bits of the egress seconds stepped by the high-half increment and the lower 16 by the
       time-of-day adder, both idle in the wrap step, with one-hot selects
     - agr_tscalc, egress (make synth-path)
     - 1,095 to 984
     - 62,106
   * - PTP view of the parser shifts only the two bytes a tag can bring into the type word
     - eight paths
     - 44,828 to 44,652
     - 62,306
   * - Checksum wraps and old-ones flag load in every cycle
     - eight paths
     - 44,652 to 44,480
     - 62,159
   * - Same-second carry of the event compare from the lead sum, seconds and upper gap equal and next from one
       zero test each
     - agr_event
     - 1,244 to 1,139
     - 62,459
   * - Slew command steering the rate select of the amount, and the first carry-save layer of the time-of-day
       sum only where a bias bit can be set
     - agr_phc
     - 3,289 to 3,217
     - 62,369
   * - KP_SHIFT and KI_SHIFT minimums by a decode of the shift bits, follower high counter carried in 16-bit
       groups
     - agr_rxcfg and agr_tfollow (four each)
     - 844 and 4,013 to 829 and 3,973
     - 62,495
   * - Register read data as one AND-OR term per register, no reset on the previous ready and toggle levels
       (low through the reset by the synchronizer), commit timer held at zero while idle
     - agr_regs
     - 2,443 to 2,417
     - 62,492
   * - Intake time of the queue folded on the low 24 bits of nanoseconds
     - agr_tsq
     - 4,826 to 4,811
     - 62,488

The levers below were measured and not kept, or not built.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Lever
     - Reason
   * - Correction add in 16-bit blocks with the increment
     - 61,841 cells, but the adder into lanes 6 and 7 of R6 missed by 99 ps.
   * - Correction window select as a two-level tree
     - Synthesis merged its select flip-flops with the placement's and the total rose to 63,820 with a
       negative slack of 55 ps into R6.
   * - Editor's held descriptor, parser banks, egress seconds and time-of-day low word, event targets and PPS
       count, follower settings copies held inverted
     - Each made its block or the total larger, or lowered cells while raising µm².
   * - Lanes 4 and 5 of the FCS fold from the early edit word
     - Saves about 30 cells a path in make synth-path, but changes which lanes the editor may place direct
       bytes on, so it needs a review, and the total of its only build rose.
   * - FCS fold in three one-byte steps, two-byte rotation in the lane gates, tail from bytes 0 to 2
     - The byte-serial fold missed the layout estimate by 2 ps, and the others raised the total.
   * - Word index of the framing unit cleared outside a frame
     - About 12 cells a path and 21 on the mean of six builds, within the spread of the draws.
   * - Egress seconds incremented at the output, nanosecond wrap into the registers, ingress high half as one
       plain add
     - Larger in the merged build, or negative slack (the plain add by 218 ps).
   * - Slew held as the amount left after the next edge, residence sum in plain or serial adders, other
       splits of the time-of-day sum
     - Negative slack of 7 to 100 ps, or more cells.
   * - Gain selected before the proportional shift, other shift orders, lock kept by the locked flag
     - Negative slack of 118 ps from the valid level, or more cells.
   * - Read data of agr_phc and agr_event zero outside their window, keep attributes removed in the queue
       and the counters
     - Negative slack of 12 to 166 ps.
   * - Resets of the toggle synchronizer of agr_regs, the epoch synchronizer of agr_top and the Gray
       synchronizer of the follower tied off
     - About 24, 16 and 24 cells in their blocks. Not built, because each changes the reset of a crossing and
       needs a review, and the Gray value in reset is specified.

The final run of make synth, with every kept lever merged, gives 60,461 cells, 9,970 flip-flops and 3,770
latches, against 62,508 cells, 9,970 flip-flops and 3,766 latches before.

Review of the receive-reset hand-off
====================================

A receive reset cleared the ingress event toggles two receive cycles in, and the core counted a toggle change
only while it saw the port's ready level high. A note proposed to clear the toggles and drop the ready level
three cycles in, so that the toggle change of the last event before the reset would reach the core ahead of
the ready fall. Before its RTL the note was reviewed against the requirements and the specification alone by
one reviewer who had no part in it. Every synchronized bit was taken as captured at the first core edge after
its change or one edge later, independently of the others, at receive clocks within ±100 ppm and resets of
five cycles. The note was dropped, and the fix below replaces the fix of finding 5 of the first review for the
receive reset.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 32 26

   * - No
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - The last event before a receive reset, at the first reset edge, with its toggle captured one edge late
       and the ready fall captured early. With the fall two cycles in the change is masked at any clock
       offset, and with the fall three cycles in still at positive offsets. The frame left whole and is
       never counted.
     - Serious
     - The toggles are no longer cleared by a receive reset. The path gives no event while it is in reset,
       so they hold, and the core counts every toggle change outside the settle window after a core reset,
       with no gate by the ready level. Only the core reset clears the toggles, through a synchronizer of the
       core reset level that the receive reset does not move.
     - tb_agr_regs and tb_agr_regs_p8 (receive reset sweep with random phases, offsets and per-bit crossing
       delays), top-level rx_reset_term, rx_reset_sweep0 and rx_reset_sweep2
   * - 2
     - A receive reset of five cycles. The clearing of the toggles, launched three cycles in, is captured
       late and the ready rise at the end of the reset early, so the clearing is counted as events.
     - Serious
     - As finding 1. A receive reset moves no toggle.
     - tb_agr_regs and tb_agr_regs_p8 (receive reset sweep, resets of 5 to 8 cycles)
   * - 3
     - A ready fall three cycles into the reset at a receive clock of −100 ppm reaches PORT_STATUS seven core
       cycles after the first reset edge, past the specified six.
     - Serious
     - The ready level keeps its fall two cycles into the reset.
     - tb_agr_regs (RX_READY and RX_DROPPED read six core cycles after the first reset edge)
   * - 4
     - A receive reset that starts in the last cycles of a core reset. The core sees the ready level high
       after its own reset and then sees it fall, so RX_DROPPED and COMMIT_DROP are set, against the sentence
       that such a reset sets neither.
     - Minor
     - The specification gives the bound instead: a receive reset whose first edge comes four or more core
       cycles before the end of a core reset sets neither, and a later one may set both.
     - Not run. Worked through by the reviewer only
