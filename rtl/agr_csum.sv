// ============================================================================
// agr_csum.sv: incremental UDP checksum and IPv6 trailer update
// ============================================================================
module agr_csum
  import agr_pkg::*;
(
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  gmii_word_t  [ 5:1] i_line,
    input  widx_t              i_out_widx,
    input  logic               i_out_data,
    input  logic               i_out_sof,
    // only the class, the offsets and the checksum flags are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  frame_desc_t        i_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic               i_corr_en,
    input  corr_t              i_corr_new,
    input  logic               i_flags_clr,
    input  logic               i_origin_en,
    input  tod_ns_t            i_origin_new,
    input  logic               i_cancel,
    output logic               o_csum_write,
    output logic        [15:0] o_csum_value
);

  // ==========================================================================
  // Ones' complement arithmetic
  // ==========================================================================
  localparam int WORD_W = 16;
  localparam int BYTE_W = 8;
  localparam int SLOTS = DATA_W / WORD_W;
  localparam int CORR_WORDS = CORR_W / WORD_W;
  localparam int ORIGIN_W = PTP_ORIGIN_BYTES * BYTE_W;
  localparam int ORIGIN_WORDS = ORIGIN_W / WORD_W;
  localparam int SLOT_W = $clog2(SLOTS);
  localparam int POS_W = WIDX_W + 1;
  localparam int OLD_TERMS = 6;
  localparam int NEW_TERMS = 10;

  // The old words are summed when the last byte of their field is in R1, and
  // the IPv6 trailer is computed when its first byte is in R4.
  localparam int FIELD_LEAD = 4;
  localparam int TRAILER_LEAD = 1;
  localparam int CORR_LAST = PTP_CORR + PTP_CORR_BYTES - 1;
  localparam int ORIGIN_LAST = PTP_ORIGIN + PTP_ORIGIN_BYTES - 1;

  // lines of the delay read at those steps
  localparam int LINE_CSUM = 3;
  localparam int LINE_EARLY = 2;
  localparam int LINE_LATE = 1;
  localparam int LINE_TRAILER = 4;
  localparam int LINE_TRAILER_NEXT = 3;

  typedef logic [WORD_W-1:0] word_t;
  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [POS_W-1:0] pos_t;

  typedef struct packed {
    word_t sum;
    word_t carry;
  } pair_t;

  // clearing twoStepFlag (bit 9 of the flags word) adds ~0x0200
  localparam word_t FLAGS_CLEAR_TERM = ~(word_t'(1) << (BYTE_W + TWO_STEP_BIT));

  // 3:2 compression modulo 2^16-1, carry out of bit 15 wraps to bit 0
  function automatic pair_t ones_csa(word_t a, word_t b, word_t c);
    word_t major;
    major = (a & b) | (a & c) | (b & c);
    return '{sum: a ^ b ^ c, carry: {major[WORD_W-2:0], major[WORD_W-1]}};
  endfunction

  // The end-around carry flips each bit whose lower bits are all ones, each
  // bit by its own AND, so it adds no second carry chain.
  function automatic word_t ones_add(word_t a, word_t b);
    logic  [WORD_W:0] total;
    word_t            result;
    total = {1'b0, a} + {1'b0, b};
    for (int index = 0; index < WORD_W; index++) begin
      result[index] = total[index] ^ (total[WORD_W] && &(total[WORD_W-1:0] | (word_t'('1) << index)));
    end
    return result;
  endfunction

  // network-order word in a slot of a line word
  function automatic word_t slot_word(logic [DATA_W-1:0] data, int slot);
    return {data[WORD_W*slot+:BYTE_W], data[WORD_W*slot+BYTE_W+:BYTE_W]};
  endfunction

  // ==========================================================================
  // Field enables
  // ==========================================================================
  // The enables are taken a cycle late, since they settle at the end of a deep
  // action decode. They hold for the frame from well before the first step.
  logic corr_en_r;
  logic flags_clr_r;
  logic origin_en_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      corr_en_r   <= 1'b0;
      flags_clr_r <= 1'b0;
      origin_en_r <= 1'b0;
    end else begin
      corr_en_r   <= i_corr_en;
      flags_clr_r <= i_flags_clr;
      origin_en_r <= i_origin_en;
    end
  end

  // ==========================================================================
  // Schedule
  // ==========================================================================
  logic  is_ipv4;
  logic  is_ipv6;
  logic  active;
  logic  leaving;
  pos_t  line_first_widx;
  pos_t  corr_last_widx;
  pos_t  origin_last_widx;
  pos_t  trailer_widx;
  pos_t  trailer_next_widx;
  slot_t head_slot;
  slot_t origin_slot;
  slot_t key_slot;
  logic  field_step;
  logic  origin_step;
  logic  trailer_step;
  logic  trailer_split;
  logic  new_step_r;
  logic  write_r;
  logic  split_r;

  assign is_ipv4 = i_desc.cls == CLASS_IPV4 && !i_desc.csum_zero;
  assign is_ipv6 = i_desc.cls == CLASS_IPV6 && i_desc.trailer;
  assign active = (is_ipv4 || is_ipv6) && (corr_en_r || flags_clr_r || origin_en_r);
  assign leaving = active && i_out_data && !i_out_sof;

  // word indices of R1 and of the field ends, counted like i_out_widx
  assign line_first_widx = {1'b0, i_out_widx} + pos_t'(FIELD_LEAD);
  assign corr_last_widx = pos_t'((POS_W + 3)'(i_desc.ptp_off) + (POS_W + 3)'(CORR_LAST) >> 3);
  assign origin_last_widx = pos_t'((POS_W + 3)'(i_desc.ptp_off) + (POS_W + 3)'(ORIGIN_LAST) >> 3);
  assign trailer_widx = {1'b0, i_desc.csum_off[LOFF_W-1:3]};
  assign trailer_next_widx = trailer_widx + pos_t'(1);

  // slots of the byte ahead of the PTP header and of originTimestamp
  assign head_slot = i_desc.ptp_off[2:1] - slot_t'(1);
  assign origin_slot = i_desc.ptp_off[2:1] + slot_t'(PTP_ORIGIN / 2);

  // IPv4 takes the checksum, flags and correctionField in one step. IPv6 takes
  // the flags and correctionField, then originTimestamp, then the trailer.
  assign field_step = leaving && line_first_widx == corr_last_widx;
  assign origin_step = leaving && is_ipv6 && line_first_widx == origin_last_widx;
  assign trailer_step = leaving && is_ipv6 &&
      {1'b0, i_out_widx} + pos_t'(TRAILER_LEAD) == trailer_widx;
  assign trailer_split = &i_desc.csum_off[2:0];
  assign key_slot = origin_step ? origin_slot : head_slot;

  // ==========================================================================
  // Old words
  // ==========================================================================
  // Both fields lie in R2 and R1 at their step, the slots above the key in R2
  // and the rest in R1. originTimestamp also takes the key slot of R2.
  word_t                 old_csum;
  logic                  old_two_step;
  word_t [    SLOTS-1:0] old_line;
  word_t                 old_extra;
  word_t                 flags_term;
  logic                  line_en;
  word_t [OLD_TERMS-1:0] old_terms;
  pair_t                 old_level1_a;
  pair_t                 old_level1_b;
  pair_t                 old_level2;
  pair_t                 old_level3;
  word_t                 old_sum;
  word_t                 sum_r;
  word_t                 sum_nxt;

  always_comb begin
    old_csum     = slot_word(i_line[LINE_CSUM].data, 0);
    old_two_step = i_line[LINE_EARLY].data[TWO_STEP_BIT];
    old_extra    = slot_word(i_line[LINE_EARLY].data, 0);
    for (int slot = 1; slot < SLOTS; slot++) begin
      if (head_slot == SLOT_W'(slot)) begin
        old_csum     = slot_word(i_line[LINE_CSUM].data, slot);
        old_two_step = i_line[LINE_EARLY].data[WORD_W*slot+TWO_STEP_BIT];
      end
      if (key_slot == SLOT_W'(slot)) old_extra = slot_word(i_line[LINE_EARLY].data, slot);
    end
    for (int slot = 0; slot < SLOTS; slot++) begin
      old_line[slot] = slot > key_slot ? slot_word(i_line[LINE_EARLY].data, slot) :
          slot_word(i_line[LINE_LATE].data, slot);
    end
  end

  // An insert that finds twoStepFlag clear still adds its flags pair, ~m + m.
  // The sum is then 0x0000 only when no word is edited, which fixes how a
  // trailer that sums to zero is encoded.
  always_comb begin
    flags_term = '0;
    if (flags_clr_r || origin_en_r) begin
      flags_term = flags_clr_r && old_two_step ? FLAGS_CLEAR_TERM : '1;
    end
  end

  always_comb begin
    line_en = origin_step ? origin_en_r : corr_en_r;
    if (is_ipv4) old_terms[0] = ~old_csum;
    else old_terms[0] = origin_step ? sum_r : '0;
    for (int index = 0; index < SLOTS; index++) begin
      old_terms[index+1] = line_en ? ~old_line[index] : '0;
    end
    if (origin_step) old_terms[OLD_TERMS-1] = origin_en_r ? ~old_extra : '0;
    else old_terms[OLD_TERMS-1] = flags_term;
  end

  assign old_level1_a = ones_csa(old_terms[0], old_terms[1], old_terms[2]);
  assign old_level1_b = ones_csa(old_terms[3], old_terms[4], old_terms[OLD_TERMS-1]);
  assign old_level2 = ones_csa(old_level1_a.sum, old_level1_a.carry, old_level1_b.sum);
  assign old_level3 = ones_csa(old_level2.sum, old_level2.carry, old_level1_b.carry);
  assign old_sum = ones_add(old_level3.sum, old_level3.carry);

  // ==========================================================================
  // New words
  // ==========================================================================
  logic  [ ORIGIN_W-1:0] origin_bits;
  word_t [NEW_TERMS-1:0] new_terms;
  pair_t                 new_level1_a;
  pair_t                 new_level1_b;
  pair_t                 new_level1_c;
  pair_t                 new_level2_a;
  pair_t                 new_level2_b;
  pair_t                 new_level3;
  pair_t                 new_level4;
  pair_t                 new_level5;
  word_t                 new_sum;
  word_t                 csum_new;

  assign origin_bits = {i_origin_new.sec, 2'b00, i_origin_new.nsec};

  always_comb begin
    for (int index = 0; index < CORR_WORDS; index++) begin
      new_terms[index] = corr_en_r ? i_corr_new[WORD_W*index+:WORD_W] : '0;
    end
    for (int index = 0; index < ORIGIN_WORDS; index++) begin
      new_terms[CORR_WORDS+index] = origin_en_r ? origin_bits[WORD_W*index+:WORD_W] : '0;
    end
    new_terms[NEW_TERMS-1] = sum_r;
  end

  assign new_level1_a = ones_csa(new_terms[0], new_terms[1], new_terms[2]);
  assign new_level1_b = ones_csa(new_terms[3], new_terms[4], new_terms[5]);
  assign new_level1_c = ones_csa(new_terms[6], new_terms[7], new_terms[8]);
  assign new_level2_a = ones_csa(new_level1_a.sum, new_level1_a.carry, new_level1_b.sum);
  assign new_level2_b = ones_csa(new_level1_b.carry, new_level1_c.sum, new_level1_c.carry);
  assign new_level3 = ones_csa(new_level2_a.sum, new_level2_a.carry, new_level2_b.sum);
  assign new_level4 = ones_csa(new_level3.sum, new_level3.carry, new_level2_b.carry);
  assign new_level5 = ones_csa(new_level4.sum, new_level4.carry, new_terms[NEW_TERMS-1]);
  assign new_sum = ones_add(new_level5.sum, new_level5.carry);

  // a computed zero is sent as all ones
  assign csum_new = &new_sum ? '1 : ~new_sum;

  // ==========================================================================
  // IPv6 trailer
  // ==========================================================================
  // The register holds the sum of the old words inverted and the new words,
  // which the trailer takes away, byte-swapped at an odd offset.
  logic  [DATA_W+BYTE_W-1:0] trailer_window;
  logic  [              2:0] trailer_lane_r;
  word_t                     trailer_lanes;
  word_t                     trailer_old;
  word_t                     trailer_delta;
  word_t                     trailer_new;

  // The trailer lane is taken from a copy made a cycle early. The descriptor
  // reaches this unit through the hand-off select of the editor, too late to
  // steer the lane select ahead of the trailer add.
  always_ff @(posedge i_clk) begin
    trailer_lane_r <= i_desc.csum_off[2:0];
  end

  assign trailer_window = {i_line[LINE_TRAILER_NEXT].data[BYTE_W-1:0], i_line[LINE_TRAILER].data};
  assign trailer_lanes = trailer_window[BYTE_W*trailer_lane_r+:WORD_W];
  assign trailer_old = {trailer_lanes[BYTE_W-1:0], trailer_lanes[WORD_W-1:BYTE_W]};
  assign trailer_delta = trailer_lane_r[0] ? {sum_r[BYTE_W-1:0], sum_r[WORD_W-1:BYTE_W]} : sum_r;
  assign trailer_new = ~ones_add(~trailer_old, trailer_delta);

  // ==========================================================================
  // Registers
  // ==========================================================================
  always_comb begin
    sum_nxt = sum_r;
    if (field_step || origin_step) sum_nxt = old_sum;
    else if (new_step_r) sum_nxt = is_ipv6 ? new_sum : csum_new;
    else if (trailer_step) sum_nxt = trailer_new;
  end

  // A scheduled write is dropped as soon as R5 leaves the frame data, so a
  // trailer beyond the frame end never lands in the next frame. Every step
  // and write sees data words of one frame, since a start word is never data.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      new_step_r <= 1'b0;
      write_r    <= 1'b0;
      split_r    <= 1'b0;
    end else begin
      new_step_r <= (field_step && is_ipv4) || origin_step;
      write_r    <= i_out_data && ((new_step_r && is_ipv4) || trailer_step || split_r);
      split_r    <= trailer_step && trailer_split;
    end
  end

  always_ff @(posedge i_clk) begin
    sum_r <= sum_nxt;
  end

  assign o_csum_write = write_r && i_out_data && !i_cancel;
  assign o_csum_value = sum_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // the checksum or trailer word leaves while the value is written
  assert property (o_csum_write |->
      {1'b0, i_out_widx} == trailer_widx || {1'b0, i_out_widx} == trailer_next_widx);
  assert property (o_csum_write && is_ipv4 |-> {1'b0, i_out_widx} == trailer_widx);

  // a write is never carried past the end of its frame
  assert property (write_r && !i_out_data |=> !write_r && !o_csum_write);

  // the late enables match the current ones at every step
  assert property (field_step || origin_step || new_step_r || trailer_step |->
      corr_en_r == i_corr_en && flags_clr_r == i_flags_clr && origin_en_r == i_origin_en);

  // the early lane copy matches the descriptor at the trailer
  assert property (trailer_step |-> trailer_lane_r == i_desc.csum_off[2:0]);

  // one step a cycle, each once a frame
  assert property ($onehot0({field_step, origin_step, new_step_r, trailer_step}));
  assert property (field_step |=> !field_step ##1 !field_step);
  assert property (trailer_step |=> !trailer_step);

  // enables and descriptor hold from the old sum to the write
  assert property (field_step |=> $stable(
      i_corr_en
  ) && $stable(
      i_flags_clr
  ) && $stable(
      i_origin_en
  ) && $stable(
      i_desc.csum_off
  ) && $stable(
      i_desc.ptp_off
  ));
  assert property (origin_step |=> $stable(i_corr_en) && $stable(i_origin_en));

  // the IPv4 checksum sits just ahead of the PTP header
  assert property (field_step && is_ipv4 |->
      i_desc.csum_off == loff_t'(i_desc.ptp_off) - loff_t'(2));

  // fields sit on even offsets from the UDP header
  assert property (field_step |-> !i_desc.ptp_off[0]);
`endif

endmodule
