// ============================================================================
// tb_agr_tsq_p1d8.sv: queue testbench at 1 port(s) and 8 entries
// ============================================================================
module tb_agr_tsq_p1d8;

  tb_agr_tsq #(
      .NUM_PORTS(1),
      .TSQ_DEPTH(8)
  ) u_bench ();

endmodule
