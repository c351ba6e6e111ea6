module msa_clk_gate (
    input  logic clk,
    input  logic en,
    input  logic test_en,
    output logic gclk
);

`ifdef SYNTHESIS
  ICGx1_ASAP7_75t_R u_icg (
      .CLK (clk),
      .ENA (en),
      .SE  (test_en),
      .GCLK(gclk)
  );
`else
  logic enable_latched;

  // The enable is latched while the clock is low so that it cannot change during the
  // high phase and clip a pulse. The latch is intended and stands in for the library cell.
  /* verilator lint_off LATCH */
  always_latch begin
    if (!clk) enable_latched = en | test_en;
  end
  /* verilator lint_on LATCH */

  assign gclk = clk & enable_latched;
`endif

endmodule
