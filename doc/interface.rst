.. ============================================================================
.. interface.rst: Agrimony-PTP interface specification
.. ============================================================================

##########################################
Agrimony-PTP Interface Specification
##########################################

.. sectnum::

Design
======

Agrimony-PTP is a PTP timestamping engine for up to eight 25GbE ports. It sits between the MAC and the
25GBASE-R PCS. Each port has an egress path (MAC to PCS) and an ingress path (PCS to MAC), and each path
delays every 25GMII word by exactly six cycles. While a frame streams through, the engine recognizes PTP event
messages, rewrites correctionField and originTimestamp as its action table says, and repairs the UDP checksum
and the FCS by linear updates. Nothing in a path ever stalls.

All time comes from one time-of-day clock in the core domain. It also keeps a 64-bit residence counter in
correctionField units (2^-16 ns). Ingress subtracts the arrival time from correctionField and egress adds the
departure time, so the residence time across any fabric between two ports is carried in the frame.

The block is configured through a 32-bit APB4 register file. This document describes everything that is
visible at the ports and registers.

Parameters
----------

The build parameters are listed below.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Range
     - Default
     - Meaning
   * - NUM_PORTS
     - 1 to 8
     - 4
     - Number of ports
   * - MAX_VLAN
     - 0 to 2
     - 2
     - VLAN tags recognized in front of the EtherType
   * - TSQ_DEPTH
     - 8 to 64
     - 32
     - Entries of the two-step timestamp queue

Ports
=====

Per-port buses are packed arrays indexed by port. The table below lists every port of agr_top.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Clock
     - Description
   * - i_clk
     - in
     - 1
     - none
     - Core and transmit clock, 390.625 MHz
   * - i_rst_n
     - in
     - 1
     - i_clk
     - Core reset, synchronous, active low
   * - i_rx_clk
     - in
     - NUM_PORTS
     - none
     - Recovered receive clock of each port, 390.625 MHz nominal
   * - i_rx_rst_n
     - in
     - NUM_PORTS
     - i_rx_clk[p]
     - Receive-domain reset of each port, synchronous, active low
   * - i_tx_mac_data, i_tx_mac_ctrl
     - in
     - 64, 8 per port
     - i_clk
     - Egress 25GMII from the MAC
   * - o_tx_pcs_data, o_tx_pcs_ctrl
     - out
     - 64, 8 per port
     - i_clk
     - Egress 25GMII to the PCS
   * - i_tx_pcs_hint
     - in
     - 32 per port
     - i_clk
     - Egress PCS delay hint in 2^-16 ns, valid in the cycle after a start leaves on o_tx_pcs
   * - i_rx_pcs_data, i_rx_pcs_ctrl
     - in
     - 64, 8 per port
     - i_rx_clk[p]
     - Ingress 25GMII from the PCS
   * - i_rx_pcs_hint
     - in
     - 32 per port
     - i_rx_clk[p]
     - Ingress PCS delay hint in 2^-16 ns, valid in the cycle in which a start is on i_rx_pcs
   * - o_rx_mac_data, o_rx_mac_ctrl
     - out
     - 64, 8 per port
     - i_rx_clk[p]
     - Ingress 25GMII to the MAC
   * - i_psel, i_penable, i_pwrite, i_paddr, i_pwdata, i_pstrb, i_pprot
     - in
     - 1, 1, 1, 12, 32, 4, 3
     - i_clk
     - APB4 requester signals
   * - o_pready, o_prdata, o_pslverr
     - out
     - 1, 32, 1
     - i_clk
     - APB4 completer signals
   * - o_irq
     - out
     - 1
     - i_clk
     - Interrupt, level, active high
   * - o_pps
     - out
     - 1
     - i_clk
     - One pulse per second
   * - o_strobe
     - out
     - 1
     - i_clk
     - Periodic strobe aligned to the epoch
   * - i_event
     - in
     - 2
     - asynchronous
     - Event-capture inputs

Each hint is the whole PCS and RS-FEC delay of that start, for the lane in which the start sits. The egress
hint is the PCS's registered answer to the start it has just received. The ingress hint describes the start
that arrives with it.

Clocks and resets
=================

The core, the egress paths, the time-of-day clock, the queue, the event unit and the register file run on
i_clk. The ingress path of port p, its time follower and its settings run on i_rx_clk[p]. Every receive clock
has the nominal frequency of the core clock and may differ from it by up to 100 ppm either way.

Every reset is synchronous and active low. The core reset must be held for at least five cycles of the
slowest clock, and a receive reset for at least five cycles of its receive clock. Every receive clock must run
for five of its cycles during a core reset. A port whose receive clock is stopped at any time during a core
reset needs its receive reset held from before the clock resumes until five of its cycles after. A domain in
reset accepts no transfer: a path in reset drives idles on its output and ignores its input, and the APB
interface holds o_pready low while i_rst_n is low.

The effect of a reset of one domain alone is given below.

.. list-table::
   :header-rows: 1

   * - Reset
     - Effect
   * - Core (i_rst_n)
     - Clears the time of day, the residence counter, the queue, all settings, counters and interrupt state.
       Every follower loses lock within three receive cycles and acquires again after the reset (section
       9.5.7). Every port's ingress settings become invalid within four receive cycles after the reset is
       asserted and stay invalid until a commit completes. Receive domains keep running. A frame cut by the
       reset is not completed.
   * - Receive (i_rx_rst_n[p])
     - Clears the ingress path and the follower of port p and makes its ingress settings invalid. Their
       values are not cleared, and none is used until a commit completes. The follower acquires again after
       the reset and RX_LOCKED falls with LOCK_LOST. Sets the port's bit in RX_DROPPED and the COMMIT_DROP
       interrupt cause. A queue entry in flight from that port is dropped. The core and other ports keep
       running. No counter event is created or lost in the core by the reset itself.

Stream and latency
==================

Word format
-----------

A 25GMII word has 64 data bits and eight control bits. Lane n is data bits 8n+7 to 8n with control bit n, and
lane 0 goes first on the wire. A start character (0xFB, control) sits in lane 0 or lane 4 and is followed by
six preamble bytes (0x55) and the SFD (0xD5). Frame byte 0, the first byte of the destination address, follows
the SFD: it is in lane 0 of the next word after a lane-0 start and in lane 4 of the next word after a lane-4
start. A terminate (0xFD, control) may sit in any lane and ends the frame. The four bytes before it are the
FCS. An error character is 0xFE with its control bit set.

The gap from a terminate to the next start must be at least five bytes on both paths, the terminate included.
A shorter gap is a broken stream. In such a stream a start can share the word of the terminate before it. That
frame is then counted as one ended by a new start (section 7.1), while its FCS update and error character
follow the terminate.

Positions inside the path are counted in line offsets. The line offset of a frame byte is its frame byte index
plus 4 for a frame that started in lane 4. Its bits 2:0 give the lane, and the bits above give the data word,
where data word 0 is the word after the start word. Position counters saturate at line offset 2047.

The longest accepted frame is 16,383 bytes from frame byte 0 through the FCS. The FCS is found from the
terminate, so it is updated at every accepted length, and a UDP/IPv6 trailer with a byte beyond line offset
2047 is handled as absent (section 8.2).

Latency
-------

Every word that enters a path in cycle c leaves it in cycle c+6 of the same clock, whether it holds idles,
ordered sets or frame bytes. Apart from the declared fields of section 6 and the single error character of
section 7.3, no data byte and no control bit is changed.

Timestamp point
---------------

The timestamp point is the PCS side of the engine. The sample cycle of an egress frame is the cycle in which
its start word is on o_tx_pcs (cycle e). The sample cycle of an ingress frame is the cycle in which its start
word is on i_rx_pcs (cycle s). Time values, settings and actions used for a frame are those of its sample
cycle, and the hint used is the one valid for that start (egress in cycle e+1, ingress in cycle s).

Frames
======

Recognized layouts
------------------

The path recognizes the layouts below. Only a frame that matches one of them and carries an event message
(messageType 0 to 3) is a candidate for an action. Every other frame passes unchanged and is not counted.

.. list-table::
   :header-rows: 1

   * - Class
     - Layout
   * - L2
     - Ethernet II, up to MAX_VLAN tags (TPID 0x8100 or 0x88A8), EtherType 0x88F7, PTP header at the payload
   * - UDP/IPv4
     - Up to MAX_VLAN tags, EtherType 0x0800, version 4, IHL 5 to 15, MF clear and fragment offset zero,
       protocol 17, UDP destination port 319, PTP header after the UDP header
   * - UDP/IPv6
     - Up to MAX_VLAN tags, EtherType 0x86DD (the version field is not checked), optionally one hop-by-hop
       header (next header 0, directly after the fixed header) and one destination-options header (60), each
       at most 64 bytes, then UDP (17) with destination port 319

A frame that holds a control character in any byte from frame byte 0 through H+3, or that ends before H+3, is
not a candidate. The PTP header must have versionPTP (low nibble of byte 1) equal to 2. A candidate is
malformed when its messageLength is below 44, or on UDP when the UDP length is below 8 plus messageLength. A
malformed candidate is never edited (section 7).

Field positions
---------------

Field offsets are counted from the first byte of the PTP header, which is H. The fields that the engine reads
or writes are listed below. Every field is big-endian on the wire.

