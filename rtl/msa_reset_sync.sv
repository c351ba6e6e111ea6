module msa_reset_sync (
    input  logic clk,
    input  logic rst_pin_n,
    output logic rst_n,
    output logic rst_early_n
);

  logic pin_high;
  logic sample;
  logic settled;

  // Only the first stage sees the pin asynchronously, and only as a set, so a release
  // passes two sampling stages and lands two edges after the pin rises. An asynchronous
  // clear would assert rst_n with no clock edge and no early copy, which is the hazard
  // the early copy exists to prevent in the other domain.
  always_ff @(posedge clk or posedge rst_pin_n) begin
    if (rst_pin_n) pin_high <= 1'b1;
    else pin_high <= 1'b0;
  end

  always_ff @(posedge clk) begin
    sample  <= pin_high;
    settled <= sample;
  end

  assign rst_n       = settled;
  assign rst_early_n = sample & settled;

endmodule
