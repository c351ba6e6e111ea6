module msa_macro_rf_model #(
    parameter  int unsigned WORDS  = 64,
    parameter  int unsigned BITS   = 8,
    parameter  string       NAME   = "macro",
    localparam int unsigned ADDR_W = $clog2(WORDS)
) (
    input  logic              rclk,
    input  logic              ren_in,
    input  logic [ADDR_W-1:0] raddr_in,
    output logic [  BITS-1:0] rdata_out,
    input  logic              wclk,
    input  logic              wen_in,
    input  logic [ADDR_W-1:0] waddr_in,
    input  logic [  BITS-1:0] wdata_in,
    input  logic [  BITS-1:0] wmask_in
);

  logic [BITS-1:0] mem                [WORDS];
  logic            read_armed = 1'b0;
  logic            write_armed = 1'b0;

  // Unknown enables are accepted until they have once been driven, so that the clocks
  // before the first reset do not fail every test.
  always @(posedge rclk) begin
    if (!$isunknown(ren_in)) read_armed <= 1'b1;
  end

  always @(posedge wclk) begin
    if (!$isunknown(wen_in)) write_armed <= 1'b1;
  end

  // Behaviour assumed for the register-file macros: a write on wclk when wen_in is high,
  // with wmask_in high for each bit written, a read on rclk when ren_in is high, and read
  // data held otherwise. A read and a write of one address on the same clock edge return
  // the stored word. Words never written read as unknown.
  always @(posedge wclk) begin
    if ($isunknown(wen_in) || (wen_in && $isunknown({waddr_in, wmask_in}))) begin
      if (write_armed) foreach (mem[word]) mem[word] <= 'x;
    end else if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  always @(posedge rclk) begin
    if ($isunknown(ren_in) || (ren_in && $isunknown(raddr_in))) begin
      if (read_armed) rdata_out <= 'x;
    end else if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end
  end

  a_known_read_enable :
  assert property (@(posedge rclk) read_armed |-> !$isunknown(ren_in))
  else $error("%s %m: unknown ren_in", NAME);

  a_known_write_enable :
  assert property (@(posedge wclk) write_armed |-> !$isunknown(wen_in))
  else $error("%s %m: unknown wen_in", NAME);

  a_known_read_address :
  assert property (@(posedge rclk) ren_in === 1'b1 |-> !$isunknown(raddr_in))
  else $error("%s %m: unknown raddr_in with ren_in high", NAME);

  a_known_write_request :
  assert property (@(posedge wclk) wen_in === 1'b1 |-> !$isunknown({waddr_in, wmask_in}))
  else $error("%s %m: unknown waddr_in or wmask_in with wen_in high", NAME);

endmodule