.. list-table::
   :header-rows: 1

   * - Field
     - Bytes
     - Use
   * - messageType
     - H, low nibble
     - Selects the action
   * - versionPTP
     - H+1, low nibble
     - Must be 2
   * - messageLength
     - H+2 to H+3
     - Checked against 44 and the UDP length
   * - domainNumber
     - H+4
     - Queue tag
   * - flagField
     - H+6 to H+7
     - twoStepFlag is bit 1 of byte H+6
   * - correctionField
     - H+8 to H+15
     - Subtract, add and asymmetry
   * - sequenceId
     - H+30 to H+31
     - Queue tag
   * - originTimestamp
     - H+34 to H+43
     - Insert (48-bit seconds, then 32-bit nanoseconds)
   * - UDP checksum
     - H-2 to H-1
     - Updated on UDP/IPv4
   * - IPv6 trailer
     - Last two bytes of the UDP payload
     - Updated on UDP/IPv6

The queue tag carries the data bits of domainNumber and sequenceId as they enter the path, whatever their
control bits.

Actions
=======

Action table
------------

Each port has one action table per direction with a 4-bit action for each event messageType 0 to 3. The bits
are shown below.

.. list-table::
   :header-rows: 1

   * - Bit
     - Name
     - Meaning
   * - 3
     - QUEUE
     - Push the frame's timestamp into the two-step queue. Only a frame counted as edited or skipped
       pushes an entry
   * - 2:1
     - OP
     - 0 pass, 1 subtract, 2 add, 3 insert
   * - 0
     - ASYM
     - Apply the port's delayAsymmetry to correctionField

Operations
----------

Let T be the frame's correction operand (sections 9.3 and 9.4) and A the port's asymmetry, sign-extended to 64
bits. The new correctionField is computed modulo 2^64 as shown below. correctionField is written when OP is
subtract or add or ASYM is set.

.. list-table::
   :header-rows: 1

   * - OP
     - correctionField
     - Other fields
   * - pass (0)
     - unchanged, or C ∓ A with ASYM
     - none
   * - subtract (1)
     - C − T, then ∓ A with ASYM
     - none
   * - add (2)
     - C + T, then ∓ A with ASYM
     - none
   * - insert (3), egress
     - unchanged, or C − A with ASYM
     - originTimestamp := time-of-day operand, twoStepFlag := 0

With ASYM set, ingress adds A and egress subtracts A. On ingress, insert is decoded as pass. Insert writes
seconds into bytes H+34 to H+39 and nanoseconds into H+40 to H+43 and clears twoStepFlag whatever its old
value.

The action of a frame is the one active in the port's table for its direction at the frame's sample cycle.

Edit rules and counting
=======================

Length and cut fields
---------------------

An edit is made only when every byte it depends on has entered the path as data before the edit's first byte
leaves. In detail:

* A frame is edited only if frame byte 63 has entered as data no later than the cycle in which the frame's
  first edited byte leaves. A shorter frame is never edited.
* A control character inside a field that would be written or in the four bytes after it, or a frame that ends
  before the last byte of that field plus four bytes, cancels that field and every later edit of the frame.
  Those four bytes must have entered as data so that the field can never overlap the FCS. Edits already made
  stay, and the FCS update covers them, so the FCS status of the frame is preserved. On UDP/IPv6 the trailer is
  written last, so a control character that cancels it leaves the UDP checksum wrong by the edits made before
  it. Such a frame already carries a control character.
* On UDP/IPv4 with a non-zero received checksum, the checksum edit reads the old flagField and
  correctionField, so a control character in either of them or in the four bytes after correctionField, or a
  frame that ends before correctionField plus four bytes, cancels every edit of the frame, whatever the action
  writes. The checksum edit does not read originTimestamp. A cut originTimestamp cancels the originTimestamp
  write only, and the twoStepFlag edit stays. The checksum then does not match, which matters only for a frame
  that already carries a control character or ends early.
* A start that enters while an earlier start word is still in the first four words of the delay line (possible
  only with runts or a broken stream) takes the descriptor of that earlier frame, which is shorter than 32
  bytes. The earlier frame is called displaced. It passes unedited and, if its bytes through H+3 had entered
  as data as a candidate in a word before the word of the new start, it is counted as errored and on ingress
  gets the error character, whatever its action. The new frame is handled normally.
* A frame that is ended by a new start instead of a terminate gets no FCS update and is counted as errored if
  it is a candidate with a non-zero action. Fields written before the new start stay, and fields that have not
  left the path when the new start enters may be left unwritten.

A control character in a byte that no edit writes or reads and that the rules above do not name cuts nothing
and does not change how the frame is counted. domainNumber and sequenceId are such bytes. flagField is written
by insert and read by the UDP/IPv4 checksum edit, so the rules above apply to it.

Counting
--------

Each port has an edited, a skipped and an errored counter, which count frames of both directions. A candidate
whose action is zero is not counted, except a displaced frame. Any other candidate adds one to exactly one
counter, chosen in the order below.

.. list-table::
   :header-rows: 1

   * - Counter
     - Frames
   * - errored
     - A runt, a malformed candidate, a cut field, a displaced frame, a frame ended by a new start, an
       ingress action that needs the time (subtract, add or QUEUE) while the ingress time is invalid, any
       ingress candidate while the ingress settings are invalid, a UDP/IPv4 insert with a non-zero old
       originTimestamp
   * - edited
     - At least one field was written
   * - skipped
     - No field written for a defined reason: QUEUE only, ingress insert decoded as pass, UDP/IPv6 without
       a trailer (also with a control character in a field, since nothing is edited)

On ingress while the time is invalid, a candidate whose action needs the time writes no field and pushes no
queue entry, even when ASYM is set. Without subtract or add such a frame leaves without its asymmetry
correction but with no error character, because its correctionField is then wrong only by the asymmetry.

Ingress error character
-----------------------

An ingress frame that a transparent clock would forward with a wrong correctionField must not leave as a good
frame, because the egress add on another port would then put the whole counter value into correctionField. An
ingress candidate whose OP is subtract or add and whose correctionField is not written (ingress time invalid,
runt, malformed, cut field) leaves with an error character in place of its last FCS byte. This includes a
UDP/IPv6 candidate without a trailer, which is still counted as skipped. While the port's ingress settings are
invalid, every ingress candidate leaves that way, because its action is not known. A displaced candidate on
ingress leaves that way too. This is the only case in which the engine writes a control character. A last FCS
byte that is already a control character is left as it is. A frame ended by a new start has no FCS and gets no
error character.

UDP/IPv4 insertion
------------------

On UDP/IPv4 the UDP checksum leaves the path before the last bytes of the old originTimestamp have entered it
in some layouts, so the checksum update takes the old originTimestamp as zero in every layout. Egress
insertion on UDP/IPv4 therefore requires a zero originTimestamp, as a one-step master builds its Sync. A frame
whose old originTimestamp is not zero is still edited, leaves with an invalid UDP checksum and a valid FCS, is
counted as errored and sets the ORIGIN_NONZERO interrupt cause. ORIGIN_NONZERO is set only when the
originTimestamp is written. This deviates from the rule that checksum status is preserved and is listed as a
known issue.

Checksums and FCS
=================

UDP/IPv4 checksum
-----------------

The checksum is updated by RFC 1624 over every edited 16-bit word: HC' = ~(~HC + Σ~m + Σm'), where m and m'
are the old and new words of flagField, correctionField and originTimestamp (old originTimestamp taken as
zero). A received checksum of zero means no checksum and stays zero. A computed zero is sent as 0xFFFF.

UDP/IPv6 trailer
----------------

A UDP/IPv6 candidate has a trailer when its UDP length is at least messageLength + 10. The trailer is the last
two bytes of the UDP payload. The engine writes trailer' = ~(~trailer + Σ~m + Σm'), summed with end-around
carry over the edited words and byte-swapped when the trailer starts at an odd offset from the UDP header. The
sum is zero only when every term is zero. A zero result is therefore written as 0x0000, except that a trailer
of 0xFFFF stays 0xFFFF when every old word was 0xFFFF and every new word is zero (correctionField all ones
before and zero after, with no insert). A candidate without a trailer, or with a trailer byte beyond line
offset 2047, passes unedited, its timestamp is queued if QUEUE is set, and it is counted as skipped.

FCS
---

The FCS is updated by the CRC-32 of the edit pattern (old XOR new bytes), advanced to the end of the frame and
XORed into the received FCS. A frame that enters with a wrong FCS leaves with a FCS that is wrong by the same
amount.

Time
====

Formats
-------

The time formats are fixed for the whole design and are listed below.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Format
   * - Residence counter, correction operand
     - 64-bit unsigned, 2^-16 ns, modulo 2^64
   * - Time of day
     - 48-bit seconds, 30-bit nanoseconds below 10^9, 32-bit fraction in 2^-32 ns
   * - Increment
     - 2-bit nanoseconds and 32-bit fraction per core cycle, from 1 ns to 4 ns − 2^-32 ns
   * - PCS hint, latency
     - Unsigned, 2^-16 ns (hint 32 bits, latency 24 bits)
   * - Asymmetry
     - Signed 28 bits, 2^-16 ns
   * - Queue time word
     - Seconds bits 1:0 and nanoseconds of the time of day

Time-of-day clock
-----------------

The time of day and the residence counter both advance by the increment at every core clock edge outside
reset. The residence counter keeps 16 hidden fraction bits below its 2^-16 ns unit, so both advance at exactly
the same rate. The residence counter is never written, stepped, loaded or slewed. After reset the time of day
and the residence counter are zero, and cycle 1 shows one increment. The increment after reset is 2.56 ns
(NS = 2, FRAC = 0x8F5C28F6).

Cycle n below means the values visible during core cycle n, where cycle 1 follows the first rising edge at
which i_rst_n is sampled high. A write completes at edge E, the edge that ends its APB access phase. The rules
are listed below.

