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
      .push (in_valid),
      .wdata(push_entry),
      .pop  (pop),
      .rdata(head_entry),
      .empty(empty),
      .full (full),
      .count(count)
  );

  // stream port
  assign m_axis_tvalid = ~empty;
  assign m_axis_tdata  = head_entry.data;
  assign m_axis_tuser  = head_entry.sof;
  assign m_axis_tlast  = head_entry.eol;
  assign pop           = m_axis_tvalid & m_axis_tready;

  // credits and frame end
  // Both pulses are taken straight from the handshake, because registering them would keep the
  // output clock running into blanking for the clock that clears them.
  assign credit_return = pop;
  assign frame_done    = pop & head_entry.frame_end;
  assign busy          = ~empty;

`ifndef SYNTHESIS
  // assertions
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> !full)
  else $error("msa_out_stage: output FIFO overflow, more credits than entries");

  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) count <= COUNT_W'(DEPTH))
  else $error("msa_out_stage: FIFO count beyond its depth");

  a_tdata_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(
      {m_axis_tdata, m_axis_tuser, m_axis_tlast}
  ))
  else $error("msa_out_stage: output changed while stalled");

  a_in_known :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> !$isunknown(push_entry))
  else $error("msa_out_stage: unknown pixel pushed");
`endif

endmodule
