// ============================================================================
// agr_fcs.sv: delta CRC-32 of the edits folded into the FCS
// ============================================================================
module agr_fcs
  import agr_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  gmii_word_t              i_old,
    // the terminate lanes 0..3 of R4 only
    /* verilator lint_off UNUSEDSIGNAL */
    input  gmii_word_t              i_next,
    /* verilator lint_on UNUSEDSIGNAL */
    input  gmii_word_t              i_edit,
    // new bytes of the FCS word, without the late byte-63 decision
    input  logic       [DATA_W-1:0] i_fold_data,
    input  logic       [ LANES-1:0] i_fold_lanes,
    // the edited lanes are read by the assertions only
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic       [ LANES-1:0] i_edit_mask,
    // only the data lanes of R6 are read
    input  gmii_word_t              i_last,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                    i_sof,
    input  logic                    i_force_error,
    output gmii_word_t              o_word
);

  // ==========================================================================
  // CRC-32 matrices
  // ==========================================================================
  localparam int CRC_W = 32;
  localparam int BYTE_W = 8;
  localparam int FCS_BYTES = 4;
  localparam logic [CRC_W-1:0] CRC_POLY = 32'hEDB8_8320;

  typedef logic [CRC_W-1:0] crc_t;
  typedef logic [LANES-1:0] lanes_t;
  typedef logic [$clog2(LANES)-1:0] lane_t;
  typedef crc_t [CRC_W-1:0] rows_t;

  // zero-byte advance
  function automatic crc_t crc_shift(crc_t state, int count);
    crc_t value;
    value = state;
    for (int step = 0; step < BYTE_W * count; step++) begin
      value = value[0] ? (value >> 1) ^ CRC_POLY : value >> 1;
    end
    return value;
  endfunction

  function automatic rows_t advance_rows(int count);
    rows_t rows;
    crc_t  column;
    rows = '0;
    for (int in_bit = 0; in_bit < CRC_W; in_bit++) begin
      column = crc_shift(crc_t'(1) << in_bit, count);
      for (int out_bit = 0; out_bit < CRC_W; out_bit++) rows[out_bit][in_bit] = column[out_bit];
    end
    return rows;
  endfunction

  function automatic crc_t advance(rows_t rows, crc_t state);
    crc_t result;
    for (int out_bit = 0; out_bit < CRC_W; out_bit++) result[out_bit] = ^(rows[out_bit] & state);
    return result;
  endfunction

  function automatic logic [DATA_W-1:0] lane_bits(lanes_t lanes);
    logic [DATA_W-1:0] bits;
    for (int lane = 0; lane < LANES; lane++) bits[BYTE_W*lane+:BYTE_W] = {BYTE_W{lanes[lane]}};
    return bits;
  endfunction

  localparam rows_t ADVANCE_1 = advance_rows(1);
  localparam rows_t ADVANCE_2 = advance_rows(2);
  localparam rows_t ADVANCE_4 = advance_rows(4);

  // ==========================================================================
  // Frame end
  // ==========================================================================
  lanes_t term_old;
  lanes_t term_next;
  lanes_t term_first;
  logic [1:0] term_lane;
  lane_t head_bytes;
  logic fold_high;
  logic fold_low;
  logic fold;
  logic tail_pending;
  logic open_r;
  logic open_nxt;
  logic tail_r;
  logic tail_nxt;
  logic tail_error_r;
  logic tail_error_nxt;
  logic sof_r;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      term_old[lane]  = i_old.ctrl[lane] && i_old.data[BYTE_W*lane+:BYTE_W] == CH_TERM;
      term_next[lane] = i_next.ctrl[lane] && i_next.data[BYTE_W*lane+:BYTE_W] == CH_TERM;
    end
  end

  // The FCS starts in this word when the terminate is in lanes 4..7 here or in lanes 0..3 of
  // the next word.
  assign fold_high = open_r && !i_sof && term_old[3:0] == '0 && term_old[7:4] != '0;
  assign fold_low = open_r && !i_sof && term_old == '0 && term_next[3:0] != '0;
  assign fold = fold_high || fold_low;

  always_comb begin
    term_lane = '0;
    for (int lane = FCS_BYTES - 1; lane >= 0; lane--) begin
      if (tail_r ? term_old[lane] : fold_high ? term_old[FCS_BYTES+lane] : term_next[lane]) begin
        term_lane = 2'(lane);
      end
    end
  end

  // data bytes ahead of the FCS, modulo four in the tail word
  assign head_bytes   = {fold_low, term_lane};
  assign tail_pending = fold_low && head_bytes != lane_t'(FCS_BYTES);
  assign term_first   = term_old & (~term_old + lanes_t'(1));

  // ==========================================================================
  // Edit pattern
  // ==========================================================================
  // Outside the FCS word every lane enters with its old byte, and R6 brings
  // the new bytes a cycle later. Unedited lanes cancel, so no mask is needed.
  // The FCS word takes its new bytes here from the editor's early copy, which
  // leaves out the late byte-63 decision to keep the entering word off the
  // fold. Only register bytes share a word with the FCS, long after byte 63.
  logic [DATA_W-1:0] fold_bits;
  logic [DATA_W-1:0] fold_word;
  logic [DATA_W-1:0] pattern;
  crc_t              late_low;
  crc_t              late_high;

  assign fold_bits = lane_bits(i_fold_lanes);
  assign fold_word = (i_old.data & ~fold_bits) | (i_fold_data & fold_bits);
  assign pattern   = fold ? i_old.data ^ fold_word : i_old.data;
  assign late_low  = i_last.data[CRC_W-1:0];
  assign late_high = i_last.data[DATA_W-1:CRC_W];

  // ==========================================================================
  // Accumulator
  // ==========================================================================
  // The register holds the state through the last word one four-byte advance
  // short, without the new bytes of that word. It counts as zero in the
  // cycle after a start word.
  crc_t crc_r;
  crc_t crc_nxt;
  crc_t state;
  crc_t head;
  crc_t body;

  assign state = sof_r ? '0 : crc_r ^ advance(ADVANCE_4, late_low) ^ late_high;
  assign head  = advance(ADVANCE_4, state) ^ pattern[CRC_W-1:0];
  assign body  = advance(ADVANCE_4, head) ^ pattern[DATA_W-1:CRC_W];

  // ==========================================================================
  // FCS fold
  // ==========================================================================
  // The delta is advanced over the data bytes of the FCS word and rotated so
  // that its byte n lies in lane n plus the head bytes, modulo four. The FCS
  // lanes of this word take it in place, and the tail word does the same from
  // the body kept in the register.
  crc_t                folded;
  crc_t                advanced;
  crc_t                delta;
  crc_t                rotated;
  lanes_t              flip_lanes;
  logic   [DATA_W-1:0] flip_bits;
  lanes_t              error_lanes;

  always_comb begin
    if (tail_r) folded = crc_r;
    else if (head_bytes[2]) folded = body;
    else folded = head;
  end

  assign advanced = head_bytes[1] ? advance(ADVANCE_2, folded) : folded;
  assign delta    = head_bytes[0] ? advance(ADVANCE_1, advanced) : advanced;
  assign rotated  = crc_t'({delta, delta} << (BYTE_W * head_bytes[1:0]) >> CRC_W);

  always_comb begin
    flip_lanes = '0;
    if (fold) flip_lanes = lanes_t'({FCS_BYTES{1'b1}}) << head_bytes;
    else if (tail_r) flip_lanes = term_first - lanes_t'(1);
    flip_lanes = flip_lanes & ~i_edit.ctrl;
  end

  assign flip_bits = {rotated, rotated} & lane_bits(flip_lanes);

  // error character on the last FCS byte
  always_comb begin
    error_lanes = '0;
    if (fold && !tail_pending && i_force_error) error_lanes[head_bytes+lane_t'(3)] = 1'b1;
    if (tail_r && tail_error_r) error_lanes = term_first >> 1;
  end

  always_comb begin
    o_word.ctrl = i_edit.ctrl | error_lanes;
    o_word.data = i_edit.data ^ flip_bits;
    for (int lane = 0; lane < LANES; lane++) begin
      if (error_lanes[lane]) o_word.data[BYTE_W*lane+:BYTE_W] = CH_ERROR;
    end
  end

  // ==========================================================================
  // Registers
  // ==========================================================================
  assign crc_nxt = body;

  assign open_nxt = i_sof || (open_r && !fold && term_old == '0);
  assign tail_nxt = tail_pending;
  assign tail_error_nxt = tail_pending && i_force_error;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r       <= 1'b0;
      tail_r       <= 1'b0;
      tail_error_r <= 1'b0;
      sof_r        <= 1'b0;
    end else begin
      open_r       <= open_nxt;
      tail_r       <= tail_nxt;
      tail_error_r <= tail_error_nxt;
      sof_r        <= i_sof;
    end
  end

  always_ff @(posedge i_clk) begin
    crc_r <= crc_nxt;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  logic [DATA_W-1:0] edit_bits;
  lanes_t            data_lanes;

  assign edit_bits  = lane_bits(i_edit_mask);
  assign data_lanes = ~(lanes_t'('1) << head_bytes);

  // edits on data lanes only
  assert property ((i_edit_mask & i_edit.ctrl) == '0);
  assert property (i_edit.ctrl == i_old.ctrl);
  assert property (((i_edit.data ^ i_old.data) & ~edit_bits) == '0);

  // R6 holds the word built here, except on edited lanes
  assert property ($past(
      i_rst_n
  ) |-> ((i_last.data ^ $past(
      o_word.data
  )) & ~lane_bits(
      $past(i_edit_mask)
  )) == '0);

  // An edited lane may take its new byte behind this unit, on its way to R6.
  // Such a lane passed here unedited and outside the FCS.
  assert property ($past(
      i_rst_n
  ) |-> ((i_last.data ^ $past(
      o_word.data
  )) & $past(
      flip_bits | (i_edit.data ^ i_old.data)
  )) == '0);

  // the early copy matches the edit word in the FCS word
  assert property (fold |-> fold_word == i_edit.data);

  // FCS and tail never edited
  assert property (fold |-> (i_edit_mask & ~data_lanes) == '0);
  assert property (tail_r |-> i_edit_mask == '0);

  // tail terminate in lanes 1..3
  assert property (tail_r |-> term_old[3:1] != '0 && !term_old[0]);
  assert property ($onehot0(error_lanes));
`endif

endmodule
