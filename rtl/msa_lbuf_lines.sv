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

    // words held for the window and their flags, two clocks after the access
    output logic          sec_mid,
    output logic          sec_top,
    output logic          ded_mid,
    output logic          ded_top,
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

  // Each word read is held as it leaves the memory and corrected from the held copy, to keep
  // the SECDED decode off the macro output.
  logic [WORD_W-1:0] held_mid;
  logic [WORD_W-1:0] held_top;
  logic              held_mid_new;
  logic              held_top_new;

  always_ff @(posedge clk) begin
    if (read_mid_q) held_mid <= ram_rdata[line_q^LINE_W'(2)];
    if (read_top_q) held_top <= ram_rdata[line_q];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_mid_new <= 1'b0;
      held_top_new <= 1'b0;
    end else begin
      held_mid_new <= read_mid_q;
      held_top_new <= read_top_q;
    end
  end

  // correction
  logic           single_mid;
  logic           single_top;
  logic           double_mid;
  logic           double_top;
  msa_ecc_check_t syndrome_mid;
  msa_ecc_check_t syndrome_top;

  msa_secded_dec u_dec_mid (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_valid(held_mid_new),
      .data    (held_mid[MSA_ECC_DATA_W-1:0]),
      .check   (held_mid[WORD_W-1:MSA_ECC_DATA_W]),
      .data_out(word_mid),
      .single  (single_mid),
      .double  (double_mid),
      .syndrome(syndrome_mid)
  );

  msa_secded_dec u_dec_top (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_valid(held_top_new),
      .data    (held_top[MSA_ECC_DATA_W-1:0]),
      .check   (held_top[WORD_W-1:MSA_ECC_DATA_W]),
      .data_out(word_top),
      .single  (single_top),
      .double  (double_top),
      .syndrome(syndrome_top)
  );

  assign word_mid_err = double_mid;
  assign word_top_err = double_top;

  // flags are raised once a word, and a poisoned word is left to the stagger buffer's count
  assign sec_mid = held_mid_new && single_mid;
  assign sec_top = held_top_new && single_top;
  assign ded_mid = held_mid_new && double_mid && syndrome_mid != MSA_ECC_POISON;
  assign ded_top = held_top_new && double_top && syndrome_top != MSA_ECC_POISON;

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