.. list-table::
   :header-rows: 1

   * - Command
     - Effect
   * - Write PHC_INCR_NS
     - The increment {NS, PHC_INCR_FRAC} is first added at edge E+1. A write with NS = 0 is refused, and
       the increment in force and both registers keep their values
   * - CAPTURE
     - The shadow seconds, nanoseconds and captured residence counter take the values visible in the
       access cycle (before E)
   * - LOAD
     - At edge F the time of day becomes {shadow seconds, shadow nanoseconds, fraction 0}
   * - STEP
     - At edge F the time of day becomes time of day + increment + step, with seconds modulo 2^48
   * - SLEW
     - The remainder becomes PHC_SLEW_TOTAL × 2^32 (signed, 2^-32 ns). From edge E+1 each edge adds
       amount = sign(remainder) × min(abs(remainder), PHC_SLEW_RATE) to the time of day together with the
       increment and subtracts it from the remainder
   * - Write PHC_SLEW_RATE
     - The amount of edge E+1 and of every later edge is taken with the new rate, also while a slew runs

F is the later of E+2 and the effect edge of the previous load or step plus 64. A load or step that arrives
sooner waits. PHC_STATUS.PENDING is set from edge E until edge F, also when F = E+2, so a load or step whose
access phase falls in that time is refused. The step value is the shadow seconds as a 48-bit two's complement
number of seconds plus the shadow nanoseconds (0 to 10^9−1), so a step of −0.3 s is written as seconds −1 and
nanoseconds 700,000,000. Each load or step advances the 2-bit step epoch at F and sets STEP_DONE at edge F+1.
A running slew adds its amount at a step edge as at any other edge. At a load edge the time of day is exactly
the shadow time, and the slew amount of that edge is taken from the remainder without being added.

Egress operands
---------------

R and T are the residence counter and the time of day visible in the sample cycle e, L is the port's egress
latency and H the egress hint of that start. The egress correction operand is T_corr = R + L + H modulo 2^64.
The egress time-of-day operand is T + L + H rounded to the nearest nanosecond, computed exactly as x = T.frac
+ (L + H) × 2^16 + 2^31, ns = T.ns + floor(x / 2^32), and if ns ≥ 10^9 then ns − 10^9 with one second carried
into the seconds modulo 2^48.

Ingress operand
---------------

F is the value of the port's follower counter (section 9.5) in the sample cycle s, L the port's ingress
latency and H the ingress hint of that start. The ingress correction operand is F − L − H modulo 2^64. The
ingress time is valid for the frame only when the follower is locked in cycle s and in every receive cycle
from s+1 through s+6. A frame whose lock ends within those six cycles is handled as one whose time is invalid
(sections 7.2 and 7.3).

The ideal operand is R_cont(t_c) − L − H. Here t_c is the rising receive-clock edge at which the start word is
captured from i_rx_pcs (the edge that ends cycle s), and R_cont is the residence counter as a continuous
function of time. At each rising core edge R_cont equals the value that the counter takes at that edge, and
between core edges it is linear. Once the follower is locked, every ingress operand is within 2.56 ns of its
ideal at receive-clock offsets from −100 to +100 ppm with slow phase wander, at the reset gains, also while a
PHC_INCR_NS write moves the residence rate by up to ±1,500 ppm. Other gains have no stated bound. At offsets
of 20 ppm and more the signed mean of the error over 200 µs of traffic is under 0.5 ns. These bounds include a
delay of up to 250 ps on the crossing of residence counter bits 29:18 (section 9.5.1).

Time followers
--------------

Design
~~~~~~

Each port has a time follower in its receive domain (agr_tfollow) and a watch in the core (agr_tfwatch). The
follower keeps a 64-bit counter F in 2^-16 ns, with no bits below that unit, and drives it on o_time. F
advances at every receive edge by an increment of nominally 2.56 ns (167,772 units), which a PI loop corrects.
The ideal value of F during the receive cycle that ends at edge t is R_cont(t), so F leads the counter value
at the start of that cycle by one increment.

The phase error is measured against bits 29:18 of the residence counter (4 ns units). The core sends them in
Gray code from a register, and each follower samples them through two synchronizer stages. The mean lag of
this crossing is removed from the compare. The compare sees the core counter only in 4 ns steps and only at
receive edges. The 16-in-25 pattern of the coarse count averages the 4 ns step. The sampling phase within a
core cycle cannot be seen, and the loop follows it as it drifts with the offset between the clocks, so F
carries a sawtooth error of ±1.28 ns whose period is the beat period of the two clocks (25.6 µs at 100 ppm,
128 µs at 20 ppm). Over many beat periods the sawtooth averages out. At an offset close to zero it is a static
error of up to ±1.28 ns.

F is loaded once from a snapshot of the residence counter, which agr_phc holds while its acknowledge is high.
Its low 30 bits are then set from the coarse compare, and the loop takes over. The compare is unambiguous
within half the 16.384 µs wrap of bits 29:18, and the snapshot supplies the bits above. A receive clock that
stops for a whole number of wraps would leave F wrong by that many wraps with a compare that looks right. The
follower therefore sends a heartbeat to the core, and the watch holds the follower in acquisition when the
heartbeat stops, until the follower has loaded a snapshot taken after the hold rose.

Every signal between the two domains passes a synchronizer, except the snapshot, which is held while the
acknowledge is high, and the settings, which travel in the held data of the port's commit handshake (section
9.5.6). The core reset level is synchronized once per receive domain, by the port's settings crossing, which
passes it to the follower and to the queue mailbox. The crossings are listed below.

.. list-table::
   :header-rows: 1

   * - Signal
     - Direction
     - Stages
     - Value in reset
   * - Residence counter bits 29:18, Gray code
     - core to follower
     - 2
     - 0
   * - Core reset level
     - core to the port's settings crossing
     - 2
     - 0 (in reset)
   * - Hold
     - core to follower
     - 2
     - 1
   * - Snapshot acknowledge
     - core to follower
     - 2
     - 1
   * - Snapshot request, heartbeat
     - follower to core
     - 2
     - 0
   * - Lock level
     - follower to core
     - 2
     - 1

The hold, acknowledge and lock chains reset high, so that only a low level seen after a reset counts.

The constraints time every crossing as a data path alone, without the clock trees. The Gray code reaches the
first synchronizer stage in 30 to 180 ps, which keeps the skew between its bits within 150 ps. The snapshot,
the settings copy, the mailbox entry and every other synchronizer input arrive within one core period. The
Gray delay, together with the core clock latency at the Gray register less the receive clock latency at the
first stage, goes one for one into every ingress time. The accuracy of section 9.4 holds while that sum stays
within 250 ps, which the layout check requires.

Acquisition
~~~~~~~~~~~

A follower is in acquisition after its receive reset and after a core reset. It goes through the states below,
in order. C is the binary value of the synchronized Gray code in the current receive cycle, and C·2^18 the
coarse time in 2^-16 ns.

.. list-table::
   :header-rows: 1

   * - State
     - Action
     - Next state
   * - WAIT
     - o_snap_req low, integral term cleared
     - REQUEST once the synchronized acknowledge is low
   * - REQUEST
     - o_snap_req high
     - ALIGN when the synchronized acknowledge is high. F is loaded from i_snap at that edge and o_snap_req
       falls
   * - ALIGN
     - Age check and phase set
     - WAIT when A = (C·2^18 + 545,260 − F[29:0]) mod 2^30 is 2^24 (256 ns) or more. Otherwise, unless F
       bits 29:24 or C bits 11:6 are all ones, F[29:0] becomes C·2^18 + 713,032 (10.88 ns, the mean lag plus
       one increment) and the state is SETTLE. Bits 63:30 of F are kept
   * - SETTLE
     - Proportional loop only, for 512 cycles
     - WAIT on a slip. At the end TRACK, or WAIT when the synchronized hold is high
   * - TRACK
     - Full loop and lock detection
     - WAIT on a slip or when the synchronized hold is high

The age check refuses a snapshot that is older than 256 ns by the time it is used, and the wait near bit 29
keeps the phase set from crossing a wrap of the low 30 bits. The wait lasts at most about 200 cycles. A slip
is a phase error that saturates (an error of 8 ns or more, or below −8 ns, section 9.5.3) and always returns
the follower to WAIT, so it is corrected with a new snapshot. A hold seen at the end of SETTLE belongs to a snapshot requested
before the hold rose, so that snapshot is discarded too.

Loop
~~~~

In every receive cycle the phase error is

   e = (C·2^18 + 545,260 − F[29:0]) mod 2^30, as a signed 30-bit value,

saturated to −2^19 and 2^19 − 1. The constant 545,260 (8.32 ns) is the mean lag of the compared bits behind
R_cont at the edge that F targets. It is the sum of one receive cycle of synchronizer behind the compare, the
one-increment lead of F, half a core cycle of sampling phase (1.28 ns) and the mean truncation of the 16-in-25
pattern (1.92 ns).

The error is registered and feeds the terms below one cycle later. Each shift rounds half up.

.. list-table::
   :header-rows: 1

   * - Term
     - Value
   * - Proportional term P
     - round(e / 2^kp) with kp = max(KP_SHIFT, 3), in SETTLE and TRACK, else 0
   * - Integral I
     - I + round(e / 2^ki) with ki = max(KI_SHIFT, 10), saturated to −256 and 255, updated in TRACK only,
       cleared in WAIT
   * - Increment
     - 167,772 + I + P, added to F at the end of the same cycle

The smallest shifts keep the increment between 1.5 and 3.6 ns, so F never runs backward, and keep the integral
term narrow. At the reset gains (KP_SHIFT 6, KI_SHIFT 14) the loop is critically damped with a time constant
of 128 receive cycles. The integral range of ±256 units covers ±1,500 ppm.

