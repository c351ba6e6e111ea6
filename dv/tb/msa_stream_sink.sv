module msa_stream_sink #(
    parameter int unsigned DATA_W = 32
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic [DATA_W-1:0] tdata,
    input  logic              tuser,
    input  logic              tlast,
    input  logic              tvalid,
    output logic              tready
);
  import msa_tb_pkg::*;

  bit in_row;
  longint unsigned row_bubbles;
  longint unsigned row_ready;
  longint unsigned row_beats;
  longint unsigned accepted;
  longint unsigned last_accept_cycle;

  msa_draw ready_draw;

  initial tready = 1'b0;

  always @(posedge clk) begin
    // throughput within rows: a ready clock without a beat is a bubble
    if (throughput_enable && (in_row || (tvalid && tready))) begin
      if (tready) row_ready++;
      if (tready && !tvalid) row_bubbles++;
    end
    if (tvalid && tready && rst_n) begin
      msa_beat_t beat;
      beat.data = 32'(tdata);
      beat.sof = tuser;
      beat.last = tlast;
      beat.cycle = cycle;
      out_beats.push_back(beat);
      accepted++;
      last_accept_cycle = cycle;
      row_beats++;
      in_row = !tlast;
      if (tlast) begin
        if (throughput_enable) begin
          throughput_rows++;
          throughput_beats += row_beats;
          throughput_ready_cycles += row_ready;
          throughput_bubbles += row_bubbles;
          if (row_bubbles > throughput_worst_row_bubbles) throughput_worst_row_bubbles = row_bubbles;
        end
        row_beats = 0;
        row_ready = 0;
        row_bubbles = 0;
      end
    end
    if (!rst_n) begin
      in_row = 0;
      row_beats = 0;
      row_ready = 0;
      row_bubbles = 0;
    end
    if (ready_draw == null) ready_draw = stream("sink");
    tready <= rst_n && !sink_stall && (ready_draw.urange(0, 999) < sink_ready_permille);
  end

  // output held while not accepted
  property p_hold;
    @(posedge clk) disable iff (!rst_n) tvalid && !tready |=> tvalid && $stable(tdata) && $stable(tuser) &&
      $stable(tlast);
  endproperty
  a_hold : assert property (p_hold) else tb_error("output changed while TREADY was low");

  a_known : assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(tvalid) &&
                             (!tvalid || !$isunknown({tdata, tuser, tlast})))
    else tb_error("unknown value on the output stream");
endmodule
