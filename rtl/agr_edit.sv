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
    input  logic           [ LANES-1:0] i_in_ctrl,
    // R5 tracker
    input  logic                        i_out_sof,
    input  logic                        i_out_data,
    input  widx_t                       i_out_widx,
    input  logic                        i_out_term,
    // parser
    input  frame_desc_t                 i_desc,
    input  logic                        i_hdr_valid,
    // settings and time
    input  path_settings_t              i_settings,
    input  logic                        i_settings_valid,
    input  logic                        i_time_valid,
    // operands
    output logic                        o_sample,
    input  corr_t                       i_operand,
    input  corr_t                       i_operand_n,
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
    output asym_t                       o_asym_term,
    output logic                        o_add_plus,
    output logic                        o_add_sub,
    output logic                        o_add_asym,
    output logic           [       1:0] o_corr_wraps,
    output logic                        o_corr_old_ones,
    input  logic                        i_csum_write,
    input  logic           [      15:0] i_csum_value,
    // FCS unit
    output gmii_word_t                  o_edit,
    output logic           [ LANES-1:0] o_edit_mask,
    output logic           [DATA_W-1:0] o_fold_data,
    output logic           [ LANES-1:0] o_fold_lanes,
    output logic           [DATA_W-1:0] o_direct,
    output logic           [ LANES-1:0] o_direct_mask,
    output logic                        o_force_error,
    // counters and queue
    output path_events_t                o_events,
    output logic                        o_origin_nonzero,
    output logic                        o_ts_valid,
    output frame_desc_t                 o_ts_desc,
    output logic                        o_ts_older,
    output logic                        o_hand_off,
    // path checks
    output logic                        o_corr_write,
    output logic                        o_lead_superseded
);

  // ==========================================================================
  // Local types and constants
  // ==========================================================================
  localparam int BYTE_W = 8;
  localparam int LINE_STAGES = 4;
  localparam int AGE_W = 3;

  typedef logic [LANES-1:0] lanes_t;
  typedef logic [AGE_W-1:0] age_t;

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
  // The latency is taken into the operand at the sample, so only the
  // actions and the asymmetry are kept for the frame.
  logic                      r6_sof_r;
  logic                      sample;
  action_t [EVENT_TYPES-1:0] actions_r;
  asym_t                     asym_r;
  logic                      set_ok_r;
  logic                      time_ok_r;
  logic                      time_window;
  logic                      time_lost;
  logic                      set_lost;

  assign sample   = INGRESS ? i_in_sof : r6_sof_r;
  assign o_sample = sample;

  // An ingress time is valid only when the follower stays locked from the
  // sample through the sixth cycle after it, because a follower whose clock
  // resumed or whose core reset was asserted reports lock a few cycles too
  // long. The newest start is that young exactly while a start is in R1..R6.
  // The settings must stay valid over the same window, because a commit
  // dropped while the receive clock was stopped is copied late and shows
  // valid until the drop itself is seen, a few cycles later.
  assign time_window = INGRESS && (pending || i_out_sof || r6_sof_r);
  assign time_lost   = time_window && !i_time_valid;
  assign set_lost    = time_window && !i_settings_valid;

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
      end else begin
        if (set_lost) begin
          set_ok_r <= 1'b0;
        end
        if (time_lost) begin
          time_ok_r <= 1'b0;
        end
      end
    end
  end

  localparam int SAMPLE_W = $bits(action_t) * EVENT_TYPES + ASYM_W;

  logic [SAMPLE_W-1:0] sample_q;

  agr_bank #(
      .WIDTH(SAMPLE_W)
  ) u_sample_bank (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (sample),
      .i_d    ({i_settings.actions, i_settings.asym}),
      .o_q    (sample_q)
  );

  assign {actions_r, asym_r} = sample_q;

  // ==========================================================================
  // Entering frame
  // ==========================================================================
  logic    [2:0] long_lane;
  widx_t         long_widx;
  logic          in_long_now;
  logic          armed_lane0_r;
  logic          armed_lane4_r;
  logic          in_long_late;
  logic          in_long_r;
  action_t       in_action;

  // frame byte 63 has entered as data
  assign long_lane   = i_in_lane4 ? 3'd3 : 3'd7;
  assign long_widx   = i_in_lane4 ? widx_t'(8) : widx_t'(7);
  assign in_long_now = i_in_data && (i_in_widx == long_widx) && !i_in_ctrl_lanes[long_lane];

  // The same decision with the word index and the start lane taken a word
  // ahead, so the entering word passes two gates before the edit masks. The
  // lane of the start holds, since a new start is no data word, and every
  // lane of that word belongs to the frame.
  always_ff @(posedge i_clk) begin
    armed_lane0_r <= i_in_data && !i_in_lane4 && (i_in_widx == widx_t'(6));
    armed_lane4_r <= i_in_data && i_in_lane4 && (i_in_widx == widx_t'(7));
  end

  assign in_long_late = i_in_data &&
      ((armed_lane0_r && !i_in_ctrl[7]) || (armed_lane4_r && !i_in_ctrl[3]));
  assign in_action = actions_r[i_desc.msg_type[1:0]];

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
    end else if (hand_off) begin
      held_hdr_r <= i_hdr_valid;
    end
  end

  // Only messageType bits 1:0 are read, and ptp_off bits 1:0 always read
  // 2'b10, so neither constant part is kept.
  localparam int HELD_W = $bits(frame_desc_t) - 4 + $bits(action_t) + 1;
  localparam logic [1:0] PTP_OFF_LOW = 2'b10;

  logic        [HELD_W-1:0] held_q;
  frame_desc_t              held_bits;

  agr_bank #(
      .WIDTH(HELD_W)
  ) u_held_bank (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_en(hand_off),
      .i_d({
        i_desc.cls,
        i_desc.msg_type[1:0],
        i_desc.domain,
        i_desc.two_step,
        i_desc.seq_id,
        i_desc.ptp_off[7:2],
        i_desc.csum_off,
        i_desc.csum_zero,
        i_desc.trailer,
        i_desc.malformed,
        in_long_r,
        in_action
      }),
      .o_q(held_q)
  );

  always_comb begin
    held_bits = '0;
    {
      held_bits.cls,
      held_bits.msg_type[1:0],
      held_bits.domain,
      held_bits.two_step,
      held_bits.seq_id,
      held_bits.ptp_off[7:2],
      held_bits.csum_off,
      held_bits.csum_zero,
      held_bits.trailer,
      held_bits.malformed,
      held_long_r,
      held_action_r
    } = held_q;
    held_bits.ptp_off[1:0] = PTP_OFF_LOW;
    held_desc_r = held_bits;
  end

  // The frame moved aside may still be in its window, with its start in R5
  // or R6.
  logic held_window;

  assign held_window = INGRESS && (i_out_sof || r6_sof_r);

  always_ff @(posedge i_clk) begin
    if (hand_off) begin
      held_set_ok_r  <= set_ok_r && !(held_window && !i_settings_valid);
      held_time_ok_r <= time_ok_r && !(held_window && !i_time_valid);
    end else if (INGRESS && r6_sof_r) begin
      if (!i_settings_valid) begin
        held_set_ok_r <= 1'b0;
      end
      if (!i_time_valid) begin
        held_time_ok_r <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Leaving frame view
  // ==========================================================================
  logic                    lead_open_r;
  logic                    lead_held_r;
  logic                    lead_lost_r;
  logic                    lead_lost_cand_r;
  age_t                    lead_age_r;
  logic                    lead_end;

  frame_desc_t             lead_desc;
  logic                    lead_hdr;
  logic                    lead_long;
  // a copy for each lane mask, so the late input sees a small load
  (* keep *)logic        [LANES-1:0] lead_long_lanes;
  logic                    long_base_r;
  logic                    long_live_r;
  logic                    held_nxt;
  logic                    in_long_nxt;

  // The registered part of the decision for the lane masks is made a cycle
  // ahead from the next states of the registers it reads.
  assign held_nxt    = i_out_sof ? hand_off : (lead_held_r || hand_off);
  assign in_long_nxt = !i_in_sof && (in_long_r || in_long_now);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      long_base_r <= 1'b0;
      long_live_r <= 1'b1;
    end else begin
      long_base_r <= held_nxt ? (hand_off ? in_long_r : held_long_r) : in_long_nxt;
      long_live_r <= !held_nxt;
    end
  end
  action_t lead_action;
  logic    lead_set_ok;
  logic    lead_time_ok;
  logic    lead_cand;

  assign lead_end = lead_open_r && (i_out_term || !i_out_data);

  always_comb begin
    lead_desc = lead_held_r ? held_desc_r : i_desc;
    lead_hdr  = !lead_lost_r && (lead_held_r ? held_hdr_r : i_hdr_valid);
    lead_long = (lead_held_r ? held_long_r : in_long_r) || (!lead_held_r && in_long_late);
    for (int lane = 0; lane < LANES; lane++) begin
      lead_long_lanes[lane] = long_base_r || (long_live_r && in_long_late);
    end
    if (INGRESS && lead_held_r) begin
      lead_action  = held_action_r;
      lead_set_ok  = held_set_ok_r;
      lead_time_ok = held_time_ok_r;
    end else begin
      lead_action  = actions_r[lead_desc.msg_type[1:0]];
      lead_set_ok  = set_ok_r;
      lead_time_ok = time_ok_r;
    end
    lead_cand = lead_hdr && (lead_desc.cls != CLASS_NONE);
  end

  // ==========================================================================
  // Action decode
  // ==========================================================================
  op_e lead_op;
  logic lead_nonzero;
  logic op_time;
  logic op_sub;
  logic want_corr;
  logic want_insert;
  logic class_ok;
  logic class_udp;
  logic [2:0] corr_lane;
  logic refused;
  logic corr_en;
  logic insert_en;

  always_comb begin
    // insert is egress only and reads as pass on ingress
    lead_op = lead_action.op;
    lead_nonzero = lead_action != '0;
    op_time = (lead_op == OP_SUB) || (lead_op == OP_ADD);
    op_sub = lead_op == OP_SUB;
    want_corr = op_time || lead_action.asym;
    want_insert = !INGRESS && (lead_op == OP_INSERT);
    class_udp = (lead_desc.cls == CLASS_IPV4) || (lead_desc.cls == CLASS_IPV6);
    class_ok     = (lead_desc.cls == CLASS_L2) || (lead_desc.cls == CLASS_IPV4) ||
        ((lead_desc.cls == CLASS_IPV6) && lead_desc.trailer);
    refused      = !lead_set_ok || lead_desc.malformed ||
        ((op_time || lead_action.enqueue) && !lead_time_ok);
    corr_en = lead_cand && class_ok && want_corr && !refused;
    insert_en = lead_cand && class_ok && want_insert && !refused;
    corr_lane = lead_desc.ptp_off[2:0];
  end


  // ==========================================================================
  // Correction add
  // ==========================================================================
  // Old value, the signed operand and the asymmetry take one carry-save
  // level and one add. The +1 of each negated term rides in a free carry bit.
  logic  [2*DATA_W-1:0] window_l2;
  logic  [2*DATA_W-1:0] window_l2_ahead;
  logic  [2*DATA_W-1:0] window_udp;
  logic  [  DATA_W-1:0] old_lanes;
  corr_t                old_corr;
  corr_t                term_time;
  corr_t                term_asym;
  corr_t                sum_1;
  corr_t                carry_1;
  corr_t                corr_sum;
  logic                 asym_neg;

  // The action and field place are taken a cycle late, since they settle at
  // the end of the frame decode. They hold for the frame by the first add.
  // The selects are one-hot, so each operand bit passes one gate to the
  // carry-save levels.
  localparam int WIN_L2_LOW = 0;
  localparam int WIN_L2_HIGH = 1;
  localparam int WIN_UDP_LOW = 2;
  localparam int WIN_UDP_HIGH = 3;
  localparam int WINDOWS = 4;

  logic               add_plus_r;
  logic               add_sub_r;
  logic               add_asym_r;
  logic [WINDOWS-1:0] add_window_r;

  always_ff @(posedge i_clk) begin
    add_plus_r                 <= lead_op == OP_ADD;
    add_sub_r                  <= op_sub;
    add_asym_r                 <= lead_action.asym;
    add_window_r[WIN_L2_LOW]   <= !class_udp && !corr_lane[2];
    add_window_r[WIN_L2_HIGH]  <= !class_udp && corr_lane[2];
    add_window_r[WIN_UDP_LOW]  <= class_udp && !corr_lane[2];
    add_window_r[WIN_UDP_HIGH] <= class_udp && corr_lane[2];
  end

  // correctionField starts in lane 2 or 6, as its header does. An L2 field
  // in lane 2 is added a cycle ahead, while its first word is still in R4.
  always_comb begin
    window_l2 = {word_r4.data, word_r5.data};
    window_l2_ahead = {i_line[3].data, word_r4.data};
    window_udp = {i_line[1].data, word_r2.data};
    old_lanes  = (DATA_W'(window_l2_ahead >> (BYTE_W * 2)) & {DATA_W{add_window_r[WIN_L2_LOW]}}) |
        (DATA_W'(window_l2 >> (BYTE_W * 6)) & {DATA_W{add_window_r[WIN_L2_HIGH]}}) |
        (DATA_W'(window_udp >> (BYTE_W * 2)) & {DATA_W{add_window_r[WIN_UDP_LOW]}}) |
        (DATA_W'(window_udp >> (BYTE_W * 6)) & {DATA_W{add_window_r[WIN_UDP_HIGH]}});
  end

  assign old_corr = swap_bytes(old_lanes);

  assign asym_neg = !INGRESS && add_asym_r;

  always_comb begin
    term_time = (i_operand & {CORR_W{add_plus_r}}) | (i_operand_n & {CORR_W{add_sub_r}});
    term_asym = '0;
    if (add_asym_r) begin
      term_asym = {{(CORR_W - ASYM_W) {asym_r[ASYM_W-1]}}, asym_r};
      if (asym_neg) term_asym = ~term_asym;
    end
    sum_1 = old_corr ^ term_time ^ term_asym;
    carry_1 = {
      (old_corr[CORR_W-2:0] & term_time[CORR_W-2:0]) |
                (old_corr[CORR_W-2:0] & term_asym[CORR_W-2:0]) |
                (term_time[CORR_W-2:0] & term_asym[CORR_W-2:0]),
      add_sub_r
    };
  end

  // The add is built from 8-bit blocks. Each upper block is added once
  // without a carry in, and the block carry then rises through the low ones
  // of that sum as an increment. The block carries run through one AND-OR a
  // block, off the all-ones flag of the block, so no carry ripples through
  // more than two blocks. The sums and flags are kept apart, because merged
  // they would form one long carry chain again.
  localparam int BLOCK_W = 8;
  localparam int BLOCKS = CORR_W / BLOCK_W;

  logic [BLOCKS:0] block_carry;

  assign block_carry[0] = asym_neg;

  for (genvar block = 0; block < BLOCKS; block++) begin : g_block
    (* keep *)logic [  BLOCK_W:0] plain;
    logic [BLOCK_W-1:0] part_sum;
    logic [BLOCK_W-1:0] part_carry;

    assign part_sum   = sum_1[BLOCK_W*block+:BLOCK_W];
    assign part_carry = carry_1[BLOCK_W*block+:BLOCK_W];

    if (block == 0) begin : g_first
      assign plain = {1'b0, part_sum} + {1'b0, part_carry} + (BLOCK_W + 1)'(block_carry[0]);
      assign block_carry[1] = plain[BLOCK_W];
      assign corr_sum[BLOCK_W-1:0] = plain[BLOCK_W-1:0];
    end else begin : g_upper
      (* keep *) logic ones;
      logic [BLOCK_W-1:0] rise;

      assign plain = {1'b0, part_sum} + {1'b0, part_carry};
      assign ones = &plain[BLOCK_W-1:0];

      // increment by the block carry
      assign rise[0] = block_carry[block];
      for (genvar bit_index = 1; bit_index < BLOCK_W; bit_index++) begin : g_rise
        assign rise[bit_index] = rise[bit_index-1] && plain[bit_index-1];
      end

      assign block_carry[block+1] = plain[BLOCK_W] || (block_carry[block] && ones);
      assign corr_sum[BLOCK_W*block+:BLOCK_W] = plain[BLOCK_W-1:0] ^ rise;
    end
  end

  // Carries that leave bit 63 count the wraps past 2^64, which the
  // checksum unit takes away from the folded terms.
  logic level_wrap;

  assign level_wrap = (old_corr[CORR_W-1] & term_time[CORR_W-1]) |
      (old_corr[CORR_W-1] & term_asym[CORR_W-1]) | (term_time[CORR_W-1] & term_asym[CORR_W-1]);
  assign o_corr_wraps = 2'(level_wrap) + 2'(block_carry[BLOCKS]);
  assign o_corr_old_ones = &old_corr;


  // ==========================================================================
  // Field checks and placement
  // ==========================================================================
  logic stopped;
  logic csum_cancel;
  logic wrote_now;
  logic corr_done_now;
  logic insert_done_now;
  logic origin_nonzero_now;

  agr_place u_place (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_line          (i_line),
      .i_out_sof       (i_out_sof),
      .i_out_data      (i_out_data),
      .i_out_widx      (i_out_widx),
      .i_out_term      (i_out_term),
      .i_desc          (lead_desc),
      .i_open          (lead_open_r),
      .i_long          (lead_long),
      .i_long_lanes    (lead_long_lanes),
      .i_long_base     (long_base_r),
      .i_superseded    (lead_held_r),
      .i_corr_en       (corr_en),
      .i_insert_en     (insert_en),
      .i_corr_sum      (corr_sum),
      .i_corr_held     (i_corr_held),
      .i_tod_op        (i_tod_op),
      .i_csum_write    (i_csum_write),
      .i_csum_value    (i_csum_value),
      .o_edit          (o_edit),
      .o_edit_mask     (o_edit_mask),
      .o_fold_data     (o_fold_data),
      .o_fold_lanes    (o_fold_lanes),
      .o_direct        (o_direct),
      .o_direct_mask   (o_direct_mask),
      .o_corr_load     (o_corr_load),
      .o_stopped       (stopped),
      .o_cancel        (csum_cancel),
      .o_wrote         (wrote_now),
      .o_corr_done     (corr_done_now),
      .o_insert_done   (insert_done_now),
      .o_origin_nonzero(origin_nonzero_now),
      .o_origin_pulse  (o_origin_nonzero),
      .o_corr_write    (o_corr_write)
  );

  assign o_corr_value = corr_sum;


  // ==========================================================================
  // Frame status
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lead_open_r      <= 1'b0;
      lead_held_r      <= 1'b0;
      lead_lost_r      <= 1'b0;
      lead_lost_cand_r <= 1'b0;
      lead_age_r       <= '0;
    end else if (i_out_sof) begin
      lead_open_r      <= 1'b1;
      lead_held_r      <= hand_off;
      lead_lost_r      <= lost_line_r[LINE_STAGES+1];
      lead_lost_cand_r <= lost_cand_r[LINE_STAGES+1];
      lead_age_r       <= '0;
    end else begin
      if (lead_end) lead_open_r <= 1'b0;
      if (hand_off) lead_held_r <= 1'b1;
      if (lead_age_r != '1) lead_age_r <= lead_age_r + 1'b1;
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
      events_r <= '0;
    end else begin
      events_r <= events_nxt;
    end
  end

  assign o_events = events_r;

  // ==========================================================================
  // Checksum unit requests
  // ==========================================================================
  always_comb begin
    o_csum_desc = lead_desc;
    if (!lead_cand) o_csum_desc.cls = CLASS_NONE;
  end

  assign o_corr_en   = corr_en;
  assign o_asym_term = INGRESS ? asym_r : ~asym_r;
  assign o_add_plus  = add_plus_r;
  assign o_add_sub   = add_sub_r;
  assign o_add_asym  = add_asym_r;
  assign o_flags_clr = insert_en && lead_desc.two_step;
  assign o_origin_en = insert_en;
  // Without frame byte 63 no field is placed, so the checksum unit is
  // cancelled on the checks alone.
  assign o_cancel    = csum_cancel;

  // ==========================================================================
  // Timestamp hand-off
  // ==========================================================================
  // The entry goes out with the frame's counter event. The descriptor of the
  // leaving frame still holds in that cycle, because a newer start moves it
  // to the held copy.
  logic ts_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ts_valid_r <= 1'b0;
    end else begin
      ts_valid_r <= (events_nxt.edited || events_nxt.skipped) && lead_action.enqueue;
    end
  end

  assign o_ts_valid = ts_valid_r;
  assign o_ts_desc = lead_desc;
  assign o_ts_older = lead_held_r;
  assign o_hand_off = hand_off;

  // ==========================================================================
  // Path checks
  // ==========================================================================
  assign o_lead_superseded = lead_held_r;

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_inputs;
  assign unused_inputs = ^{i_settings.latency, word_r2.ctrl, i_desc.csum_zero, i_in_ctrl[6:4],
                          i_in_ctrl[2:0]};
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

  // a queue entry only with an edited or skipped count
  a_ts_counted :
  assert property (o_ts_valid |-> o_events.edited || o_events.skipped);

  // the correction add reads operands that are complete
  if (!INGRESS) begin : g_egress_checks
    a_operands_ready :
    assert property (o_corr_load |-> lead_age_r >= age_t'(2));
  end

  // the late action and field place match the current ones at the add
  a_add_settled :
  assert property (o_corr_load |-> add_plus_r == (lead_op == OP_ADD) && add_sub_r == op_sub &&
                   add_asym_r == lead_action.asym && $onehot(
      add_window_r
  ) && add_window_r[WIN_UDP_LOW] == (class_udp && !corr_lane[2]) &&
      add_window_r[WIN_UDP_HIGH] == (class_udp && corr_lane[2]) &&
      add_window_r[WIN_L2_HIGH] == (!class_udp && corr_lane[2]) && corr_lane[1:0] == 2'b10);

  // the decision a word ahead is the decision of this word
  // the registered part of the lane mask decision is that of this cycle
  a_long_ahead :
  assert property (long_base_r == (lead_held_r ? held_long_r : in_long_r) &&
                   long_live_r == !lead_held_r);

  a_long_late :
  assert property (in_long_late == in_long_now);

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
