.. ============================================================================
.. verification_plan.rst: features, tests and cover points
.. ============================================================================

#######################
Verification Plan
#######################

.. sectnum::

Method
======

Every feature of the interface specification is checked at the top level by the C++ harness in dv/top. The
harness drives agr_top with independent core and receive clocks at their ppm offsets, sends frames built by
scapy through MAC and PCS models, and compares every output word with the transaction-level model in
dv/top/model, which was written from the specification alone. Every frame's FCS is checked with zlib's CRC-32,
and the output pcaps are decoded by tshark with UDP checksum and FCS validation on. Every word must leave
exactly six cycles after it entered. The hardest units have testbenches of their own in dv/unit, and make
formal proves the path's stream invariants, the queue's conservation and order, and the delivery, order and
free time of one ingress mailbox.

A harness changes the inputs of the design only after it has evaluated the rising clock edge that precedes
them. The clock gates of agr_bank hold a latch in the clock path, so a harness that changes inputs and raises
the clock in one evaluation can make a gated bank load a cycle late in Verilator.

Cover points are counted by the harness in every top-level test that make coverage runs. make coverage prints
each point with its number of hits and fails on a point that no test hit, unless that point is listed in
dv/known_failures.txt as cover.NAME with a reason. Line and branch coverage of rtl/ is measured in the same
run and must reach 90% each.

Features and tests
==================

