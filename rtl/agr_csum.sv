// ============================================================================
// agr_csum.sv: incremental UDP checksum update for edited fields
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
    // only the class, the checksum offset and the zero flag are read here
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
  localparam int CSUM_LEAD = 2;
  localparam int OLD_TERMS = 6;
  localparam int NEW_TERMS = 10;

  // lines of the delay that hold the checksum word and the two after it
  localparam int LINE_CSUM = 3;
  localparam int LINE_FLAGS = 2;
  localparam int LINE_LAST = 1;

  typedef logic [WORD_W-1:0] word_t;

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

  function automatic word_t ones_add(word_t a, word_t b);
    logic [WORD_W:0] total;
    total = {1'b0, a} + {1'b0, b};
    return total[WORD_W-1:0] + word_t'(total[WORD_W]);
  endfunction

  // network-order word in a slot of a line word
  function automatic word_t slot_word(logic [DATA_W-1:0] data, int slot);
    return {data[WORD_W*slot+:BYTE_W], data[WORD_W*slot+BYTE_W+:BYTE_W]};
  endfunction

  // ==========================================================================
  // Schedule
  // ==========================================================================
  widx_t              csum_widx;
  logic  [SLOT_W-1:0] csum_slot;
  logic               active;
  logic               old_step;
  logic               new_step_r;
  logic               write_r;

  assign csum_widx = i_desc.csum_off[LOFF_W-1:3];
  assign csum_slot = i_desc.csum_off[2:1];
  assign active = i_desc.cls == CLASS_IPV4 && !i_desc.csum_zero &&
      (i_corr_en || i_flags_clr || i_origin_en);

  // The old words are summed while the checksum word is in R3 and the new values join a cycle
  // later, so the value written two cycles on comes straight from a register.
  assign old_step = active && i_out_data && !i_out_sof &&
      {1'b0, i_out_widx} + (WIDX_W + 1)'(CSUM_LEAD) == {1'b0, csum_widx};

  // ==========================================================================
  // Old words
  // ==========================================================================
  word_t                  old_csum;
  logic                   old_two_step;
  word_t [CORR_WORDS-1:0] old_corr;
  word_t [ OLD_TERMS-1:0] old_terms;
  pair_t                  old_level1_a;
  pair_t                  old_level1_b;
  pair_t                  old_level2;
  pair_t                  old_level3;
  word_t                  old_sum;

  // correctionField takes the slots above the checksum in R2 and the rest of R1
  always_comb begin
    old_csum     = slot_word(i_line[LINE_CSUM].data, 0);
    old_two_step = i_line[LINE_FLAGS].data[TWO_STEP_BIT];
    for (int slot = 1; slot < SLOTS; slot++) begin
      if (csum_slot == SLOT_W'(slot)) begin
        old_csum     = slot_word(i_line[LINE_CSUM].data, slot);
        old_two_step = i_line[LINE_FLAGS].data[WORD_W*slot+TWO_STEP_BIT];
      end
    end
    for (int slot = 0; slot < SLOTS; slot++) begin
      old_corr[slot] = slot > csum_slot ? slot_word(i_line[LINE_FLAGS].data, slot) :
          slot_word(i_line[LINE_LAST].data, slot);
    end
  end

  always_comb begin
    old_terms[0] = ~old_csum;
    for (int index = 0; index < CORR_WORDS; index++) begin
      old_terms[index+1] = i_corr_en ? ~old_corr[index] : '0;
    end
    old_terms[OLD_TERMS-1] = i_flags_clr && old_two_step ? FLAGS_CLEAR_TERM : '0;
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
  word_t                 sum_r;
  word_t                 sum_nxt;

  assign origin_bits = {i_origin_new.sec, 2'b00, i_origin_new.nsec};

  always_comb begin
    for (int index = 0; index < CORR_WORDS; index++) begin
      new_terms[index] = i_corr_en ? i_corr_new[WORD_W*index+:WORD_W] : '0;
    end
    for (int index = 0; index < ORIGIN_WORDS; index++) begin
      new_terms[CORR_WORDS+index] = i_origin_en ? origin_bits[WORD_W*index+:WORD_W] : '0;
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

  always_comb begin
    sum_nxt = sum_r;
    if (old_step) sum_nxt = old_sum;
    else if (new_step_r) sum_nxt = csum_new;
  end

  // ==========================================================================
  // Registers
  // ==========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      new_step_r <= 1'b0;
      write_r    <= 1'b0;
    end else begin
      new_step_r <= old_step;
      write_r    <= new_step_r;
    end
  end

  always_ff @(posedge i_clk) begin
    sum_r <= sum_nxt;
  end

  assign o_csum_write = write_r && !i_cancel;
  assign o_csum_value = sum_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // the checksum word leaves two cycles after its old bytes were summed
  assert property (write_r |-> i_out_data && i_out_widx == csum_widx);
  assert property (old_step |=> !old_step ##1 !old_step);

  // enables and descriptor hold from the old sum to the write
  assert property (old_step |=> $stable(
      i_corr_en
  ) && $stable(
      i_flags_clr
  ) && $stable(
      i_origin_en
  ) && $stable(
      i_desc.csum_off
  ));

  // the checksum sits on an even line offset
  assert property (old_step |-> !i_desc.csum_off[0]);
`endif

endmodule
