module msa_secded_enc
  import msa_ecc_pkg::*;
#(
    parameter bit OUTPUT_REG = 1'b0
) (
    input  logic           clk,
    input  logic           rst_n,
    input  logic           in_valid,
    input  msa_ecc_data_t  data,
    output msa_ecc_check_t check
);

  msa_ecc_check_t check_comb;

  always_comb begin
    for (int unsigned check_bit = 0; check_bit < MSA_ECC_CHECK_W; check_bit++) begin
      check_comb[check_bit] = ^(data & MSA_ECC_ROWS[check_bit]);
    end
  end

  if (OUTPUT_REG) begin : g_reg
    msa_ecc_check_t check_q;

    always_ff @(posedge clk) begin
      if (in_valid) check_q <= check_comb;
    end

    assign check = check_q;

    // rst_n is kept for a uniform port list; the check bits are data and need no reset
    logic unused_reset;
    assign unused_reset = rst_n;
  end else begin : g_comb
    assign check = check_comb;

    logic unused_clock_ports;
    assign unused_clock_ports = clk ^ rst_n ^ in_valid;
  end

endmodule
