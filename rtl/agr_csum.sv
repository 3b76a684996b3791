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
  localparam int TERMS = 10;
  localparam int TERM_CSUM = 4;
  localparam int TERM_EXTRA = 5;
  localparam int TERM_TRAILER = 6;
  localparam int TERM_SUM = 9;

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

  // The end-around carry enters a parallel-prefix add: the group terms of
  // bits i..0 take the carry out of bit 15 as their carry in.
  function automatic word_t ones_add(word_t a, word_t b);
    word_t generate_bits;
    word_t propagate_bits;
    word_t group_generate;
    word_t group_propagate;
    word_t carries;
    logic [$clog2(WORD_W)-1:0] lower;
    generate_bits   = a & b;
    propagate_bits  = a ^ b;
    group_generate  = generate_bits;
    group_propagate = propagate_bits;
    for (int level = 0; level < $clog2(WORD_W); level++) begin
      for (int index = WORD_W - 1; index >= 0; index--) begin
        if ((index >> level) % 2 == 1) begin
          lower = $clog2(WORD_W)'(((index >> level) << level) - 1);
          group_generate[index] = group_generate[index] ||
              (group_propagate[index] && group_generate[lower]);
          group_propagate[index] = group_propagate[index] && group_propagate[lower];
        end
      end
    end
    carries = {
      group_generate[WORD_W-2:0] | (group_propagate[WORD_W-2:0] &
        {(WORD_W - 1) {group_generate[WORD_W-1]}}),
      group_generate[WORD_W-1]
    };
    return propagate_bits ^ carries;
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
  logic  desc_ipv4;
  logic  desc_ipv6;
  logic  desc_active;
  logic  is_ipv4;
  logic  is_ipv6;
  pos_t  line_first_widx;
  pos_t  corr_last_widx;
  pos_t  origin_last_widx;
  pos_t  trailer_widx;
  pos_t  trailer_next_widx;
  slot_t head_slot;
  slot_t origin_slot;
  slot_t key_slot;
  logic  ahead;
  logic  field_next;
  logic  origin_next;
  logic  new_next;
  logic  field_pick;
  logic  origin_pick;
  logic  trailer_pick;
  logic  field_step;
  logic  origin_step;
  logic  trailer_step;
  logic  trailer_split;
  logic  new_step_r;
  logic  write_r;
  logic  split_r;
  logic  sum_en;
  word_t sum_r;
  word_t sum_nxt;

  assign desc_ipv4   = i_desc.cls == CLASS_IPV4 && !i_desc.csum_zero;
  assign desc_ipv6   = i_desc.cls == CLASS_IPV6 && i_desc.trailer;
  assign desc_active = (desc_ipv4 || desc_ipv6) && (i_corr_en || i_flags_clr || i_origin_en);

  // The class is kept a cycle too, for the same reason.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      is_ipv4 <= 1'b0;
      is_ipv6 <= 1'b0;
    end else begin
      is_ipv4 <= desc_ipv4;
      is_ipv6 <= desc_ipv6;
    end
  end

  // word indices of R1 and of the field ends, counted like i_out_widx
  assign line_first_widx = {1'b0, i_out_widx} + pos_t'(FIELD_LEAD);
  assign corr_last_widx = pos_t'((POS_W + 3)'(i_desc.ptp_off) + (POS_W + 3)'(CORR_LAST) >> 3);
  assign origin_last_widx = pos_t'((POS_W + 3)'(i_desc.ptp_off) + (POS_W + 3)'(ORIGIN_LAST) >> 3);
  assign trailer_widx = {1'b0, i_desc.csum_off[LOFF_W-1:3]};
  assign trailer_next_widx = trailer_widx + pos_t'(1);

  // Slot of the byte ahead of the PTP header, or of originTimestamp when that
  // step is picked, kept a cycle like the positions. The select is made
  // ahead of the register, because the kept slot steers every word of the
  // old field and has no time left for a select behind it. Every read of
  // the header slot falls on a field step, where the key is that slot.
  assign head_slot = i_desc.ptp_off[2:1] - slot_t'(1);
  assign origin_slot = head_slot + slot_t'(PTP_ORIGIN / 2 + 1);

  always_ff @(posedge i_clk) begin
    key_slot <= origin_next ? origin_slot : head_slot;
  end

  // The steps are picked on the data word ahead of each one and kept, since
  // the descriptor comes through the hand-off select of the editor, too late
  // to steer the terms of the sum in the same cycle. The word index then
  // counts up by one into the step.
  //
  // IPv4 takes the checksum, flags and correctionField in one step. IPv6 takes
  // the flags and correctionField, then originTimestamp, then the trailer.
  assign ahead = i_out_data && !i_out_sof;
  assign field_next = desc_active && ahead && line_first_widx + pos_t'(1) == corr_last_widx;
  assign origin_next = desc_active && desc_ipv6 && ahead &&
      line_first_widx + pos_t'(1) == origin_last_widx;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      field_pick   <= 1'b0;
      origin_pick  <= 1'b0;
      trailer_pick <= 1'b0;
    end else begin
      field_pick <= field_next;
      origin_pick <= origin_next;
      trailer_pick <= desc_active && desc_ipv6 && ahead &&
          {1'b0, i_out_widx} + pos_t'(TRAILER_LEAD + 1) == trailer_widx;
    end
  end

  // The frame-data flag of R5 settles late, so it only decides whether a
  // picked step is taken.
  assign field_step = i_out_data && field_pick;
  assign origin_step = i_out_data && origin_pick;
  assign trailer_step = i_out_data && trailer_pick;
  assign trailer_split = &i_desc.csum_off[2:0];

  // ==========================================================================
  // Old words
  // ==========================================================================
  // Both fields lie in R2 and R1 at their step, the slots above the key in R2
  // and the rest in R1. originTimestamp also takes the key slot of R2.
  word_t             old_csum;
  logic              old_two_step;
  word_t [SLOTS-1:0] old_line;
  word_t             old_extra;
  word_t             flags_term;

  always_comb begin
    old_csum     = slot_word(i_line[LINE_CSUM].data, 0);
    old_two_step = i_line[LINE_EARLY].data[TWO_STEP_BIT];
    old_extra    = slot_word(i_line[LINE_EARLY].data, 0);
    for (int slot = 1; slot < SLOTS; slot++) begin
      if (key_slot == SLOT_W'(slot)) begin
        old_csum     = slot_word(i_line[LINE_CSUM].data, slot);
        old_two_step = i_line[LINE_EARLY].data[WORD_W*slot+TWO_STEP_BIT];
        old_extra    = slot_word(i_line[LINE_EARLY].data, slot);
      end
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

  // ==========================================================================
  // Shared sum
  // ==========================================================================
  // The steps come one a cycle, so all of them share one tree and one
  // end-around add. The terms of the other steps are zero.
  logic                 old_step;
  logic                 line_take;
  logic                 corr_take;
  logic                 origin_take;
  logic  [ORIGIN_W-1:0] origin_bits;
  word_t [   TERMS-1:0] terms;
  pair_t                level1_a;
  pair_t                level1_b;
  pair_t                level1_c;
  pair_t                level2_a;
  pair_t                level2_b;
  pair_t                level3;
  pair_t                level4;
  pair_t                level5;
  word_t                total;
  logic                 total_ones;
  word_t                inverted;

  assign old_step    = field_step || origin_step;
  assign new_next    = (field_step && is_ipv4) || origin_step;
  assign origin_bits = {i_origin_new.sec, 2'b00, i_origin_new.nsec};
  assign line_take   = origin_pick ? origin_en_r : field_pick && corr_en_r;
  assign corr_take   = new_step_r && corr_en_r;
  assign origin_take = new_step_r && origin_en_r;

  always_comb begin
    for (int index = 0; index < CORR_WORDS; index++) begin
      terms[index] = (corr_take ? i_corr_new[WORD_W*index+:WORD_W] : '0) |
          (line_take ? ~old_line[index] : '0);
    end
    for (int index = 0; index < ORIGIN_WORDS; index++) begin
      terms[CORR_WORDS+index] = origin_take ? origin_bits[WORD_W*index+:WORD_W] : '0;
    end
    if (field_pick && is_ipv4) terms[TERM_CSUM] = terms[TERM_CSUM] | ~old_csum;
    if (field_pick) terms[TERM_EXTRA] = terms[TERM_EXTRA] | flags_term;
    if (origin_pick && origin_en_r) terms[TERM_EXTRA] = terms[TERM_EXTRA] | ~old_extra;
    if (trailer_pick) terms[TERM_TRAILER] = terms[TERM_TRAILER] | ~trailer_old;
    terms[TERM_SUM] = '0;
    if (origin_pick || new_step_r) terms[TERM_SUM] = sum_r;
    if (trailer_pick) terms[TERM_SUM] = trailer_delta;
  end

  assign level1_a = ones_csa(terms[0], terms[1], terms[2]);
  assign level1_b = ones_csa(terms[3], terms[4], terms[5]);
  assign level1_c = ones_csa(terms[6], terms[7], terms[8]);
  assign level2_a = ones_csa(level1_a.sum, level1_a.carry, level1_b.sum);
  assign level2_b = ones_csa(level1_b.carry, level1_c.sum, level1_c.carry);
  assign level3 = ones_csa(level2_a.sum, level2_a.carry, level2_b.sum);
  assign level4 = ones_csa(level3.sum, level3.carry, level2_b.carry);
  assign level5 = ones_csa(level4.sum, level4.carry, terms[TERM_SUM]);
  assign total = ones_add(level5.sum, level5.carry);
  assign inverted = ~total;

  // The test for an all-ones sum runs beside the end-around add. The add
  // gives all ones exactly when the pair is complementary or all ones.
  assign total_ones = &(level5.sum ^ level5.carry) || (&level5.sum && &level5.carry);

  // ==========================================================================
  // Registers
  // ==========================================================================
  // The IPv4 checksum is sent inverted, a computed zero as all ones. The
  // trailer is sent inverted.
  assign sum_en = old_step || new_step_r || trailer_step;

  always_comb begin
    sum_nxt = inverted;
    if (old_step || (new_step_r && is_ipv6)) sum_nxt = total;
    else if (new_step_r && total_ones) sum_nxt = '1;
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
      new_step_r <= new_next;
      write_r    <= i_out_data && ((new_step_r && is_ipv4) || trailer_step || split_r);
      split_r    <= trailer_step && trailer_split;
    end
  end

  // The sum is a data bank. It is read only at the steps after the field
  // step of a frame, which loads it first.
  agr_bank #(
      .WIDTH(WORD_W)
  ) u_sum_bank (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (sum_en),
      .i_d    (sum_nxt),
      .o_q    (sum_r)
  );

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

  // the enables kept a cycle match the current ones at every step
  assert property (field_step || origin_step || new_step_r || trailer_step |->
      corr_en_r == i_corr_en && flags_clr_r == i_flags_clr && origin_en_r == i_origin_en);

  // The steps picked a cycle ahead are the steps of the descriptor and
  // enables in this cycle.
  logic desc_leaving;

  assign desc_leaving = desc_active && i_out_data && !i_out_sof;

  assert property (field_step == (desc_leaving && line_first_widx == corr_last_widx));
  assert property (origin_step == (desc_leaving && desc_ipv6 && line_first_widx == origin_last_widx));
  assert property (trailer_step == (desc_leaving && desc_ipv6 &&
      {1'b0, i_out_widx} + pos_t'(TRAILER_LEAD) == trailer_widx));
  assert property (field_step || origin_step || new_step_r || trailer_step |->
      is_ipv4 == desc_ipv4 && is_ipv6 == desc_ipv6);
  assert property (field_step |-> key_slot == i_desc.ptp_off[2:1] - slot_t'(1));
  assert property (origin_step |-> key_slot == i_desc.ptp_off[2:1] + slot_t'(PTP_ORIGIN / 2));

  // the early lane copy matches the descriptor at the trailer
  assert property (trailer_step |-> trailer_lane_r == i_desc.csum_off[2:0]);

  assert property (total_ones == (total == '1));

  // one step a cycle, each once a frame, and a picked step never meets another
  assert property ($onehot0({field_step, origin_step, new_step_r, trailer_step}));
  assert property ($onehot0({field_pick, origin_pick, new_step_r, trailer_pick}));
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
