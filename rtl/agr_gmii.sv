// ============================================================================
// agr_gmii.sv: 25GMII frame position tracker
// ============================================================================
module agr_gmii
  import agr_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  gmii_word_t             i_word,
    output logic                   o_sof,
    output logic                   o_sof_lane4,
    output logic                   o_lane4,
    output logic                   o_data,
    output widx_t                  o_widx,
    output logic                   o_term,
    output logic       [      2:0] o_term_lane,
    output logic       [LANES-1:0] o_ctrl_lanes,
    output logic       [LANES-1:0] o_term_lanes
);

  localparam logic [LANES-1:0] ALL_LANES = '1;
  localparam logic [LANES-1:0] UPPER_LANES = 8'hF0;
  localparam widx_t WIDX_LAST = '1;

  logic              open_r;
  logic              open_nxt;
  logic              lane4_r;
  logic              lane4_nxt;
  widx_t             widx_r;
  widx_t             widx_nxt;

  logic              start_lane0;
  logic              start_lane4;
  logic  [LANES-1:0] term_lanes;
  logic  [LANES-1:0] frame_lanes;
  logic  [LANES-1:0] term_hits;

  // ==========================================================================
  // Character decode
  // ==========================================================================
  assign start_lane0 = i_word.ctrl[0] && (i_word.data[7:0] == CH_START);
  assign start_lane4 = i_word.ctrl[4] && (i_word.data[39:32] == CH_START);

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      term_lanes[lane] = i_word.ctrl[lane] && (i_word.data[8*lane+:8] == CH_TERM);
    end
  end

  assign o_term_lanes = term_lanes;

  // A start in lane 4 beside one in lane 0 wins, because it is the later one
  // on the wire and would cut a frame opened in lane 0.
  assign o_sof = start_lane0 || start_lane4;
  assign o_sof_lane4 = start_lane4;

  // ==========================================================================
  // Frame lanes
  // ==========================================================================
  assign o_data = open_r && !o_sof;
  assign o_lane4 = lane4_r;
  assign o_widx = widx_r;

  // lanes 0 to 3 of data word 0 still hold preamble after a lane-4 start
  assign frame_lanes = (lane4_r && (widx_r == '0)) ? UPPER_LANES : ALL_LANES;

  assign term_hits = o_data ? (term_lanes & frame_lanes) : '0;
  assign o_term = |term_hits;

  always_comb begin
    o_term_lane = '0;
    for (int lane = LANES - 1; lane >= 0; lane--) begin
      if (term_hits[lane]) begin
        o_term_lane = 3'(lane);
      end
    end
  end

  // The terminate and the idles after it are reported too, so a field that
  // runs past the end of the frame shows a control lane.
  assign o_ctrl_lanes = o_data ? (i_word.ctrl & frame_lanes) : '0;

  // ==========================================================================
  // Frame state
  // ==========================================================================
  always_comb begin
    open_nxt  = open_r;
    lane4_nxt = lane4_r;
    widx_nxt  = widx_r;
    if (o_sof) begin
      open_nxt  = 1'b1;
      lane4_nxt = o_sof_lane4;
      widx_nxt  = '0;
    end else if (o_data) begin
      if (o_term) begin
        open_nxt = 1'b0;
      end
      if (widx_r != WIDX_LAST) begin
        widx_nxt = widx_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r  <= 1'b0;
      lane4_r <= 1'b0;
      widx_r  <= '0;
    end else begin
      open_r  <= open_nxt;
      lane4_r <= lane4_nxt;
      widx_r  <= widx_nxt;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  a_sof_lane4 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_sof_lane4 |-> o_sof);

  a_sof_not_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_sof && o_data));

  a_term_in_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_term |-> o_data);

  a_ctrl_lanes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_ctrl_lanes & ~i_word.ctrl) == '0);

  a_term_lane_ctrl :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_term |-> o_ctrl_lanes[o_term_lane]);

  a_frame_continues :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (o_data && !o_term) |=> (o_data || o_sof));

  a_widx_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (o_data && !o_term && (o_widx != WIDX_LAST)) |=>
                   (o_sof || (o_widx == $past(
      o_widx
  ) + 1'b1)));

  a_widx_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_sof |=> (o_widx == '0));
`endif

endmodule
