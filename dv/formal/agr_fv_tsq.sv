// ============================================================================
// agr_fv_tsq.sv: queue conservation and tracked-entry order checks
// ============================================================================
module agr_fv_tsq #(
    parameter int NUM_PORTS    = 2,
    parameter int EVENT_INPUTS = 2,
    parameter int TSQ_DEPTH    = 4,
    parameter int ENTRY_W      = 8,
    parameter int COUNT_W      = 3,
    parameter int TIME_W       = 32,
    parameter int ADDR_W       = 2
) (
    input logic                    i_clk,
    input logic                    i_rst_n,
    // sources
    input logic [   NUM_PORTS-1:0] i_tx_valid,
    input logic [EVENT_INPUTS-1:0] i_event_valid,
    input logic [   NUM_PORTS-1:0] i_rx_take,
    input logic [   NUM_PORTS-1:0] i_rx_drop,
    // intake state
    input logic [   NUM_PORTS-1:0] i_tx_pending,
    input logic [EVENT_INPUTS-1:0] i_event_pending,
    input logic                    i_s0_valid,
    input logic                    i_s1_valid,
    input logic                    i_refuse,
    // queue, written a cycle ahead of the push
    input logic                    i_write,
    input logic                    i_push,
    input logic                    i_pop,
    input logic                    i_tag_read,
    input logic [     ENTRY_W-1:0] i_write_data,
    input logic [     ENTRY_W-1:0] i_head,
    input logic [     ENTRY_W-1:0] i_words        [TSQ_DEPTH],
    input logic [      ADDR_W-1:0] i_head_addr,
    input logic [      ADDR_W-1:0] i_tail_addr,
    input logic [     COUNT_W-1:0] i_count,
    input logic [            31:0] i_drops,
    input logic [      TIME_W-1:0] i_time,
    input logic [            31:0] i_reg_rdata,
    input logic                    i_reg_err
);

  localparam int TALLY_W = 8;
  localparam logic [COUNT_W-1:0] FULL_COUNT = COUNT_W'(TSQ_DEPTH);

  // ==========================================================================
  // Tallies
  // ==========================================================================
  // Every entry offered is pushed, counted as dropped or still in flight.
  logic [TALLY_W-1:0] offered_r;
  logic [TALLY_W-1:0] pushed_r;
  logic [TALLY_W-1:0] in_flight;
  logic [TALLY_W-1:0] offers;
  logic               conserved;

  assign offers = TALLY_W'($countones({i_tx_valid, i_event_valid, i_rx_take, i_rx_drop}));
  assign in_flight = TALLY_W'($countones(
      {i_tx_pending, i_event_pending, i_s0_valid, i_s1_valid, i_refuse}
  ));
  assign conserved = offered_r == pushed_r + i_drops[TALLY_W-1:0] + in_flight;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      offered_r <= '0;
      pushed_r  <= '0;
    end else begin
      offered_r <= offered_r + offers;
      pushed_r  <= pushed_r + TALLY_W'(i_write);
    end
  end

  // ==========================================================================
  // Tracked entry
  // ==========================================================================
  // One written entry, picked freely, is followed by the number of entries
  // ahead of it. It must be the head exactly when that number is zero. The
  // allocated fill counts the entry written but not yet pushed.
  logic               pick;
  logic               tracked_r;
  logic [ENTRY_W-1:0] tracked_data_r;
  logic [COUNT_W-1:0] ahead_r;
  logic               tracked_pop;
  logic               popped_r;
  logic               in_queue;
  logic [COUNT_W-1:0] allocated;
  logic [COUNT_W-1:0] allocated_after;

`ifdef FORMAL
  // left undriven, the proof script makes it a free input
  logic pick_free;
  assign pick = pick_free;
`else
  logic pick_r;

  always_ff @(posedge i_clk) pick_r <= 1'($urandom_range(7) == 0);
  assign pick = pick_r;
