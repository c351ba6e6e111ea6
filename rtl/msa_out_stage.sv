module msa_out_stage
  import msa_pkg::*;
#(
    parameter int unsigned DATA_W = MSA_FRONT_OUT_W,
    parameter int unsigned DEPTH  = 40
) (
    input logic clk,
    // lint_off: the assertions read the reset in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    input logic                   in_valid,
    input logic      [DATA_W-1:0] in_data,
    // lint_off: only the framing bits of the pixel position are carried to the port
    /* verilator lint_off UNUSEDSIGNAL */
    input msa_meta_t              in_meta,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic [DATA_W-1:0] m_axis_tdata,
    output logic              m_axis_tuser,
    output logic              m_axis_tlast,
    output logic              m_axis_tvalid,
    input  logic              m_axis_tready,

    output logic credit_return,
    output logic frame_done,
    output logic busy
);

  typedef struct packed {
    logic              frame_end;
    logic              eol;
    logic              sof;
    logic [DATA_W-1:0] data;
  } entry_t;

  localparam int unsigned ENTRY_W = $bits(entry_t);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  entry_t               push_entry;
  entry_t               head_entry;
  logic                 pop;
  logic                 empty;
  logic                 full;
  logic   [COUNT_W-1:0] count;

  always_comb begin
    push_entry.data      = in_data;
    push_entry.sof       = in_meta.sof;
    push_entry.eol       = in_meta.eol;
    push_entry.frame_end = in_meta.eof;
  end

  msa_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk  (clk),
      .rst_n(rst_n),
      .flush(1'b0),
      .push (in_valid),
      .wdata(push_entry),
      .pop  (pop),
      .rdata(head_entry),
      .empty(empty),
      .full (full),
      .count(count)
  );

  // port register
  // The port is driven from a register, because the clock tree's latency and the read mux of the
  // FIFO together take more than the output budget. The register is one more entry, so it pops
  // the FIFO whenever it is empty or being emptied and keeps one pixel per clock.
  entry_t port_q;
  logic   port_valid_q;
  logic   port_take;
  logic   port_done;

  assign port_take = ~port_valid_q | m_axis_tready;
  assign pop       = ~empty & port_take;
  assign port_done = port_valid_q & m_axis_tready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_valid_q <= 1'b0;
    end else if (port_take) begin
      port_valid_q <= ~empty;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_q <= '0;
    end else if (pop) begin
      port_q <= head_entry;
    end
  end

  // stream port
  assign m_axis_tvalid = port_valid_q;
  assign m_axis_tdata  = port_q.data;
  assign m_axis_tuser  = port_q.sof;
  assign m_axis_tlast  = port_q.eol;

  // credits and frame end
  // Both pulses are taken straight from the handshakes, because registering them would keep the
  // output clock running into blanking for the clock that clears them. A credit returns as its
  // pixel leaves the FIFO, and the frame ends as its last pixel leaves the port.
  assign credit_return = pop;
  assign frame_done    = port_done & port_q.frame_end;
  assign busy          = ~empty | port_valid_q;

`ifndef SYNTHESIS
  // assertions
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> !full)
  else $error("msa_out_stage: output FIFO overflow, more credits than entries");

  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) count <= COUNT_W'(DEPTH))
  else $error("msa_out_stage: FIFO count beyond its depth");

  // The stall check starts from a registered antecedent, which the reset clears, because a reset
  // can fall between two edges of the gated clock, and a simulator that samples disable iff only
  // at the clock would keep an attempt from before the reset.
  logic   stalled_q;
  entry_t stalled_entry_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stalled_q       <= 1'b0;
      stalled_entry_q <= '0;
    end else begin
      stalled_q       <= m_axis_tvalid && !m_axis_tready;
      stalled_entry_q <= port_q;
    end
  end

  a_tdata_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      stalled_q |-> m_axis_tvalid && port_q == stalled_entry_q)
  else $error("msa_out_stage: output changed while stalled");

  a_in_known :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> !$isunknown(push_entry))
  else $error("msa_out_stage: unknown pixel pushed");
`endif

endmodule
