// ============================================================================
// agr_sync_hs.sv: receive end of a held-data handshake crossing
// ============================================================================
module agr_sync_hs #(
    parameter int WIDTH  = 1,
    parameter int STAGES = 2
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_data_rst_n,
    input  logic             i_req,
    input  logic [WIDTH-1:0] i_data,
    output logic             o_ack,
    output logic [WIDTH-1:0] o_data,
    output logic             o_captured
);

  // ==========================================================================
  // Request crossing
  // ==========================================================================
  logic req_sync;

  agr_sync #(
      .WIDTH      (1),
      .STAGES     (STAGES),
      .RESET_VALUE(1'b0)
  ) u_req_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (i_req),
      .o_q    (req_sync)
  );

  // ==========================================================================
  // Acknowledge and capture
  // ==========================================================================
  logic             ack_r;
  logic             load;
  logic             data_rst_n;
  logic             captured_r;
  logic [WIDTH-1:0] data_r;

  assign load       = req_sync & ~ack_r;
  assign data_rst_n = i_rst_n & i_data_rst_n;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ack_r <= 1'b0;
    end else begin
      ack_r <= req_sync;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!data_rst_n) begin
      captured_r <= 1'b0;
    end else begin
      captured_r <= load;
    end
  end

  // The sender holds i_data from its request until it sees the acknowledge,
  // so the bus is settled by the time the request has crossed. The copy has
  // no reset, and the receiver reads it only after o_captured.
  agr_bank #(
      .WIDTH(WIDTH)
  ) u_data (
      .i_clk  (i_clk),
      .i_rst_n(data_rst_n),
      .i_en   (load),
      .i_d    (i_data),
      .o_q    (data_r)
  );

  assign o_ack      = ack_r;
  assign o_data     = data_r;
  assign o_captured = captured_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  a_ack_follows_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 1'b1 |=> ack_r == $past(req_sync));

  a_data_stable_while_ack :
  assert property (@(posedge i_clk) disable iff (!data_rst_n) ack_r |=> $stable(data_r));

  a_data_only_on_load :
  assert property (@(posedge i_clk) disable iff (!data_rst_n) !load |=> $stable(data_r));

  a_captured_follows_load :
  assert property (@(posedge i_clk) disable iff (!data_rst_n) 1'b1 |=> captured_r == $past(load));

  a_captured_single :
  assert property (@(posedge i_clk) disable iff (!data_rst_n) captured_r |-> !load);
`endif

endmodule