Lock
~~~~

The lock detector works on a filtered error φ in 2^-12 ns, cleared at the phase set and updated in SETTLE and
TRACK as φ := φ + floor((floor(e / 16) − φ) / 512). The error is in bound when abs(φ) ≤ 16 × floor(TF_LOCK_BOUND /
256), so bits 7:0 of TF_LOCK_BOUND are ignored. The filter spans about 512 cycles, longer than the loop's
response to a step of the sampling phase, so the sawtooth of section 9.5.1 does not take the follower out of
lock. The filter and the reset bound are matched to the reset gains, and slower gains need a larger bound.

A lock counter is loaded with N = 256 × floor(TF_LOCK_COUNT / 256) at the start of TRACK, so bits 7:0 of
TF_LOCK_COUNT are ignored. In each TRACK cycle it counts down to zero
while the error is in bound and is loaded again when it is not. The rules for o_locked are listed below.

.. list-table::
   :header-rows: 1

   * - Event
     - o_locked
   * - TRACK cycle in bound with the counter at zero
     - Set at the end of that cycle, so lock follows N + 1 cycles in bound in a row
   * - TRACK cycle out of bound
     - Cleared at the end of that cycle
   * - Slip, synchronized hold high, or any state but TRACK
     - Cleared at the end of that cycle
   * - Receive reset, or the synchronized core reset low
     - Cleared while the reset is seen

o_locked is the lock that the ingress time rule of section 9.4 reads.

Heartbeat, hold and lock status
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

o_heartbeat is bit 25 of F, which changes every 512 ns of follower time. Because the increment stays between
1.5 and 3.6 ns, it changes at least once every 342 receive cycles (876 ns). It is 0 while the receive domain
is in reset.

The watch counts core cycles in a timer that restarts in every cycle in which the synchronized heartbeat
differs from its value in the previous cycle, or in which the port's acknowledge rises. An acknowledge can
only rise for a follower whose clock runs. When 1,563 cycles in a row pass without a restart, o_hold rises at
the next edge. o_hold falls at the edge after a cycle in which the port's acknowledge rises (high after a low
cycle), which agr_phc gives only to a request of that port. The watch passes the follower's request to agr_phc
through its synchronizer. While the follower sees the hold, it is in acquisition and never locked.

RX_LOCKED is the follower's synchronized lock level, registered, and reads 0 in every cycle in which o_hold is
high. After the core reset, the synchronized lock level must have been seen low before RX_LOCKED can read 1,
and after a hold it must have been seen low in the last cycle of the hold or later. A lock level from before
the reset or the clock stop is therefore never trusted. The LOCK_LOST cause is set by a one-cycle pulse in the
first cycle in which RX_LOCKED reads 0 after reading 1. The core reset clears RX_LOCKED without a pulse.

Settings
~~~~~~~~

The follower uses 26 setting bits: KP_SHIFT, KI_SHIFT and bits 15:8 of TF_LOCK_BOUND and of TF_LOCK_COUNT.
They reach the receive domain together with the port's ingress settings, in the held data of each commit
(section 10). A write of TF_GAIN, TF_LOCK_BOUND or TF_LOCK_COUNT therefore takes effect at a port at the next
completed commit to that port, and not before. Those registers cannot be written while SET_COMMIT.BUSY is
set, so a commit carries the values that they hold when SET_COMMIT.GO is written.

While the port's ingress settings are valid, the follower uses the values of the last completed commit to
that port. While they are invalid, it uses the register reset values: KP_SHIFT 6, KI_SHIFT 14, TF_LOCK_BOUND
0x8000 (0.5 ns) and TF_LOCK_COUNT 4096. This covers the time from a receive reset or a core reset to the
first completed commit after it, and the time from a dropped commit to the next completed one. A copy that
the core has dropped is therefore not used, apart from the few receive cycles of a late copy (section 10),
and PORT_STATUS tells software which values a follower uses.

New values are in use from the receive edge at which the port copies the commit, the third or fourth receive
edge after the core edge that ends the SET_COMMIT write. When the ingress settings were invalid, they come
into use together with the valid bit. A new bound applies from the next compare of the filtered error, new
gains from the next increment and integral update, and a new lock count from the next load of the lock
counter. The follower keeps its state through the change, so a commit that changes none of the 26 bits has
no effect on it.

Resets and special cases
~~~~~~~~~~~~~~~~~~~~~~~~

The behaviour of a follower and its watch in the cases below is part of the design.

.. list-table::
   :header-rows: 1

   * - Case
     - Effect
   * - Receive reset
     - F is cleared, the follower is in WAIT with o_locked, o_snap_req and o_heartbeat low from the first
       reset edge. RX_LOCKED falls within four core cycles with LOCK_LOST. A receive reset of more than
       4 µs raises the hold, which the first acknowledge after the reset clears. After the reset the follower
       acquires again
   * - Core reset
     - The watch and agr_phc restart. The follower sees the core reset through the synchronizer of the
       port's settings crossing, so for up to three receive cycles after the reset is asserted it can still
       report lock with a time of the counter before the reset. It then returns to WAIT and stays there until
       the reset has ended. F keeps counting, so the heartbeat continues. The follower runs on the register
       reset values of its settings until a commit to the port completes
   * - Load, step or slew of the time of day
     - No effect. The residence counter is never loaded, stepped or slewed
   * - Write to PHC_INCR_NS
     - The residence counter changes its rate, which the follower follows as a change of offset. Changes
       within ±1,500 ppm stay within the integral range
   * - Receive clock stops for less than 4 µs
     - F stops with it. After the clock resumes, o_locked stays high for up to four receive cycles with a
       time that is late by the length of the stop. The compare then sees a slip and the follower acquires
       again. A stop so short that the error stays under 8 ns is corrected by the loop instead, and lock is
       lost only if the filtered error leaves the bound
   * - Receive clock stops for 4 µs or more
     - The watch raises the hold and RX_LOCKED falls with LOCK_LOST. After the clock resumes, o_locked stays
       high for up to two receive cycles with a late time, until the hold is seen. The follower then acquires
       with a new snapshot. It never stays locked, whatever the length of the stop
   * - Receive clock stops while an acknowledge is high
     - agr_phc keeps the acknowledge and the snapshot while the request stays high. The follower may load that
       snapshot when its clock resumes, but a stop of 4 µs or more also raises the hold, which sends the
       follower back to WAIT before it can lock, and a shorter stop fails the age check

In the windows above the follower reports lock with a wrong time for at most four receive cycles. Lock then
falls within six cycles of the sample of a frame whose start falls in those cycles, so the path handles that
frame as one whose ingress time is invalid (section 9.4).

Acquisition and accuracy
~~~~~~~~~~~~~~~~~~~~~~~~

At the reset settings, a follower locks about 4,620 receive cycles (11.8 µs, about 4,620 core cycles) after
the end of its receive reset or of the core reset. This is about ten cycles of handshake, one cycle of phase
set, 512 cycles of SETTLE and 4,097 cycles in bound. A wait near the wrap of bit 29 adds up to about 200
cycles (0.5 µs). The same time applies at every offset from −100 to +100 ppm, because the phase set leaves
only the sampling error and the proportional loop removes it within SETTLE.

The error of F against R_cont is the sawtooth of section 9.5.1 (±1.28 ns), the ripple of the 4 ns steps left
by the loop and the filter (below 0.2 ns), and a slowly varying truncation bias of up to 0.16 ns once the
residence counter's 16 hidden bits have drifted against the 0.16 ns pattern (after seconds at the reset
increment). The figures below come from tb_agr_tfollow in make test, at seeds 1 to 8, with the follower and
its watch against a model of the residence counter. Each seed runs every offset of −100, −50, −20, 0, 20, 50
and 100 ppm with ±3 ppm of slow wander for 200 µs at the reset settings.

.. list-table::
   :header-rows: 1

   * - Figure
     - Measured
   * - Lock time after a receive reset or a core reset
     - 11.82 to 11.91 µs
   * - Largest error while locked, 200 µs at the reset settings
     - 1.48 ns
   * - Largest error while locked, every stretch and setting of the test
     - 1.58 ns
   * - Mean error over 200 µs at 20 ppm and more
     - −0.24 to 0.22 ns
   * - Mean error over 200 µs at 0 ppm
     - −0.90 to 1.19 ns, depending on the phase

Settings and commit
===================

Per-port settings are written into one shared shadow together with a port number (SET_PORT) and then
committed. A commit writes the port's egress settings at once and copies its ingress part into the receive
domain by a request and acknowledge handshake. An egress frame whose sample cycle follows the access phase of
the SET_COMMIT write uses the new egress settings, and a frame sampled in that access cycle or earlier uses the
old ones. The ingress part holds the ingress latency, the asymmetry, the
ingress actions and the follower settings of TF_GAIN, TF_LOCK_BOUND and TF_LOCK_COUNT (section 9.5.6). While
a commit is in progress SET_COMMIT.BUSY is set and every write to the shadow, to the three follower registers
or to SET_COMMIT is refused with PSLVERR.

The ingress part is dropped at once, without waiting, when the port's receive domain is in reset or when the
handshake has not completed within 256 core cycles. The handshake completes when the acknowledge has fallen
again after the request, so a receive clock that stops after the copy also drops the commit. The port's bit in RX_DROPPED and the COMMIT_DROP interrupt
cause are then set and BUSY clears. A dropped ingress part leaves the port's ingress settings invalid until a
later commit to that port completes.

