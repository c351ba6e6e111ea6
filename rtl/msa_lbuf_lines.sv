module msa_lbuf_lines
  import msa_pkg::*;
  import msa_ecc_pkg::*;
#(
    parameter  int unsigned WORDS  = MSA_WORDS_PER_LINE,
    localparam int unsigned ADDR_W = $clog2(WORDS),
    localparam int unsigned LINE_W = $clog2(MSA_LBUF_LINES)
) (
    input logic clk,
    input logic rst_n,
    input logic sleep,

    // access stage
    input logic                        read_mid,
    input logic                        read_top,
    input logic                        write,
    input logic           [LINE_W-1:0] line,
    input logic           [ADDR_W-1:0] addr,
    input msa_ecc_data_t               write_data,
    input msa_ecc_check_t              write_check,
    input logic                        write_poison,
    input logic                        inject_single,
    input logic                        inject_double,

    // read stage, one clock later
    output logic sec_mid,
    output logic sec_top,
    output logic ded_mid,
    output logic ded_top,

    // words held for the window, two clocks after the access
    output msa_ecc_data_t word_mid,
    output msa_ecc_data_t word_top,
    output logic          word_mid_err,
    output logic          word_top_err
);

  localparam int unsigned WORD_W = MSA_ECC_DATA_W + MSA_ECC_CHECK_W;

  // the line two rows up sits two entries round the ring
  logic [LINE_W-1:0] line_mid;

  assign line_mid = line ^ LINE_W'(2);

  // poison and injection
  msa_ecc_check_t stored_check;
  msa_ecc_data_t  stored_data;

  assign stored_check = write_poison ? write_check ^ MSA_ECC_POISON : write_check;
  assign stored_data = {
    write_data[MSA_ECC_DATA_W-1:2],
    write_data[1] ^ inject_double,
    write_data[0] ^ (inject_single | inject_double)
  };

  // line memories
  logic [MSA_LBUF_LINES-1:0]             ram_ce;
  logic [MSA_LBUF_LINES-1:0]             ram_we;
  logic [MSA_LBUF_LINES-1:0][WORD_W-1:0] ram_rdata;

  for (genvar index = 0; index < MSA_LBUF_LINES; index++) begin : g_line
    assign ram_we[index] = write && line == LINE_W'(index);
    assign ram_ce[index] = ram_we[index] || (read_top && line == LINE_W'(index)) ||
        (read_mid && line_mid == LINE_W'(index));

    msa_ram_sp #(
        .WIDTH(WORD_W),
        .DEPTH(WORDS)
    ) u_ram (
        .clk  (clk),
        .sleep(sleep),
        .ce   (ram_ce[index]),
        .we   (ram_we[index]),
        .addr (addr),
        .wdata({stored_check, stored_data}),
        .rdata(ram_rdata[index])
    );
  end

  // read stage control
  logic              read_mid_q;
  logic              read_top_q;
  logic [LINE_W-1:0] line_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_mid_q <= 1'b0;
      read_top_q <= 1'b0;
    end else begin
      read_mid_q <= read_mid;
      read_top_q <= read_top;
    end
  end

  always_ff @(posedge clk) begin
    if (read_mid || read_top) line_q <= line;
  end

  // correction
  logic           [WORD_W-1:0] rdata_mid;
  logic           [WORD_W-1:0] rdata_top;
  msa_ecc_data_t               fixed_mid;
  msa_ecc_data_t               fixed_top;
  logic                        single_mid;
  logic                        single_top;
  logic                        double_mid;
  logic                        double_top;
  msa_ecc_check_t              syndrome_mid;
  msa_ecc_check_t              syndrome_top;

  assign rdata_mid = ram_rdata[line_q^LINE_W'(2)];
  assign rdata_top = ram_rdata[line_q];

  msa_secded_dec u_dec_mid (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_valid(read_mid_q),
      .data    (rdata_mid[MSA_ECC_DATA_W-1:0]),
      .check   (rdata_mid[WORD_W-1:MSA_ECC_DATA_W]),
      .data_out(fixed_mid),
      .single  (single_mid),
      .double  (double_mid),
      .syndrome(syndrome_mid)
  );

  msa_secded_dec u_dec_top (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_valid(read_top_q),
      .data    (rdata_top[MSA_ECC_DATA_W-1:0]),
      .check   (rdata_top[WORD_W-1:MSA_ECC_DATA_W]),
      .data_out(fixed_top),
      .single  (single_top),
      .double  (double_top),
      .syndrome(syndrome_top)
  );

  // a poisoned word was counted by the stagger buffer and is not counted again
  assign sec_mid = read_mid_q && single_mid;
  assign sec_top = read_top_q && single_top;
  assign ded_mid = read_mid_q && double_mid && syndrome_mid != MSA_ECC_POISON;
  assign ded_top = read_top_q && double_top && syndrome_top != MSA_ECC_POISON;

  // held words
  always_ff @(posedge clk) begin
    if (read_mid_q) begin
      word_mid     <= fixed_mid;
      word_mid_err <= double_mid;
    end
    if (read_top_q) begin
      word_top     <= fixed_top;
      word_top_err <= double_top;
    end
  end

`ifndef SYNTHESIS
  a_one_read_per_line :
  assert property (@(posedge clk) disable iff (!rst_n) !(read_mid && read_top && line == line_mid));

  a_no_write_on_read :
  assert property (@(posedge clk) disable iff (!rst_n) write |-> !read_top);

  a_no_access_asleep :
  assert property (@(posedge clk) disable iff (!rst_n) sleep |-> !(read_mid || read_top || write));

  a_address_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    (read_mid || read_top || write) |-> 32'(addr) < WORDS);

  a_write_known :
  assert property (@(posedge clk) disable iff (!rst_n) write |-> !$isunknown(
      {write_data, write_poison, inject_single, inject_double}
  ));
`endif

endmodule
