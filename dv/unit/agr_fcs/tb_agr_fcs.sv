// ============================================================================
// tb_agr_fcs.sv: random frames and edits against a bitwise CRC-32
// ============================================================================
module tb_agr_fcs;
  import agr_pkg::*;

  localparam int FRAMES = 800;
  localparam int MIN_LENGTH = 64;
  localparam int MAX_LENGTH = 200;
  localparam int FCS_BYTES = 4;
  localparam int PREAMBLE_BYTES = 7;
  localparam int MAX_REPORTS = 10;
  localparam logic [31:0] CRC_POLY = 32'hEDB8_8320;
  localparam int FIRST_DIRECT_LANE = 4;

  typedef byte unsigned bytes_t[$];

  // ==========================================================================
  // Unit
  // ==========================================================================
  logic              clk;
  logic              rst_n;
  gmii_word_t        old_word;
  gmii_word_t        next_word;
  gmii_word_t        ahead_word;
  logic       [ 7:0] term_lanes;
  gmii_word_t        edit_word;
  gmii_word_t        out_word;
  gmii_word_t        last_word;
  logic       [ 7:0] edit_mask;
  logic              sof;
  logic              force_error;
  logic       [ 7:0] direct_mask;
  gmii_word_t        direct_word;
  logic       [ 7:0] late_mask;
  logic       [ 7:0] fold_lanes;
  logic       [63:0] fold_data;

  agr_fcs dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_old        (old_word),
      .i_term_old   (term_lanes),
      .i_next       (next_word),
      .i_ahead_n    (~ahead_word),
      .i_edit       (edit_word),
      .i_edit_mask  (edit_mask),
      .i_fold_data  (fold_data),
      .i_fold_lanes (fold_lanes),
      .i_last       (last_word),
      .i_sof        (sof),
      .i_force_error(force_error),
      .o_word       (out_word)
  );

  // terminate lanes of the old word, as the frame tracker gives them
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      term_lanes[lane] = old_word.ctrl[lane] && old_word.data[8*lane+:8] == CH_TERM;
    end
  end

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // R6 of the path: the registered output word, idles in reset. A direct
  // byte passes the unit unedited and takes its new value on the way to R6,
  // as the L2 correction sum does in the path.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_word <= GMII_IDLE;
    end else begin
      last_word <= out_word;
      for (int lane = 0; lane < LANES; lane++) begin
        if (direct_mask[lane]) last_word.data[8*lane+:8] <= direct_word.data[8*lane+:8];
      end
    end
  end

  // ==========================================================================
  // Random numbers
  // ==========================================================================
  `include "agr_tb_random.svh"

  // ==========================================================================
  // Reference CRC-32
  // ==========================================================================
  function automatic logic [31:0] crc32(bytes_t frame);
    logic [31:0] crc;
    crc = '1;
    foreach (frame[index]) begin
      crc ^= 32'(frame[index]);
      for (int step = 0; step < 8; step++) crc = crc[0] ? (crc >> 1) ^ CRC_POLY : crc >> 1;
    end
    return ~crc;
  endfunction

  // ==========================================================================
  // Byte stream
  // ==========================================================================
  byte unsigned stream_old        [$];
  byte unsigned stream_new        [$];
  byte unsigned stream_expect     [$];
  bit           stream_ctrl       [$];
  bit           stream_expect_ctrl[$];
  bit           stream_edit       [$];
  bit           stream_direct     [$];
  bit           stream_late       [$];
  bit           stream_stale      [$];
  int           frame_start_word  [$];
  bit           frame_force       [$];
  bit           frame_good        [$];

  // coverage
  int           term_seen         [2] [8];
  int           fcs_word_edits    [8];
  int           forced_tails;
  int           bad_frames;
  int           direct_bytes;
  int           late_bytes;
  int           late_flags;
  int           stale_frames;

  function automatic void push_byte(bit ctrl, byte unsigned old_value, byte unsigned new_value,
                                    bit edited, bit expect_ctrl, byte unsigned expect_value,
                                    bit direct = 1'b0, bit late = 1'b0, bit stale = 1'b0);
    stream_direct.push_back(direct);
    stream_late.push_back(late);
    stream_stale.push_back(stale);
    stream_ctrl.push_back(ctrl);
    stream_old.push_back(old_value);
    stream_new.push_back(new_value);
    stream_edit.push_back(edited);
    stream_expect_ctrl.push_back(expect_ctrl);
    stream_expect.push_back(expect_value);
  endfunction

  function automatic void push_idle();
    push_byte(1'b1, CH_IDLE, CH_IDLE, 1'b0, 1'b1, CH_IDLE);
  endfunction

  function automatic void push_frame();
    bytes_t        frame_old;
    bytes_t        frame_new;
    bit            edited        [$];
    bit            direct_wanted [$];
    bit            late_wanted   [$];
    bit            direct;
    bit            late;
    int            flag_index;
    int            fcs_word;
    bit            direct_region;
    bit            late_region;
    bit            stale_frame;
    int            stale_first;
    int            stale_span;
    int            data_length;
    int            regions;
    int            first;
    int            span;
    int            head;
    int            start_lane;
    int            term_lane;
    logic   [31:0] crc_old;
    logic   [31:0] crc_new;
    logic   [31:0] fcs_in;
    logic   [31:0] fcs_out;
    bit            force_flag;
    bit            good;

    // gap, then a start in lane 0 or lane 4
    while (stream_ctrl.size() % 4 != 0) push_idle();
    for (int group = pick(0, 3) + (pick(0, 7) == 0 ? 8 : 0); group > 0; group--) begin
      repeat (4) push_idle();
    end
    start_lane = stream_ctrl.size() % 8;
    frame_start_word.push_back(stream_ctrl.size() / 8);

    data_length = pick(MIN_LENGTH, MAX_LENGTH) - FCS_BYTES;
    for (int index = 0; index < data_length; index++) begin
      frame_old.push_back(8'(next_random()));
      edited.push_back(1'b0);
      direct_wanted.push_back(1'b0);
      late_wanted.push_back(1'b0);
    end

    // edit regions, often just ahead of the FCS
    regions = pick(0, 4);
    for (int region = 0; region < regions; region++) begin
      if (pick(0, 2) == 0) first = data_length - pick(1, 12);
      else first = pick(0, data_length - 1);
      span = pick(1, 10);
      direct_region = pick(0, 2) == 0;
      late_region = !direct_region && pick(0, 2) == 0;
      for (int index = first; index < first + span && index < data_length; index++) begin
        edited[index] = 1'b1;
        direct_wanted[index] = direct_region;
        late_wanted[index] = late_region;
      end
    end
    foreach (frame_old[index]) begin
      frame_new.push_back(edited[index] ? 8'(next_random()) : frame_old[index]);
    end

    // A late flag edit changes the twoStepFlag bit alone.
    flag_index = pick(0, 3) == 0 ? pick(0, data_length - 1) : -1;
    if (flag_index >= 0 && !edited[flag_index]) begin
      edited[flag_index] = 1'b1;
      late_wanted[flag_index] = 1'b1;
      frame_new[flag_index] = frame_old[flag_index] ^ 8'(1 << TWO_STEP_BIT);
    end

    // A frame without an edit may still show fields in the early copy, as
    // one that ends before byte 63 does.
    stale_frame = 1'b1;
    foreach (edited[index]) stale_frame &= !edited[index];
    stale_frame &= pick(0, 1) == 0;
    stale_first = pick(0, data_length - 1);
    stale_span  = pick(1, 12);
    stale_frames += stale_frame ? 1 : 0;

    crc_old = crc32(frame_old);
    crc_new = crc32(frame_new);
    good = pick(0, 4) != 0;
    fcs_in = good ? crc_old : crc_old ^ (next_random() | 32'h1);
    fcs_out = fcs_in ^ crc_old ^ crc_new;
    force_flag = pick(0, 5) == 0;
    frame_force.push_back(force_flag);
    frame_good.push_back(good);
    bad_frames += good ? 0 : 1;

    // start, preamble, SFD
    push_byte(1'b1, CH_START, CH_START, 1'b0, 1'b1, CH_START);
    repeat (PREAMBLE_BYTES - 1) push_byte(1'b0, PREAMBLE, PREAMBLE, 1'b0, 1'b0, PREAMBLE);
    push_byte(1'b0, SFD, SFD, 1'b0, 1'b0, SFD);

    // data, then FCS with the error character in its last byte when forced
    // Direct bytes lie in lanes 4 to 7 of a word that holds no FCS byte. Late
    // bytes miss the early copy and keep to the same words, in lanes 4 to 7 or
    // as the flag bit in lane 0.
    head = (stream_ctrl.size() + data_length) % 8;
    fcs_word = (stream_ctrl.size() + data_length) / 8;
    foreach (frame_old[index]) begin
      direct = edited[index] && direct_wanted[index] &&
          (stream_ctrl.size() % 8) >= FIRST_DIRECT_LANE && (stream_ctrl.size() / 8) < fcs_word;
      late = edited[index] && late_wanted[index] && (stream_ctrl.size() / 8) < fcs_word &&
          ((stream_ctrl.size() % 8) >= FIRST_DIRECT_LANE || ((stream_ctrl.size() % 8) == 0 &&
           (frame_old[index] ^ frame_new[index]) == 8'(1 << TWO_STEP_BIT)));
      direct_bytes += direct ? 1 : 0;
      late_bytes += late ? 1 : 0;
      late_flags += late && (stream_ctrl.size() % 8) < FIRST_DIRECT_LANE ? 1 : 0;
      push_byte(1'b0, frame_old[index], frame_new[index], edited[index], 1'b0, frame_new[index],
                direct, late,
                stale_frame && index >= stale_first && index < stale_first + stale_span);
      if (edited[index] && index >= data_length - head) fcs_word_edits[head]++;
    end
    for (int index = 0; index < FCS_BYTES; index++) begin
      if (index == FCS_BYTES - 1 && force_flag) begin
        push_byte(1'b0, fcs_in[8*index+:8], fcs_in[8*index+:8], 1'b0, 1'b1, CH_ERROR);
      end else begin
        push_byte(1'b0, fcs_in[8*index+:8], fcs_in[8*index+:8], 1'b0, 1'b0, fcs_out[8*index+:8]);
      end
    end
    term_lane = stream_ctrl.size() % 8;
    term_seen[start_lane/4][term_lane] += 1;
    if (force_flag && term_lane inside {[1 : 3]}) forced_tails++;
    push_byte(1'b1, CH_TERM, CH_TERM, 1'b0, 1'b1, CH_TERM);
  endfunction

  // ==========================================================================
  // Words
  // ==========================================================================
  function automatic gmii_word_t stream_word(int word, bit use_new);
    gmii_word_t result;
    result = GMII_IDLE;
    if (8 * word + 7 < stream_ctrl.size()) begin
      for (int lane = 0; lane < LANES; lane++) begin
        result.ctrl[lane] = stream_ctrl[8*word+lane];
        result.data[8*lane+:8] = use_new ? stream_new[8*word+lane] : stream_old[8*word+lane];
      end
    end
    return result;
  endfunction

  function automatic gmii_word_t expect_word(int word);
    gmii_word_t result;
    for (int lane = 0; lane < LANES; lane++) begin
      result.ctrl[lane] = stream_expect_ctrl[8*word+lane];
      result.data[8*lane+:8] = stream_direct[8*word+lane] ? stream_old[8*word+lane] :
          stream_expect[8*word+lane];
    end
    return result;
  endfunction

  // ==========================================================================
  // Output frames
  // ==========================================================================
  byte unsigned out_bytes[$];
  bit           out_ctrl [$];

  function automatic int check_output_frames();
    bytes_t        data;
    int            frame;
    int            index;
    int            errors;
    logic   [31:0] fcs;
    frame  = 0;
    errors = 0;
    index  = 0;
    while (index < out_bytes.size()) begin
      if (out_ctrl[index] && out_bytes[index] == CH_START) begin
        data.delete();
        index += PREAMBLE_BYTES + 1;
        while (index < out_bytes.size() && !out_ctrl[index]) begin
          data.push_back(out_bytes[index]);
          index++;
        end
        if (frame < frame_good.size() && frame_good[frame] && !frame_force[frame]) begin
          fcs = {data[$], data[$-1], data[$-2], data[$-3]};
          repeat (FCS_BYTES) void'(data.pop_back());
          if (crc32(data) != fcs) begin
            $error("frame %0d leaves with a bad FCS %08x, CRC-32 of its data is %08x", frame, fcs,
                   crc32(data));
            errors++;
          end
        end
        frame++;
      end else begin
        index++;
      end
    end
    if (frame != FRAMES) begin
      $error("%0d frames left the unit, %0d entered", frame, FRAMES);
      errors++;
    end
    return errors;
  endfunction

  // ==========================================================================
  // Run
  // ==========================================================================
  int         words;
  int         next_frame;
  int         errors;
  gmii_word_t expected;

  initial begin
    seed_random();
    errors = 0;
    next_frame = 0;
    forced_tails = 0;
    bad_frames = 0;
    direct_bytes = 0;
    late_bytes = 0;
    late_flags = 0;
    stale_frames = 0;

    // reference self-check
    if (crc32(
            '{8'h31, 8'h32, 8'h33, 8'h34, 8'h35, 8'h36, 8'h37, 8'h38, 8'h39}
        ) != 32'hCBF4_3926) begin
      $fatal(1, "reference CRC-32 is wrong");
    end

    repeat (16) push_idle();
    for (int frame = 0; frame < FRAMES; frame++) push_frame();
    while (stream_ctrl.size() % 8 != 0) push_idle();
    repeat (16) push_idle();
    words       = stream_ctrl.size() / 8;

    rst_n       = 1'b0;
    old_word    = GMII_IDLE;
    next_word   = GMII_IDLE;
    ahead_word  = GMII_IDLE;
    edit_word   = GMII_IDLE;
    edit_mask   = '0;
    sof         = 1'b0;
    force_error = 1'b0;
    direct_mask = '0;
    direct_word = GMII_IDLE;
    late_mask   = '0;
    fold_lanes  = '0;
    fold_data   = '0;
    repeat (4) @(posedge clk);

    for (int word = 0; word < words; word++) begin
      @(negedge clk);
      rst_n       = 1'b1;
      old_word    = stream_word(word, 1'b0);
      next_word   = stream_word(word + 1, 1'b0);
      ahead_word  = stream_word(word + 2, 1'b0);
      edit_word   = stream_word(word, 1'b1);
      direct_word = edit_word;
      fold_data   = edit_word.data;
      for (int lane = 0; lane < LANES; lane++) begin
        edit_mask[lane]   = stream_edit[8*word+lane];
        direct_mask[lane] = 8 * word + lane < stream_direct.size() && stream_direct[8*word+lane];
        late_mask[lane]   = 8 * word + lane < stream_late.size() && stream_late[8*word+lane];
        // the early copy holds a stale sum on direct lanes
        if (direct_mask[lane]) begin
          edit_word.data[8*lane+:8] = old_word.data[8*lane+:8];
          fold_data[8*lane+:8] = 8'(next_random());
        end
        if (8 * word + lane < stream_stale.size() && stream_stale[8*word+lane]) begin
          fold_data[8*lane+:8] = 8'(next_random());
        end
      end
      fold_lanes = edit_mask & ~late_mask & ~direct_mask;
      sof = (old_word.ctrl[0] && old_word.data[7:0] == CH_START) ||
          (old_word.ctrl[4] && old_word.data[39:32] == CH_START);
      while (next_frame < frame_start_word.size() && frame_start_word[next_frame] <= word) begin
        force_error = frame_force[next_frame];
        next_frame++;
      end
      #2;
      expected = expect_word(word);
      // the output frames are read as they leave R6, direct bytes included
      for (int lane = 0; lane < LANES; lane++) begin
        out_ctrl.push_back(out_word.ctrl[lane]);
        out_bytes.push_back(
            direct_mask[lane] ? direct_word.data[8*lane+:8] : out_word.data[8*lane+:8]);
      end
      if (out_word !== expected) begin
        if (errors < MAX_REPORTS) begin
          $error("word %0d: out ctrl %02x data %016x, expected ctrl %02x data %016x", word,
                 out_word.ctrl, out_word.data, expected.ctrl, expected.data);
        end
        errors++;
      end
    end

    errors += check_output_frames();

    // coverage of the frame layouts
    for (int start = 0; start < 2; start++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (term_seen[start][lane] == 0) begin
          $error("no frame with start lane %0d and terminate lane %0d", 4 * start, lane);
          errors++;
        end
      end
    end
    for (int head = 1; head < LANES; head++) begin
      if (fcs_word_edits[head] == 0) begin
        $error("no edit in an FCS word with %0d data bytes", head);
        errors++;
      end
    end
    if (direct_bytes == 0 || late_bytes == 0 || late_flags == 0 || stale_frames == 0) begin
      $error("no direct byte, late byte, late flag bit or stale early copy");
      errors++;
    end
    if (forced_tails == 0 || bad_frames == 0) begin
      $error("no forced error on a split FCS or no frame with a bad FCS");
      errors++;
    end

    if (errors != 0) $fatal(1, "%0d mismatches", errors);
    $display("TEST PASSED tb_agr_fcs");
    $finish;
  end

endmodule
