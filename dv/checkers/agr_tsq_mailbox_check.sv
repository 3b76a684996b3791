// ============================================================================
// agr_tsq_mailbox_check.sv: mailbox entries delivered once and in order
// ============================================================================
// only the fields that the mailbox carries are compared
/* verilator lint_off UNUSEDSIGNAL */
module agr_tsq_mailbox_check
  import agr_pkg::*;
#(
    parameter int LOG_DEPTH = 256,
    parameter int QUIET     = 16,
    parameter int WINDOW    = 16
) (
    input logic        i_rx_clk,
    input logic        i_rx_rst_n,
    input logic        i_ts_valid,
    input frame_desc_t i_ts_desc,
    input corr_t       i_ts_corr,
    input epoch_t      i_ts_epoch,
    input logic        i_clk,
    input logic        i_rst_n,
    input logic        o_valid,
    input tsq_tag_t    o_tag_n,
    input corr_t       o_corr_n,
    input epoch_t      o_epoch_n,
    input logic        i_take,
    input logic        o_drop
);
  /* verilator lint_on UNUSEDSIGNAL */

  localparam int OPERAND_LSB = 8;
  localparam int OPERAND_W = 32;

  typedef struct packed {
    logic [1:0]           msg_type;
    logic [7:0]           domain;
    logic [15:0]          seq_id;
    logic [OPERAND_W-1:0] operand;
    epoch_t               epoch;
  } entry_t;

  entry_t in_entry;
  entry_t out_entry;

  assign in_entry = entry_t'{
          msg_type: i_ts_desc.msg_type[1:0],
          domain: i_ts_desc.domain,
          seq_id: i_ts_desc.seq_id,
          operand: i_ts_corr[OPERAND_LSB+:OPERAND_W],
          epoch: i_ts_epoch
      };

  assign out_entry = entry_t'{
          msg_type: ~o_tag_n.msg_type,
          domain: ~o_tag_n.domain,
          seq_id: ~o_tag_n.seq_id,
          operand: ~o_corr_n[OPERAND_LSB+:OPERAND_W],
          epoch: ~o_epoch_n
      };

  // ==========================================================================
  // Offered entries, receive side
  // ==========================================================================
  // An entry offered during a reset of either side or within WINDOW cycles
  // after it may be lost without a drop count, and is marked loose.
  entry_t      offered    [LOG_DEPTH];
  logic        loose      [LOG_DEPTH];
  int unsigned offers = 0;
  int unsigned rx_settled = 0;
  int unsigned rx_quiet = 0;
  int unsigned core_settled = 0;
  int unsigned delivered_next = 0;

  always_ff @(posedge i_rx_clk) begin
    if (!i_rx_rst_n || !i_rst_n) begin
      rx_settled <= 0;
    end else if (rx_settled < WINDOW) begin
      rx_settled <= rx_settled + 1;
    end

    if (i_ts_valid || !i_rx_rst_n || !i_rst_n) begin
      rx_quiet <= 0;
    end else if (rx_quiet < QUIET) begin
      rx_quiet <= rx_quiet + 1;
    end

    if (i_ts_valid) begin
      if (offers - delivered_next >= LOG_DEPTH) begin
        $fatal(1, "agr_tsq_mailbox_check: more than %0d entries open", LOG_DEPTH);
      end
      offered[offers%LOG_DEPTH] <= in_entry;
      loose[offers%LOG_DEPTH] <= !i_rx_rst_n || !i_rst_n || rx_settled < WINDOW ||
          core_settled < WINDOW;
      offers <= offers + 1;
    end
  end

  // ==========================================================================
  // Taken entries, core side
  // ==========================================================================
  // A taken entry must match an offered one after the entry taken last. The
  // offers passed over on the way are lost, and every lost entry that is not
  // loose must be counted by o_drop.
  int unsigned loose_below = 0;
  int unsigned core_quiet = 0;
  int unsigned lost_strict = 0;
  int unsigned lost_loose = 0;
  int unsigned drops = 0;
  logic        match_found;
  int unsigned match_index;
  int unsigned skip_strict;
  int unsigned skip_loose;
  int unsigned tail_strict;
  int unsigned tail_loose;
  logic        idle;

  function automatic logic is_loose(input int unsigned index);
    return index < loose_below || loose[index%LOG_DEPTH];
  endfunction

  always_comb begin
    match_found = 1'b0;
    match_index = delivered_next;
    skip_strict = 0;
    skip_loose  = 0;
    tail_strict = 0;
    tail_loose  = 0;
    for (int unsigned step = 0; step < LOG_DEPTH; step++) begin
      if (delivered_next + step < offers) begin
        if (!match_found && offered[(delivered_next+step)%LOG_DEPTH] == out_entry) begin
          match_found = 1'b1;
          match_index = delivered_next + step;
        end
        if (is_loose(delivered_next + step)) begin
          tail_loose++;
          if (!match_found) skip_loose++;
        end else begin
          tail_strict++;
          if (!match_found) skip_strict++;
        end
      end
    end
  end

  // Quiet on both sides for QUIET cycles settles every entry in flight.
  assign idle = core_quiet >= QUIET && rx_quiet >= QUIET;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      core_settled <= 0;
    end else if (core_settled < WINDOW) begin
      core_settled <= core_settled + 1;
    end

    if (o_valid || o_drop || !i_rst_n || !i_rx_rst_n) begin
      core_quiet <= 0;
    end else if (core_quiet < QUIET) begin
      core_quiet <= core_quiet + 1;
    end

    // Entries open at a reset may be lost. The outputs mean nothing before
    // the first reset edge, so a drop is counted only outside the core reset.
    if (!i_rst_n || !i_rx_rst_n) loose_below <= offers;

    if (idle) begin
      delivered_next <= offers;
      lost_strict    <= 0;
      lost_loose     <= 0;
      drops          <= 0;
    end else begin
      if (o_valid && i_take && match_found) begin
        delivered_next <= match_index + 1;
        lost_strict    <= lost_strict + skip_strict;
        lost_loose     <= lost_loose + skip_loose;
      end
      if (o_drop && i_rst_n) drops <= drops + 1;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
  // every entry taken was offered, after the entry taken before it
  a_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid && i_take |-> match_found);

  // an entry is offered until its take and once only
  a_entry_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && !i_take |=> o_valid && out_entry == $past(out_entry));

  a_low_after_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |=> !o_valid);

  // when quiet, every lost entry that is not loose was counted, and no
  // drop was counted for an entry that was delivered
  a_no_loss :
  assert property (@(posedge i_clk) idle |-> lost_strict + tail_strict <= drops);

  a_drop_real :
  assert property (@(posedge i_clk)
      idle |-> drops <= lost_strict + tail_strict + lost_loose + tail_loose);

endmodule
