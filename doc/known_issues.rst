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
       and no linear repair exists within six words. The specification therefore requires a zero
       originTimestamp for insertion, as a one-step master builds its Sync. A frame that breaks the rule is
       counted as errored and raises ORIGIN_NONZERO, and its receiver discards it at the checksum check, so
       the wrong checksum is never taken as good data.
   * - A UDP/IPv4 frame whose originTimestamp is cut after its checksum has left keeps the checksum delta of
       the insert
     - The checksum leaves first and cannot be taken back. Only a frame that already carries a control
       character or ends early is affected.
   * - A UDP/IPv6 frame whose trailer is cut by a control character leaves with its UDP checksum wrong by
       the edits made before the trailer
     - The trailer is the last field written, so earlier edits have left when the control character is
       seen. The frame already carries a control character, and its FCS status is kept.
   * - The follower can run for up to five receive cycles on the follower settings of a late copy of a
       dropped commit
     - A request that crossed before the receive clock stopped is copied when the clock resumes, and the
       port sees the invalid level of the drop a few cycles later. Frames are protected by the rule that the
       settings must stay valid through the sixth cycle after the sample, but the follower takes its gains,
       bound and count from the copy until the valid bit clears. The bound and count sit in a latch bank
       that can meet a shadow write while it is open, so in those cycles they can mix old and new bits. The stop that lets the timer drop a commit
       lasts at least 250 core cycles, after which the follower loses its lock, so no ingress time is taken
       from it in those cycles.
   * - At receive-clock offsets close to zero the ingress time has a static error of up to ±1.28 ns
     - The compare cannot see where the receive edge falls within a core cycle, and without drift that phase
       does not average out. It stays within the 2.56 ns bound, and the mean-error target applies from
       20 ppm on.
   * - Two edges of one event input seen less than two cycles apart can give the first queue entry the time
       of the second
     - Each input keeps its capture only until its next capture, and the queue holds the entry in a latch
       bank that opens in the cycle after the capture. The specification asks for each input level to be
       held two cycles, which keeps the captures two cycles apart. In simulation the assertions
       a_capture_held of agr_event and a_data_held of the latch bank fail on such an input.
   * - o_irq can change in the middle of the cycle after an IRQ_ENABLE write
     - IRQ_ENABLE is a latch bank that opens in the second half of that cycle, and o_irq is combined from it
       without a register. Sampled at rising edges, o_irq follows the write from the cycle after its access
       phase.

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
     - Missed. make synth reports 60,704 cells. Two earlier attempts at the path split agr_edit, built the
       time operands in halves, gave the FCS unit one data matrix and the checksum unit one shared sum, and
       made the queue storage a latch array. A third clocked every register group that loads on a condition
       through a gated bank (agr_bank), moved the event counters into a latch array, took the follower
       settings through the commit handshake and shared the register decode of agr_phc and agr_event
       (75,880 to 69,867 cells), and its timing repairs added about 2,560, most of them a second CRC tree of
       the FCS unit (72,425). A fourth held values inverted where a register is copied into another register
       or drives a port, factored the four-byte CRC advances into a generated table, narrowed the follower's
       gain shifts and rebuilt the slew and residence logic of agr_phc (70,694). The fifth updated the
       checksum and the IPv6 trailer from a residue of the correction operand, joined the egress hint to the
       operand, made the L2 add of a lane-2 field a cycle earlier so that the FCS unit takes lanes 0 to 3
       from the early edit word, and put the core copy of each mailbox into a latch bank (63,384). The sixth
       moved the APB-written settings and shadows, the egress actions and asymmetry, the slew and increment
       stage settings of agr_phc, PPS_WIDTH, STROBE_PERIOD and the queue's egress time words and event
       entries into latch banks, held the egress time-of-day operand as one nanosecond word, shared terms in
       the FCS advances, and stored the follower's error and filter inverted. Its timing repairs, carry-select
       halves in the time-of-day sum and kept selects in agr_place and agr_csum, took back part of the
       saving (62,508). The seventh reworked the arithmetic and selects of every unit without a change of
       clocking or storage: the correction add increments one sum per block, the one-byte FCS fold gates its
       first byte, the egress seconds are stepped by adders idle in the wrap step, the parser view, the event
       compares, the slew select, the register read and the queue's intake fold were narrowed (60,461). The
       repairs that followed (the ingress checksum gated in the start word by a registered start, the UDP add
       kept from superseded frames and the event toggles held through a receive reset) and the draw of
       synthesis took the total to 60,704. The eight paths take 43,206 cells against their budget of 40,000. Levers that were measured and not kept
       are listed in sections 10 and 11 of the design review record. Blocks of unchanged RTL move by up to
       about 230 cells between draws of synthesis, which is as large as most levers left.
   * - 2.56 ns on every clock with a tenth of the period to spare at synthesis (make synth)
     - The clock is met by ideal clocks and the margin is missed. The worst slack is 0 ps, on clock-gate
       latches that borrow time from their open phase. The worst flip-flop endpoints are the Gray bits of
       the residence counter at the followers, 5.9 ps inside their bound of 180 ps, and apart from them the
       ingress checksum sum with 87 ps to spare. The synthesis tool's estimate of the layout misses the clock
       by 97 ps, at the first stage of each follower's Gray synchronizer. The estimate gives every pin one
       time by which its data is needed, so the 180 ps bound of the Gray code also falls on the synchronous
       reset from i_rx_rst_n that enters the same pin, a path that the per-path timing of synthesis meets.
       The one-port layout meets every path at both corners (section 3). Before the crossing bounds the
       estimate met the clock with 20 ps to spare, on the path from a counter latch of agr_regs to o_prdata.
       Every change of the RTL draws the cells of every block anew, so the result is not robust. During the
       sixth area attempt the paths into R6 ran between about −35 and +73 ps over draws of nearly the same
       RTL, the time-of-day sum of agr_phc between −31 and +154 ps before its upper half was split into kept
       carry-select halves, and the slew amount between −6 and +164 ps. make synth runs one seed of
       synthesis. Runs at other seeds during the last area work showed negative slack of up to 21.5 ps on
       intermediate register-file RTL, and the final RTL was synthesized at the default seed only.
   * - Budgets of the blocks (make synth, table in the README)
     - The paths, the queue with its mailboxes, agr_phc and agr_tfollow are over their cell budgets. The
       flip-flop budget was rebuilt from one run and keeps no margin. The design is 37 flip-flops under the
       target.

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
       leaves of the clock tree. Hold is now repaired with a margin of 15 ps, which the repair does not reach
       everywhere: the worst hold slack of the final layout is 12.1 ps at the fast corner and 46.2 ps at the
       slow one.
   * - Equivalence of the routed netlist (make lec)
     - Proved in the checker's mode that lets registers move, with the control rule off because the design
       has several clocks, so glitches and crossings are unchecked. make lec-fault shows that the check can
       fail. It runs the same check on two copies of the routed netlist, one with o_pready inverted and one
       with the data input of a flip-flop behind an output inverted (o_rx_mac_ctrl[0] on the final layout),
       and the equivalence checker refuted both with that output named, in 172 s and 201 s on the final
       layout. The targets lec-fault-xor, lec-fault-and and lec-fault-stuck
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
       arithmetic and the tag fields have no proof. The mailbox crossing is proved at one size (row Mailbox
       crossing). make formal also runs the MAX_VLAN 0 byte
       proofs to depth 30, which did not finish on the final design.
   * - Flip-flop models in the proofs
     - The proofs read flip-flop models of agr_bank, of agr_latch_bank and of the latch array behind
       agr_ram. make formal-ci proves each model equal to its RTL, latches and clock gates included, without
       a bound, for a 2-bit bank and a 2-bit latch bank, each with and without reset, and 2-bit register
       files of 3 and 4 rows, with inputs that change only after a rising edge. Larger sizes rest on the
       same argument repeated bit by bit and row by row. The latch bank's model takes the word at the enable
       edge, which equals the latches at every rising edge only while the writer holds the data through the
       next cycle. The proof assumes that hold, and the mailbox proof asserts it for the core copy. The queue
       proofs assume it for the egress time words and the event entries as inputs of agr_tsq, which is
       checked in simulation only (a_data_held). The latch banks of the register blocks take the registered
       write word, which holds by the APB spacing of writes, and are in no proof. A reader in another clock
       domain sees the latches change half a cycle before the model does. Every latch bank has readers in its
       own clock domain only.
   * - Mailbox crossing (make formal-ci)
     - One agr_tsq_mailbox is proved at its ports without a bound, with both clocks in a multi-clock model.
       Only SEQ_ID bit 0 and correction bit 8 are driven and the other data bits are tied low. This is
       sound because every data bit passes the same two banks under the same enables and no control
       decision reads one. The proof shows that no entry is invented or delivered twice, that entries leave
       in the order offered, and that an entry offered on a free mailbox is shown on the core side and held
       until its take unless a reset of either side comes first. The mailbox counts as free from the fifth
       receive cycle after a reset and from the third receive edge after four core edges past the previous
       offer, counted from the first core edge that finds the core register empty. The clocks alternate,
       and either one may rise twice in a row once in four core cycles, which includes every phase of
       clocks within 100 ppm. Synchronizers are modelled as flip-flops that never go metastable, so the
       number of synchronizer stages is not checked.
   * - Minimum length of the core reset (make formal-ci)
     - The specification asks for a core reset of at least five cycles. The mailbox proof at the earlier
       minimum of three cycles found a counterexample: an entry accepted in the first receive cycles of the
       reset leaves a request toggle that the core side samples after its own reset and acknowledges while
       offline, and the receive side then refuses an entry on a free mailbox, or frees itself early so that
       one entry is lost and the next is delivered twice. formal-mailbox-prove_reset4 holds at four cycles
       and formal-mailbox-prove at five, so five cycles leave one cycle for a synchronizer stage that
       resolves late, which the model does not show. With two rises of one clock between two of the other
       at any rate, and so with a free clock ratio, the proof fails at four and five cycles, because the
       reset handshake relies on clocks of nearly equal frequency. agr_top asserts the length in
       simulation.
   * - Long UDP/IPv6 frames in the queue test
     - top.tsq_udp6_long sends a case frame of 65,601 bytes, beyond the longest accepted frame of 16,383
       bytes, so part of that test checks behaviour that the specification does not promise. The frame
       lengths of every other test are within the limit.
   * - Mailbox checks in simulation
     - The mailbox checker asserts no loss, no duplicate and order at the ports of every agr_tsq_mailbox in
       the queue testbenches and every top-level test. It waives an entry offered during a reset of either
       side or within 16 cycles after it, and it does not assert the time in which the mailbox is free
       again. The drop count of the mailbox has no proof.
   * - Ingress settings in the top-level harness
     - The harness gives a frame the settings in force at its sample edge and does not apply the rule that
       they must stay valid through the sixth receive cycle after it. It records a commit from its GO write
       and a drop only when BUSY reads low. The existing tests sample no frame with an action that needs no
       time within six receive cycles before a core reset or a drop, so the rule is exercised only by
       commit_late_copy, which records the drop before the receive clock resumes, and by tb_agr_path.
   * - Counter read latency
     - tb_agr_regs and tb_agr_regs_p8 check the bounds of 3 × NUM_PORTS + 1 and 6 × NUM_PORTS + 1 cycles at
       the event inputs of the register file. At the top level, counter_latency reads the counters singly
       and in back-to-back runs while edited, skipped and errored frames flow on every path, at one, four and
       eight ports, and checks every value against both bounds and the ingress crossing of five core cycles.
       The specification gives the bounds from the path's event pulse, which no port shows, and places that
       pulse between the entry and the exit of the word that ends the frame. The test takes those two cycles
       as the limits of the pulse (with the start word as the earliest for an errored frame), so a pulse
       that moves within them is not found. The test
       prints the tightest bound that its values would still meet: 6, 24 and 47 cycles against 7, 25 and 49
       at one, four and eight ports (make top-test-ports1.counter_latency, make top-test-counter_latency,
       make top-test-ports8.counter_latency), and at most 24 at four ports for seeds 1 to 6 (make
       top-test-counter_latency TOP_SEED=N). No counter is read in traffic across a reset or a wrap.
   * - Mean ingress error under 0.5 ns over 200 µs at 20 ppm and more
     - Met as a signed mean (at most 0.12 ns, tests time_accuracy_a, time_accuracy_b and
       time_accuracy_wander at seeds 1 to 3). The mean of the magnitude is 0.54 to 0.70 ns. The tests run at
       the reset gains only. The top-level tests take the Gray code of the residence counter with no wire
       delay. tb_agr_tfollow runs the follower with 250 ps on every Gray bit, and with 100 to 250 ps from
       bit to bit, at ±20, ±50 and ±100 ppm. Its worst signed mean is −0.475 ns at +20 ppm, 25 ps inside the
       limit, and its worst error 1.73 ns. The one-port layout gives a Gray delay plus clock latency
       difference of 170 to 197 ps at the slow corner and 85 to 97 ps at the fast one (make pnr).
   * - Clock latency difference at the Gray crossing
     - The difference between the core clock latency at the Gray register and the receive clock latency at
       the first synchronizer stage goes into every ingress time, and no constraint bounds it. make pnr
       reports it and fails when it and the Gray delay together exceed 250 ps. The default build, whose Gray
       register drives four followers, is not laid out, so its figures are not known. In make synth the
       Gray bound of 180 ps is met with 5.9 ps to spare by ideal clocks.
   * - Receive clock stopped during a core reset
     - Only the core reset clears a port's ingress event toggles, as the receive domain sees it through its
       synchronizer. A receive clock that stops after that synchronizer has seen the reset but before the
       toggles clear, or through the whole of the first core reset, leaves the toggles as they were. When the
       clock resumes after the core reset they clear, and the core counts up to one event of each kind.
       A receive clock stopped through the first core reset leaves the toggles unknown in simulation. No
       test stops a receive clock during a core reset.
   * - Residence rate steps of ±1,500 ppm
     - time_rate_step steps the rate by +1,500 and −1,500 ppm with ports at −100, −20, +20 and +100 ppm and
       finds a worst error of 1.69 ns. At a receive offset of −100 ppm a step of +1,500 ppm needs about
       1,600 ppm of correction, past the integral range of about ±1,520 ppm, and the proportional term takes
       the rest. Each phase lasts 20 µs, so its mean is printed but not checked against the 0.5 ns limit.
       Its check of the 2.56 ns bound was not seen to fail: steps of ±5,000 and ±10,000 ppm, run once each
       outside the suite, failed it through the loss of lock.
   * - Lock of a follower at gains slower than the reset gains
     - The lock filter spans 512 cycles, matched to the reset gains. At KP_SHIFT 8 a beat of the clocks took
       the filtered error just past the 0.5 ns reset bound in simulation and lock was lost for one lock
       count. A larger TF_LOCK_BOUND is needed with slower gains.
   * - Early copy of the edit word
     - The FCS unit takes the new bytes of lanes 0 to 3 of every word, and those of the FCS word, from an
       early copy of the edit word that leaves out the late check of frame byte 63. The other new bytes and
       the bits that the late check can change come from R6 a cycle late. That the copy equals the edit word
       on every bit taken from it in an edited frame is asserted in simulation only.
   * - Field lanes in agr_place
     - The placement of the checksum or trailer bytes gives no way to the other fields, because the parser
       puts the IPv4 checksum at H−2 and the IPv6 trailer at H+44 or later. That no two fields share a lane
       is asserted in simulation only, because the assertions of agr_place are not in the formal runs.
   * - Ingress operand in the top-level harness
     - The harness derives the follower value of each ingress frame from the correctionField that the
       design writes, so a constant error of the ingress operand below one receive cycle would be absorbed
       there. It is bounded by the accuracy tests, and on ingress the checksum, the trailer and the
       asymmetry-only cases are still checked against the model.
   * - Latch rows read at an opening edge
     - The elaboration warns that a row of the queue's register file or a latch bank may open at an edge
       where a register reads it (make elab). tb_agr_ram reads a row in its write cycle and in the next cycle,
       before and after the row opens, and tb_agr_latch_bank reads a bank in its enable cycle and the two
       after, from its own clock domain and from another, in both simulators.
   * - Holding latches of the queue
     - The egress time words and the event entries of agr_tsq close their latches at the edge at which their
       writers may change the data. That is a hold check of the layout, met in the one-port layout (make
       pnr), whose fast-corner hold slack is the figure in the README. The default build is not laid out.
   * - Requests that meet at the top level
     - The meet tests accept either outcome where the specification leaves the cycle open: a PPS_WIDTH write
       1 to 3 cycles before a pulse starts, a GO from one core cycle before to five after the end of a receive reset,
       and the intake cycle of the STEP bit, which no port shows. At four ports the bench's shortest gap of
       10 words may never make a hold wait into the cycle in which its path offers the next entry, which
       only the eight-port build of meet_queue_next reaches. Drops are checked by count, not by entry.
       Ingress entry times are checked within the follower's tolerance of about 3.07 ns.
   * - Mutants M022 and M027
     - Both survive their tests and are waived as equivalent by reasoning (dv/mutants/waivers.txt), which
       uses both waivers. M023, which was proved equal to the product, left the table with its line when the
       checksum unit was rewritten. M030 and M036 left with their lines when the time-of-day operand and the
       one-byte CRC advance were rewritten, and M052 and M053 were drawn in their place and are caught.
   * - Two area changes of agr_phc
     - The rate-write compare and the seconds sum of agr_phc were changed for area and rest on tb_agr_phc
       and its assertions. The equivalence checker could not settle the rate-write change either way.

Failing tests
=============

No test of make test and no proof of make formal-ci fails. dv/known_failures.txt lists none. make formal-ci
reads the same list, and a listed proof that ends in an error, a time-out or an undecided result still fails
the target.
