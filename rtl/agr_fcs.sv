// ============================================================================
// agr_fcs.sv: delta CRC-32 of the edits folded into the FCS
// ============================================================================
module agr_fcs
  import agr_pkg::*;
(
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  gmii_word_t       i_old,
    input  gmii_word_t       i_next,
    input  gmii_word_t       i_edit,
    input  logic       [7:0] i_edit_mask,
    // only the data lanes of R6 are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  gmii_word_t       i_last,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic             i_sof,
    input  logic             i_force_error,
    output gmii_word_t       o_word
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
  typedef crc_t [CRC_W-1:0] rows32_t;
  typedef logic [CRC_W-1:0][DATA_W-1:0] rows64_t;

  // zero-byte advance, backwards for a negative count
  function automatic crc_t crc_shift(crc_t state, int count);
    crc_t value;
    value = state;
    for (int step = 0; step < BYTE_W * count; step++) begin
      value = value[0] ? (value >> 1) ^ CRC_POLY : value >> 1;
    end
    for (int step = 0; step < -BYTE_W * count; step++) begin
      value = value[CRC_W-1] ? ((value ^ CRC_POLY) << 1) | crc_t'(1) : value << 1;
    end
    return value;
  endfunction

  // advance matrix rows
  function automatic rows32_t advance_rows(int count);
    rows32_t rows;
    crc_t    column;
    rows = '0;
    for (int in_bit = 0; in_bit < CRC_W; in_bit++) begin
      column = crc_shift(crc_t'(1) << in_bit, count);
      for (int out_bit = 0; out_bit < CRC_W; out_bit++) rows[out_bit][in_bit] = column[out_bit];
    end
    return rows;
  endfunction

  // data word matrix rows, lane 0 first
  function automatic rows64_t word_rows(int extra);
    rows64_t rows;
    crc_t    column;
    rows = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      for (int bit_index = 0; bit_index < BYTE_W; bit_index++) begin
        column = crc_shift(crc_t'(1) << bit_index, LANES - lane + extra);
        for (int out_bit = 0; out_bit < CRC_W; out_bit++) begin
          rows[out_bit][BYTE_W*lane+bit_index] = column[out_bit];
        end
      end
    end
    return rows;
  endfunction

  function automatic crc_t apply32(rows32_t rows, crc_t vector);
    crc_t result;
    for (int out_bit = 0; out_bit < CRC_W; out_bit++) result[out_bit] = ^(rows[out_bit] & vector);
    return result;
  endfunction

  function automatic crc_t apply64(rows64_t rows, logic [DATA_W-1:0] vector);
    crc_t result;
    for (int out_bit = 0; out_bit < CRC_W; out_bit++) result[out_bit] = ^(rows[out_bit] & vector);
    return result;
  endfunction

  function automatic logic [DATA_W-1:0] lane_bits(lanes_t lanes);
    logic [DATA_W-1:0] bits;
    for (int lane = 0; lane < LANES; lane++) bits[BYTE_W*lane+:BYTE_W] = {BYTE_W{lanes[lane]}};
    return bits;
  endfunction

  localparam rows32_t ADVANCE_WORD = advance_rows(LANES);
  localparam rows32_t ADVANCE_1 = advance_rows(1);
  localparam rows32_t ADVANCE_2 = advance_rows(2);
  localparam rows32_t ADVANCE_3 = advance_rows(3);
  localparam rows32_t ADVANCE_4 = advance_rows(4);
  localparam rows64_t NEW_WORD = word_rows(0);
  localparam rows64_t OLD_WORD = word_rows(-LANES);

  // ==========================================================================
  // Frame end
  // ==========================================================================
  lanes_t term_old;
  lanes_t term_next;
  lanes_t lanes_before;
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
      if (fold_high ? term_old[FCS_BYTES+lane] : term_next[lane]) term_lane = 2'(lane);
    end
  end

  // data bytes ahead of the FCS
  assign head_bytes   = {fold_low, term_lane};
  assign lanes_before = lanes_t'((9'd1 << head_bytes) - 9'd1);
  assign tail_pending = fold_low && head_bytes != lane_t'(FCS_BYTES);

  // ==========================================================================
  // Accumulator
  // ==========================================================================
  logic   [DATA_W-1:0] edit_bits;
  logic   [DATA_W-1:0] pattern;
  logic   [DATA_W-1:0] last_new;
  lanes_t              mask_r;
  lanes_t              mask_nxt;
  crc_t                crc_r;
  crc_t                crc_nxt;
  crc_t                advanced;

  assign edit_bits = lane_bits(i_edit_mask);
  assign pattern   = (i_old.data ^ i_edit.data) & edit_bits;
  assign mask_nxt  = i_edit_mask & {LANES{!i_sof}};
  assign last_new  = i_last.data & lane_bits(mask_r);

  // The register holds old bytes of the last word one advance short, so that their new bytes can
  // join a cycle later from R6. No adder output of the edit then feeds a matrix.
  assign advanced  = apply32(ADVANCE_WORD, crc_r) ^ apply64(NEW_WORD, last_new);

  // ==========================================================================
  // FCS fold
  // ==========================================================================
  logic   [DATA_W-1:0] fold_pattern;
  crc_t                head;
  crc_t                body;
  crc_t                delta;
  crc_t                tail_delta;
  logic   [DATA_W-1:0] fold_bits;
  logic   [DATA_W-1:0] flip_bits;
  lanes_t              error_lanes;
  lanes_t              term_first;

  // The FCS word folds its own new bytes as they arrive, because only originTimestamp or trailer
  // bytes from registers can share a word with the FCS. Up to four bytes are taken into the state
  // before one advance.
  assign fold_pattern = pattern & lane_bits(lanes_before);
  assign head = advanced ^ fold_pattern[CRC_W-1:0];
  assign body = head_bytes[2] ? apply32(ADVANCE_4, head) ^ fold_pattern[DATA_W-1:CRC_W] : head;

  always_comb begin
    unique case (head_bytes[1:0])
      2'd1:    delta = apply32(ADVANCE_1, body);
      2'd2:    delta = apply32(ADVANCE_2, body);
      2'd3:    delta = apply32(ADVANCE_3, body);
      default: delta = body;
    endcase
  end

  // split FCS tail
  assign fold_bits  = DATA_W'({{CRC_W{1'b0}}, delta} << (BYTE_W * head_bytes));
  assign tail_delta = delta >> (BYTE_W * (FCS_BYTES - int'(head_bytes[1:0])));

  always_comb begin
    flip_bits = '0;
    if (fold) flip_bits = fold_bits;
    else if (tail_r) flip_bits = DATA_W'(crc_r);
  end

  // error character on the last FCS byte
  assign term_first = term_old & (~term_old + lanes_t'(1));

  always_comb begin
    error_lanes = '0;
    if (fold && !tail_pending && i_force_error) error_lanes[head_bytes+lane_t'(3)] = 1'b1;
    if (tail_r && tail_error_r) error_lanes = term_first >> 1;
  end

  always_comb begin
    o_word.ctrl = i_edit.ctrl | error_lanes;
    o_word.data = i_edit.data ^ (flip_bits & ~lane_bits(i_edit.ctrl));
    for (int lane = 0; lane < LANES; lane++) begin
      if (error_lanes[lane]) o_word.data[BYTE_W*lane+:BYTE_W] = CH_ERROR;
    end
  end

  // ==========================================================================
  // Registers
  // ==========================================================================
  // cleared at a start, FCS tail after the fold
  always_comb begin
    if (i_sof) crc_nxt = '0;
    else if (fold) crc_nxt = tail_delta;
    else crc_nxt = advanced ^ apply64(OLD_WORD, i_old.data & edit_bits);
  end

  assign open_nxt = i_sof || (open_r && !fold && term_old == '0);
  assign tail_nxt = tail_pending;
  assign tail_error_nxt = tail_pending && i_force_error;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r       <= 1'b0;
      tail_r       <= 1'b0;
      tail_error_r <= 1'b0;
    end else begin
      open_r       <= open_nxt;
      tail_r       <= tail_nxt;
      tail_error_r <= tail_error_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    crc_r  <= crc_nxt;
    mask_r <= mask_nxt;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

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
      mask_r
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

  // FCS and tail never edited
  assert property (fold |-> (i_edit_mask & ~lanes_before) == '0);
  assert property (tail_r |-> i_edit_mask == '0);

  // tail terminate in lanes 1..3
  assert property (tail_r |-> term_old[3:1] != '0 && !term_old[0]);
  assert property ($onehot0(error_lanes));
`endif

endmodule
