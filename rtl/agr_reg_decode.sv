// ============================================================================
// agr_reg_decode.sv: word decode, refusal and read select of a unit
// ============================================================================
module agr_reg_decode
  import agr_pkg::*;
#(
    parameter int WORD_W = 4,
    parameter int WORDS  = 11
) (
    input  reg_req_t                   i_reg,
    input  logic     [WORDS-1:0]       i_refuse,
    input  logic     [WORDS-1:0][31:0] i_rdata,
    output logic     [WORDS-1:0]       o_write,
    output logic     [     31:0]       o_rdata,
    output logic                       o_err
);

  logic [WORD_W-1:0] word;
  logic              access;
  logic              mapped;
  logic [ WORDS-1:0] hit;

  // word select
  assign word   = i_reg.addr[WORD_W+1:2];
  assign access = i_reg.wr | i_reg.rd;
  assign mapped = int'(word) < WORDS;

  always_comb begin
    hit = '0;
    if (mapped) begin
      hit[word] = 1'b1;
    end
  end

  // refusal and accepted writes
  assign o_err   = (access & ~mapped) | (i_reg.wr & ((hit & i_refuse) != '0));
  assign o_write = hit & ~i_refuse & {WORDS{i_reg.wr}};

  // read data, zero for an unmapped word
  always_comb begin
    o_rdata = '0;
    for (int index = 0; index < WORDS; index++) begin
      o_rdata |= i_rdata[index] & {32{hit[index]}};
    end
  end

  // the unit takes the write data and the block select decodes the upper bits
  logic unused_request;
  assign unused_request = ^{
      i_reg.wdata, i_reg.wdata_held, i_reg.addr[REG_ADDR_W-1:WORD_W+2], i_reg.addr[1:0]
  };

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  always_comb begin
    a_access_one : assert final (!(i_reg.wr && i_reg.rd));
    a_write_one : assert final ($onehot0(o_write));
    a_err_access : assert final (!o_err || access);
  end
`endif

endmodule
