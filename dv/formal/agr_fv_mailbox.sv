// ============================================================================
// agr_fv_mailbox.sv: mailbox crossing delivery, order and free time
// ============================================================================
// The mailbox is read at its ports only. Entries carry two data bits, SEQ_ID
// bit 0 and correction bit 8, which mark the tracked entry (2'b10), picked
// freely among the offers, and the offers before it (2'b01) and after it
// (2'b00). Every other data bit is tied low. Those bits take the same banks
// under the same enables, and no control decision reads them.
module agr_fv_mailbox
  import agr_pkg::*;
#(
    // rises of one clock allowed between two of the other, 0 for any
    parameter int MAX_RUN = 2,
    // core cycles from one second rise in a row to the next, 0 for any
    parameter int SLIP_GAP = 4,
    // cycles of each clock that sample the core reset low, at least
    parameter int CORE_RESET_MIN = 5
) (
    (* gclk *) input logic i_step_clk,
    input logic i_rx_clk,
    input logic i_clk,
    input logic i_rx_rst_n,
    input logic i_rst_n,
    input logic i_ts_valid,
    input logic i_pick,
    input logic i_take
);

  localparam logic [1:0] MARK_OLD = 2'b01;
  localparam logic [1:0] MARK_TRACKED = 2'b10;
  localparam logic [1:0] MARK_NEW = 2'b00;
  localparam logic [1:0] MARK_NONE = 2'b11;

  // free time and reset lengths
  localparam int FREE_CORE = 4;
  localparam int FREE_RX = 3;
  localparam int SETTLE_RX = 4;
  localparam int RX_RESET_MIN = 5;

  localparam int COUNT_W = 3;
  localparam int RUN_W = 2;
  localparam int GAP_W = 7;

  // ==========================================================================
  // Mailbox and the receive domain's view of the core reset
  // ==========================================================================
  logic              rx_core_rst_n;
  logic              picked_r = 1'b0;
  logic        [1:0] mark_in;
  frame_desc_t       ts_desc;
  corr_t             ts_corr;
  logic              valid;
  tsq_tag_t          tag_n;
  corr_t             corr_n;
  epoch_t            epoch_n;
  logic              drop;
  logic        [1:0] mark_out;

  // as in the port's settings crossing
  agr_sync #(
      .WIDTH      (1),
      .STAGES     (2),
      .RESET_VALUE(1'b0)
  ) u_core_rst_sync (
      .i_clk  (i_rx_clk),
      .i_rst_n(i_rx_rst_n),
      .i_d    (i_rst_n),
      .o_q    (rx_core_rst_n)
  );

  assign mark_in = picked_r ? MARK_NEW : i_pick ? MARK_TRACKED : MARK_OLD;

  always_comb begin
    ts_desc        = '0;
    ts_desc.seq_id = {15'd0, mark_in[1]};
    ts_corr        = corr_t'(mark_in[0]) << 8;
  end

  agr_tsq_mailbox u_mailbox (
      .i_rx_clk       (i_rx_clk),
      .i_rx_rst_n     (i_rx_rst_n),
      .i_rx_core_rst_n(rx_core_rst_n),
      .i_ts_valid     (i_ts_valid),
      .i_ts_desc      (ts_desc),
      .i_ts_corr      (ts_corr),
      .i_ts_epoch     ('0),
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .o_valid        (valid),
      .o_tag_n        (tag_n),
      .o_corr_n       (corr_n),
      .o_epoch_n      (epoch_n),
      .i_take         (i_take),
      .o_drop         (drop)
  );

  assign mark_out = ~{tag_n.seq_id[0], corr_n[8]};

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_outputs;
  assign unused_outputs = ^{tag_n, corr_n, epoch_n, drop};
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Past values and clock edges
  // ==========================================================================
  logic       first_r = 1'b1;
  logic       clk_r;
  logic       rx_clk_r;
  logic       rst_n_r;
  logic       rx_rst_n_r;
  logic       run_r;
  logic       ts_valid_r;
  logic       pick_r;
  logic       take_r;
  logic       valid_r;
  logic [1:0] mark_r;
  logic       core_rise;
  logic       rx_rise;

  always_ff @(posedge i_step_clk) begin
    first_r    <= 1'b0;
    clk_r      <= i_clk;
    rx_clk_r   <= i_rx_clk;
    rst_n_r    <= i_rst_n;
    rx_rst_n_r <= i_rx_rst_n;
    run_r      <= i_rx_rst_n & rx_core_rst_n;
    ts_valid_r <= i_ts_valid;
    pick_r     <= i_pick;
    take_r     <= i_take;
    valid_r    <= valid;
    mark_r     <= mark_out;
  end

  assign core_rise = i_clk & ~clk_r & ~first_r;
  assign rx_rise   = i_rx_clk & ~rx_clk_r & ~first_r;

  // ==========================================================================
  // Clocks and resets
  // ==========================================================================
  // Rises of one clock since the last rise of the other. Clocks within
  // 100 ppm of each other alternate, and one of them slips by a cycle at
  // most once in 5,000 cycles.
  logic [RUN_W-1:0] core_run_r = '0;
  logic [RUN_W-1:0] rx_run_r = '0;
  logic [GAP_W-1:0] since_slip_r = GAP_W'(SLIP_GAP);
  logic             slip;

  assign slip = (core_rise && !rx_rise && core_run_r != '0) ||
      (rx_rise && !core_rise && rx_run_r != '0);

  always_ff @(posedge i_step_clk) begin
    if (rx_rise) core_run_r <= '0;
    else if (core_rise && core_run_r != '1) core_run_r <= core_run_r + 1'b1;
    if (core_rise) rx_run_r <= '0;
    else if (rx_rise && rx_run_r != '1) rx_run_r <= rx_run_r + 1'b1;
    if (slip) since_slip_r <= '0;
    else if (core_rise && since_slip_r < GAP_W'(SLIP_GAP)) since_slip_r <= since_slip_r + 1'b1;
  end

  // Edges of each clock that sample its reset low, and of the receive clock
  // that sample the core reset low.
  logic [COUNT_W-1:0] core_low_r = '0;
  logic [COUNT_W-1:0] core_low_rx_r = '0;
  logic [COUNT_W-1:0] rx_low_r = '0;
  logic [COUNT_W-1:0] core_low;
  logic [COUNT_W-1:0] core_low_rx;
  logic [COUNT_W-1:0] rx_low;

  assign core_low = core_low_r +
      COUNT_W'(core_rise & ~rst_n_r & core_low_r < COUNT_W'(CORE_RESET_MIN));
  assign core_low_rx = core_low_rx_r +
      COUNT_W'(rx_rise & ~rst_n_r & core_low_rx_r < COUNT_W'(CORE_RESET_MIN));
  assign rx_low = rx_low_r + COUNT_W'(rx_rise & ~rx_rst_n_r & rx_low_r < COUNT_W'(RX_RESET_MIN));

  always_ff @(posedge i_step_clk) begin
    core_low_r    <= i_rst_n ? '0 : core_low;
    core_low_rx_r <= i_rst_n ? '0 : core_low_rx;
    rx_low_r      <= i_rx_rst_n ? '0 : rx_low;
  end

  // ==========================================================================
  // Free mailbox
  // ==========================================================================
  // After every offer, accepted or not, the mailbox counts as busy until
  // FREE_CORE core edges and then FREE_RX receive edges have passed. Core
  // edges count from the first one that finds the core register empty.
  logic               offer;
  logic               open_r = 1'b0;
  logic               started_r;
  logic [COUNT_W-1:0] core_edges_r;
  logic [COUNT_W-1:0] rx_edges_r;
  logic [COUNT_W-1:0] settle_r = '0;
  logic               free;

  assign offer = rx_rise & ts_valid_r;

  always_ff @(posedge i_step_clk) begin
    if (offer) begin
      open_r       <= 1'b1;
      started_r    <= 1'b0;
      core_edges_r <= '0;
      rx_edges_r   <= '0;
    end else begin
      if (core_rise && (started_r || !valid_r) && core_edges_r != COUNT_W'(FREE_CORE)) begin
        started_r    <= 1'b1;
        core_edges_r <= core_edges_r + 1'b1;
      end
      if (rx_rise && core_edges_r == COUNT_W'(FREE_CORE) && rx_edges_r < COUNT_W'(FREE_RX - 1)) begin
        rx_edges_r <= rx_edges_r + 1'b1;
      end
    end
  end

  // receive edges in a row that sample both resets high
  always_ff @(posedge i_step_clk) begin
    if (rx_rise) begin
      if (!run_r) settle_r <= '0;
      else if (settle_r < COUNT_W'(SETTLE_RX)) settle_r <= settle_r + 1'b1;
    end
  end

  // this edge is the fifth after the reset and the third after the window
  assign free = run_r && rst_n_r && settle_r >= COUNT_W'(SETTLE_RX) &&
      (!open_r || (core_edges_r == COUNT_W'(FREE_CORE) && rx_edges_r >= COUNT_W'(FREE_RX - 1)));

  // ==========================================================================
  // Tracked entry
  // ==========================================================================
  // An entry offered on a free mailbox must arrive unless a reset comes
  // before its take. It is shown once its own window has passed.
  logic               tracked_offer;
  logic               must_r = 1'b0;
  logic               tracked_started_r;
  logic [COUNT_W-1:0] tracked_edges_r;
  logic               deliver;
  logic               tracked_done_r = 1'b0;
  logic               new_done_r = 1'b0;
  logic               shown_due;

  assign tracked_offer = offer & pick_r & ~picked_r;

  always_ff @(posedge i_step_clk) begin
    if (tracked_offer) picked_r <= 1'b1;
    must_r <= (must_r | (tracked_offer & free)) & i_rst_n & i_rx_rst_n;

    if (tracked_offer) begin
      tracked_started_r <= 1'b0;
      tracked_edges_r   <= '0;
    end else if (core_rise && (tracked_started_r || !valid_r) &&
                 tracked_edges_r != COUNT_W'(FREE_CORE)) begin
      tracked_started_r <= 1'b1;
      tracked_edges_r   <= tracked_edges_r + 1'b1;
    end
  end

  // a take of the entry shown before this core edge
  assign deliver = core_rise & take_r & valid_r & rst_n_r;

  always_ff @(posedge i_step_clk) begin
    if (deliver && mark_r == MARK_TRACKED) tracked_done_r <= 1'b1;
    if (deliver && mark_r == MARK_NEW) new_done_r <= 1'b1;
  end

  assign shown_due = core_rise && must_r && tracked_edges_r == COUNT_W'(FREE_CORE) &&
      !tracked_done_r;

  // ==========================================================================
  // Properties
  // ==========================================================================
`ifdef FORMAL
  // environment
  always_comb begin
    if (first_r) begin
      assume (!i_rst_n);
      assume (!i_rx_rst_n);
    end else begin
      // one step with no edge is the same as none
      assume (i_clk != clk_r || i_rx_clk != rx_clk_r);
      // inputs come from registers of their own clock
      if (!rx_rise) begin
        assume (i_rx_rst_n == rx_rst_n_r);
        assume (i_ts_valid == ts_valid_r);
        assume (i_pick == pick_r);
      end
      if (!core_rise) begin
        assume (i_rst_n == rst_n_r);
        assume (i_take == take_r);
      end
      // minimum reset lengths
      if (i_rst_n && !rst_n_r) begin
        assume (core_low >= COUNT_W'(CORE_RESET_MIN));
        assume (core_low_rx >= COUNT_W'(CORE_RESET_MIN));
      end
      if (i_rx_rst_n && !rx_rst_n_r) assume (rx_low >= COUNT_W'(RX_RESET_MIN));
    end
    // the arbiter grants only a shown entry, and not in reset
    assume (!i_take || (valid && i_rst_n));
    if (MAX_RUN > 0) begin
      assume (!(core_rise && !rx_rise && core_run_r >= RUN_W'(MAX_RUN)));
      assume (!(rx_rise && !core_rise && rx_run_r >= RUN_W'(MAX_RUN)));
    end
    if (SLIP_GAP > 0 && !first_r) assume (!slip || since_slip_r >= GAP_W'(SLIP_GAP));
  end

  // delivery
  always_comb begin
    if (deliver) begin
      assert (mark_r != MARK_NONE);
      if (mark_r == MARK_TRACKED) assert (picked_r && !tracked_done_r && !new_done_r);
      if (mark_r == MARK_OLD) assert (!tracked_done_r && !new_done_r);
      if (mark_r == MARK_NEW) assert (picked_r);
    end
    if (shown_due) assert (valid_r && mark_r == MARK_TRACKED);
  end

  // reach an entry delivered, a reset of either side and a tracked entry
  // offered on the free mailbox after it and delivered
  logic old_done_r = 1'b0;
  logic core_reset_r = 1'b0;
  logic rx_reset_r = 1'b0;

  always_ff @(posedge i_step_clk) begin
    if (deliver && mark_r == MARK_OLD) old_done_r <= 1'b1;
    if (old_done_r && !i_rst_n) core_reset_r <= 1'b1;
    if (old_done_r && !i_rx_rst_n) rx_reset_r <= 1'b1;
  end

  always_comb begin
    if (deliver && mark_r == MARK_TRACKED && must_r) begin
      cover (core_reset_r);
      cover (rx_reset_r && !core_reset_r);
    end
  end
`endif

endmodule
