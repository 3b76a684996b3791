// ============================================================================
// agr_tsq_mailbox.sv: ingress queue entry crossing to the core
// ============================================================================
module agr_tsq_mailbox
  import agr_pkg::*;
(
    // receive side
    input  logic        i_rx_clk,
    input  logic        i_rx_rst_n,
    input  logic        i_rx_core_rst_n,
    input  logic        i_ts_valid,
    input  frame_desc_t i_ts_desc,
    input  corr_t       i_ts_corr,
    input  epoch_t      i_ts_epoch,
    // core side, entry inverted
    input  logic        i_clk,
    input  logic        i_rst_n,
    output logic        o_valid,
    output tsq_tag_t    o_tag_n,
    output corr_t       o_corr_n,
    output epoch_t      o_epoch_n,
    input  logic        i_take,
    output logic        o_drop
);

  localparam int SYNC_STAGES = 2;
  localparam int RUN_DELAY = 2;
  localparam int OPERAND_LSB = 8;
  localparam int OPERAND_W = 32;

  typedef struct packed {
    logic [1:0]           msg_type;
    logic [7:0]           domain;
    logic [15:0]          seq_id;
    logic [OPERAND_W-1:0] operand;
    epoch_t               epoch;
  } held_t;

  // ==========================================================================
  // Receive side
  // ==========================================================================
  logic                  run;
  logic  [RUN_DELAY-1:0] run_r;
  logic                  ready_r;
  logic                  hold_rst_n;
  logic                  ack_sync;
  logic                  busy;
  logic                  accept;
  logic                  lost;
  logic                  req_r;
  logic                  drop_r;
  logic                  ack_r;
  held_t                 held_r;

  // The core reset level comes through the port's settings crossing, which
  // holds the receive domain's one synchronizer of it.
  assign run = i_rx_rst_n & i_rx_core_rst_n;

  agr_sync #(
      .WIDTH      (1),
      .STAGES     (SYNC_STAGES),
      .RESET_VALUE(1'b0)
  ) u_ack_sync (
      .i_clk  (i_rx_clk),
      .i_rst_n(run),
      .i_d    (ack_r),
      .o_q    (ack_sync)
  );

  assign busy = req_r != ack_sync;
  assign accept = i_ts_valid & run & ready_r & ~busy;
  assign lost = i_ts_valid & run & ready_r & busy;

  // Ready falls in the first cycle of a reset and the toggles clear from the
  // second, so the core sees ready low no later than the toggles move. After
  // a reset, ready rises in the fifth cycle, a cycle after the acknowledge
  // synchronizer holds a real sample, so the core sees ready before any
  // request.
  assign hold_rst_n = run | ready_r;

  always_ff @(posedge i_rx_clk) begin
    run_r   <= {run_r[RUN_DELAY-2:0], run};
    ready_r <= run & (&run_r);
  end

  always_ff @(posedge i_rx_clk) begin
    if (!hold_rst_n) begin
      req_r  <= 1'b0;
      drop_r <= 1'b0;
    end else begin
      req_r  <= req_r ^ accept;
      drop_r <= drop_r ^ lost;
    end
  end

  // read by the core only while the request is open
  held_t held_in;

  assign held_in = '{
          msg_type: i_ts_desc.msg_type[1:0],
          domain: i_ts_desc.domain,
          seq_id: i_ts_desc.seq_id,
          operand: i_ts_corr[OPERAND_LSB+:OPERAND_W],
          epoch: i_ts_epoch
      };

  // The path may change its timestamp outputs in the cycle after the valid,
  // so the receive copy is a register bank.
  agr_bank #(
      .WIDTH($bits(held_t))
  ) u_held (
      .i_clk  (i_rx_clk),
      .i_rst_n(run),
      .i_en   (accept),
      .i_d    (held_in),
      .o_q    (held_r)
  );

  // ==========================================================================
  // Core side
  // ==========================================================================
  logic  ready_sync;
  logic  req_sync;
  logic  drop_sync;
  logic  seen_low_r;
  logic  online;
  logic  drop_seen_r;
  logic  load;
  logic  full_r;
  held_t entry_n;
  held_t entry;

  // Resets high so that only a real low from the receive side counts as
  // the receive side having seen the core reset.
  agr_sync #(
      .WIDTH      (1),
      .STAGES     (SYNC_STAGES),
      .RESET_VALUE(1'b1)
  ) u_ready_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (ready_r),
      .o_q    (ready_sync)
  );

  agr_sync #(
      .WIDTH      (2),
      .STAGES     (SYNC_STAGES),
      .RESET_VALUE(2'b00)
  ) u_req_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    ({drop_r, req_r}),
      .o_q    ({drop_sync, req_sync})
  );

  assign online = ready_sync & seen_low_r;

  // An open request is copied into the core register and acknowledged at
  // once, without waiting for the grant, so the receive side is free again
  // in time for the next frame at line rate. The register is refilled no
  // earlier than the cycle after a take, which keeps the valid low there.
  assign load   = online & (req_sync != ack_r) & ~full_r;

  // Offline, the acknowledge follows the request, so whatever was open at a
  // reset is dropped and the next toggle starts from a common baseline.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seen_low_r  <= 1'b0;
      ack_r       <= 1'b0;
      drop_seen_r <= 1'b0;
      full_r      <= 1'b0;
    end else begin
      seen_low_r  <= seen_low_r | ~ready_sync;
      ack_r       <= online ? ack_r ^ load : req_sync;
      drop_seen_r <= drop_sync;
      full_r      <= load | (full_r & ~i_take);
    end
  end

  // The receive side holds its copy until it sees the acknowledge, at least
  // two receive edges after the load, so the copy is settled through the
  // cycle in which these latches are open. The library's flip-flops have an
  // inverted output only, so the latches take the receive copy inverted and
  // the outputs carry it inverted to the queue, whose grant multiplexer
  // takes it without inverters.
  agr_latch_bank #(
      .WIDTH($bits(held_t))
  ) u_entry (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (load),
      .i_d    (~held_r),
      .o_q    (entry_n)
  );

  assign entry   = ~entry_n;

  assign o_valid = full_r;
  assign o_drop  = online & (drop_sync != drop_seen_r);

  always_comb begin
    o_tag_n          = '1;
    o_tag_n.ingress  = 1'b0;
    o_tag_n.msg_type = entry_n.msg_type;
    o_tag_n.domain   = entry_n.domain;
    o_tag_n.seq_id   = entry_n.seq_id;
  end

  assign o_corr_n  = ~(corr_t'(entry.operand) << OPERAND_LSB);
  assign o_epoch_n = entry_n.epoch;

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_inputs;
  assign unused_inputs = ^{i_ts_desc, i_ts_corr};
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  logic rx_past_r;
  logic req_past_r;
  logic free_past_r;
  logic ack_past_r;

  always_ff @(posedge i_rx_clk) begin
    rx_past_r   <= run;
    req_past_r  <= req_r;
    free_past_r <= ready_r & ~busy;
  end

  always_ff @(posedge i_clk) begin
    ack_past_r <= ack_r;
  end

  logic [$bits(held_t)-1:0] entry_past_r;
  logic                     copy_open;

  assign copy_open = online && req_sync != ack_r;

  always_ff @(posedge i_clk) begin
    entry_past_r <= entry;
  end

  // receive side: a request toggles only on a free mailbox
  a_req_when_free :
  assert property (@(posedge i_rx_clk) disable iff (!run) rx_past_r && req_r != req_past_r |-> free_past_r);
  a_held_stable :
  assert property (@(posedge i_rx_clk) disable iff (!run) busy |=> $stable(held_r));

  // core side: one acknowledge per copy, a take only of a full register,
  // and the entry held until its take
  a_take_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> o_valid);
  a_ack_on_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) online && load |=> ack_r != ack_past_r);
  a_ack_only_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) online && !load |=> ack_r == ack_past_r);
  // The receive copy is read across the crossing while the request is open,
  // and a load, which needs an open request, holds it through the next cycle,
  // when these latches are open.
  a_held_for_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) copy_open |=> $stable(held_r));
  a_entry_written_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load |-> !full_r);
  a_entry_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) full_r && !i_take |=> full_r && entry == entry_past_r);
  a_low_after_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |=> !o_valid);
`endif

  // The proofs read the latch bank as a register that loads at the enable
  // edge, which holds only if the receive copy stays through the next cycle.
`ifdef FORMAL
  logic  load_r = 1'b0;
  held_t held_at_load_r;

  always_ff @(posedge i_clk) begin
    load_r         <= load;
    held_at_load_r <= held_r;
  end

  always_comb begin
    if (load_r) assert (held_r == held_at_load_r);
  end
`endif

endmodule
