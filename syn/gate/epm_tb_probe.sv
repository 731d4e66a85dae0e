// ============================================================================
// epm_tb_probe.sv  Empty probe for netlist testbenches
// ============================================================================

// The testbench probe reads the design's internal signals, which a flat
// netlist no longer has. It only prints statistics and checks nothing, so the
// netlist runs and their RTL control take this empty module in its place.
module epm_tb_probe (
    input logic i_clk
);

  logic unused_clk;
  assign unused_clk = i_clk;

endmodule