The table below lists each feature with the tests that check it and the cover points that show it was
exercised. Top-level tests are named as in make test, and unit testbenches by their folder in dv/unit.

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - Feature
     - Tests
     - Cover points
   * - Start lane and fixed latency
     - start_lanes, line_rate, time_start_lanes, every top-level test (latency is checked on every word),
       formal path_ctrl
     - lane.DIR.0, lane.DIR.4
   * - Frame layouts
     - egress_l2_add, egress_udp4_add, ipv4_options, egress_udp6_add, egress_vlan_add, ingress_tagged,
       vlan0_tags, random_1 to random_3, tb_agr_parse
     - layout.DIR.LAYOUT, vlan.DIR.0 to vlan.DIR.2
   * - Actions by message type and direction
     - egress_l2_add, egress_l2_insert, egress_udp4_insert, egress_udp6_insert, ingress_actions,
       general_messages, time_actions, random_1 to random_3
     - action.DIR.typeT.OP, action.DIR.queue, action.DIR.asym
   * - Counting
     - tsq_counters, runts, displaced, ingress_actions, tb_agr_regs
     - count.DIR.edited, count.DIR.skipped, count.DIR.errored
   * - Counter read latency in traffic, with and without back-to-back reads
     - counter_latency (also at one and eight ports), tb_agr_regs, tb_agr_regs_p8
     - count.DIR.edited, count.DIR.skipped, count.DIR.errored
   * - correctionField split across two words
     - start_lanes, time_start_lanes, tb_agr_path
     - split.DIR.correction
   * - Control character inside a field
     - control_chars, time_control_chars, udp6_trailer_chars, tb_agr_path, formal path_fields
     - control.DIR.flags, control.DIR.correction, control.DIR.origin, control.DIR.trailer, control.DIR.fcs
   * - UDP/IPv4 checksum
     - udp_checksums, ingress_udp_checksums, egress_udp4_add, egress_udp4_origin, tb_agr_csum
     - checksum.DIR.zero_kept, checksum.DIR.sent_ffff
   * - UDP/IPv6 trailer
     - egress_udp6_add, egress_udp6_insert, tsq_udp6_skipped, udp6_trailer_chars, tb_agr_path
     - udp6.DIR.no_trailer, udp6.DIR.odd_trailer
   * - correctionField wraps near 2^64 on add, subtract and asymmetry, with the asymmetry at -2^27 and
       2^27 - 1 and hints and latencies at their limits
     - arith_wrap_l2, arith_wrap_udp4, arith_wrap_udp6
     - action.DIR.typeT.OP, action.DIR.asym, checksum.DIR.zero_kept, checksum.DIR.sent_ffff,
       udp6.DIR.odd_trailer
   * - correctionField from all ones to zero and back, and written with its own value, under IPv6 trailers
       of 0xFFFF and other values
     - arith_ones
     - action.DIR.asym, udp6.DIR.odd_trailer
   * - Egress insert with hints of 0 and 0xFFFFFFFF and latencies of 0 and 2^24 - 1 across a second
       rollover
     - arith_insert
     - action.egress.typeT.insert
   * - Random correctionField values from both ends and the middle of the range, with random actions,
       hints, latencies and asymmetries
     - arith_random_1 to arith_random_3
     - layout.DIR.LAYOUT, lane.DIR.0, lane.DIR.4
   * - Every field placement: L2, UDP/IPv4 of IHL 5 to 15 and UDP/IPv6 with hop-by-hop and
       destination-options headers of 8 to 64 bytes, behind no, one and two tags of either TPID, started in
       lane 0 and lane 4, under add, subtract, insert, QUEUE alone, pass and the asymmetry alone, on every
       port at receive-clock offsets of -100 to 100 ppm, with general messages of each layout left untouched
     - sweep_layout_egress, sweep_layout_ingress
     - layout.DIR.LAYOUT, vlan.DIR.0 to vlan.DIR.2, lane.DIR.0, lane.DIR.4
   * - Frame ends in each of the eight lanes from both start lanes after every class of field placement,
       frames of 1,514 to 1,521, 2,044 to 2,051 and 16,376 to 16,383 bytes, and the UDP/IPv6 trailer on
       both sides of line offset 2047
     - sweep_end_lanes
     - udp6.DIR.odd_trailer, count.DIR.skipped
   * - Latencies of 0, 1, 2^24 - 2 and 2^24 - 1, asymmetries at and next to -2^27, 0 and 2^27 - 1, hints of
       0, 1, 2^31 - 1, 2^31, 2^32 - 2 and 2^32 - 1, correctionField inputs around 0, 2^63 and 2^64, in both
       directions, and ingress operands below zero
     - sweep_time_limits
     - action.DIR.asym
   * - Egress insert next to the second rollover and the 48-bit seconds wrap, with latencies at the 0.5 ns
       rounding edge and two increments, down to 999,999,999 ns and 0 ns. Every sweep test also recomputes
       each inserted originTimestamp from the time of day, latency and hint of its sample cycle
     - sweep_second_wrap
     - action.egress.typeT.insert
   * - UDP/IPv4 checksums received as zero and as 0xFFFF and updates that compute to zero at every IHL and
       behind each tag set, and
       UDP/IPv6 trailers of 0x0000, 0x0001, 0x7FFF, 0x8000, 0xFFFE and 0xFFFF at even and odd offsets, in
       both directions
     - sweep_checksums
     - checksum.DIR.zero_kept, checksum.DIR.sent_ffff, udp6.DIR.odd_trailer
   * - The shortest frame of each layout back to back at line rate, with every start lane policy
     - sweep_line_rate
     - lane.DIR.0, lane.DIR.4
   * - A UDP/IPv6 frame cut before its trailer and the whole frame after it. The cut frame ends with a
       terminate in each lane of data word 12, its trailer one to four words on, from both start lanes,
       with and without a tag, or ends at the next start after its correctionField entered. The next frame
       is L2, UDP/IPv4 or UDP/IPv6, tagged or not, in both start lanes at the minimum gap and one word more.
       Each next frame must match the model bit for bit with a good UDP checksum and FCS, each cut frame
       must keep its correctionField edit and FCS status, and the counters must rise as the counting rules
       give
     - cut_next_ingress, cut_next_egress
     - count.DIR.errored, udp6.DIR.odd_trailer
   * - UDP/IPv4 and UDP/IPv6 runts ending at H+4 to H+13 from both start lanes, each followed by a whole
       frame at the earliest start after the minimum gap, in both directions, with output, counters and
       queue entries checked against the model
     - cut_superseded_udp
     - count.DIR.errored, count.DIR.edited
   * - The cut-frame sweep at short gaps, in each direction. The testbench is set to a minimum of 5, 6 and
       7 bytes from the terminate to the next start in turn, and each L2, UDP/IPv4 or UDP/IPv6 frame after
       a cut UDP/IPv6 frame starts at the earliest legal lane. Terminates in lanes 1
       to 3 and 5 to 7 are then followed by a start in the next word, which the 8-byte minimum never gives.
       The checks are those of cut_next_ingress, and the measured gap of every pair must match the stimulus
     - cut_short_gap, cut_short_gap_egress
     - count.DIR.errored
   * - UDP/IPv4 and UDP/IPv6 runts ending at H+4 to H+13 from both start lanes, in each direction,
       followed at gaps of 5, 6 and 7 bytes by a whole frame of their class. Runts that end in lanes 5 to
       7 are then followed by a start in lane 4 of the next word. Output, counters and queue entries are
       checked against the model
     - cut_short_gap_udp, cut_short_gap_udp_egress
     - count.DIR.errored, count.DIR.edited
   * - 1,200 event frames of 67 to 127 bytes on every ingress and egress path at a 5-byte gap, with most
       frames 67 bytes long. Every word is checked against the model and its latency of six cycles, and
       every start must follow the terminate before it at exactly that gap
     - short_gap_line_rate
     - lane.ingress.0, lane.ingress.4, lane.egress.0, lane.egress.4
   * - FCS update
     - bad_fcs, every top-level test (zlib and tshark), tb_agr_fcs
     - (every edited frame)
   * - Ingress time and residence
     - time_accuracy_a, time_accuracy_b, time_accuracy_wander, time_residence, time_ingress,
       time_unlocked, time_clock_stop, tb_agr_tfollow
     - action.ingress.typeT.subtract
   * - Follower time with a wire delay on the residence counter Gray bits, 250 ps on every bit and 100 to
       250 ps from bit to bit, at −100, −50, −20, 20, 50 and 100 ppm for 200 µs each, against the undelayed
       counter, with the worst error and the signed mean of each case printed
     - tb_agr_tfollow
     - (none)
   * - Ingress operands of locked followers while PHC_INCR_NS writes in traffic move the residence rate
       by +1,500 ppm, back, by −1,500 ppm and back, at the reset gains and receive offsets of −100 to
       100 ppm, with RX_LOCKED and LOCK_LOST read throughout
     - time_rate_step
     - action.ingress.typeT.subtract
   * - Time-of-day clock
     - apb_basic, phc_step, second_rollover, time_of_day, tb_agr_phc
     - irq.step_done
   * - Two-step queue
     - tsq_egress_line_rate, tsq_line_rate, tsq_pop_race, tsq_depth8, tsq_depth64, tb_agr_tsq, formal tsq,
       formal mailbox
     - queue.full, irq.tsq_push, irq.tsq_drop
   * - Event unit
     - event_pps, event_strobe, event_capture, event_irq
     - irq.pps, irq.strobe_disarm, irq.event
   * - Interrupts
     - tsq_irq, event_irq, irq_lock_lost, egress_udp4_origin, reset_rx0
     - irq.CAUSE for each of the nine causes
   * - Resets of one domain in mid-traffic, and an access in the first cycle after each
     - reset_core, reset_rx0 to reset_rx3, reset_rx_starts, tsq_reset_core, tsq_reset_rx0 to
       tsq_reset_rx3, time_rx_reset, time_core_reset
     - reset.core.mid_traffic, reset.core.access_first_cycle, reset.rx.mid_traffic,
       reset.rx.start_first_cycle
   * - Settings commit, dropped commits and the late copy of a commit dropped while the receive clock is
       stopped
     - commit_late_copy, reset_rx0 to reset_rx3, time_actions, time_follower_settings, tb_agr_path
       (settings turning invalid 1 to 7 cycles after the sample)
     - irq.commit_drop, commit.drop_stopped
   * - Clock-gated banks
     - tb_agr_bank, and the assertions of agr_bank in every simulation
     - (every simulation)
   * - Latch banks and the latch register file, read in the write cycle and the cycles after, from the own
       clock domain and another
     - tb_agr_latch_bank, tb_agr_ram, formal-latch_bank-data, formal-ram-depth3 and formal-ram-depth4, and
       the assertions of agr_latch_bank in every simulation
     - (every simulation)
   * - A late copy of a dropped commit that meets a shadow write while its latches are open
     - commit_late_copy, with the assertion a_mixed_copy_unused of agr_rxcfg
     - commit.drop_stopped
   * - Reset value of every register read back to back from the first cycle after a core reset, a write
       whose edge is followed at once by the reset, and LOAD and commit of the reset shadow
     - storage_reset_values
     - reset.core.mid_traffic, reset.core.access_first_cycle
   * - Settings and PHC shadows written with changing data and random gaps, read back and used
     - storage_write_data
     - irq.step_done
   * - TSQ_TAG and TSQ_TIME back to back, TSQ_TAG reads back to back, and a TSQ_TAG read around a push
     - storage_queue_reads
     - irq.tsq_push
   * - CAPTURE in every cycle across a second rollover and during a slew
     - storage_capture
     - (none)
   * - Event capture taken from three edges before to three edges after the effect edge of a STEP
     - storage_event_step
     - irq.event
   * - Strobe at the shortest period across a second rollover, at the reset, largest and smallest
       increments
     - storage_strobe_min
     - (none)
   * - Ingress entry at every distance between its frame's start and a receive reset of its port
     - storage_mailbox_reset
     - reset.rx.mid_traffic
   * - Commit of the ingress settings while a mailbox entry of the port is held, and frames captured
       in the first receive cycles after the copy
     - storage_commit_mailbox
     - action.ingress.queue
   * - A shadow write in the access before GO, refused writes to the shadow, SET_COMMIT and the follower
       registers after GO and while BUSY, and frames of both directions with the committed settings
     - meet_shadow_commit, ports1.meet_shadow_commit, ports8.meet_shadow_commit
     - action.DIR.asym
   * - Egress frames sampled from four cycles before to four cycles after the GO access, old settings up to
       the access cycle and new ones after it, never a mixture
     - meet_sample_commit, ports1.meet_sample_commit, ports8.meet_sample_commit
     - (none)
   * - Every read-write register read in the first access after a core reset, a write in that access read
       back in the next, a refused partial write in it, and GO in every core cycle around the end of a
       receive reset
     - meet_reset_first_access
     - reset.core.access_first_cycle
   * - The reset values of PHC_INCR_FRAC, PHC_SLEW_TOTAL, PHC_SLEW_RATE, PPS_WIDTH and STROBE_PERIOD in use
       from the first access after a core reset
     - meet_reset_values_use
     - reset.core.access_first_cycle
   * - Back-to-back write pairs of the settings shadow, the increment, slew and shadow time, PPS_WIDTH,
       EVENT_CTRL, the strobe and the follower registers, each read back and used in the next cycles
     - meet_write_pairs
     - irq.event
   * - PHC_SLEW_RATE written while a slew runs, 2 to 20 cycles after the SLEW and after each other, to
       larger, smaller and zero rates, with the exact total at the end
     - meet_slew_rate
     - (none)
   * - CAPTURE between and right before the reads of the PHC shadow, and event captures while earlier
       entries wait in the queue
     - meet_capture_read
     - irq.event
   * - Queued frames at the minimum gap on one path and on every path while TSQ_TAG reads pop entries, every
       entry popped once in order or counted as dropped
     - meet_queue_next, ports1.meet_queue_next, ports8.meet_queue_next
     - queue.full, irq.tsq_push
   * - Receive reset while the port's mailbox entry waits for its grant behind other ports
     - meet_rx_reset_mailbox, ports1.meet_rx_reset_mailbox, ports8.meet_rx_reset_mailbox
     - reset.rx.mid_traffic
   * - STEP or LOAD effect edge between an egress sample and its insert or correction add, with the entry's
       time and STEP bit
     - meet_step_insert
     - irq.tsq_push
   * - Receive reset first sampled from eight cycles before to three cycles after the cycle in which a
       frame's terminate leaves, for edited, skipped and errored frames of several layouts in both start lanes
       on two ports, each counter of every port read after it and one in the first core cycle after it
     - rx_reset_term, rx_reset_sweep0, rx_reset_sweep2
     - reset.rx.mid_traffic
   * - Core reset first sampled one to eight core edges after the GO access, while the ingress part is
       copied, with aligned receive clocks and with receive clocks off by up to 95 ppm at four phases,
       then invalid settings until a new commit and frames edited with it
     - core_reset_commit, core_reset_aligned, core_reset_skewed
     - reset.core.access_first_cycle