The port's ingress settings have a valid bit. A receive reset, a core reset and a dropped commit clear it, and
only a completed commit sets it, even when every committed action is pass. While it is clear, every ingress
candidate of the port gets the error character of section 7.3, and the port's follower runs on the reset
values of its settings. Each frame uses the settings that were active at its sample cycle s, and only if the
valid bit stays set in every receive cycle from s+1 through s+6. A frame whose valid bit clears within those
six cycles is handled as one sampled while the settings were invalid.

The timer drops a commit only when the port's receive clock stops during the handshake. A request that had
already crossed into the receive domain is then copied at the first receive edge after the clock resumes,
with whatever the shadow holds at that edge, which can be a shadow written after the drop. The invalid level
of the drop reaches the port at most five receive cycles after such a copy (one cycle when the clock resumes
after the drop), so no frame is edited with a copy that the core dropped. The follower can run on
the copied values of its settings for those cycles. A late copy can also meet a shadow write in the receive
cycle after the copy, and then holds a mixture of old and new shadow bits. Such a copy is never used as
valid, because the valid bit clears within the same five receive cycles.

Counters and interrupts
=======================

Each counter is 32 bits and wraps. Ingress events cross to the core as one toggle per event type. A path gives
no event while it is in reset, so the toggles hold through a receive reset, and such a reset neither creates
nor loses a count. A core reset clears the counters and the toggles, and the core takes a new baseline without
counting as it leaves reset. An ingress event whose pulse ends at one of the first three receive edges after
the end of a core reset can be lost.

The counters are held in a latch array with one row per port and kind. Events collect in a pending count per
row, and a pointer visits one row per core cycle. It reads the row, adds the row's pending count and writes the
sum back. A counter read takes the array's read port in its access cycle, and the pointer waits for that cycle.
A row is therefore visited every 3 × NUM_PORTS cycles, and at least once in every 6 × NUM_PORTS cycles while
counter reads run back to back.

A path gives the event of a frame on o_events after the word that ends the frame (its terminate, or the start
that cuts it) has entered the path, and no later than the cycle in which that word leaves it. An egress event
shows in a counter read whose access cycle starts 6 × NUM_PORTS + 1 or more core cycles after the cycle of its
o_events pulse. When no counter read has its access cycle in that time, 3 × NUM_PORTS + 1
cycles are enough. An ingress event first crosses into the core, which takes at most five core cycles after
the receive edge that ends its pulse. No count is lost while the events of each egress path are at least
three core cycles apart and those of each ingress path at least three receive cycles apart. A path gives at
most one event per frame, and frames of 64 bytes and more are at least nine words apart, so line rate on
every path is counted exactly.

The array has no reset. The pointer's first pass after a core reset writes every row from zero, and a read of
a row that the pass has not reached yet returns zero, so events are counted from the first cycle after the
reset and a counter read needs no wait state.

o_irq is the OR of IRQ_STATUS bits under IRQ_ENABLE. An IRQ_ENABLE write is in use from the cycle after its
access phase. The enable is held in a latch that opens in the second half of that cycle, so o_irq can change
in the middle of it. Status bits are set by hardware events and cleared by
writing one. A set event in the same cycle as a clearing write leaves the bit set.

Event unit
==========

The event unit runs on the core clock. It drives the one-pulse-per-second output o_pps and the strobe
o_strobe from the time of day, and it time-stamps edges of the two event inputs into the timestamp queue.
Both outputs leave flip-flops. A core reset disarms the strobe, ends a running pulse and clears every setting
of the unit. No other reset affects it.

In this section T_k is the time of day taken at core edge E_k and visible in cycle k, I is the increment in
force and r is the largest slew amount per edge (PHC_SLEW_RATE in nanoseconds, zero when no slew runs).
The unit works on T and I truncated to 2^-8 ns. Its rules hold over the whole range of the increment
(section 9.1).

Output edges
------------

An output pulse for a target time t is decided on the time of day of one cycle and leaves a flip-flop two
edges later. The unit therefore uses the lead L = 2 × I + floor(I / 2), both terms in 2^-8 ns, and says that
t is reached in cycle n when T_n + L ≥ t. The pulse rises at E_{n+2}, where n is the first cycle in which t is
reached.

When no load or step takes effect at E_{n+1} or E_{n+2} and the increment does not change between E_n and
E_{n+2}, the error e = T_{n+2} − t of the rising edge is bounded as shown below. Without a slew the pulse
therefore rises at the core edge whose time of day is nearest the target.

.. list-table::
   :header-rows: 1

   * - Case
     - Bound of e
   * - No slew
     - −I/2 ≤ e < I/2 + 1/64 ns
   * - Slew running
     - −I/2 − 2r ≤ e < I/2 + 3r + 1/64 ns

One pulse per second
--------------------

Let A_n hold when the nanoseconds and fraction of T_n plus L reach 10^9 ns, that is when the next whole
second is reached in cycle n. o_pps rises at E_{n+2} when A_n holds, A_{n−1} does not and E_n is not a load
or step edge. It then stays high for PPS_WIDTH core cycles. With PPS_WIDTH = 0 o_pps stays low, and the PPS
interrupt cause is still set once a second. The PPS cause is set in the same way whatever the width, one
cycle after o_pps rises.

Only counting produces a pulse. A load or step that lands within L before a whole second, or that passes
over it, gives no pulse for that second. A load or step backwards gives a second that has already been
announced a second pulse when the time of day counts through it again. A PPS_WIDTH write applies from the
next pulse on, and a pulse that starts while one is still high starts its width again.

Strobe
------

The strobe produces one-cycle pulses at a start time and then every STROBE_PERIOD nanoseconds. The start is
STROBE_SEC (seconds 31:0) and STROBE_NSEC. The targets are t_0 = start and t_{j+1} = t_j + STROBE_PERIOD,
carried from nanoseconds into seconds at 10^9, so a period that divides a second keeps the pulses aligned
to the epoch of the time of day. Each pulse rises by the rule of the output edges. While the strobe is armed,
STROBE_SEC and STROBE_NSEC read the target of the next pulse, and from the second cycle after a pulse they
hold the next target.

Target seconds are compared modulo 2^32 with seconds 31:0 of the time of day, and seconds 47:32 of the time
of day are ignored. A target whose seconds are 2^31 or more ahead of the time-of-day seconds, modulo 2^32,
counts as reached, so such a start is missed at arming.

The strobe is controlled as listed below. E is the edge that ends the access phase of the write.

.. list-table::
   :header-rows: 1

   * - Event
     - Effect
   * - STROBE_CTRL write with ARM = 1 while disarmed
     - Armed at E. If the start is already reached in the access cycle, the start counts as missed
   * - STROBE_CTRL write with ARM = 1 while armed
     - No effect
   * - STROBE_CTRL write with ARM = 0
     - Disarmed at E. A pulse that would rise at E or later is not produced, and STROBE_DISARM is not set. A
       disarm in the eight cycles after a missed target may leave STROBE_DISARM unset
   * - Pulse with STROBE_PERIOD = 0
     - The strobe disarms at the pulse edge (one-shot)
   * - Pulse with STROBE_PERIOD from 32 to 10^9
     - The target advances by the period and the strobe stays armed
   * - Write to STROBE_SEC, STROBE_NSEC or STROBE_PERIOD while armed
     - Refused with PSLVERR
   * - STROBE_NSEC write of 10^9 or more
     - Refused with PSLVERR
   * - STROBE_PERIOD write from 1 to 31 or above 10^9
     - Refused with PSLVERR

A target is missed when it is first reached through a load or step edge rather than by counting, or at
arming. The strobe then disarms without a pulse and sets the STROBE_DISARM interrupt cause. ARM reads 0 and
the cause is set at most eight core cycles after the load or step edge, or after E for a missed start. A
load or step backwards keeps the schedule, and the next pulse comes when the time of day reaches its target
again. A slew does not disarm the strobe. The pulses follow the slewed time of day, within the bound of the
output edges. The shortest period of 32 ns covers the cycles that the unit needs to advance a target, so
counting alone never misses one.

Event inputs
------------

Each event input passes a two-flip-flop synchronizer. EVENT_CTRL selects per input whether it is captured
and on which edge. Let the input change at time τ and let E_a be the first core edge after τ, at which the
first synchronizer stage takes the new level. The edge is seen in cycle a+1, and when it is the selected
edge of an enabled input the unit drives a one-cycle pulse on o_capture_valid in cycle a+2 and sets the EVENT
interrupt cause one cycle later. The capture carries the time and step epoch below.

.. list-table::
   :header-rows: 1

   * - Output
     - Value
   * - o_capture_time
     - C = T_{a+1} − 1.5 × I, the product truncated to 2^-8 ns, rounded to the nearest nanosecond, as seconds
       1:0 and nanoseconds
   * - o_capture_epoch
     - The binary step epoch visible in cycle a+1

The change lies within the increment before E_a, and C removes the synchronizer delay to the middle of that
increment. Let τ also denote the time of day at the change, taken as linear between core edges. When no load
or step takes effect at E_a or E_{a+1} and the increment does not change, the capture error is bounded by
abs(C − τ) ≤ I/2 + 0.5 ns + 1/128 ns + 2r. At the reset increment without a slew this is 1.79 ns. Here τ is
taken at the first synchronizer stage, and the wire from the i_event pin to it, at most 0.2 ns, adds to the
bound at the pin. A change at or near a core edge may be taken by either edge, and the bound holds for both. A
load or step at E_a or E_{a+1} gives C in the new time scale together with the new epoch.

