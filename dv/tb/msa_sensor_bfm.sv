module msa_sensor_bfm (
    input  logic        clk,
    output logic [47:0] tdata,
    output logic [2:0]  tuser,
    output logic        tlast,
    output logic        tvalid,
    input  logic        tready
);
  import msa_pkg::*;
  import msa_tb_pkg::*;

  // start of the current line, for the line-gap tests
  longint unsigned line_start_cycle;
  int unsigned lines_sent;

  initial begin
    tdata = '0;
    tuser = '0;
    tlast = 1'b0;
    tvalid = 1'b0;
  end

  // the sensor cannot be stalled, so a beat offered while TREADY is low is lost
  always @(posedge clk) begin
    if (tvalid) begin
      in_beats++;
      if (!tready) in_lost++;
    end
  end

  // padding codes and input gaps from a stream of the sensor's own
  msa_draw draw;

  function automatic int unsigned sensor_range(int unsigned low, int unsigned high);
    if (draw == null) draw = stream("sensor");
    return draw.urange(low, high);
  endfunction

  function automatic logic [47:0] beat_data(msa_frame f, msa_line_t line, int beat);
    logic [47:0] data;
    for (int i = 0; i < 4; i++) begin
      int col = 4 * beat + i;
      msa_code_t code;
      int exposure = line_exposure(line);
      if (col < f.width && line.row >= 0 && line.row < f.height && exposure != 3)
        code = (exposure == 2) ? f.vshort_px[line.row*f.width+col] :
               (exposure == 1) ? f.short_px[line.row*f.width+col] : f.long_px[line.row*f.width+col];
      else code = msa_code_t'(sensor_range(0, 4095));
      data[12*i+:12] = code;
    end
    return data;
  endfunction

  task automatic idle(int clocks);
    repeat (clocks) begin
      @(posedge clk);
      tvalid <= 1'b0;
      tuser <= '0;
      tlast <= 1'b0;
    end
  endtask

  task automatic send_line(msa_frame f, msa_line_t line);
    idle(line.gap);
    for (int beat = 0; beat < line.beats; beat++) begin
      while (sensor_gap_permille != 0 && sensor_range(0, 999) < sensor_gap_permille) idle(1);
      @(posedge clk);
      if (beat == 0) begin
        line_start_cycle = cycle;
        lines_sent++;
      end
      if (beat == 0 && line.sof) begin
        in_sof_count++;
        in_sof_cycles.push_back(cycle + 1);
      end
      tvalid <= 1'b1;
      tdata <= beat_data(f, line, beat);
      tuser <= {line.vshort_exp, line.short_exp, beat == 0 && line.sof};
      tlast <= line.tlast && beat == line.beats - 1;
    end
  endtask

  task automatic send_frame(msa_frame f);
    foreach (f.lines[i]) send_line(f, f.lines[i]);
    idle(1);
  endtask

  task automatic send_frame_then_blank(msa_frame f);
    send_frame(f);
    idle(f.vblank);
  endtask
endmodule
