// ============================================================================
// agr_place.sv: field checks and placement on the leaving word
// ============================================================================
module agr_place
  import agr_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    // delay line
    input  gmii_word_t  [       5:1] i_line,
    // R5 tracker
    input  logic                     i_out_sof,
    input  logic                     i_out_data,
    input  widx_t                    i_out_widx,
    input  logic                     i_out_term,
    // leaving frame
    input  frame_desc_t              i_desc,
    input  logic                     i_open,
    input  logic                     i_long,
    input  logic        [ LANES-1:0] i_long_lanes,
    input  logic                     i_long_base,
    input  logic                     i_superseded,
    input  logic                     i_corr_en,
    input  logic                     i_insert_en,
    // field values
    input  corr_t                    i_corr_sum,
    input  corr_t                    i_corr_held,
    input  tod_ns_t                  i_tod_op,
    input  logic                     i_csum_write,
    input  logic        [      15:0] i_csum_value,
    // edit word
    output gmii_word_t               o_edit,
    output logic        [ LANES-1:0] o_edit_mask,
    output logic        [DATA_W-1:0] o_fold_data,
    output logic        [ LANES-1:0] o_fold_lanes,
    output logic        [DATA_W-1:0] o_direct,
    output logic        [ LANES-1:0] o_direct_mask,
    // frame status
    output logic                     o_corr_load,
    output logic                     o_stopped,
    output logic                     o_cancel,
    output logic                     o_wrote,
    output logic                     o_corr_done,
    output logic                     o_insert_done,
    output logic                     o_origin_nonzero,
    output logic                     o_origin_pulse,
    output logic                     o_corr_write
);

  // ==========================================================================
  // Local types and constants
  // ==========================================================================
  localparam int BYTE_W = 8;
  localparam int FCS_BYTES = 4;
  localparam int FLAGS_BYTES = 2;
  localparam int LINE_STAGES = 4;
  localparam int WIN_LANES = 4 * LANES;
  localparam int QPOS_W = 5;
  localparam int ORIGIN_W = PTP_ORIGIN_BYTES * BYTE_W;

  typedef logic [LANES-1:0] lanes_t;
  typedef logic [WIN_LANES-1:0] window_t;
  typedef logic [QPOS_W-1:0] qpos_t;

  // field spans counted from the first edited byte, through four bytes past
  // the field end (the shortest FCS that can follow it)
  localparam qpos_t HDR_TO_CORR_END = qpos_t'(PTP_CORR + PTP_CORR_BYTES - 1 + FCS_BYTES - PTP_FLAGS);
  localparam qpos_t HDR_TO_FLAGS_END = qpos_t'(FLAGS_BYTES - 1 + FCS_BYTES);
  localparam qpos_t CORR_SPAN = qpos_t'(PTP_CORR_BYTES - 1 + FCS_BYTES);
  localparam qpos_t ORIGIN_SPAN = qpos_t'(PTP_ORIGIN_BYTES - 1 + FCS_BYTES);
  localparam qpos_t TRAILER_SPAN = qpos_t'(1 + FCS_BYTES);
  localparam qpos_t NEXT_WORD = qpos_t'(LANES);
  localparam int PTP_LANE_LOW = 2;
  localparam int PTP_LANE_HIGH = 6;
  localparam int CORR_LAST = PTP_CORR + PTP_CORR_BYTES - 1;

  function automatic window_t span_mask(qpos_t first, qpos_t last);
    return (window_t'('1) << first) & (window_t'('1) >> (QPOS_W'(WIN_LANES - 1) - last));
  endfunction

  gmii_word_t word_r2;
  gmii_word_t word_r4;
  gmii_word_t word_r5;

  assign word_r2 = i_line[2];
  assign word_r4 = i_line[4];
  assign word_r5 = i_line[5];

  // ==========================================================================
  // Leaving frame
  // ==========================================================================
  frame_desc_t       lead_desc;
  logic              lead_long;
  logic              desc_csum_lead;
  logic              corr_en;
  logic              insert_en;
  logic              edit_en;
  logic              class_udp;
  logic              class_ipv6;
  logic              csum_lead;
  logic        [2:0] csum_lane;

  assign lead_desc      = i_desc;
  assign lead_long      = i_long;
  assign desc_csum_lead = (lead_desc.cls == CLASS_IPV4) && !lead_desc.csum_zero;

  // The enables and the class are taken a cycle late, off the descriptor
  // select and the action lookup. They settle before the first field word
  // leaves (four cycles after the header on egress, one after the end of
  // the time window on ingress), and no field sits in the first data word.
  always_ff @(posedge i_clk) begin
    corr_en    <= i_corr_en;
    insert_en  <= i_insert_en;
    class_udp  <= (lead_desc.cls == CLASS_IPV4) || (lead_desc.cls == CLASS_IPV6);
    class_ipv6 <= lead_desc.cls == CLASS_IPV6;
    csum_lead  <= desc_csum_lead;
    csum_lane  <= lead_desc.csum_off[2:0];
  end

  assign edit_en = corr_en || insert_en;

  // ==========================================================================
  // Field positions
  // ==========================================================================
  // Every header after the Ethernet header is a multiple of four bytes long,
  // so a PTP header starts in lane 2 or 6 (ptp_off bits 1:0 read 2'b10). Each
  // field lane then takes one of two values, and field words are counted
  // from the header's word.
  function automatic int field_line(logic upper, int offset);
    return (upper ? PTP_LANE_HIGH : PTP_LANE_LOW) + offset;
  endfunction

  function automatic widx_t field_word(logic upper, int offset);
    return widx_t'(field_line(upper, offset) / LANES);
  endfunction

  function automatic logic [2:0] field_lane(logic upper, int offset);
    return 3'(field_line(upper, offset) % LANES);
  endfunction

  logic        hdr_upper;
  logic        upper_r;
  widx_t       rel_word;
  widx_t       flags_word;
  widx_t       corr_word;
  widx_t       origin_word;
  widx_t       check_word;
  logic  [2:0] flags_lane;
  logic  [2:0] corr_lane;
  logic  [2:0] origin_lane;
  logic        step;

  always_comb begin
    hdr_upper   = lead_desc.ptp_off[2];
    // written as ~(~widx + p) to share the complemented index with csum_ahead
    rel_word    = ~(~i_out_widx + widx_t'(lead_desc.ptp_off[7:3]));
    flags_word  = field_word(hdr_upper, PTP_FLAGS);
    corr_word   = field_word(hdr_upper, PTP_CORR);
    origin_word = field_word(hdr_upper, PTP_ORIGIN);
    // the IPv4 checksum leaves one word ahead of the flags and is checked there
    check_word  = desc_csum_lead ? flags_word - 1'b1 : flags_word;
  end

  // Field words are found a word ahead and registered, so the descriptor
  // select and the word compare stay off the checks and the edit masks.
  // The header place is final four cycles before its first field leaves.
  // The word index saturates, so no position is found after the last word
  // below saturation, and a trailer there is met once.
  logic at_check_r;
  logic at_corr_r;
  logic at_corr_next_r;
  logic at_corr_ahead_r;
  logic at_origin_r;
  logic at_origin_next_r;
  logic at_udp_add_r;
  logic at_csum_r;
  logic at_csum_second_r;
  logic below_csum_r;

  assign step = i_out_data && (i_out_widx != '1);

  // The distance from the next word to the checksum word serves all three
  // checksum positions. The second checksum byte is a word later when the
  // first sits in lane 7.
  widx_t            csum_word;
  logic  [     2:0] csum_off_lane;
  logic  [WIDX_W:0] csum_ahead;

  assign csum_word     = lead_desc.csum_off[LOFF_W-1:3];
  assign csum_off_lane = lead_desc.csum_off[2:0];
  assign csum_ahead    = {1'b0, csum_word} + {1'b1, ~i_out_widx};

  always_ff @(posedge i_clk) begin
    upper_r <= hdr_upper;
    at_check_r <= step && (rel_word == check_word - 1'b1);
    at_corr_r <= step && (rel_word == corr_word - 1'b1);
    at_corr_next_r <= step && (rel_word == corr_word);
    at_corr_ahead_r <= step && (rel_word == field_word(1'b0, PTP_CORR) - widx_t'(2));
    at_origin_r <= step && (rel_word == origin_word - 1'b1);
    at_origin_next_r <= step && (rel_word == origin_word);
    at_udp_add_r <= step && (rel_word == field_word(
        hdr_upper, CORR_LAST
    ) - widx_t'(LINE_STAGES + 1));
    at_csum_r <= step && (csum_ahead[WIDX_W-1:0] == '0);
    at_csum_second_r <= step && (csum_ahead[WIDX_W-1:0] == ((csum_off_lane == '1) ? '1 : '0));
    if (i_out_sof) begin
      below_csum_r <= 1'b1;
    end else if (step) begin
      below_csum_r <= !csum_ahead[WIDX_W] && (csum_ahead[WIDX_W-1:0] != '0);
    end
  end

  assign flags_lane  = field_lane(upper_r, PTP_FLAGS);
  assign corr_lane   = field_lane(upper_r, PTP_CORR);
  assign origin_lane = field_lane(upper_r, PTP_ORIGIN);

  // ==========================================================================
  // Field checks
  // ==========================================================================
  // A field is written only if it and the four bytes after it are data in the
  // line, and a failed check stops that field and every later one. A non-zero
  // IPv4 checksum reads the old flags and correctionField, so their span is
  // checked from the checksum word, one word ahead (R5..R2), whatever the
  // action writes.
  window_t window_ctrl;
  window_t head_mask;
  logic    head_en;
  logic    corr_check_en;
  logic    at_check;
  logic    at_corr;
  logic    at_corr_next;
  logic    at_origin;
  logic    at_origin_next;
  logic    head_ok;
  logic    corr_ok;
  logic    origin_ok;
  logic    head_fail;
  logic    corr_fail;
  logic    origin_fail;
  logic    at_trailer;
  logic    trailer_short;
  logic    trailer_ok;
  logic    trailer_fail;
  logic    stop_r;
  logic    stop_now;
  logic    stopped_long;
  logic    stopped_field;
  logic    stopped_short;
  logic    stopped;
  logic    head_pass_r;
  logic    head_pass;
  logic    corr_pass_r;
  logic    corr_pass;
  logic    corr_go;
  logic    origin_pass_r;
  logic    origin_pass;

  assign window_ctrl = {word_r2.ctrl, i_line[3].ctrl, word_r4.ctrl, word_r5.ctrl};
  assign head_en = csum_lead ? edit_en : insert_en;
  assign corr_check_en = corr_en && !csum_lead;

  // checksum, then flags through four bytes past correctionField
  function automatic window_t head_span(logic lead, logic [2:0] lane);
    if (lead) begin
      return span_mask(qpos_t'(lane), qpos_t'(lane) + 1'b1) |
          span_mask(NEXT_WORD + qpos_t'(lane), NEXT_WORD + qpos_t'(lane) + HDR_TO_CORR_END);
    end
    return span_mask(qpos_t'(lane), qpos_t'(lane) + HDR_TO_FLAGS_END);
  endfunction

  assign head_mask = head_span(csum_lead, flags_lane);

  // The line moves on by one word every cycle, so the control bits of R4..R1
  // are those that R5..R2 hold in the next cycle. The checks are made on them
  // a cycle ahead, with the field lanes of the descriptor, and registered.
  window_t window_next;
  logic    head_ok_r;
  logic    corr_ok_r;
  logic    origin_ok_r;
  logic    trailer_ok_r;

  assign window_next = {i_line[1].ctrl, word_r2.ctrl, i_line[3].ctrl, word_r4.ctrl};

  always_ff @(posedge i_clk) begin
    head_ok_r <= (window_next & head_span(desc_csum_lead, field_lane(hdr_upper, PTP_FLAGS))) == '0;
    corr_ok_r <= (window_next & span_mask(
        qpos_t'(field_lane(
            hdr_upper, PTP_CORR
        )),
        qpos_t'(field_lane(
            hdr_upper, PTP_CORR)) + CORR_SPAN
    )) == '0;
    origin_ok_r <= (window_next & span_mask(
        qpos_t'(field_lane(
            hdr_upper, PTP_ORIGIN
        )),
        qpos_t'(field_lane(
            hdr_upper, PTP_ORIGIN)) + ORIGIN_SPAN
    )) == '0;
    trailer_ok_r <= (window_next & span_mask(
        qpos_t'(lead_desc.csum_off[2:0]), qpos_t'(lead_desc.csum_off[2:0]) + TRAILER_SPAN
    )) == '0;
  end

  // The places read the open flag instead of the data flag, to keep the
  // start decode of R5 off the checks, the new bytes and the FCS delta. They
  // differ only in a start word, where the lane masks and the status outputs
  // take the start last, and the early copy reaches only the FCS register,
  // which the next cycle clears.
  logic live;

  assign live = !i_out_sof;

  assign at_check = i_open && at_check_r;
  assign at_corr = i_open && at_corr_r;
  assign at_corr_next = i_open && at_corr_next_r;
  assign at_origin = i_open && at_origin_r;
  assign at_origin_next = i_open && at_origin_next_r;
  assign at_trailer = i_open && at_csum_r;

  // The checks below assume frame byte 63 has entered. That can first be
  // known from the word entering in this cycle, so the assumption is
  // resolved last, on the stop state, the passes and the edit masks, to keep
  // the input word off the long checks.
  assign head_ok = head_ok_r;
  assign corr_ok = corr_ok_r;
  assign origin_ok = origin_ok_r;

  assign head_fail = !stop_r && head_en && at_check && !head_pass_r && !head_ok;
  assign corr_fail = !stop_r && !head_fail && corr_check_en && at_corr && !corr_pass_r && !corr_ok;
  assign origin_fail = !stop_r && insert_en && at_origin && !origin_pass_r && !origin_ok;

  // The IPv6 trailer is the last field and is checked as its first byte
  // leaves. A frame that ends in an earlier word never reaches that check, so
  // its terminate word fails the trailer instead.
  assign trailer_short = i_out_data && i_out_term && below_csum_r;
  assign trailer_ok = trailer_ok_r;
  assign trailer_fail = !stop_r && edit_en && class_ipv6 &&
      ((at_trailer && !trailer_ok) || trailer_short);

  assign stop_now = head_fail || corr_fail || origin_fail || trailer_fail;
  assign stopped_long = stop_r || stop_now;

  // The checksum write leaves out the short trailer, which meets only words
  // ahead of the checksum word, where no checksum byte is placed. That keeps
  // the terminate decode of R5 off the new bytes.
  assign stopped_field = stop_r || head_fail || corr_fail || origin_fail ||
      (!stop_r && edit_en && class_ipv6 && at_trailer && !trailer_ok);

  // Before byte 63 has entered, no field has passed and every check met fails.
  assign stopped_short = stop_r || (head_en && at_check && !head_pass_r) ||
      (corr_check_en && at_corr && !corr_pass_r) || (insert_en && at_origin && !origin_pass_r) ||
      (edit_en && class_ipv6 && (at_trailer || trailer_short));
  assign stopped = lead_long ? stopped_long : stopped_short;

  assign head_pass = !stop_r && (head_pass_r || (head_en && at_check && head_ok));
  assign corr_pass = !stop_r && !head_fail && (!head_en || head_pass) &&
      (corr_pass_r || (corr_check_en && at_corr && corr_ok));
  assign corr_go = csum_lead ? head_pass : corr_pass;
  assign origin_pass = !stop_r && (origin_pass_r || (insert_en && at_origin && origin_ok));

  // ==========================================================================
  // Correction load
  // ==========================================================================
  logic compute_l2;
  logic compute_l2_long;
  logic compute_l2_ahead;
  logic compute_udp;
  logic corr_loaded_r;

  // An L2 field in lane 6 adds as its first word leaves R5. One in lane 2
  // adds a cycle ahead, with its first word in R4, and is placed from the
  // held value. UDP adds when the last correction byte is in R1, so the
  // checksum unit has the value in time.
  assign compute_l2_long = corr_en && !class_udp && upper_r && at_corr && corr_pass;
  assign compute_l2 = lead_long && compute_l2_long;

  // The lane-2 and UDP adds come before the correction check and the byte-63
  // decision, so they decide nothing and the passes still gate the placement.
  // A superseded frame is left out of both, because its time operand may
  // already belong to the next frame. Such a frame ends too soon to pass the
  // check.
  assign compute_udp = corr_en && class_udp && !stopped && !i_superseded && i_out_data &&
      at_udp_add_r;
  assign compute_l2_ahead = corr_en && !class_udp && !upper_r && !stop_r && !i_superseded &&
      i_out_data && at_corr_ahead_r;

  assign o_corr_load = (live && compute_l2) || compute_l2_ahead || compute_udp;

  // ==========================================================================
  // Placement
  // ==========================================================================
  // A field byte reaches a lane from the first or the second field word, with
  // the header in lane 2 or 6, so a lane takes at most four sources for each
  // field. Field words and lanes never coincide, so every source is picked
  // by its own select.
  localparam int CORR_LANE_LOW = (PTP_LANE_LOW + PTP_CORR) % LANES;
  localparam int CORR_LANE_HIGH = (PTP_LANE_HIGH + PTP_CORR) % LANES;
  localparam int DIRECT_HIGH_W = DATA_W - BYTE_W * CORR_LANE_HIGH;
  localparam int ORIGIN_LANE_LOW = (PTP_LANE_LOW + PTP_ORIGIN) % LANES;
  localparam int ORIGIN_LANE_HIGH = (PTP_LANE_HIGH + PTP_ORIGIN) % LANES;
  localparam int FLAGS_LANE_LOW = (PTP_LANE_LOW + PTP_FLAGS) % LANES;
  localparam int FLAGS_LANE_HIGH = (PTP_LANE_HIGH + PTP_FLAGS) % LANES;

  logic   [  DATA_W-1:0]      corr_source;
  logic   [  DATA_W-1:0]      direct_source;
  lanes_t                     direct_mask;
  lanes_t                     new_lanes;
  logic   [ORIGIN_W-1:0]      origin_value;
  logic                       place_corr;
  logic                       place_corr_next;
  logic                       place_flags;
  logic                       place_origin;
  logic                       place_origin_next;
  logic                       place_csum;
  logic                       csum_first_here;
  logic                       csum_second_here;
  (* keep *)logic   [         1:0][1:0] corr_pick;
  (* keep *)logic   [         1:0][1:0] origin_pick;
  logic   [         1:0]      flags_pick;
  lanes_t                     corr_mask;
  lanes_t                     origin_mask;
  lanes_t                     flags_mask;
  lanes_t                     taken;
  lanes_t                     csum_mask;
  lanes_t                     keep;
  lanes_t                     keep_flags;
  lanes_t                     hold;
  lanes_t                     hold_flags;
  logic   [  DATA_W-1:0]      keep_bits;
  logic   [  DATA_W-1:0]      hold_bits;
  logic   [  DATA_W-1:0]      new_bits;
  logic   [  BYTE_W-1:0]      csum_even;
  logic   [  BYTE_W-1:0]      csum_odd;
  (* keep *)logic   [  DATA_W-1:0]      near_bytes;
  (* keep *)logic   [  DATA_W-1:0]      origin_bytes;
  lanes_t                     field_mask;
  lanes_t                     edit_lanes;
  lanes_t                     direct_lanes;

  assign corr_source = swap_bytes(i_corr_held);
  assign origin_value = {i_tod_op.sec, 2'b00, i_tod_op.nsec};

  // The places below take frame byte 63 as entered. Without it no field is
  // placed (no field has passed), so the input word joins at the lane masks
  // last, to keep it off the checks and the new bytes.
  // An L2 field in lane 6 is placed as it is added. With the other terms of
  // the place, that add reduces to the class and the header lane, which
  // keeps the pass chain off this select a second time.
  assign place_corr = corr_en && corr_go && at_corr && (corr_loaded_r || (!class_udp && upper_r));
  assign place_corr_next = corr_en && !stop_r && at_corr_next && corr_loaded_r &&
      (csum_lead ? head_pass_r : corr_pass_r);
  // flagField leaves in the first correctionField word
  assign place_flags = insert_en && head_pass && at_corr;
  assign place_origin = insert_en && origin_pass && at_origin;
  assign place_origin_next = insert_en && !stop_r && origin_pass_r && at_origin_next;

  assign csum_first_here = i_open && at_csum_r;
  assign csum_second_here = i_open && at_csum_second_r;
  assign place_csum = i_csum_write && edit_en && (csum_lead ? head_pass : !stopped_field);

  // field word and header lane, [word][upper]
  assign corr_pick[0] = {place_corr && upper_r, place_corr && !upper_r};
  assign corr_pick[1] = {place_corr_next && upper_r, place_corr_next && !upper_r};
  assign origin_pick[0] = {place_origin && upper_r, place_origin && !upper_r};
  assign origin_pick[1] = {place_origin_next && upper_r, place_origin_next && !upper_r};
  assign flags_pick = {place_flags && upper_r, place_flags && !upper_r};

  always_comb begin
    corr_mask = '0;
    origin_mask = '0;
    near_bytes = '0;
    origin_bytes = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      for (int word = 0; word < 2; word++) begin
        for (int upper = 0; upper < 2; upper++) begin
          int corr_index;
          int origin_index;

          corr_index   = LANES * word + lane - (upper != 0 ? CORR_LANE_HIGH : CORR_LANE_LOW);
          origin_index = LANES * word + lane - (upper != 0 ? ORIGIN_LANE_HIGH : ORIGIN_LANE_LOW);
          if (corr_index >= 0 && corr_index < PTP_CORR_BYTES) begin
            corr_mask[lane] = corr_mask[lane] | corr_pick[word][upper];
            near_bytes[BYTE_W*lane+:BYTE_W] = near_bytes[BYTE_W*lane+:BYTE_W] |
                ({BYTE_W{corr_pick[word][upper]}} & corr_source[BYTE_W*corr_index+:BYTE_W]);
          end
          if (origin_index >= 0 && origin_index < PTP_ORIGIN_BYTES) begin
            origin_mask[lane] = origin_mask[lane] | origin_pick[word][upper];
            origin_bytes[BYTE_W*lane+:BYTE_W] = origin_bytes[BYTE_W*lane+:BYTE_W] |
                ({BYTE_W{origin_pick[word][upper]}} &
                 origin_value[ORIGIN_W-BYTE_W*(origin_index+1)+:BYTE_W]);
          end
        end
      end
      near_bytes[BYTE_W*lane+:BYTE_W] = near_bytes[BYTE_W*lane+:BYTE_W] |
          ({BYTE_W{csum_mask[lane]}} & (lane % 2 == 0 ? csum_even : csum_odd));
    end
  end

  always_comb begin
    flags_mask = '0;
    flags_mask[FLAGS_LANE_LOW] = flags_pick[0];
    flags_mask[FLAGS_LANE_HIGH] = flags_pick[1];
  end

  assign taken = corr_mask | origin_mask | flags_mask;

  // The checksum or trailer lies outside the PTP fields that are placed, so
  // its bytes need no priority over them. Its high byte lands on a lane of
  // the parity of csum_lane and its low byte on the other parity.
  always_comb begin
    csum_mask = '0;
    if (csum_first_here) csum_mask[csum_lane] = 1'b1;
    if (csum_second_here) csum_mask[csum_lane+1'b1] = 1'b1;
    csum_mask = place_csum ? (csum_mask & ~word_r5.ctrl) : '0;
  end

  assign csum_even  = csum_lane[0] ? i_csum_value[7:0] : i_csum_value[15:8];
  assign csum_odd   = csum_lane[0] ? i_csum_value[15:8] : i_csum_value[7:0];

  // The flagField lane keeps its old byte but twoStepFlag. The edit word
  // holds the old byte wherever the new one is not placed.
  assign keep       = ~(taken | csum_mask);
  assign keep_flags = keep | flags_mask;
  assign hold       = keep | ~new_lanes;
  assign hold_flags = keep_flags | ~new_lanes;

  always_comb begin
    for (int bit_index = 0; bit_index < DATA_W; bit_index++) begin
      if (bit_index % BYTE_W == TWO_STEP_BIT) begin
        keep_bits[bit_index] = keep[bit_index/BYTE_W];
        hold_bits[bit_index] = hold[bit_index/BYTE_W];
      end else begin
        keep_bits[bit_index] = keep_flags[bit_index/BYTE_W];
        hold_bits[bit_index] = hold_flags[bit_index/BYTE_W];
      end
      new_bits[bit_index] = new_lanes[bit_index/BYTE_W];
    end
  end

  // The L2 sum of a lane-6 field bypasses the FCS unit and joins R6 behind
  // it, so the adder never feeds the FCS fold. It never shares a word with
  // the FCS, and the FCS unit reads its new bytes back from R6. Only lanes 6
  // and 7 are placed this way.
  assign direct_source = swap_bytes(i_corr_sum);
  always_comb begin
    direct_lanes = '0;
    for (int lane = CORR_LANE_HIGH; lane < LANES; lane++) begin
      direct_lanes[lane] = place_corr;
    end
    direct_lanes = compute_l2_long ? direct_lanes : '0;
  end
  assign direct_mask = (lead_long && live) ? direct_lanes : '0;

  // R6 takes the masked lanes only, so the others carry the remaining bytes
  assign o_direct = {direct_source[0+:DIRECT_HIGH_W], direct_source[DATA_W-1:DIRECT_HIGH_W]};
  assign o_direct_mask = direct_mask;

  assign field_mask = taken | csum_mask;

  // the direct lanes keep their old bytes here and reach R6 behind the FCS unit
  assign edit_lanes = field_mask & ~direct_lanes;
  assign o_edit_mask = i_long_lanes & field_mask & {LANES{live}};
  assign new_lanes = i_long_lanes & edit_lanes & {LANES{live}};

  // Early copy for the FCS word, from the registered part of the byte-63
  // decision only. It differs from the edit word only before byte 63 has
  // entered, and no FCS word is in R5 then.
  assign o_fold_data = near_bytes | origin_bytes | (word_r5.data & keep_bits);
  assign o_fold_lanes = (i_long_base && live) ? edit_lanes : '0;

  always_comb begin
    o_edit = word_r5;
    o_edit.data = ((near_bytes | origin_bytes) & new_bits) | (word_r5.data & hold_bits);
  end

  // ==========================================================================
  // Frame status
  // ==========================================================================
  logic   wrote_r;
  logic   wrote_now;
  logic   corr_done_r;
  logic   corr_done_now;
  logic   insert_done_r;
  logic   insert_done_now;
  logic   origin_nonzero_r;
  logic   origin_nonzero_now;
  logic   origin_old_nonzero;
  logic   ipv4_insert;
  lanes_t origin_old_lanes;

  assign wrote_now = wrote_r || (o_edit_mask != '0);
  assign corr_done_now = corr_done_r || (live && place_corr_next);
  assign insert_done_now = insert_done_r || (live && place_origin_next);

  // UDP/IPv4 insertion takes the old originTimestamp as zero in the checksum
  assign ipv4_insert = class_udp && !class_ipv6;
  assign origin_old_lanes = (lead_long && live) ? origin_mask : '0;

  always_comb begin
    origin_old_nonzero = 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (origin_old_lanes[lane] && (word_r5.data[BYTE_W*lane+:BYTE_W] != '0)) begin
        origin_old_nonzero = 1'b1;
      end
    end
  end

  assign origin_nonzero_now = ipv4_insert && (origin_nonzero_r || origin_old_nonzero);

  logic origin_pulse_r;

  // a new frame clears the status, as the reset does
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_out_sof) begin
      stop_r           <= 1'b0;
      head_pass_r      <= 1'b0;
      corr_pass_r      <= 1'b0;
      origin_pass_r    <= 1'b0;
      corr_loaded_r    <= 1'b0;
      wrote_r          <= 1'b0;
      corr_done_r      <= 1'b0;
      insert_done_r    <= 1'b0;
      origin_nonzero_r <= 1'b0;
    end else begin
      stop_r           <= stopped;
      head_pass_r      <= lead_long && head_pass;
      corr_pass_r      <= lead_long && corr_pass;
      origin_pass_r    <= lead_long && origin_pass;
      corr_loaded_r    <= corr_loaded_r || o_corr_load;
      wrote_r          <= wrote_now;
      corr_done_r      <= corr_done_now;
      insert_done_r    <= insert_done_now;
      origin_nonzero_r <= origin_nonzero_now;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      origin_pulse_r <= 1'b0;
    end else begin
      origin_pulse_r <= live && insert_en && place_origin_next && origin_nonzero_now;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign o_stopped        = live ? stopped : stop_r;
  assign o_wrote          = wrote_now;
  assign o_corr_done      = corr_done_now;
  assign o_insert_done    = insert_done_now;
  assign o_origin_nonzero = origin_nonzero_now;
  assign o_origin_pulse   = origin_pulse_r;
  assign o_corr_write     = live && ((lead_long && place_corr) || place_corr_next);
  assign o_cancel         = stopped_field;

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_inputs;
  assign unused_inputs = ^{lead_desc, i_line[1], i_line[3].data, word_r2.data, word_r4.data};
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // fields never land on control lanes
  a_edit_on_data :
  assert property ((o_edit_mask & word_r5.ctrl) == '0);

  // edited fields do not overlap, so no field byte needs priority over another
  a_fields_disjoint :
  assert property ((corr_mask & origin_mask) == '0 && ((corr_mask | origin_mask) & flags_mask) == '0 &&
                   (csum_mask & taken) == '0);

  // the direct sum starts at lane 6
  a_direct_lanes :
  assert property (direct_mask != '0 |-> corr_lane == 3'(CORR_LANE_HIGH) && !class_udp);

  // no superseded frame loads a correction, in either direction
  a_superseded_unloaded :
  assert property (o_corr_load |-> !i_superseded);

  // the second correction word always follows a loaded value
  a_corr_next_loaded :
  assert property (place_corr_next |-> corr_loaded_r);

  // checksum bytes go to open UDP frames only
  a_csum_udp :
  assert property (csum_mask != '0 |-> class_udp && i_open);

  // PTP headers start in lane 2 or 6
  a_header_lane :
  assert property (edit_en |-> lead_desc.ptp_off[1:0] == 2'(PTP_LANE_LOW));

  // The registered positions are those of the descriptor in this cycle
  // while an edit is enabled. The trailer word is left out, since it is met
  // once where the direct compare would meet it again after saturation.
  widx_t rel_now;
  logic  first_word;

  assign rel_now = i_out_widx - widx_t'(lead_desc.ptp_off[7:3]);

  // the first data word holds no field and sees the places of the frame before
  always_ff @(posedge i_clk) begin
    first_word <= i_out_sof;
  end

  a_positions :
  assert property (edit_en && i_out_data && !first_word |-> upper_r == hdr_upper &&
                   at_check_r == (rel_now == check_word) && at_corr_r == (rel_now == flags_word) &&
                   at_corr_r == (rel_now == corr_word) &&
                   at_corr_next_r == (rel_now == corr_word + 1'b1) &&
                   at_origin_r == (rel_now == origin_word) &&
                   at_origin_next_r == (rel_now == origin_word + 1'b1));

  // the checks made a cycle ahead are those of the window in this cycle
  a_checks_ahead :
  assert property (i_out_data && !first_word && edit_en |->
                   (!at_check || head_ok == ((window_ctrl & head_mask) == '0)) &&
                   (!at_corr || corr_ok == ((window_ctrl & span_mask(
      qpos_t'(corr_lane), qpos_t'(corr_lane) + CORR_SPAN
  )) == '0)) && (!at_origin || origin_ok == ((window_ctrl & span_mask(
      qpos_t'(origin_lane), qpos_t'(origin_lane) + ORIGIN_SPAN
  )) == '0)) && (!at_trailer || trailer_ok == ((window_ctrl & span_mask(
      qpos_t'(csum_lane), qpos_t'(csum_lane) + TRAILER_SPAN
  )) == '0)));

  // the lane copies of the frame byte 63 decision agree with it
  a_long_copy :
  assert property (i_long_lanes == {LANES{i_long}});

  // the late enables, class and trailer place are those of this cycle
  // wherever a field, the trailer or the frame end is met
  a_late_enables :
  assert property (i_out_data && !first_word && (at_check || at_corr || at_corr_next || at_origin ||
                   at_origin_next || at_trailer || (at_udp_add_r && class_udp) || i_out_term ||
                   i_csum_write) |->
                   corr_en == i_corr_en && insert_en == i_insert_en && csum_lead == desc_csum_lead &&
                   class_ipv6 == (lead_desc.cls == CLASS_IPV6) &&
                   class_udp == ((lead_desc.cls == CLASS_IPV4) || (lead_desc.cls == CLASS_IPV6)));

  // the same for the L2 add a cycle ahead, where it can apply
  a_ahead_enables :
  assert property (i_out_data && !first_word && at_corr_ahead_r && !i_superseded &&
                   ((corr_en && !class_udp && !upper_r) ||
                    (i_corr_en && (lead_desc.cls == CLASS_L2) && !hdr_upper)) |->
                   corr_en == i_corr_en && upper_r == hdr_upper &&
                   class_udp == ((lead_desc.cls == CLASS_IPV4) || (lead_desc.cls == CLASS_IPV6)));

  a_trailer_place :
  assert property (edit_en && class_ipv6 && i_out_data && !first_word |->
                   csum_lane == lead_desc.csum_off[2:0] &&
                   (!i_out_term || below_csum_r == (i_out_widx < lead_desc.csum_off[LOFF_W-1:3])));

  a_csum_position :
  assert property (edit_en && i_out_data && !first_word && (i_out_widx != '1) |->
                   at_csum_r == (i_out_widx == lead_desc.csum_off[LOFF_W-1:3]));

  // the short trailer never meets a checksum byte
  a_short_trailer :
  assert property (trailer_short |-> !csum_first_here && !csum_second_here);

  // the lane-6 add met in the place is the class and the header lane
  a_corr_place :
  assert property (place_corr ==
                   (corr_en && corr_go && at_corr && (compute_l2_long || corr_loaded_r)));

  // the open flag is the data flag outside a start word
  a_open_data :
  assert property (i_out_data == (i_open && !i_out_sof));

  // a frame without an edit, a lost one among them, is never written
  a_idle_unedited :
  assert property (!edit_en |-> o_edit_mask == '0);
`endif

endmodule
