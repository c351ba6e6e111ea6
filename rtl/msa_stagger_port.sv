module msa_stagger_port
  import msa_pkg::*;
  import msa_ecc_pkg::*;
#(
    parameter  int unsigned DEPTH  = MSA_STAGGER_SLOTS_TRIPLE * MSA_WORDS_PER_LINE,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                sleep,
    // writes
    input  logic                                wr_valid,
    input  logic          [         ADDR_W-1:0] wr_addr,
    input  logic          [MSA_WORD_DATA_W-1:0] wr_data,
    // reads
    input  logic                                rd_valid,
    input  logic          [         ADDR_W-1:0] rd_addr,
    input  msa_exposure_e                       rd_exposure,
    input  logic                                rd_epoch,
    output logic                                rd_ready,
    output logic                                rsp_valid,
    output msa_exposure_e                       rsp_exposure,
    output logic                                rsp_epoch,
    output logic          [MSA_WORD_DATA_W-1:0] rsp_data,
    output logic                                rsp_err,
    // ecc
    input  msa_inject_t                         inject,
    output logic                                inject_ack_single,
    output logic                                inject_ack_double,
    output logic                                sec,
    output logic                                ded,
    output logic                                idle
);

  typedef logic [ADDR_W-1:0] addr_t;

  // write queue
  // Writes arrive at most every other clock and always win the port, so one entry is enough
  // and the queue drains in the clock after each write.
  logic           wq_valid_q;
  addr_t          wq_addr_q;
  msa_ecc_data_t  wq_data_q;
  msa_ecc_check_t wq_check_q;
  msa_ecc_check_t wr_check;

  msa_secded_enc u_enc (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_valid(wr_valid),
      .data    (wr_data),
      .check   (wr_check)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) wq_valid_q <= 1'b0;
    else wq_valid_q <= wr_valid;
  end

  always_ff @(posedge clk) begin
    if (wr_valid) begin
      wq_addr_q  <= wr_addr;
      wq_data_q  <= wr_data;
      wq_check_q <= wr_check;
    end
  end

  // arbitration and error injection
  logic          grant_write;
  logic          grant_read;
  msa_ecc_data_t inject_mask;

  assign grant_write       = wq_valid_q;
  assign grant_read        = rd_valid & ~wq_valid_q;
  assign rd_ready          = grant_read;
  assign inject_ack_double = grant_write & inject.stg_double;
  assign inject_ack_single = grant_write & inject.stg_single & ~inject.stg_double;

  always_comb begin
    inject_mask    = '0;
    inject_mask[0] = inject_ack_single | inject_ack_double;
    inject_mask[1] = inject_ack_double;
  end

  // sram request register
  logic                           ram_ce_q;
  logic                           ram_we_q;
  addr_t                          ram_addr_q;
  logic          [MSA_WORD_W-1:0] ram_wdata_q;
  msa_exposure_e                  ram_exposure_q;
  logic                           ram_epoch_q;
  logic          [MSA_WORD_W-1:0] ram_rdata;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_ce_q <= 1'b0;
      ram_we_q <= 1'b0;
    end else begin
      ram_ce_q <= grant_write | grant_read;
      ram_we_q <= grant_write;
    end
  end

  always_ff @(posedge clk) begin
    if (grant_write) begin
      ram_addr_q  <= wq_addr_q;
      ram_wdata_q <= {wq_check_q, wq_data_q ^ inject_mask};
    end else if (grant_read) begin
      ram_addr_q     <= rd_addr;
      ram_exposure_q <= rd_exposure;
      ram_epoch_q    <= rd_epoch;
    end
  end

  msa_ram_sp #(
      .WIDTH(MSA_WORD_W),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk  (clk),
      .sleep(sleep),
      .ce   (ram_ce_q),
      .we   (ram_we_q),
      .addr (ram_addr_q),
      .wdata(ram_wdata_q),
      .rdata(ram_rdata)
  );

  // read data check
  logic           read_q;
  msa_exposure_e  read_exposure_q;
  logic           read_epoch_q;
  logic           dec_valid_q;
  logic           single;
  logic           double;
  msa_ecc_data_t  dec_data;
  msa_ecc_check_t syndrome;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q      <= 1'b0;
      dec_valid_q <= 1'b0;
    end else begin
      read_q      <= ram_ce_q & ~ram_we_q;
      dec_valid_q <= read_q;
    end
  end

  always_ff @(posedge clk) begin
    if (ram_ce_q && !ram_we_q) begin
      read_exposure_q <= ram_exposure_q;
      read_epoch_q    <= ram_epoch_q;
    end
  end

  always_ff @(posedge clk) begin
    if (read_q) begin
      rsp_exposure <= read_exposure_q;
      rsp_epoch    <= read_epoch_q;
    end
  end

  msa_secded_dec #(
      .OUTPUT_REG(1'b1)
  ) u_dec (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_valid(read_q),
      .data    (ram_rdata[MSA_WORD_DATA_W-1:0]),
      .check   (ram_rdata[MSA_WORD_W-1:MSA_WORD_DATA_W]),
      .data_out(dec_data),
      .single  (single),
      .double  (double),
      .syndrome(syndrome)
  );

  assign rsp_valid = dec_valid_q;
  assign rsp_data  = dec_data;
  assign rsp_err   = double;
  assign sec       = dec_valid_q & single;
  assign ded       = dec_valid_q & double;
  assign idle      = ~wq_valid_q & ~ram_ce_q & ~read_q & ~dec_valid_q;

  // the syndrome is for diagnosis, and the line buffer bits of the injection belong to msa_lbuf
  logic unused_port;
  assign unused_port = ^{
    syndrome, inject.lbuf_single, inject.lbuf_double, inject.lbuf_vs_single, inject.lbuf_vs_double
  };

  // assertions
  // The checks over two clocks start from registered antecedents, which the reset clears,
  // because the gated clock can stop across a reset, and a simulator that samples disable iff
  // only at the clock would keep an attempt from before the reset.
  logic              write_seen_q;
  logic              read_stalled_q;
  logic [ADDR_W-1:0] held_addr_q;
  msa_exposure_e     held_exposure_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_seen_q    <= 1'b0;
      read_stalled_q  <= 1'b0;
      held_addr_q     <= '0;
      held_exposure_q <= msa_exposure_e'('0);
    end else begin
      write_seen_q    <= wr_valid;
      read_stalled_q  <= rd_valid && !rd_ready;
      held_addr_q     <= rd_addr;
      held_exposure_q <= rd_exposure;
    end
  end

  a_write_rate :
  assert property (@(posedge clk) disable iff (!rst_n) write_seen_q |-> !wr_valid);

  a_one_access :
  assert property (@(posedge clk) disable iff (!rst_n) !(grant_write && grant_read));

  a_no_access_asleep :
  assert property (@(posedge clk) disable iff (!rst_n) sleep |-> !ram_ce_q);

  a_read_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_stalled_q |-> rd_valid && rd_addr == held_addr_q && rd_exposure == held_exposure_q);

  a_inject_one_word :
  assert property (@(posedge clk) disable iff (!rst_n) !(inject_ack_single && inject_ack_double));

endmodule
