// ============================================================================
// agr_edit.sv: action lookup and field rewrite on the leaving word
// ============================================================================
module agr_edit
  import agr_pkg::*;
#(
    parameter bit INGRESS = 1'b0
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    // delay line
    input  gmii_word_t     [       5:1] i_line,
    // input side tracker
    input  logic                        i_in_sof,
    input  logic                        i_in_data,
    input  logic                        i_in_lane4,
    input  widx_t                       i_in_widx,
    input  logic           [ LANES-1:0] i_in_ctrl_lanes,
    // R5 tracker
    input  logic                        i_out_sof,
    input  logic                        i_out_data,
    input  widx_t                       i_out_widx,
    input  logic                        i_out_term,
    // parser
    input  frame_desc_t                 i_desc,
    input  logic                        i_hdr_valid,
    input  logic                        i_tag_valid,
    // settings and time
    input  path_settings_t              i_settings,
    input  logic                        i_settings_valid,
    input  logic                        i_time_valid,
    // operands
    output logic                        o_sample,
    output latency_t                    o_latency,
    input  corr_t                       i_op_a,
    input  corr_t                       i_op_b,
    input  corr_t                       i_corr_held,
    input  tod_ns_t                     i_tod_op,
    output logic                        o_corr_load,
    output corr_t                       o_corr_value,
    // checksum unit
    output frame_desc_t                 o_csum_desc,
    output logic                        o_corr_en,
    output logic                        o_flags_clr,
    output logic                        o_origin_en,
    output logic                        o_cancel,
    input  logic                        i_csum_write,
    input  logic           [      15:0] i_csum_value,
    // FCS unit
    output gmii_word_t                  o_edit,
    output logic           [ LANES-1:0] o_edit_mask,
    output logic           [DATA_W-1:0] o_direct,
    output logic           [ LANES-1:0] o_direct_mask,
    output logic                        o_force_error,
    // counters and queue
    output path_events_t                o_events,
    output logic                        o_origin_nonzero,
    output logic                        o_ts_valid,
    output frame_desc_t                 o_ts_desc,
    // path checks
    output logic                        o_corr_write,
    output logic                        o_lead_superseded
);

  // ==========================================================================
  // Local types and constants
  // ==========================================================================
  localparam int BYTE_W = 8;
  localparam int FCS_BYTES = 4;
  localparam int FLAGS_BYTES = 2;
  localparam int LINE_STAGES = 4;
  localparam int WIN_LANES = 4 * LANES;
  localparam int POS_W = 9;
  localparam int QPOS_W = 5;
  localparam int ORIGIN_W = PTP_ORIGIN_BYTES * BYTE_W;
  localparam int AGE_W = 3;
  localparam int TOD_READY_AGE = 4;

  typedef logic [LANES-1:0] lanes_t;
  typedef logic [WIN_LANES-1:0] window_t;
  typedef logic [POS_W-1:0] pos_t;
  typedef logic [QPOS_W-1:0] qpos_t;
  typedef logic [AGE_W-1:0] age_t;

  // field spans counted from the first edited byte, through four bytes past
  // the field end (the shortest FCS that can follow it)
  localparam qpos_t HDR_TO_CORR_END = qpos_t'(PTP_CORR + PTP_CORR_BYTES - 1 + FCS_BYTES - PTP_FLAGS);
  localparam qpos_t HDR_TO_FLAGS_END = qpos_t'(FLAGS_BYTES - 1 + FCS_BYTES);
  localparam qpos_t CORR_SPAN = qpos_t'(PTP_CORR_BYTES - 1 + FCS_BYTES);
  localparam qpos_t ORIGIN_SPAN = qpos_t'(PTP_ORIGIN_BYTES - 1 + FCS_BYTES);
  localparam qpos_t TRAILER_SPAN = qpos_t'(1 + FCS_BYTES);
  localparam qpos_t NEXT_WORD = qpos_t'(LANES);
  localparam logic [BYTE_W-1:0] TWO_STEP_MASK = BYTE_W'(1) << TWO_STEP_BIT;

  function automatic logic [DATA_W-1:0] swap_bytes(logic [DATA_W-1:0] value);
    logic [DATA_W-1:0] swapped;
    for (int lane = 0; lane < LANES; lane++) begin
      swapped[DATA_W-BYTE_W*(lane+1)+:BYTE_W] = value[BYTE_W*lane+:BYTE_W];
    end
    return swapped;
  endfunction

  function automatic window_t span_mask(qpos_t first, qpos_t last);
    return (window_t'('1) << first) & (window_t'('1) >> (QPOS_W'(WIN_LANES - 1) - last));
  endfunction

  function automatic lanes_t lanes_from(logic [2:0] first);
    return lanes_t'('1) << first;
  endfunction

  function automatic lanes_t lanes_below(logic [3:0] limit);
    return lanes_t'((9'd1 << limit) - 9'd1);
  endfunction

  gmii_word_t word_r2;
  gmii_word_t word_r4;
  gmii_word_t word_r5;

  assign word_r2 = i_line[2];
  assign word_r4 = i_line[4];
  assign word_r5 = i_line[5];

  // ==========================================================================
  // Starts in the line
  // ==========================================================================
  // A start that enters while an older start is still in R1..R4 leaves that
  // older frame (fewer than 32 bytes) without a descriptor. It is marked lost
  // here and handled as a third start when it reaches R5.
  logic [  LINE_STAGES:1] sof_line_r;
  logic [LINE_STAGES+1:2] lost_line_r;
  logic [LINE_STAGES+1:2] lost_cand_r;
  logic [  LINE_STAGES:1] lost_mark;
  logic [  LINE_STAGES:1] cand_mark;
  logic                   pending;
  logic                   displace;
  logic                   in_cand;

  assign pending   = |sof_line_r;
  assign displace  = i_in_sof && pending;
  assign in_cand   = i_hdr_valid && (i_desc.cls != CLASS_NONE);

  // marks of the starts in R1..R4, where a start in R1 is always unmarked
  assign lost_mark = {lost_line_r[LINE_STAGES:2], 1'b0};
  assign cand_mark = {lost_cand_r[LINE_STAGES:2], 1'b0};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sof_line_r  <= '0;
      lost_line_r <= '0;
      lost_cand_r <= '0;
    end else begin
      sof_line_r <= {sof_line_r[LINE_STAGES-1:1], i_in_sof};
      for (int stage = 1; stage <= LINE_STAGES; stage++) begin
        lost_line_r[stage+1] <= lost_mark[stage] || (displace && sof_line_r[stage]);
        lost_cand_r[stage+1] <= (displace && sof_line_r[stage] && !lost_mark[stage]) ?
            in_cand : cand_mark[stage];
      end
    end
  end

  // ==========================================================================
  // Settings sample
  // ==========================================================================
  logic           r6_sof_r;
  logic           sample;
  path_settings_t set_r;
  logic           set_ok_r;
  logic           time_ok_r;

  assign sample    = INGRESS ? i_in_sof : r6_sof_r;
  assign o_sample  = sample;
  assign o_latency = set_r.latency;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r6_sof_r  <= 1'b0;
      set_ok_r  <= 1'b0;
      time_ok_r <= 1'b0;
    end else begin
      r6_sof_r <= i_out_sof;
      if (sample) begin
        set_ok_r  <= i_settings_valid;
        time_ok_r <= i_time_valid;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (sample) begin
      set_r <= i_settings;
    end
  end

  // ==========================================================================
  // Entering frame
  // ==========================================================================
  logic    [2:0] long_lane;
  widx_t         long_widx;
  logic          in_long_now;
  logic          in_long_r;
  logic          in_ts_done_r;
  action_t       in_action;

  // frame byte 63 has entered as data
  assign long_lane   = i_in_lane4 ? 3'd3 : 3'd7;
  assign long_widx   = i_in_lane4 ? widx_t'(8) : widx_t'(7);
  assign in_long_now = i_in_data && (i_in_widx == long_widx) && !i_in_ctrl_lanes[long_lane];
  assign in_action   = set_r.actions[i_desc.msg_type[1:0]];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_long_r <= 1'b0;
    end else if (i_in_sof) begin
      in_long_r <= 1'b0;
    end else if (in_long_now) begin
      in_long_r <= 1'b1;
    end
  end

  // ==========================================================================
  // Descriptor hand-off
  // ==========================================================================
  frame_desc_t held_desc_r;
  logic        held_hdr_r;
  logic        held_tag_r;
  logic        held_long_r;
  action_t     held_action_r;
  logic        held_set_ok_r;
  logic        held_time_ok_r;
  logic        hand_off;

  // the newest frame has reached R5, so its descriptor moves aside
  assign hand_off = i_in_sof && !pending;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_hdr_r <= 1'b0;
      held_tag_r <= 1'b0;
    end else if (hand_off) begin
      held_hdr_r <= i_hdr_valid;
      held_tag_r <= i_tag_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (hand_off) begin
      held_desc_r    <= i_desc;
      held_long_r    <= in_long_r;
      held_action_r  <= in_action;
      held_set_ok_r  <= set_ok_r;
      held_time_ok_r <= time_ok_r;
    end
  end

  // ==========================================================================
  // Leaving frame view
  // ==========================================================================
  logic        lead_open_r;
  logic        lead_held_r;
  logic        lead_lost_r;
  logic        lead_lost_cand_r;
  age_t        lead_age_r;
  logic        lead_end;

  frame_desc_t lead_desc;
  logic        lead_hdr;
  logic        lead_tag;
  logic        lead_long;
  action_t     lead_action;
  logic        lead_set_ok;
  logic        lead_time_ok;
  logic        lead_cand;

  assign lead_end = lead_open_r && (i_out_term || !i_out_data);

  always_comb begin
    lead_desc = lead_held_r ? held_desc_r : i_desc;
    lead_hdr  = !lead_lost_r && (lead_held_r ? held_hdr_r : i_hdr_valid);
    lead_tag  = !lead_lost_r && (lead_held_r ? held_tag_r : i_tag_valid);
    lead_long = lead_held_r ? held_long_r : (in_long_r || in_long_now);
    if (INGRESS && lead_held_r) begin
      lead_action  = held_action_r;
      lead_set_ok  = held_set_ok_r;
      lead_time_ok = held_time_ok_r;
    end else begin
      lead_action  = set_r.actions[lead_desc.msg_type[1:0]];
      lead_set_ok  = set_ok_r;
      lead_time_ok = time_ok_r;
    end
    lead_cand = lead_hdr && (lead_desc.cls != CLASS_NONE);
  end

  // ==========================================================================
  // Action decode
  // ==========================================================================
  op_e  lead_op;
  logic lead_nonzero;
  logic op_time;
  logic op_sub;
  logic want_corr;
  logic want_insert;
  logic class_ok;
  logic class_udp;
  logic csum_lead;
  logic refused;
  logic corr_en;
  logic insert_en;
  logic edit_en;

  always_comb begin
    // insert is egress only and reads as pass on ingress
    lead_op = lead_action.op;
    lead_nonzero = lead_action != '0;
    op_time = (lead_op == OP_SUB) || (lead_op == OP_ADD);
    op_sub = lead_op == OP_SUB;
    want_corr = op_time || lead_action.asym;
    want_insert = !INGRESS && (lead_op == OP_INSERT);
    class_udp = (lead_desc.cls == CLASS_IPV4) || (lead_desc.cls == CLASS_IPV6);
    csum_lead = (lead_desc.cls == CLASS_IPV4) && !lead_desc.csum_zero;
    class_ok     = (lead_desc.cls == CLASS_L2) || (lead_desc.cls == CLASS_IPV4) ||
        ((lead_desc.cls == CLASS_IPV6) && lead_desc.trailer);
    refused      = !lead_set_ok || lead_desc.malformed ||
        ((op_time || lead_action.enqueue) && !lead_time_ok);
    corr_en = lead_cand && class_ok && want_corr && !refused;
    insert_en = lead_cand && class_ok && want_insert && !refused;
    edit_en = corr_en || insert_en;
  end

  // ==========================================================================
  // Field positions
  // ==========================================================================
  pos_t        flags_pos;
  pos_t        origin_pos;
  pos_t        corr_last_pos;
  widx_t       flags_widx;
  widx_t       corr_widx;
  widx_t       corr_last_widx;
  widx_t       origin_widx;
  widx_t       check_widx;
  logic  [2:0] flags_lane;
  logic  [2:0] corr_lane;
  logic  [2:0] origin_lane;
  loff_t       csum_second;

  always_comb begin
    flags_pos      = pos_t'(lead_desc.ptp_off) + pos_t'(PTP_FLAGS);
    origin_pos     = pos_t'(lead_desc.ptp_off) + pos_t'(PTP_ORIGIN);
    corr_last_pos  = pos_t'(lead_desc.ptp_off) + pos_t'(PTP_CORR + PTP_CORR_BYTES - 1);
    flags_widx     = widx_t'(flags_pos[POS_W-1:3]);
    corr_widx      = widx_t'(lead_desc.ptp_off[7:3]) + widx_t'(PTP_CORR / LANES);
    corr_last_widx = widx_t'(corr_last_pos[POS_W-1:3]);
    origin_widx    = widx_t'(origin_pos[POS_W-1:3]);
    flags_lane     = flags_pos[2:0];
    corr_lane      = lead_desc.ptp_off[2:0];
    origin_lane    = origin_pos[2:0];
    csum_second    = lead_desc.csum_off + 1'b1;
    // the IPv4 checksum leaves one word ahead of the flags and is checked there
    check_widx     = csum_lead ? flags_widx - 1'b1 : flags_widx;
  end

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
  logic    at_flags;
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
  always_comb begin
    if (csum_lead) begin
      head_mask = span_mask(qpos_t'(flags_lane), qpos_t'(flags_lane) + 1'b1) | span_mask(
          NEXT_WORD + qpos_t'(flags_lane), NEXT_WORD + qpos_t'(flags_lane) + HDR_TO_CORR_END);
    end else begin
      head_mask = span_mask(qpos_t'(flags_lane), qpos_t'(flags_lane) + HDR_TO_FLAGS_END);
    end
  end

  assign at_check = i_out_data && (i_out_widx == check_widx);
  assign at_flags = i_out_data && (i_out_widx == flags_widx);
  assign at_corr = i_out_data && (i_out_widx == corr_widx);
  assign at_corr_next = i_out_data && (i_out_widx == corr_widx + 1'b1) && (corr_lane != '0);
  assign at_origin = i_out_data && (i_out_widx == origin_widx);
  assign at_origin_next = i_out_data && (i_out_widx == origin_widx + 1'b1);
  assign at_trailer = i_out_data && (i_out_widx == lead_desc.csum_off[LOFF_W-1:3]);

  assign head_ok = lead_long && ((window_ctrl & head_mask) == '0);
  assign corr_ok = lead_long && ((window_ctrl & span_mask(
      qpos_t'(corr_lane), qpos_t'(corr_lane) + CORR_SPAN
  )) == '0);
  assign origin_ok = lead_long && ((window_ctrl & span_mask(
      qpos_t'(origin_lane), qpos_t'(origin_lane) + ORIGIN_SPAN
  )) == '0);

  assign head_fail = !stop_r && head_en && at_check && !head_pass_r && !head_ok;
  assign corr_fail = !stop_r && !head_fail && corr_check_en && at_corr && !corr_pass_r && !corr_ok;
  assign origin_fail = !stop_r && insert_en && at_origin && !origin_pass_r && !origin_ok;

  // The IPv6 trailer is the last field and is checked as its first byte
  // leaves. A frame that ends in an earlier word never reaches that check, so
  // its terminate word fails the trailer instead.
  assign trailer_short = i_out_data && i_out_term && (i_out_widx < lead_desc.csum_off[LOFF_W-1:3]);
  assign trailer_ok = lead_long && ((window_ctrl & span_mask(
      qpos_t'(lead_desc.csum_off[2:0]), qpos_t'(lead_desc.csum_off[2:0]) + TRAILER_SPAN
  )) == '0);
  assign trailer_fail = !stop_r && edit_en && (lead_desc.cls == CLASS_IPV6) &&
      ((at_trailer && !trailer_ok) || trailer_short);

  assign stop_now = head_fail || corr_fail || origin_fail || trailer_fail;
  assign stopped = stop_r || stop_now;

  assign head_pass = !stop_r && (head_pass_r || (head_en && at_check && head_ok));
  assign corr_pass = !stop_r && !head_fail && (!head_en || head_pass) &&
      (corr_pass_r || (corr_check_en && at_corr && corr_ok));
  assign corr_go = csum_lead ? head_pass : corr_pass;
  assign origin_pass = !stop_r && (origin_pass_r || (insert_en && at_origin && origin_ok));

  // ==========================================================================
  // Correction add
  // ==========================================================================
  // Old value plus the signed operands and asymmetry take two carry-save
  // levels and one add. The +1 of each negated term rides in a free carry bit.
  logic  [DATA_W-1:0] window_low;
  logic  [DATA_W-1:0] window_high;
  logic  [DATA_W-1:0] old_lanes;
  corr_t              old_corr;
  corr_t              term_a;
  corr_t              term_b;
  corr_t              term_asym;
  corr_t              sum_1;
  corr_t              carry_1;
  corr_t              sum_2;
  corr_t              carry_2;
  corr_t              corr_sum;
  logic               asym_neg;
  logic               compute_l2;
  logic               compute_udp;
  logic               corr_loaded_r;

  // The action and field place are taken a cycle late, since they settle at
  // the end of the frame decode. They hold for the frame by the first add.
  logic               add_time_r;
  logic               add_sub_r;
  logic               add_asym_r;
  logic               add_udp_r;
  logic  [       2:0] add_lane_r;

  always_ff @(posedge i_clk) begin
    add_time_r <= op_time;
    add_sub_r  <= op_sub;
    add_asym_r <= lead_action.asym;
    add_udp_r  <= class_udp;
    add_lane_r <= corr_lane;
  end

  always_comb begin
    if (add_udp_r) begin
      window_low  = (add_lane_r == '0) ? i_line[1].data : word_r2.data;
      window_high = i_line[1].data;
    end else begin
      window_low  = word_r5.data;
      window_high = word_r4.data;
    end
  end

  assign old_lanes = DATA_W'({window_high, window_low} >> (BYTE_W * add_lane_r));
  assign old_corr  = swap_bytes(old_lanes);

  assign asym_neg  = !INGRESS && add_asym_r;

  always_comb begin
    term_a    = add_time_r ? (add_sub_r ? ~i_op_a : i_op_a) : '0;
    term_b    = add_time_r ? (add_sub_r ? ~i_op_b : i_op_b) : '0;
    term_asym = '0;
    if (add_asym_r) begin
      term_asym = {{(CORR_W - ASYM_W) {set_r.asym[ASYM_W-1]}}, set_r.asym};
      if (asym_neg) term_asym = ~term_asym;
    end
    sum_1 = old_corr ^ term_a ^ term_b;
    carry_1 = {
      (old_corr[CORR_W-2:0] & term_a[CORR_W-2:0]) |
                (old_corr[CORR_W-2:0] & term_b[CORR_W-2:0]) |
                (term_a[CORR_W-2:0] & term_b[CORR_W-2:0]),
      add_sub_r
    };
    sum_2 = sum_1 ^ carry_1 ^ term_asym;
    carry_2 = {
      (sum_1[CORR_W-2:0] & carry_1[CORR_W-2:0]) |
                (sum_1[CORR_W-2:0] & term_asym[CORR_W-2:0]) |
                (carry_1[CORR_W-2:0] & term_asym[CORR_W-2:0]),
      asym_neg
    };
    corr_sum = sum_2 + carry_2 + CORR_W'(add_sub_r);
  end

  // L2 adds as the first correction word leaves R5. UDP adds when the last
  // correction byte is in R1, so the checksum unit has the value in time.
  assign compute_l2 = corr_en && !class_udp && at_corr && corr_pass;
  assign compute_udp = corr_en && class_udp && !stopped && i_out_data &&
      (i_out_widx == corr_last_widx - widx_t'(LINE_STAGES));

  assign o_corr_load = compute_l2 || compute_udp;
  assign o_corr_value = corr_sum;

  // ==========================================================================
  // Placement
  // ==========================================================================
  logic   [  DATA_W-1:0] corr_source;
  logic   [  DATA_W-1:0] corr_lanes;
  logic   [  DATA_W-1:0] direct_source;
  lanes_t                direct_mask;
  logic   [ORIGIN_W-1:0] origin_value;
  logic   [2*DATA_W-1:0] origin_lanes;
  logic                  place_corr;
  logic                  place_corr_next;
  logic                  place_flags;
  logic                  place_origin;
  logic                  place_origin_next;
  logic                  place_csum;
  logic                  csum_first_here;
  logic                  csum_second_here;
  lanes_t                corr_mask;
  lanes_t                origin_mask;
  lanes_t                csum_mask;

  assign corr_source = swap_bytes(i_corr_held);
  assign corr_lanes = DATA_W'({corr_source, corr_source} << (BYTE_W * corr_lane) >> DATA_W);

  // The L2 sum of this cycle bypasses the FCS unit and joins R6 behind it,
  // so the adder never feeds the FCS fold. It never shares a word with the
  // FCS, and the FCS unit reads its new bytes back from R6. An L2 header
  // starts at lane 6 or 2, so correctionField starts at lane 6 or 2 too.
  assign direct_source = swap_bytes(corr_sum);
  assign direct_mask = (place_corr && compute_l2) ? corr_mask : '0;
  assign o_direct = corr_lane[2] ? direct_source << (BYTE_W * 6) : direct_source << (BYTE_W * 2);
  assign o_direct_mask = direct_mask;

  assign origin_value = {i_tod_op.sec, 2'b00, i_tod_op.nsec};

  always_comb begin
    origin_lanes = '0;
    for (int index = 0; index < PTP_ORIGIN_BYTES; index++) begin
      origin_lanes[BYTE_W*index+:BYTE_W] = origin_value[ORIGIN_W-BYTE_W*(index+1)+:BYTE_W];
    end
    origin_lanes = origin_lanes << (BYTE_W * origin_lane);
  end

  assign place_corr = corr_en && corr_go && at_corr && (compute_l2 || corr_loaded_r);
  assign place_corr_next = corr_en && !stop_r && at_corr_next && corr_loaded_r &&
      (csum_lead ? head_pass_r : corr_pass_r);
  assign place_flags = insert_en && head_pass && at_flags;
  assign place_origin = insert_en && origin_pass && at_origin;
  assign place_origin_next = insert_en && !stop_r && origin_pass_r && at_origin_next;

  assign csum_first_here = i_out_data && (i_out_widx == lead_desc.csum_off[LOFF_W-1:3]);
  assign csum_second_here = i_out_data && (i_out_widx == csum_second[LOFF_W-1:3]);
  assign place_csum = i_csum_write && edit_en && (csum_lead ? head_pass : !stopped);

  always_comb begin
    csum_mask = '0;
    if (csum_first_here) csum_mask[lead_desc.csum_off[2:0]] = 1'b1;
    if (csum_second_here) csum_mask[csum_second[2:0]] = 1'b1;
    csum_mask = place_csum ? (csum_mask & ~word_r5.ctrl) : '0;

    corr_mask = '0;
    if (place_corr) corr_mask = lanes_from(corr_lane);
    if (place_corr_next) corr_mask = lanes_below({1'b0, corr_lane});

    origin_mask = '0;
    if (place_origin) origin_mask = lanes_from(origin_lane);
    if (place_origin_next) origin_mask = lanes_below({1'b0, origin_lane} + 4'd2);
  end

  always_comb begin
    o_edit = word_r5;
    for (int lane = 0; lane < LANES; lane++) begin
      if (csum_mask[lane]) begin
        o_edit.data[BYTE_W*lane+:BYTE_W] =
            (csum_first_here && (lane == int'(lead_desc.csum_off[2:0]))) ?
            i_csum_value[15:8] : i_csum_value[7:0];
      end
      if (corr_mask[lane] && !direct_mask[lane]) begin
        o_edit.data[BYTE_W*lane+:BYTE_W] = corr_lanes[BYTE_W*lane+:BYTE_W];
      end
      if (origin_mask[lane]) begin
        o_edit.data[BYTE_W*lane+:BYTE_W] =
            place_origin ? origin_lanes[BYTE_W*lane+:BYTE_W] :
            origin_lanes[DATA_W+BYTE_W*lane+:BYTE_W];
      end
    end
    if (place_flags) begin
      o_edit.data[BYTE_W*flags_lane+:BYTE_W] =
          word_r5.data[BYTE_W*flags_lane+:BYTE_W] & ~TWO_STEP_MASK;
    end
  end

  always_comb begin
    o_edit_mask = csum_mask | corr_mask | origin_mask;
    if (place_flags) o_edit_mask[flags_lane] = 1'b1;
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
  logic   ts_done_r;
  logic   ipv4_insert;
  lanes_t origin_old_lanes;

  assign wrote_now = wrote_r || (o_edit_mask != '0);
  assign corr_done_now = corr_done_r || (place_corr && (corr_lane == '0)) || place_corr_next;
  assign insert_done_now = insert_done_r || place_origin_next;

  // UDP/IPv4 insertion takes the old originTimestamp as zero in the checksum
  assign ipv4_insert = lead_desc.cls == CLASS_IPV4;
  assign origin_old_lanes = (place_origin || place_origin_next) ? origin_mask : '0;

  always_comb begin
    origin_old_nonzero = 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (origin_old_lanes[lane] && (word_r5.data[BYTE_W*lane+:BYTE_W] != '0)) begin
        origin_old_nonzero = 1'b1;
      end
    end
  end

  assign origin_nonzero_now = ipv4_insert && (origin_nonzero_r || origin_old_nonzero);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lead_open_r      <= 1'b0;
      lead_held_r      <= 1'b0;
      lead_lost_r      <= 1'b0;
      lead_lost_cand_r <= 1'b0;
      lead_age_r       <= '0;
      stop_r           <= 1'b0;
      head_pass_r      <= 1'b0;
      corr_pass_r      <= 1'b0;
      origin_pass_r    <= 1'b0;
      corr_loaded_r    <= 1'b0;
      wrote_r          <= 1'b0;
      corr_done_r      <= 1'b0;
      insert_done_r    <= 1'b0;
      origin_nonzero_r <= 1'b0;
      ts_done_r        <= 1'b0;
    end else if (i_out_sof) begin
      lead_open_r      <= 1'b1;
      lead_held_r      <= hand_off;
      lead_lost_r      <= lost_line_r[LINE_STAGES+1];
      lead_lost_cand_r <= lost_cand_r[LINE_STAGES+1];
      lead_age_r       <= '0;
      stop_r           <= 1'b0;
      head_pass_r      <= 1'b0;
      corr_pass_r      <= 1'b0;
      origin_pass_r    <= 1'b0;
      corr_loaded_r    <= 1'b0;
      wrote_r          <= 1'b0;
      corr_done_r      <= 1'b0;
      insert_done_r    <= 1'b0;
      origin_nonzero_r <= 1'b0;
      ts_done_r        <= 1'b0;
    end else begin
      if (lead_end) lead_open_r <= 1'b0;
      if (hand_off) lead_held_r <= 1'b1;
      if (lead_age_r != '1) lead_age_r <= lead_age_r + 1'b1;
      stop_r           <= stopped;
      head_pass_r      <= head_pass;
      corr_pass_r      <= corr_pass;
      origin_pass_r    <= origin_pass;
      corr_loaded_r    <= corr_loaded_r || o_corr_load;
      wrote_r          <= wrote_now;
      corr_done_r      <= corr_done_now;
      insert_done_r    <= insert_done_now;
      origin_nonzero_r <= origin_nonzero_now;
      ts_done_r        <= ts_done_r || o_ts_valid;
    end
  end

  // ==========================================================================
  // Counter events and error character
  // ==========================================================================
  logic                       frame_errored;
  logic                       ended_cut;
  logic                       force_cond;
  logic                       end_near;
  logic                       term_in_r4;
  lanes_t                     term_r4;
  lanes_t                     term_r5;
  logic         [2*LANES-1:0] end_terms;
  logic         [2*LANES-1:0] end_ctrl;
  logic         [2*LANES-1:0] end_first;
  logic                       last_fcs_data;
  path_events_t               events_nxt;
  path_events_t               events_r;
  logic                       origin_pulse_r;

  always_comb begin
    if (lead_lost_r) begin
      frame_errored = lead_lost_cand_r;
    end else begin
      frame_errored = lead_cand && (!lead_set_ok || (lead_nonzero && (refused || !lead_long ||
          stopped || (corr_en && !corr_done_now) || (insert_en && !insert_done_now) ||
          (insert_en && origin_nonzero_now))));
    end
  end

  // a frame that a start ends without a terminate counts as cut
  assign ended_cut = !lead_lost_r && lead_cand && lead_nonzero && !i_out_term;

  always_comb begin
    events_nxt = '0;
    if (lead_end) begin
      events_nxt.errored = frame_errored || ended_cut;
      events_nxt.edited  = !events_nxt.errored && wrote_now;
      events_nxt.skipped = !events_nxt.errored && !wrote_now && lead_cand && lead_nonzero;
    end
  end

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      term_r4[lane] = word_r4.ctrl[lane] && (word_r4.data[BYTE_W*lane+:BYTE_W] == CH_TERM);
      term_r5[lane] = word_r5.ctrl[lane] && (word_r5.data[BYTE_W*lane+:BYTE_W] == CH_TERM);
    end
  end

  assign term_in_r4 = term_r4 != '0;

  // The error character replaces the byte before the first terminate in R5
  // and R4. It is held back when that byte is a control character, which only
  // a broken stream carries there, so no control character is overwritten.
  assign end_terms = {term_r4, term_r5};
  assign end_ctrl = {word_r4.ctrl, word_r5.ctrl};
  assign end_first = end_terms & (~end_terms + 1'b1);
  assign last_fcs_data = ((end_first >> 1) & end_ctrl) == '0;

  // The FCS unit takes the request in the word where the FCS starts, which is
  // the terminate word or the one before it. The guard bytes keep the last
  // correction byte ahead of the FCS, so corr_done_now is final there.
  assign end_near = lead_open_r && i_out_data && (i_out_term || term_in_r4);

  always_comb begin
    force_cond = 1'b0;
    if (INGRESS) begin
      if (lead_lost_r) begin
        force_cond = lead_lost_cand_r;
      end else begin
        force_cond = lead_cand && (!lead_set_ok || (op_time && !corr_done_now));
      end
    end
  end

  assign o_force_error = force_cond && end_near && last_fcs_data;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      events_r       <= '0;
      origin_pulse_r <= 1'b0;
    end else begin
      events_r       <= events_nxt;
      origin_pulse_r <= insert_en && place_origin_next && origin_nonzero_now;
    end
  end

  assign o_events = events_r;
  assign o_origin_nonzero = origin_pulse_r;

  // ==========================================================================
  // Checksum unit requests
  // ==========================================================================
  always_comb begin
    o_csum_desc = lead_desc;
    if (!lead_cand) o_csum_desc.cls = CLASS_NONE;
  end

  assign o_corr_en   = corr_en;
  assign o_flags_clr = insert_en && lead_desc.two_step;
  assign o_origin_en = insert_en;
  assign o_cancel    = stopped;

  // ==========================================================================
  // Timestamp hand-off
  // ==========================================================================
  if (INGRESS) begin : g_ts_in
    // the frame on the input side, as soon as its tag is final
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        in_ts_done_r <= 1'b0;
      end else if (i_in_sof) begin
        in_ts_done_r <= 1'b0;
      end else if (o_ts_valid) begin
        in_ts_done_r <= 1'b1;
      end
    end

    // The cycle of the next start still shows this frame, so a tag that
    // completes in the last data word is not lost.
    assign o_ts_valid = !in_ts_done_r && i_tag_valid && in_cand && in_action.enqueue &&
        set_ok_r && time_ok_r && !i_desc.malformed;
    assign o_ts_desc = i_desc;
  end else begin : g_ts_out
    // the leaving frame, once the rounded time of day is ready
    assign in_ts_done_r = 1'b0;
    assign o_ts_valid = !ts_done_r && (lead_age_r >= age_t'(TOD_READY_AGE)) && lead_tag &&
        lead_cand && lead_action.enqueue && lead_set_ok && !lead_desc.malformed;
    assign o_ts_desc = lead_desc;
  end

  // ==========================================================================
  // Path checks
  // ==========================================================================
  assign o_corr_write      = place_corr || place_corr_next;
  assign o_lead_superseded = lead_held_r;

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_inputs;
  assign unused_inputs = ^{i_desc.domain, i_desc.seq_id, i_desc.csum_zero,
      in_ts_done_r, lead_tag, corr_last_pos[2:0], origin_pos, flags_pos};
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // one event per frame, at most
  a_events_onehot :
  assert property ($onehot0(o_events));

  // fields never land on control lanes
  a_edit_on_data :
  assert property ((o_edit_mask & word_r5.ctrl) == '0);

  // edited fields do not overlap
  a_fields_disjoint :
  assert property ((corr_mask & origin_mask) == '0 && (corr_mask & csum_mask) == '0 &&
                   (origin_mask & csum_mask) == '0);

  // the correction add reads operands that are complete
  if (!INGRESS) begin : g_egress_checks
    a_operands_ready :
    assert property (o_corr_load |-> lead_age_r >= age_t'(2));
  end

  // the direct sum starts at lane 6 or 2
  a_direct_lanes :
  assert property (direct_mask != '0 |-> corr_lane[1:0] == 2'd2 && !class_udp);

  // the late action and field place match the current ones at the add
  a_add_settled :
  assert property (o_corr_load |-> add_time_r == op_time && add_sub_r == op_sub &&
                   add_asym_r == lead_action.asym && add_udp_r == class_udp &&
                   add_lane_r == corr_lane);

  // the second correction word always follows a loaded value
  a_corr_next_loaded :
  assert property (place_corr_next |-> corr_loaded_r);

  // checksum bytes go to UDP frames only
  a_csum_udp :
  assert property (csum_mask != '0 |-> class_udp && lead_open_r);

  // a lost frame is never edited
  a_lost_unedited :
  assert property (lead_lost_r |-> o_edit_mask == '0);

  // the error character is an ingress mechanism only
  if (!INGRESS) begin : g_no_force
    a_force_ingress :
    assert property (!o_force_error);
  end
`endif

endmodule
