// ============================================================================
// tb_agr_regs_p8.sv: register file testbench at eight ports
// ============================================================================
module tb_agr_regs_p8;

  tb_agr_regs #(.NUM_PORTS(8)) u_bench ();

endmodule