Each input level must be held for at least two core cycles to be seen. Two inputs captured in the same cycle
carry the same time. Each input has its own capture, which stays on o_capture_time and o_capture_epoch until
that input's next capture, so the queue takes it in the cycle after the pulse. Two edges of one input that
are seen less than two cycles apart break the level rule, and the entry of the first can then carry the time
of the second. Edges seen in cycles 1 and 2 after the core reset, numbered as for the time-of-day
clock, are ignored while the synchronizer fills. An EVENT_CTRL write takes effect for edges seen from the cycle after its access phase.

Two-step queue
==============

Entries and sources
-------------------

The queue holds TSQ_DEPTH entries that every port shares. An entry is a tag in the TSQ_TAG layout and a time
word in the TSQ_TIME layout. Only the bits that can be non-zero are stored, so the PORT field takes
max(clog2(NUM_PORTS), 1) bits and an entry is 63 bits at four ports and 64 bits at eight. The sources and the
fields they give are listed below.

.. list-table::
   :header-rows: 1

   * - Source
     - Offered
     - Tag
     - Time word
   * - Egress path of port p
     - o_ts_valid pulse
     - KIND 0, DIR 0, PORT p, TYPE, DOMAIN and SEQ_ID from the frame
     - Seconds bits 1:0 and nanoseconds of the egress time-of-day operand
   * - Ingress path of port p
     - o_ts_valid pulse, through the port's mailbox
     - KIND 0, DIR 1, PORT p, TYPE, DOMAIN and SEQ_ID from the frame
     - Ingress time (section 13.3)
   * - Event input e
     - Capture pulse of agr_event
     - KIND 1, DIR 0, PORT e, TYPE, DOMAIN and SEQ_ID zero
     - Captured time word

STEP is set when the step epoch of the entry differs from the core step epoch in the entry's intake cycle. The
entry's epoch is the one that the path sampled in the frame's sample cycle, or the one that agr_event gave
with the capture.

Intake
------

Each egress path and each event input has a one-entry holding register, and each ingress path has a mailbox
(section 13.4). A source that offers an entry while its holding register still waits drops the new entry and
counts it, and the waiting entry keeps its place. When the waiting entry is granted in the same cycle, the new
entry takes the register.

An arbiter grants one entry per cycle in a fixed order: the mailboxes of ports 0 to NUM_PORTS−1, then the
egress holding registers of ports 0 to NUM_PORTS−1, then event inputs 0 and 1. A mailbox entry can therefore
wait at most NUM_PORTS−1 cycles. Every entry then passes the same pipeline, so entries are written in the
order of their grants. The cycle numbers used by verification are given below, counted from the cycle g of
the grant.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Event
   * - c, c+1
     - An egress o_ts_valid or capture pulse in cycle c is held from c+1 and granted at the earliest in c+1. A
       path raises o_ts_valid in the cycle of the frame's o_events pulse (section 11)
   * - g
     - Grant. A mailbox entry is granted in the first cycle in which its core side shows it, unless an
       earlier mailbox in the order is granted
   * - g+1
     - Intake cycle. The time of day, the residence counter and the step epoch of this cycle are used
   * - g+3
     - Write, or refusal when COUNT equals TSQ_DEPTH in this cycle. TSQ_PUSH or TSQ_DROP is raised
   * - g+4
     - COUNT includes the entry, and a TSQ_TAG read can return it

A TSQ_TAG read in the write cycle does not make room for the entry: a queue that is full at the start of the
cycle refuses it. The read pops the head as it was before the write, so an empty queue answers that read
with PSLVERR and holds the new entry afterwards.

Ingress time
------------

Let T and R be the time of day and the residence counter in the intake cycle and a the ingress correction
operand of the frame. Only bits 39:8 of R and a are used (2^-8 ns units). The residence since arrival is
d = (R[39:8] − a[39:8]) mod 2^32, taken as a signed 32-bit number, so it covers ±8.38 ms. The time word is then
computed as listed below.

.. list-table::
   :header-rows: 1

   * - Step
     - Value
   * - Fine time
     - y = (T.nsec × 256 + T.frac[31:24]) − d
   * - Nanoseconds
     - n = floor((y + 128) / 256), so a tie rounds up
   * - Borrow
     - n < 0 gives n + 10^9 and seconds bits 1:0 minus 1, modulo 4
   * - Carry
     - n ≥ 10^9 gives n − 10^9 and seconds bits 1:0 plus 1, modulo 4
   * - Time word
     - Seconds bits 1:0 of T with the borrow or carry, and n

Because T and R advance by the same increment, the result does not depend on the intake cycle as long as no
load, step or slew falls between arrival and intake. The truncation of T and R to 2^-8 ns can still move a
result by 1 ns when y + 128 lies within 2^-8 ns of a multiple of 256. Egress and event time words take the
same fold with d = 0, which leaves every nanoseconds value below 10^9 unchanged.

Ingress mailbox
---------------

The receive side of the mailbox captures the entry in the cycle of o_ts_valid: the tag fields, bits 39:8 of
o_ts_corr and o_ts_epoch. It holds them and toggles a request. The core side sees the request through a
two-stage synchronizer, copies the entry into a core register and toggles the acknowledge at the next edge,
without waiting for the grant. The core register shows the entry to the arbiter until it is granted and
takes the next entry no earlier than the cycle after the grant. The receive side is free again when it sees
the acknowledge through its own two-stage synchronizer.

The mailbox is free again within 4 core cycles and 3 receive cycles after the capture edge, whatever the
arbiter wait, as long as the previous entry has left the core register. At the shortest spacing of 64-byte
frames, 9 receive cycles, this leaves at least one cycle to spare. The previous entry waits at most
NUM_PORTS−1 cycles for its grant, so at four ports every port can queue every frame at line rate while the
queue has room.

An entry that arrives while the mailbox is not free is dropped. The receive side toggles a drop line, which
the core counts in TSQ_DROPS when it sees the toggle. This needs at least two receive cycles between drops,
which frames of 64 bytes or more always give.

Drops and interrupts
--------------------

TSQ_DROPS counts every dropped entry: a refusal by a full queue, a new entry at a waiting holding register and
a new entry at a mailbox that is not free. Several drops in one cycle add their number. The count is 32 bits,
wraps and is cleared only by the core reset. TSQ_DROP is raised in every cycle with at least one drop and
TSQ_PUSH in every cycle with a write.

Queue resets
------------

The effect of each reset on the queue is given below. The mailbox relies on the minimum reset lengths of
section 3.

.. list-table::
   :header-rows: 1

   * - Reset
     - Effect on the queue
   * - Core
     - Clears the queue, the holding registers, the pipeline, TSQ_TIME, TSQ_DROPS and the core side of every
       mailbox. Each receive side sees the core reset through a two-stage synchronizer and drops its held
       entry. The core side takes no entry from a mailbox until its receive side has shown that it saw the
       reset and has left it. Entries that meet a mailbox in that time are dropped and not counted. A port
       whose receive clock is stopped at any time during a core reset needs its receive reset held from
       before the clock resumes until five of its cycles after.
   * - Receive, port p
     - Drops the entry in port p's mailbox and does not count it, unless the core side had copied it into its
       register before the reset reached the core side (two or three core cycles). A copied entry is queued.
       The receive side takes no entry during the reset or in the first four cycles after it, and counts none.
       While the receive side is in reset, the core side follows its request toggle, so no entry appears when
       the reset ends. Other ports are not affected.

No source can create an entry in the queue by a reset alone, and no entry is written twice.

Implementation figures
----------------------

The figures below were measured at the default sizes by synthesis with ideal clocks and wires estimated by
fan-out. The storage is the latch array of the register-file wrapper, 32 entries of 63 bits.

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
     - Make target
   * - agr_tsq alone
     - 4,782 cells, 398 flip-flops, 2,263 latches, worst slack 0 ps
     - make synth TOP=agr_tsq SDC=syn/agr_tsq.sdc SYNTH_BLOCKS=agr_tsq
   * - agr_tsq in the default build
     - 4,799 cells, 398 flip-flops, 2,263 latches
     - make synth
   * - Four agr_tsq_mailbox in the default build
     - 747 cells, 312 flip-flops, 248 latches
     - make synth

Besides the 2,016 storage latches and the 32 latches of their row clock gates, agr_tsq holds 398 flip-flops:
the egress tags and the enables of the six stamp latch banks (110), the grant and intake stages (131), the
write register of the array (69), the pending, push and refusal flags, pointers and count (24), and TSQ_DROPS
and TSQ_TIME (64). The time word and epoch of each egress port and of each event input are held in a latch
bank (204 latches), written in the cycle after the valid while the source holds them. The egress tags stay a
clock-gated register bank, because the path can change its descriptor in the cycle after o_ts_valid. The
clock gates of the banks take the other 11 latches.
Each mailbox holds its entry twice. The receive side keeps it in a clock-gated register bank (60 flip-flops),
because the path can change its timestamp outputs in the cycle after o_ts_valid. The core copy is a latch
bank (60 latches and its clock gate), written from the receive copy while the handshake holds it. The
handshake, the synchronizers and the enable of the latch bank take 18 flip-flops. The library's flip-flops
have an inverted output only, so the grant stage, the write register of the array and TSQ_TIME hold their
words inverted, and each mailbox passes its entry to the queue inverted. A copy between two registers of
opposite sense then needs no inverter.

The path from i_rx_valid through the grant and the drop count into TSQ_DROPS changed most from one synthesis
run to the next. The increment of the upper bits of TSQ_DROPS is kept apart from the late count of drops, and
agr_tsq alone now meets the clock.

Block interface
---------------