`endif

  assign allocated       = i_count + COUNT_W'(i_push);
  assign allocated_after = allocated - COUNT_W'(i_pop);
  assign tracked_pop     = tracked_r & i_pop & (ahead_r == '0);
  assign in_queue        = !tracked_r || ahead_r < allocated;

  // Storage view, which lets the unbounded proof close: the pointers agree
  // with the fill and the tracked word stays in its slot.
  logic [ADDR_W:0] tracked_sum;
  logic [ADDR_W:0] fill_sum;
  logic            pointers_ok;
  logic            slot_ok;

  assign tracked_sum = (ADDR_W + 1)'(i_head_addr) + (ADDR_W + 1)'(ahead_r);
  assign fill_sum = (ADDR_W + 1)'(i_head_addr) + (ADDR_W + 1)'(allocated % TSQ_DEPTH);
  assign pointers_ok = 32'(i_head_addr) < TSQ_DEPTH && 32'(i_tail_addr) < TSQ_DEPTH &&
      32'(i_tail_addr) ==
      ((32'(fill_sum) >= TSQ_DEPTH) ? 32'(fill_sum) - TSQ_DEPTH : 32'(fill_sum));
  assign slot_ok = !tracked_r || tracked_data_r ==
      i_words[(32'(tracked_sum) >= TSQ_DEPTH) ? 32'(tracked_sum) - TSQ_DEPTH : 32'(tracked_sum)];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tracked_r <= 1'b0;
      ahead_r   <= '0;
      popped_r  <= 1'b0;
    end else begin
      popped_r <= tracked_pop;
      if (!tracked_r && i_write && pick) begin
        tracked_r <= 1'b1;
        ahead_r   <= allocated_after;
      end else if (tracked_pop) begin
        tracked_r <= 1'b0;
      end else if (tracked_r && i_pop) begin
        ahead_r <= ahead_r - 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!tracked_r && i_write && pick) begin
      tracked_data_r <= i_write_data;
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  logic               past_valid_r;
  logic               past_write_r;
  logic               past_push_r;
  logic               past_pop_r;
  logic [COUNT_W-1:0] past_count_r;
  logic               count_ok;
  logic               time_ok;
  logic               empty_read_ok;

  always_ff @(posedge i_clk) begin
    past_valid_r <= i_rst_n;
    past_write_r <= i_write;
    past_push_r  <= i_push;
    past_pop_r   <= i_pop;
    past_count_r <= i_count;
  end

  assign count_ok = i_count == past_count_r + COUNT_W'(past_push_r) - COUNT_W'(past_pop_r) &&
      i_push == past_write_r;
  assign time_ok = i_time == tracked_data_r[TIME_W-1:0];
  assign empty_read_ok = i_reg_err == (i_tag_read && i_count == '0) &&
      (!i_reg_err || i_reg_rdata == '0);

`ifdef FORMAL
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) init_r <= 1'b0;

  always_comb begin
    if (init_r) assume (!i_rst_n);
  end

  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      assert (!i_write || allocated_after < FULL_COUNT);
      assert (allocated <= FULL_COUNT);
      assert (conserved);
      assert (in_queue);
      assert (pointers_ok);
      assert (slot_ok);
      assert (!tracked_pop || i_head == tracked_data_r);
      assert (!popped_r || time_ok);
      assert (!i_pop || i_count != '0);
      assert (empty_read_ok);
      if (past_valid_r) assert (count_ok);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      cover (i_write);
      cover (i_push);
      cover (i_pop);
      cover (tracked_r);
      cover (i_count == FULL_COUNT);
      cover (tracked_pop);
      cover (tracked_pop && i_count == FULL_COUNT);
    end
  end
`endif

`ifndef SYNTHESIS
  default clocking check_clock @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n); a_write_room :
  assert property (i_write |-> allocated_after < FULL_COUNT);
  a_count_bound :
  assert property (allocated <= FULL_COUNT);
  a_conserved :
  assert property (conserved);
  a_tracked_in_queue :
  assert property (in_queue);
  a_pointers :
  assert property (pointers_ok);
  a_tracked_slot :
  assert property (slot_ok);
  a_tracked_order :
  assert property (tracked_pop |-> i_head == tracked_data_r);
  a_tracked_time :
  assert property (tracked_pop |=> time_ok);
  a_pop_filled :
  assert property (i_pop |-> i_count != '0);
  a_empty_read :
  assert property (empty_read_ok);
  a_count_step :
  assert property (past_valid_r |-> count_ok);
`endif

endmodule

// attached to every agr_tsq that the proof reads
bind agr_tsq agr_fv_tsq #(
    .NUM_PORTS   (NUM_PORTS),
    .EVENT_INPUTS(EVENT_INPUTS),
    .TSQ_DEPTH   (TSQ_DEPTH),
    .ENTRY_W     (ENTRY_W),
    .COUNT_W     (COUNT_W),
    .TIME_W      ($bits(tsq_time_t)),
    .ADDR_W      (ADDR_W)
) u_fv_tsq (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_tx_valid     (i_tx_valid),
    .i_event_valid  (i_event_valid),
    .i_rx_take      (o_rx_take),
    .i_rx_drop      (i_rx_drop),
    .i_tx_pending   (tx_pending_r),
    .i_event_pending(event_pending_r),
    .i_s0_valid     (s0_valid_r),
    .i_s1_valid     (s1_valid_r),
    .i_refuse       (refuse_r),
    .i_write        (write),
    .i_push         (push_r),
    .i_pop          (pop),
    .i_tag_read     (tag_read),
    .i_write_data   (entry),
    .i_head         (head),
    .i_words        (u_ram.word_r),
    .i_head_addr    (head_r),
    .i_tail_addr    (tail_r),
    .i_count        (count_r),
    .i_drops        (drops_r),
    .i_time         (~time_n_r),
    .i_reg_rdata    (o_reg_rdata),
    .i_reg_err      (o_reg_err)
);
