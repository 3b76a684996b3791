// ============================================================================
// agr_tsq.sv: two-step timestamp queue and its intake
// ============================================================================
module agr_tsq
  import agr_pkg::*;
#(
    parameter int NUM_PORTS = 4,
    parameter int TSQ_DEPTH = 32
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    // queue registers, offsets 0x180 to 0x18C
    input  reg_req_t                       i_reg,
    output logic        [            31:0] o_reg_rdata,
    output logic                           o_reg_err,
    output logic                           o_push,
    output logic                           o_drop,
    // time at intake
    input  tod_t                           i_tod,
    input  corr_t                          i_res,
    input  epoch_t                         i_epoch,
    // egress entries
    input  logic        [   NUM_PORTS-1:0] i_tx_valid,
    input  frame_desc_t [   NUM_PORTS-1:0] i_tx_desc,
    input  tod_ns_t     [   NUM_PORTS-1:0] i_tx_tod,
    input  epoch_t      [   NUM_PORTS-1:0] i_tx_epoch,
    // ingress mailboxes, core side
    input  logic        [   NUM_PORTS-1:0] i_rx_valid,
    input  tsq_tag_t    [   NUM_PORTS-1:0] i_rx_tag,
    input  corr_t       [   NUM_PORTS-1:0] i_rx_corr,
    input  epoch_t      [   NUM_PORTS-1:0] i_rx_epoch,
    output logic        [   NUM_PORTS-1:0] o_rx_take,
    input  logic        [   NUM_PORTS-1:0] i_rx_drop,
    // event captures
    input  logic        [EVENT_INPUTS-1:0] i_event_valid,
    input  tsq_time_t   [EVENT_INPUTS-1:0] i_event_time,
    input  epoch_t      [EVENT_INPUTS-1:0] i_event_epoch
);

endmodule
