// ============================================================================
// agr_csum.sv: UDP checksum and IPv6 trailer update by residues
// ============================================================================
module agr_csum
  import agr_pkg::*;
#(
    parameter bit INGRESS = 1'b0
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic        [DATA_W-1:0] i_r3_inverted,
    input  widx_t                    i_out_widx,
    input  logic                     i_out_data,
    input  logic                     i_out_sof,
    input  logic                     i_out_sof_r,
    // only the class, the offsets and the checksum flags are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  frame_desc_t              i_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                     i_corr_en,
    input  logic                     i_flags_clr,
    input  logic                     i_origin_en,
    input  logic                     i_cancel,
    // terms of the correction add
    input  corr_t                    i_operand,
    input  asym_t                    i_asym_term,
    input  logic                     i_add_plus,
    input  logic                     i_add_sub,
    input  logic                     i_add_asym,
    input  logic        [       1:0] i_corr_wraps,
    input  logic                     i_corr_old_ones,
    input  corr_t                    i_corr_new,
    input  tod_ns_t                  i_origin_new,
    output logic                     o_csum_write,
    output logic        [      15:0] o_csum_value
);

  // ==========================================================================
  // Ones' complement arithmetic
  // ==========================================================================
  localparam int WORD_W = 16;
  localparam int BYTE_W = 8;
  localparam int SLOTS = DATA_W / WORD_W;
  localparam int POS_W = WIDX_W + 1;
  localparam int ORIGIN_W = PTP_ORIGIN_BYTES * BYTE_W;

  typedef logic [WORD_W-1:0] word_t;
  typedef logic [POS_W-1:0] pos_t;
  typedef logic [LANES-1:0] lanes_t;

  typedef struct packed {
    word_t sum;
    word_t carry;
  } pair_t;

  // flags word delta of an insert, ~m + m' (twoStepFlag is bit 9)
  localparam word_t FLAGS_KEEP = 16'hFFFF;
  localparam word_t FLAGS_CLEAR = ~(word_t'(1) << (BYTE_W + TWO_STEP_BIT));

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

  function automatic word_t swap_word(word_t value);
    return {value[BYTE_W-1:0], value[WORD_W-1:BYTE_W]};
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
  logic is_ipv4;
  logic is_ipv6;
  logic desc_ipv4;
  logic desc_ipv6;
  logic desc_active;

  assign desc_ipv4   = i_desc.cls == CLASS_IPV4 && !i_desc.csum_zero;
  assign desc_ipv6   = i_desc.cls == CLASS_IPV6 && i_desc.trailer;
  assign desc_active = (desc_ipv4 || desc_ipv6) && (i_corr_en || i_flags_clr || i_origin_en);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      corr_en_r   <= 1'b0;
      flags_clr_r <= 1'b0;
      origin_en_r <= 1'b0;
      is_ipv4     <= 1'b0;
      is_ipv6     <= 1'b0;
    end else begin
      corr_en_r   <= i_corr_en;
      flags_clr_r <= i_flags_clr;
      origin_en_r <= i_origin_en;
      is_ipv4     <= desc_ipv4;
      is_ipv6     <= desc_ipv6;
    end
  end

  // ==========================================================================
  // Schedule
  // ==========================================================================
  // The four operand words are folded into the sum in one step, before any
  // field of the frame reaches R1. The egress operand takes its hint in the
  // cycle after the sample (start in R6), so it is complete with the start in
  // R8. The ingress operand is complete long before its start reaches R5.
  logic fold;

  if (INGRESS) begin : g_fold_ingress
    assign fold = i_out_sof;
  end else begin : g_fold_egress
    logic [2:0] sof_line_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        sof_line_r <= '0;
      end else begin
        sof_line_r <= {sof_line_r[1:0], i_out_sof};
      end
    end

    assign fold = sof_line_r[2];
  end

  // The field steps are picked on the data word ahead and kept, since the
  // descriptor comes through the hand-off select of the editor, too late to
  // steer the terms in the same cycle. The field step is the cycle of the
  // correction add (last correctionField byte in R1), the new step follows
  // it. The origin steps take the old originTimestamp (IPv6 insert) and the
  // trailer steps the old trailer, each as its word passes R3. The header
  // starts at lane 2 or 6, so correctionField ends two words after the
  // header word and originTimestamp starts four or five words after it.
  pos_t r3_widx;
  pos_t head_widx;
  pos_t trailer_widx;
  logic ahead;
  logic field_pick;
  logic origin_pick;
  logic trailer_pick;
  logic field_step;
  logic new_step_r;
  logic origin_first;
  logic origin_second_r;
  logic origin_second;
  logic trailer_first;
  logic trailer_second_r;
  logic trailer_second;
  logic upper_r;
  logic [2:0] lane_r;
  logic live;

  assign r3_widx      = {1'b0, i_out_widx} + pos_t'(2);
  assign head_widx    = pos_t'(i_desc.ptp_off[7:3]);
  assign trailer_widx = {1'b0, i_desc.csum_off[LOFF_W-1:3]};
  assign ahead        = desc_active && i_out_data && !i_out_sof;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      field_pick       <= 1'b0;
      origin_pick      <= 1'b0;
      trailer_pick     <= 1'b0;
      new_step_r       <= 1'b0;
      origin_second_r  <= 1'b0;
      trailer_second_r <= 1'b0;
    end else begin
      field_pick <= ahead && {1'b0, i_out_widx} + pos_t'(3) == head_widx;
      origin_pick      <= ahead && desc_ipv6 && i_origin_en &&
          {1'b0, i_out_widx} == head_widx + pos_t'(i_desc.ptp_off[2]) + pos_t'(1);
      trailer_pick <= ahead && desc_ipv6 && r3_widx + pos_t'(1) == trailer_widx;
      new_step_r <= field_step;
      origin_second_r <= origin_first;
      trailer_second_r <= trailer_first;
    end
  end

  // header and trailer lanes, kept a cycle like the steps
  always_ff @(posedge i_clk) begin
    upper_r <= i_desc.ptp_off[2];
    lane_r  <= i_desc.csum_off[2:0];
  end

  // The frame-data flag of R5 settles late, so it only decides whether a
  // picked step is taken.
  assign field_step     = i_out_data && field_pick;
  assign origin_first   = i_out_data && origin_pick;
  assign origin_second  = i_out_data && origin_second_r;
  assign trailer_first  = i_out_data && trailer_pick;
  assign trailer_second = i_out_data && trailer_second_r;

  // A step picked on the last data word of a frame is still set in the next
  // cycle, which on ingress can be the fold cycle of the next frame. The
  // registered start drops every step term there, after their selects.
  assign live           = !INGRESS || !i_out_sof_r;

  // ==========================================================================
  // Old words
  // ==========================================================================
  // Old words are read inverted from R3 by byte. The IPv4 checksum starts at lane 0 or
  // 4, originTimestamp at lane 4 or 0 of its first word. A trailer at an odd
  // lane is taken byte-swapped, since its bytes lie in two slots. A trailer
  // right behind the message shares the last originTimestamp word, and both
  // are then taken in one step.
  (* keep *) lanes_t old_bytes;
  word_t [SLOTS-1:0] old_line;

  always_comb begin
    old_bytes = '0;
    if (field_pick && is_ipv4) old_bytes = upper_r ? 8'h30 : 8'h03;
    if (origin_pick) old_bytes = upper_r ? 8'hFF : 8'hF0;
    if (origin_second_r) old_bytes = upper_r ? 8'h03 : 8'h3F;
    if (trailer_pick) old_bytes = old_bytes | lanes_t'(8'h03 << lane_r);
    if (trailer_second_r && lane_r == 3'd7) old_bytes = 8'h01;
    for (int slot = 0; slot < SLOTS; slot++) begin
      old_line[slot] = slot_word(i_r3_inverted, slot) & {WORD_W{live}} &
          {{BYTE_W{old_bytes[2*slot]}}, {BYTE_W{old_bytes[2*slot+1]}}};
    end
  end

  // ==========================================================================
  // Terms
  // ==========================================================================
  // The correctionField delta is the fold of the operand and the asymmetry
  // that the editor adds, less the number of times the add wrapped past
  // 2^64, since 2^64 is 1 modulo 2^16-1. The operand fold takes its sign at
  // the field step, where a subtract adds its complement. The carry-ins of
  // the complemented terms, the wraps and the flags delta of an insert join
  // as one word at the new step. The new originTimestamp words are spread
  // over both steps: an insert adds no operand, so its first word takes the
  // place of the sum at the field step, and its second the slot that the
  // IPv4 checksum leaves free.
  localparam int ORIGIN_WORDS = ORIGIN_W / WORD_W;

  word_t [ORIGIN_WORDS-1:0] origin_words;
  word_t                    asym_low;
  word_t                    asym_high;
  word_t                    fixed_term;
  word_t                    sum_term;
  word_t [       SLOTS-1:0] terms;
  logic                     asym_on;
  logic                     origin_on;
  logic  [             1:0] wraps_r;
  word_t                    sum_r;

  // The wraps of the add are read at the new step alone, the cycle after the
  // field step, so they are taken in every cycle.
  always_ff @(posedge i_clk) begin
    wraps_r <= i_corr_wraps;
  end

  assign origin_words = {i_origin_new.sec, 2'b00, i_origin_new.nsec};
  assign origin_on = !INGRESS && origin_en_r;
  assign asym_on = corr_en_r && i_add_asym;
  assign asym_low = word_t'(i_asym_term);
  assign asym_high = {
    {(2 * WORD_W - ASYM_W) {i_asym_term[ASYM_W-1]}}, i_asym_term[ASYM_W-1:WORD_W]
  };

  // Carry-ins, ~k and the flags delta take few values, so their sum comes
  // from a table. Index: insert, flags cleared, field written, subtract,
  // egress asymmetry, wraps.
  function automatic word_t fixed_value(logic [6:0] index);
    word_t flags;
    word_t carries;
    word_t value;
    flags   = index[6] ? (index[5] ? FLAGS_CLEAR : FLAGS_KEEP) : '0;
    carries = index[4] ? word_t'(index[3]) + word_t'(index[2]) : '0;
    value   = ones_add(flags, carries);
    if (index[4]) value = ones_add(value, ~word_t'(index[1:0]));
    return value;
  endfunction

  typedef word_t [127:0] fixed_table_t;

  function automatic fixed_table_t fixed_table();
    fixed_table_t table_values;
    for (int index = 0; index < 128; index++) table_values[index] = fixed_value(7'(index));
    return table_values;
  endfunction

  localparam fixed_table_t FIXED_TABLE = fixed_table();

  assign fixed_term = FIXED_TABLE[{
    origin_on, flags_clr_r, corr_en_r, i_add_sub, !INGRESS&&i_add_asym, wraps_r
  }];

  always_comb begin
    sum_term = '0;
    if (new_step_r || origin_pick || origin_second_r || trailer_pick || trailer_second_r) begin
      sum_term = sum_r;
    end
    if (field_pick && corr_en_r) begin
      sum_term = (sum_r & {WORD_W{i_add_plus}}) | (~sum_r & {WORD_W{i_add_sub}});
    end
    if (field_pick && origin_on) sum_term = sum_term | origin_words[4];
    sum_term = sum_term & {WORD_W{live}};
  end

  // The slot of the first originTimestamp word is picked once and kept, so
  // the header lane drives two gates here rather than one for every bit. The
  // editor's field selects read the same register late in the cycle.
  (* keep *) logic [1:0] origin_slots;

  assign origin_slots = {field_pick && origin_on && !upper_r, field_pick && origin_on && upper_r};

  always_comb begin
    terms = old_line;
    if (fold) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        terms[slot] = terms[slot] | i_operand[WORD_W*slot+:WORD_W];
      end
    end
    if (field_pick && asym_on && live) begin
      terms[1] = terms[1] | asym_low;
      terms[3] = terms[3] | asym_high;
    end
    if (origin_slots[0]) terms[0] = terms[0] | origin_words[3];
    if (origin_slots[1]) terms[2] = terms[2] | origin_words[3];
    if (new_step_r && live) begin
      if (origin_on) begin
        terms[0] = terms[0] | origin_words[2];
        terms[1] = terms[1] | origin_words[1];
        terms[2] = terms[2] | origin_words[0];
      end
      terms[3] = terms[3] | fixed_term;
    end
  end

  // ==========================================================================
  // Shared sum
  // ==========================================================================
  pair_t level1;
  pair_t level2;
  pair_t level3;
  word_t total;
  logic  total_ones;
  word_t sum_nxt;
  logic  sum_en;
  logic  pair_zero_r;
  logic  write_r;
  logic  split_r;
  logic  special;

  assign level1 = ones_csa(terms[0], terms[1], terms[2]);
  assign level2 = ones_csa(level1.sum, level1.carry, terms[3]);
  assign level3 = ones_csa(level2.sum, level2.carry, sum_term);
  assign total = ones_add(level3.sum, level3.carry);

  assign total_ones = &total;

  // Reference sums add ~m + m' for every edited word and give zero only when
  // each of those terms is zero. With no insert this is a correctionField
  // that was all ones and becomes zero, and then the delta is held as zero,
  // so that a trailer of 0xFFFF is kept as 0xFFFF.
  always_ff @(posedge i_clk) begin
    pair_zero_r <= i_corr_old_ones;
  end

  assign special = is_ipv6 && corr_en_r && !origin_en_r && pair_zero_r && i_corr_new == '0;

  // The IPv4 checksum is sent inverted, a computed zero as all ones. The
  // trailer is sent inverted, and swapped back at an odd lane.
  assign sum_en = fold || field_step || new_step_r || origin_first || origin_second ||
      trailer_first || trailer_second;

  always_comb begin
    sum_nxt = total;
    if (live && new_step_r && is_ipv4) sum_nxt = total_ones ? '1 : ~total;
    if (live && new_step_r && special) sum_nxt = '0;
    if (live && trailer_second_r) sum_nxt = lane_r[0] ? swap_word(~total) : ~total;
  end

  // The sum is a data bank. Every frame loads it at its fold step.
  agr_bank #(
      .WIDTH(WORD_W)
  ) u_sum_bank (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (sum_en),
      .i_d    (sum_nxt),
      .o_q    (sum_r)
  );

  // ==========================================================================
  // Writes
  // ==========================================================================
  // A scheduled write is dropped as soon as R5 leaves the frame data, so a
  // trailer beyond the frame end never lands in the next frame.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_r <= 1'b0;
      split_r <= 1'b0;
    end else begin
      write_r <= i_out_data && ((new_step_r && is_ipv4) || trailer_second || split_r);
      split_r <= trailer_second && lane_r == 3'd7;
    end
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
  assert property (o_csum_write |-> {1'b0, i_out_widx} == trailer_widx ||
                   {1'b0, i_out_widx} == trailer_widx + pos_t'(1));
  assert property (o_csum_write && is_ipv4 |-> {1'b0, i_out_widx} == trailer_widx);

  // a write is never carried past the end of its frame
  assert property (write_r && !i_out_data |=> !write_r && !o_csum_write);

  // the enables kept a cycle match the current ones at every step
  assert property (field_step || new_step_r || origin_first || origin_second || trailer_first ||
                   trailer_second |->
                   corr_en_r == i_corr_en && flags_clr_r == i_flags_clr &&
                   origin_en_r == i_origin_en && is_ipv4 == desc_ipv4 && is_ipv6 == desc_ipv6 &&
                   upper_r == i_desc.ptp_off[2] && lane_r == i_desc.csum_off[2:0]);

  // one step a cycle
  assert property ($onehot0(
      {fold, field_step, new_step_r, origin_first, origin_second || trailer_first, trailer_second}
  ));

  // A frame's sum starts from its own operand alone, whatever steps the
  // frame before left set. Sums are compared as residues, since zero has two
  // forms.
  word_t operand_low;
  word_t operand_high;
  word_t operand_fold;
  word_t operand_fold_r;
  logic  sum_is_operand;

  assign operand_low  = ones_add(i_operand[0+:WORD_W], i_operand[WORD_W+:WORD_W]);
  assign operand_high = ones_add(i_operand[2*WORD_W+:WORD_W], i_operand[3*WORD_W+:WORD_W]);
  assign operand_fold = ones_add(operand_low, operand_high);

  always_ff @(posedge i_clk) begin
    operand_fold_r <= operand_fold;
  end

  assign sum_is_operand = sum_r == operand_fold_r || (sum_r == '0 && &operand_fold_r) ||
      (&sum_r && operand_fold_r == '0);

  assert property (fold |=> sum_is_operand);

  // an insert adds no operand, so its first word can take the place of the sum
  assert property (field_step && origin_en_r |-> !i_add_plus && !i_add_sub);

  // the IPv4 checksum sits just ahead of the PTP header
  assert property (field_step && is_ipv4 |->
      i_desc.csum_off == loff_t'(i_desc.ptp_off) - loff_t'(2));

  // fields sit on even offsets from the UDP header
  assert property (field_step |-> i_desc.ptp_off[1:0] == 2'b10);
`endif

endmodule