The ports of agr_tsq are listed below. Every port is in the core domain.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - i_clk, i_rst_n
     - in
     - 1, 1
     - Core clock and reset
   * - i_reg, o_reg_rdata, o_reg_err
     - in, out, out
     - reg_req_t, 32, 1
     - Register request for offsets 0x180 to 0x18C, with combinational read data and PSLVERR
   * - o_push, o_drop
     - out
     - 1, 1
     - TSQ_PUSH and TSQ_DROP pulses
   * - i_tod, i_res, i_epoch
     - in
     - tod_t, corr_t, epoch_t
     - Time of day, residence counter and binary step epoch
   * - i_tx_valid, i_tx_desc, i_tx_tod, i_tx_epoch
     - in
     - 1, frame_desc_t, tod_ns_t, epoch_t per port
     - Egress timestamp outputs of each path. i_tx_tod and i_tx_epoch must stay unchanged in the cycle after
       i_tx_valid, and i_tx_desc may change in that cycle
   * - i_rx_valid, i_rx_tag_n, i_rx_corr_n, i_rx_epoch_n
     - in
     - 1, tsq_tag_t, corr_t, epoch_t per port
     - Core side of each mailbox, with the tag, the correction and the epoch inverted. The entry is offered
       while i_rx_valid is high, and only TYPE, DOMAIN, SEQ_ID and bits 39:8 of the correction are read.
       The mailbox lowers i_rx_valid in the cycle after o_rx_take, and a level that stays high offers the
       next entry
   * - o_rx_take
     - out
     - 1 per port
     - Grant of a mailbox entry, one cycle
   * - i_rx_drop
     - in
     - 1 per port
     - One dropped ingress entry, one cycle
   * - i_event_valid, i_event_time, i_event_epoch
     - in
     - 1, tsq_time_t, epoch_t per input
     - Event captures of agr_event. i_event_time and i_event_epoch must stay unchanged in the cycle after
       i_event_valid

Register map
============

Registers are 32 bits wide at word-aligned byte offsets. Address bits 1:0 are ignored. Every transfer
completes in its access phase (zero wait states). PSLVERR is returned, and a write has no effect, for an
unmapped offset, a write with PSTRB other than 0xF, and every refusal listed below. PPROT is ignored. A
write-only register reads as zero, and a write to a read-only register is ignored without PSLVERR.

The global registers are listed below.

.. list-table:: Global registers
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x000
     - ID
     - RO
     - 0x41475231
     - Block identifier
   * - 0x004
     - CONFIG
     - RO
     - build
     - Build parameters
   * - 0x008
     - IRQ_STATUS
     - W1C
     - 0x0
     - Interrupt causes
   * - 0x00C
     - IRQ_ENABLE
     - RW
     - 0x0
     - Interrupt enables, same layout as IRQ_STATUS
   * - 0x010
     - PORT_STATUS
     - RO
     - 0x0
     - Per-port receive state
   * - 0x014
     - RX_DROPPED
     - W1C
     - 0x0
     - Per-port ingress settings dropped or reset

.. list-table:: CONFIG fields
   :header-rows: 1

   * - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 3:0
     - NUM_PORTS
     - RO
     - build
     - NUM_PORTS
   * - 5:4
     - MAX_VLAN
     - RO
     - build
     - MAX_VLAN
   * - 14:8
     - TSQ_DEPTH
     - RO
     - build
     - TSQ_DEPTH

.. list-table:: IRQ_STATUS fields
   :header-rows: 1

   * - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 0
     - COMMIT_DROP
     - W1C
     - 0
     - An ingress commit part was dropped or a receive reset cleared ingress settings
   * - 1
     - ORIGIN_NONZERO
     - W1C
     - 0
     - UDP/IPv4 egress insertion met a non-zero originTimestamp
   * - 2
     - STEP_DONE
     - W1C
     - 0
     - A load or step took effect
   * - 3
     - TSQ_PUSH
     - W1C
     - 0
     - An entry was written to the queue
   * - 4
     - TSQ_DROP
     - W1C
     - 0
     - An entry was dropped
   * - 5
     - STROBE_DISARM
     - W1C
     - 0
     - A strobe target was missed and the strobe disarmed
   * - 6
     - LOCK_LOST
     - W1C
     - 0
     - A follower lost lock
   * - 7
     - PPS
     - W1C
     - 0
     - A 1PPS pulse started, whatever PPS_WIDTH
   * - 8
     - EVENT
     - W1C
     - 0
     - An event input was captured

.. list-table:: PORT_STATUS fields
   :header-rows: 1

   * - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 7:0
     - RX_READY
     - RO
     - 0
     - Receive domain of port p is out of reset (bit p). Falls within six core cycles after the first receive
       edge that samples i_rx_rst_n[p] low and rises within three after the first that samples it high
   * - 15:8
     - RX_LOCKED
     - RO
     - 0
     - Follower of port p is locked (bit 8+p)
   * - 23:16
     - RX_VALID
     - RO
     - 0
     - Ingress settings of port p are valid (bit 16+p). Set before SET_COMMIT.BUSY clears on a completed
       commit. Cleared in the cycle after RX_READY falls and at a dropped commit

.. list-table:: RX_DROPPED fields
   :header-rows: 1

   * - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 7:0
     - PORT
     - W1C
     - 0
     - Bit p is set when port p's ingress part was dropped or its receive reset cleared its settings. A
       receive reset sets the bit and COMMIT_DROP when the core sees RX_READY fall. One whose first edge
       comes four or more core cycles before the end of a core reset sets neither, and one that starts later
       in the core reset may set both

The settings shadow and commit registers are listed below. Writes to any of them, and to the follower
registers, while SET_COMMIT.BUSY is set are refused.

.. list-table:: Settings registers
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x020
     - SET_PORT
     - RW
     - 0x0
     - Port that the next commit updates
   * - 0x024
     - SET_TX_LATENCY
     - RW
     - 0x0
     - Egress latency
   * - 0x028
     - SET_RX_LATENCY
     - RW
     - 0x0
     - Ingress latency
   * - 0x02C
     - SET_ASYMMETRY
     - RW
     - 0x0
     - delayAsymmetry
   * - 0x030
     - SET_TX_ACTIONS
     - RW
     - 0x0
     - Egress actions
   * - 0x034
     - SET_RX_ACTIONS
     - RW
     - 0x0
     - Ingress actions
   * - 0x038
     - SET_COMMIT
     - RW
     - 0x0
     - Commit control

.. list-table:: SET_PORT fields
   :header-rows: 1

   * - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 2:0
     - PORT
     - RW
     - 0
     - Port number. A commit with PORT ≥ NUM_PORTS is refused

.. list-table:: SET_TX_LATENCY fields
   :header-rows: 1

   * - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 23:0
     - LATENCY
     - RW
     - 0
     - Egress latency L in 2^-16 ns

.. list-table:: SET_RX_LATENCY fields
   :header-rows: 1

   * - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 23:0
     - LATENCY
     - RW
     - 0
     - Ingress latency L in 2^-16 ns

.. list-table:: SET_ASYMMETRY fields
   :header-rows: 1

   * - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 27:0
     - ASYMMETRY
     - RW
     - 0
     - Signed delayAsymmetry in 2^-16 ns. Reads sign-extended to 32 bits

.. list-table:: SET_TX_ACTIONS fields
   :header-rows: 1

   * - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 3:0
     - TYPE0
     - RW
     - 0
     - Action for messageType 0 (Sync)
   * - 7:4
     - TYPE1
     - RW
     - 0
     - Action for messageType 1 (Delay_Req)
   * - 11:8
     - TYPE2
     - RW
     - 0
     - Action for messageType 2 (Pdelay_Req)
   * - 15:12
     - TYPE3
     - RW
     - 0
     - Action for messageType 3 (Pdelay_Resp)

.. list-table:: SET_RX_ACTIONS fields
   :header-rows: 1

   * - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 3:0
     - TYPE0
     - RW
     - 0
     - Action for messageType 0 (Sync)
   * - 7:4
     - TYPE1
     - RW
     - 0
     - Action for messageType 1 (Delay_Req)
   * - 11:8
     - TYPE2
     - RW
     - 0
     - Action for messageType 2 (Pdelay_Req)
   * - 15:12
     - TYPE3
     - RW
     - 0
     - Action for messageType 3 (Pdelay_Resp)

.. list-table:: SET_COMMIT fields
   :header-rows: 1

   * - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 0
     - GO_BUSY
     - RW
     - 0
     - Write 1 to commit the shadow to SET_PORT. Reads 1 while the commit is in progress

The time-of-day clock registers are listed below.

.. list-table:: PHC registers
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x100
     - PHC_CMD
     - WO
     - 0x0
     - Commands
   * - 0x104
     - PHC_STATUS
     - RO
     - 0x0
     - Command and slew state
   * - 0x108
     - PHC_INCR_FRAC
     - RW
     - 0x8F5C28F6
     - Staged increment fraction in 2^-32 ns
   * - 0x10C
     - PHC_INCR_NS
     - RW
     - 0x2
     - Increment nanoseconds. An accepted write applies {NS, PHC_INCR_FRAC}
   * - 0x110
     - PHC_SEC_HI
     - RW
     - 0x0
     - Shadow seconds 47:32
   * - 0x114
     - PHC_SEC_LO
     - RW
     - 0x0
     - Shadow seconds 31:0
   * - 0x118
     - PHC_NSEC
     - RW
     - 0x0
     - Shadow nanoseconds
   * - 0x11C
     - PHC_RES_HI
     - RO
     - 0x0
     - Captured residence counter 63:32
   * - 0x120
     - PHC_RES_LO
     - RO
     - 0x0
     - Captured residence counter 31:0
   * - 0x124
     - PHC_SLEW_TOTAL
     - RW
     - 0x0
     - Slew total, signed nanoseconds
   * - 0x128
     - PHC_SLEW_RATE
     - RW
     - 0x0
     - Slew limit per cycle

