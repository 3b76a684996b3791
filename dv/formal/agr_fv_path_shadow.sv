// ============================================================================
// agr_fv_path_shadow.sv: path reference delay line and byte checks
// ============================================================================
module agr_fv_path_shadow
  import agr_pkg::*;
#(
    parameter bit         INGRESS  = 1'b0,
    parameter int         MAX_VLAN = 2,
    parameter bit         FIELDS   = 1'b1,
    parameter int         MIN_GAP  = -1,
    parameter logic [2:0] CHECKS   = 3'b111
) (
    input logic       i_clk,
    input logic       i_rst_n,
    input gmii_word_t i_word,
    input gmii_word_t o_word
);

  localparam int DEPTH = 6;
  localparam int BYTE_W = 8;
  localparam int FCS_BYTES = 4;

  typedef logic [LANES-1:0] lanes_t;

  // exempt holds the late bytes, or the declared fields when FIELDS is set
  typedef struct packed {
    lanes_t frame;
    lanes_t term;
    lanes_t exempt;
    lanes_t csum;
  } info_t;

  // ==========================================================================
  // Reference positions
  // ==========================================================================
  logic   legal;
  lanes_t frame_lanes;
  lanes_t term_lanes;
  /* verilator lint_off UNUSEDSIGNAL */
  lanes_t late_lanes;
  lanes_t field_lanes;
  lanes_t csum_lanes;
  logic   csum_accept;
  /* verilator lint_on UNUSEDSIGNAL */
  info_t  entry;

  agr_fv_frame_map #(
      .MAX_VLAN(MAX_VLAN),
      .FIELDS  (FIELDS),
      .MIN_GAP (MIN_GAP)
  ) u_map (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_word       (i_word),
      .o_legal      (legal),
      .o_frame_lanes(frame_lanes),
      .o_term_lanes (term_lanes),
      .o_late_lanes (late_lanes),
      .o_field_lanes(field_lanes),
      .o_csum_lanes (csum_lanes),
      .o_csum_accept(csum_accept)
  );

  assign entry = info_t'{
          frame: frame_lanes,
          term: term_lanes,
          exempt: FIELDS ? field_lanes : late_lanes,
          csum: FIELDS ? csum_lanes : '0
      };

  // ==========================================================================
  // Shadow delay line
  // ==========================================================================
  gmii_word_t [DEPTH:1] shadow_r;
  info_t      [DEPTH:1] info_r;
  logic                 legal_r;
  logic                 armed;
  info_t                confirmed;

  // the checksum of the word entered last cycle counts once its header is in
  always_comb begin
    confirmed = info_r[1];
    if (FIELDS && csum_accept) confirmed.exempt = info_r[1].exempt | info_r[1].csum;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_r <= {DEPTH{GMII_IDLE}};
      info_r   <= '0;
      legal_r  <= 1'b1;
    end else begin
      shadow_r <= {shadow_r[DEPTH-1:1], i_word};
      info_r   <= {info_r[DEPTH-1:2], confirmed, entry};
      legal_r  <= legal_r && legal;
    end
  end

  // checks hold only for a legal stream since reset
  assign armed = legal_r && legal;

  // ==========================================================================
  // Expected word
  // ==========================================================================
  gmii_word_t       in_word;
  info_t            in_info;
  info_t            next_info;
  lanes_t           fcs_lanes;
  lanes_t           last_lanes;
  lanes_t           ctrl_ok;
  lanes_t           keep_ok;
  lanes_t           data_ok;
  logic       [7:0] in_byte;
  logic       [7:0] out_byte;

  assign in_word   = shadow_r[DEPTH];
  assign in_info   = info_r[DEPTH];
  assign next_info = info_r[DEPTH-1];

  // FCS bytes and the last of them, the terminate being here or in the next word
  always_comb begin
    fcs_lanes  = '0;
    last_lanes = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (in_info.term[lane]) begin
        for (int back = 1; back <= FCS_BYTES; back++) begin
          if (lane - back >= 0) fcs_lanes[lane-back] = 1'b1;
        end
        if (lane >= 1) last_lanes[lane-1] = 1'b1;
      end
    end
    for (int lane = 0; lane < FCS_BYTES; lane++) begin
      if (next_info.term[lane]) begin
        for (int high = FCS_BYTES + lane; high < LANES; high++) fcs_lanes[high] = 1'b1;
      end
    end
    if (next_info.term[0]) last_lanes[LANES-1] = 1'b1;
    fcs_lanes  = fcs_lanes & in_info.frame;
    last_lanes = last_lanes & in_info.frame;
  end

  always_comb begin
    in_byte  = '0;
    out_byte = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      in_byte = in_word.data[BYTE_W*lane+:BYTE_W];
      out_byte = o_word.data[BYTE_W*lane+:BYTE_W];
      ctrl_ok[lane] = (o_word.ctrl[lane] == in_word.ctrl[lane]) ||
          (INGRESS && !in_word.ctrl[lane] && last_lanes[lane]);
      keep_ok[lane] = in_word.ctrl[lane] ? out_byte == in_byte :
          (!o_word.ctrl[lane] || out_byte == CH_ERROR);
      data_ok[lane] = in_word.ctrl[lane] || o_word.ctrl[lane] || out_byte == in_byte ||
          in_info.exempt[lane] || fcs_lanes[lane];
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
`ifdef FORMAL
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) init_r <= 1'b0;

  // reset first, then a legal 25GMII stream
  always_comb begin
    if (init_r) assume (!i_rst_n);
    if (i_rst_n) assume (legal);
  end

  // CHECKS picks the properties of one proof run
  always_ff @(posedge i_clk) begin
    if (i_rst_n && armed) begin
      if (CHECKS[0]) assert (ctrl_ok == '1);
      if (CHECKS[1]) assert (keep_ok == '1);
      if (CHECKS[2]) assert (data_ok == '1);
    end
  end
`endif

`ifndef SYNTHESIS
  // control bits six cycles on, changed only by the ingress error character
  a_ctrl_fixed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) armed |-> ctrl_ok == '1);

  // control characters keep their value, and an added one is an error
  a_ctrl_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) armed |-> keep_ok == '1);

  // data bytes outside frames, the FCS and the exempt lanes
  a_data_bytes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) armed |-> data_ok == '1);
`endif

endmodule
