module msa_secded_dec
  import msa_ecc_pkg::*;
#(
    parameter bit OUTPUT_REG = 1'b0
) (
    input  logic           clk,
    // lint_off: the assertions read the reset in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input  logic           rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic           in_valid,
    input  msa_ecc_data_t  data,
    input  msa_ecc_check_t check,
    output msa_ecc_data_t  data_out,
    output logic           single,
    // lint_off: the agreed port name is a C++ keyword, which only the simulator's C++ sees
    /* verilator lint_off SYMRSVDWORD */
    output logic           double,
    /* verilator lint_on SYMRSVDWORD */
    output msa_ecc_check_t syndrome
);

  msa_ecc_check_t syndrome_comb;
  msa_ecc_data_t  flip;
  logic           single_comb;
  logic           double_comb;

  // syndrome
  always_comb begin
    for (int unsigned check_bit = 0; check_bit < MSA_ECC_CHECK_W; check_bit++) begin
      syndrome_comb[check_bit] = ^(data & MSA_ECC_ROWS[check_bit]) ^ check[check_bit];
    end
  end

  // locate
  always_comb begin
    for (int unsigned data_bit = 0; data_bit < MSA_ECC_DATA_W; data_bit++) begin
      flip[data_bit] = syndrome_comb == MSA_ECC_COLUMNS[data_bit];
    end
  end

  // The flags come from a table of the eight syndrome bits rather than from the 96 column
  // matches, to keep them off the long path. An odd syndrome that is in no column is three
  // or more flips and is reported as uncorrectable.
  assign single_comb = MSA_ECC_CORRECTABLE[syndrome_comb];
  assign double_comb = (|syndrome_comb) & ~single_comb;

  if (OUTPUT_REG) begin : g_reg
    msa_ecc_data_t  data_q;
    msa_ecc_check_t syndrome_q;
    logic           single_q;
    logic           double_q;

    always_ff @(posedge clk) begin
      if (in_valid) begin
        data_q     <= data ^ flip;
        syndrome_q <= syndrome_comb;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        single_q <= 1'b0;
        double_q <= 1'b0;
      end else if (in_valid) begin
        single_q <= single_comb;
        double_q <= double_comb;
      end
    end

    assign data_out = data_q;
    assign syndrome = syndrome_q;
    assign single   = single_q;
    assign double   = double_q;
  end else begin : g_comb
    assign data_out = data ^ flip;
    assign syndrome = syndrome_comb;
    assign single   = single_comb;
    assign double   = double_comb;

    logic unused_clock_ports;
    assign unused_clock_ports = clk ^ rst_n ^ in_valid;
  end

  // flags exclusive
`ifndef SYNTHESIS
  if (OUTPUT_REG) begin : g_check
    a_flags_exclusive :
    assert property (@(posedge clk) disable iff (!rst_n) !(single && double));
  end
`endif

endmodule