.. list-table:: PHC_CMD fields
   :header-rows: 1

   * - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 0
     - CAPTURE
     - WO
     - 0
     - Copy the time of day and residence counter into the shadows
   * - 1
     - LOAD
     - WO
     - 0
     - Load the shadow time into the time of day
   * - 2
     - STEP
     - WO
     - 0
     - Add the shadow time to the time of day
   * - 3
     - SLEW
     - WO
     - 0
     - Start a slew of PHC_SLEW_TOTAL

.. list-table:: PHC_STATUS fields
   :header-rows: 1

   * - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 0
     - PENDING
     - RO
     - 0
     - A load or step is waiting
   * - 1
     - SLEW_ACTIVE
     - RO
     - 0
     - A slew remainder is not zero
   * - 5:4
     - EPOCH
     - RO
     - 0
     - Step epoch, binary

.. list-table:: PHC_INCR_NS fields
   :header-rows: 1

   * - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 1:0
     - NS
     - RW
     - 2
     - Increment nanoseconds, 1 to 3

.. list-table:: PHC_SEC_HI fields
   :header-rows: 1

   * - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 15:0
     - SEC
     - RW
     - 0
     - Shadow seconds 47:32

.. list-table:: PHC_NSEC fields
   :header-rows: 1

   * - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 29:0
     - NSEC
     - RW
     - 0
     - Shadow nanoseconds

.. list-table:: PHC_SLEW_RATE fields
   :header-rows: 1

   * - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 30:0
     - RATE
     - RW
     - 0
     - Largest slew amount per cycle in 2^-32 ns

A PHC write is refused in the cases below:

* a PHC_CMD write with more than one command bit set;
* a PHC_INCR_NS write with NS = 0;
* LOAD or STEP while a load or step is pending;
* CAPTURE, or a write to PHC_SEC_HI, PHC_SEC_LO or PHC_NSEC, while a load or step is pending;
* LOAD or STEP with shadow nanoseconds of 10^9 or more.

A SLEW while a slew runs replaces the remainder.

The follower registers are listed below. A write takes effect at a port at the next completed commit to that
port (section 9.5.6), and a write while SET_COMMIT.BUSY is set is refused.

.. list-table:: Follower registers
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x140
     - TF_GAIN
     - RW
     - 0xE06
     - Loop gains
   * - 0x144
     - TF_LOCK_BOUND
     - RW
     - 0x8000
     - Lock bound in 2^-16 ns
   * - 0x148
     - TF_LOCK_COUNT
     - RW
     - 0x1000
     - Lock count in receive cycles

.. list-table:: TF_GAIN fields
   :header-rows: 1

   * - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 4:0
     - KP_SHIFT
     - RW
     - 6
     - Proportional gain 2^-KP_SHIFT. Values below 3 act as 3
   * - 12:8
     - KI_SHIFT
     - RW
     - 14
     - Integral gain 2^-KI_SHIFT. Values below 10 act as 10

.. list-table:: TF_LOCK_BOUND fields
   :header-rows: 1

   * - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 15:0
     - BOUND
     - RW
     - 0x8000
     - Lock bound. Bits 7:0 are ignored

.. list-table:: TF_LOCK_COUNT fields
   :header-rows: 1

   * - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 15:0
     - COUNT
     - RW
     - 4096
     - Lock count in receive cycles. Bits 7:0 are ignored

The queue registers are listed below. A read of TSQ_TAG pops the head entry and latches its time word into
TSQ_TIME, so the tag and the time read by one software sequence always belong to one entry. A read of TSQ_TAG
on an empty queue returns zero with PSLVERR and pops nothing.

.. list-table:: Queue registers
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x180
     - TSQ_STATUS
     - RO
     - 0x0
     - Queue fill
   * - 0x184
     - TSQ_TAG
     - RO
     - 0x0
     - Head entry tag, read pops
   * - 0x188
     - TSQ_TIME
     - RO
     - 0x0
     - Time word of the entry whose tag was read last
   * - 0x18C
     - TSQ_DROPS
     - RO
     - 0x0
     - Dropped entries, a 32-bit count that wraps

.. list-table:: TSQ_STATUS fields
   :header-rows: 1

   * - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 6:0
     - COUNT
     - RO
     - 0
     - Entries in the queue

.. list-table:: TSQ_TAG fields
   :header-rows: 1

   * - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 15:0
     - SEQ_ID
     - RO
     - 0
     - sequenceId
   * - 23:16
     - DOMAIN
     - RO
     - 0
     - domainNumber
   * - 25:24
     - TYPE
     - RO
     - 0
     - messageType bits 1:0
   * - 26
     - DIR
     - RO
     - 0
     - 1 for ingress
   * - 29:27
     - PORT
     - RO
     - 0
     - Port, or event input for an event entry
   * - 30
     - KIND
     - RO
     - 0
     - 1 for an event entry
   * - 31
     - STEP
     - RO
     - 0
     - A step or load happened between arrival and queue intake

.. list-table:: TSQ_TIME fields
   :header-rows: 1

   * - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 29:0
     - NSEC
     - RO
     - 0
     - Nanoseconds
   * - 31:30
     - SEC
     - RO
     - 0
     - Seconds bits 1:0

The event registers are listed below.

.. list-table:: Event registers
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x1C0
     - PPS_WIDTH
     - RW
     - 0x0
     - 1PPS pulse width in core cycles
   * - 0x1C4
     - STROBE_SEC
     - RW
     - 0x0
     - Strobe start seconds 31:0, next target while armed
   * - 0x1C8
     - STROBE_NSEC
     - RW
     - 0x0
     - Strobe start nanoseconds, next target while armed
   * - 0x1CC
     - STROBE_PERIOD
     - RW
     - 0x0
     - Strobe period in nanoseconds
   * - 0x1D0
     - STROBE_CTRL
     - RW
     - 0x0
     - Strobe arm and state
   * - 0x1D4
     - EVENT_CTRL
     - RW
     - 0x0
     - Event input enables and edges

.. list-table:: PPS_WIDTH fields
   :header-rows: 1

   * - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 15:0
     - WIDTH
     - RW
     - 0
     - Pulse width in core cycles. 0 keeps o_pps low

.. list-table:: STROBE_SEC fields
   :header-rows: 1

   * - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 31:0
     - SEC
     - RW
     - 0
     - Start or next target seconds 31:0. Seconds 47:32 are not compared

.. list-table:: STROBE_NSEC fields
   :header-rows: 1

   * - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 29:0
     - NSEC
     - RW
     - 0
     - Start or next target nanoseconds, below 10^9

.. list-table:: STROBE_PERIOD fields
   :header-rows: 1

   * - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 29:0
     - PERIOD
     - RW
     - 0
     - Period in nanoseconds, 0 for a single pulse or 32 to 10^9

.. list-table:: STROBE_CTRL fields
   :header-rows: 1

   * - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 0
     - ARM
     - RW
     - 0
     - Write 1 to arm and 0 to disarm. Reads 1 while armed

.. list-table:: EVENT_CTRL fields
   :header-rows: 1

   * - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 0
     - EVENT0_EN
     - RW
     - 0
     - Capture event input 0
   * - 1
     - EVENT1_EN
     - RW
     - 0
     - Capture event input 1
   * - 2
     - EVENT0_FALL
     - RW
     - 0
     - Capture input 0 on its falling edge
   * - 3
     - EVENT1_FALL
     - RW
     - 0
     - Capture input 1 on its falling edge

The per-port counters are listed below, where p is the port number.

.. list-table:: Counter registers
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x400 + 16*p
     - CNT_EDITED
     - RO
     - 0x0
     - Edited frames of port p
   * - 0x404 + 16*p
     - CNT_SKIPPED
     - RO
     - 0x0
     - Skipped frames of port p
   * - 0x408 + 16*p
     - CNT_ERRORED
     - RO
     - 0x0
     - Errored frames of port p

Concurrent requests
===================

Requests that meet on one register or resource have the outcomes below.

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - Commit in progress and a shadow write
     - The write is refused with PSLVERR, and the shadow is unchanged. The same holds for TF_GAIN,
       TF_LOCK_BOUND and TF_LOCK_COUNT
   * - Commit in progress and a second commit
     - Refused with PSLVERR
   * - Commit and a receive reset of that port
     - The ingress part is dropped at once with RX_DROPPED, the egress part is applied
   * - Load or step pending and another load or step
     - The second is refused with PSLVERR
   * - Load or step pending and a capture or shadow write
     - Refused with PSLVERR, because the pending command still needs the shadow
   * - Two loads or steps within 64 cycles
     - The second takes effect 64 cycles after the first
   * - Increment write and a load or step
     - The effect edge adds the increment in force at that edge, as every other edge does
   * - Slew running and a load or step
     - Both apply and the slew continues. The amount of a load edge is lost (section 9.2)
   * - Hardware event and a W1C write to the same status bit
     - The bit stays set
   * - Queue push and a TSQ_TAG read
     - The read pops the head as it was before the push. An empty queue gains the entry after the read
   * - Frame sample and a commit to that port
     - The frame uses the settings active in its sample cycle, either old or new, never a mixture
   * - Frame sample and a late copy of a dropped commit
     - The valid bit clears within six receive cycles after the sample, so the frame is handled as one sampled
       while the settings were invalid
   * - Ingress entries of several ports at the queue intake
     - Mailboxes are served before egress and event entries, so four ports lose no entry at line rate while
       the queue has room