Cover points
============

The cover points are declared in dv/top/cover.cpp and are listed below. DIR is egress or ingress, so each
frame point exists once per direction.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Point
     - Hit when
   * - lane.DIR.0, lane.DIR.4
     - A frame of a recognized layout starts in lane 0 or lane 4
   * - layout.DIR.LAYOUT
     - A frame of that layout is a candidate: l2, udp4, udp4_options (IHL above 5), udp6, udp6_hop,
       udp6_dest, udp6_hop_dest
   * - vlan.DIR.N
     - A candidate carries N VLAN tags
   * - action.DIR.typeT.OP
     - A candidate of messageType T meets operation OP (pass, subtract, add, insert) at its sample point
   * - action.DIR.queue, action.DIR.asym
     - A candidate's action has QUEUE or ASYM set
   * - count.DIR.KIND
     - The model counts a candidate as edited, skipped or errored
   * - split.DIR.correction
     - A written correctionField starts at a line offset that is not a multiple of eight
   * - control.DIR.FIELD
     - A control character is placed inside flagField, correctionField, originTimestamp, the IPv6 trailer
       or the FCS of a candidate
   * - checksum.DIR.zero_kept
     - A UDP/IPv4 candidate with a received checksum of zero has its correctionField written and leaves
       with zero
   * - checksum.DIR.sent_ffff
     - An edited UDP/IPv4 candidate leaves with a checksum of 0xFFFF
   * - udp6.DIR.no_trailer, udp6.DIR.odd_trailer
     - A UDP/IPv6 candidate has no trailer, or its trailer starts at an odd offset from the UDP header
   * - queue.full
     - TSQ_DROPS reads non-zero
   * - irq.CAUSE
     - IRQ_STATUS reads with that cause set
   * - reset.core.mid_traffic, reset.rx.mid_traffic
     - A reset of that domain is asserted while frames are queued or in flight
   * - reset.core.access_first_cycle
     - An APB access is under way in the first cycle after the core reset ends
   * - reset.rx.start_first_cycle
     - A start word is driven on i_rx_pcs in the first receive cycle after the receive reset ends
   * - commit.drop_stopped
     - A commit is dropped by the timer while the port's receive clock is stopped, and a frame is sampled in
       the receive cycle aimed at, 0 to 7 after the clock resumes
