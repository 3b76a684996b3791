// ============================================================================
// tb_agr_tsq_p8d64.sv: queue testbench at 8 port(s) and 64 entries
// ============================================================================
module tb_agr_tsq_p8d64;

  tb_agr_tsq #(
      .NUM_PORTS(8),
      .TSQ_DEPTH(64)
  ) u_bench ();

endmodule
