module msa_macro_sp_model #(
    parameter  int unsigned WORDS  = 64,
    parameter  int unsigned BITS   = 8,
    parameter  string       NAME   = "macro",
    localparam int unsigned ADDR_W = $clog2(WORDS)
) (
    input  logic              clk,
    input  logic              ce_in,
    input  logic              we_in,
    input  logic [ADDR_W-1:0] addr_in,
    input  logic [  BITS-1:0] wd_in,
    output logic [  BITS-1:0] rd_out
);

  logic [BITS-1:0] mem          [WORDS];
  logic            armed = 1'b0;

  // Unknown control is accepted until it has once been driven, so that the clocks
  // before the first reset do not fail every test.
  always @(posedge clk) begin
    if (!$isunknown(ce_in)) armed <= 1'b1;
  end

  // Behaviour assumed for the single-port macros: one access per clock when ce_in is high,
  // a write when we_in is also high, read data that changes only on a read, and a write
  // that leaves rd_out unchanged. Words never written read as unknown.
  always @(posedge clk) begin
    if ($isunknown(ce_in) || (ce_in && $isunknown({we_in, addr_in}))) begin
      if (armed) begin
        foreach (mem[word]) mem[word] <= 'x;
        rd_out <= 'x;
      end
    end else if (ce_in) begin
      if (we_in) mem[addr_in] <= wd_in;
      else rd_out <= mem[addr_in];
    end
  end

  a_known_enable :
  assert property (@(posedge clk) armed |-> !$isunknown(ce_in))
  else $error("%s %m: unknown ce_in", NAME);

  a_known_request :
  assert property (@(posedge clk) ce_in === 1'b1 |-> !$isunknown({we_in, addr_in}))
  else $error("%s %m: unknown we_in or addr_in with ce_in high", NAME);

endmodule
