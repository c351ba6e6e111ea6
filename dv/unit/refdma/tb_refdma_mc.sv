module tb_refdma_mc;
  import msa_pkg::*;

  localparam int unsigned BEAT_BITS = MSA_AXI_DATA_W;
  localparam int unsigned WATCHDOG_IDLE = 20000;

  typedef struct {
    logic [3:0] id;
    longint     addr;
    int         beats;
    int         sent;
    longint     ready_cycle;
  } read_burst_t;

  typedef struct {
    longint addr;
    int     beats;
    int     got;
  } write_burst_t;

  typedef struct {longint ready_cycle;} write_response_t;

  typedef struct {
    longint      due;
    int          pixel;
    logic [15:0] code;
  } pixel_event_t;

  typedef struct {
    longint addr;
    int     beats;
  } expected_read_t;

  // clock and ports
  logic                clk;
  logic                rst_n;
  msa_cfg_t            cfg;
  logic                frame_start;
  logic                frame_filters;
  logic                frame_end;
  logic                frame_done;
  logic                head_end;
  logic                filter;
  logic                ref_ready;
  logic                wr_ready;
  logic                take;
  logic                take_filter;
  logic                codec_run;
  logic                ref_pop;
  logic         [15:0] ref_code;
  logic                wr_valid;
  logic         [15:0] wr_code;
  logic                wr_row_end;
  msa_axi_req_t        axi_req;
  msa_axi_rsp_t        axi_rsp;
  logic                rd_error;
  logic                wr_error;
  logic                fmt_error;
  logic                drained;
  logic                busy;
  logic                ref_buffer;

  assign codec_run = cfg.enable && cfg.tnr_en && cfg.ref_comp;

  msa_refdma dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg_pipe     (cfg),
      .frame_start  (frame_start),
      .frame_filters(frame_filters),
      .frame_bad    (1'b0),
      .frame_end    (frame_end),
      .frame_done   (frame_done),
      .head_end     (head_end),
      .filter       (filter),
      .ref_ready    (ref_ready),
      .wr_ready     (wr_ready),
      .take         (take),
      .take_filter  (take_filter),
      .enc_run      (codec_run),
      .dec_run      (codec_run),
      .ref_pop      (ref_pop),
      .ref_code     (ref_code),
      .wr_valid     (wr_valid),
      .wr_code      (wr_code),
      .wr_row_end   (wr_row_end),
      .axi_req_o    (axi_req),
      .axi_rsp_i    (axi_rsp),
      .rd_error     (rd_error),
      .wr_error     (wr_error),
      .fmt_error    (fmt_error),
      .drained      (drained),
      .busy         (busy),
      .ref_buffer   (ref_buffer)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // options
  int unsigned frames;
  int          width;
  int          height;
  int          stride;
  int          comp_option;
  int          dx_limit;
  int          dy_limit;
  bit          positive;
  int unsigned mc_percent;
  int unsigned filter_percent;
  int unsigned latency_min;
  int unsigned latency_max;
  int unsigned stall_percent;
  int unsigned head_gap_percent;
  int          la_max_option;
  int          wr_max_option;
  bit          flat;
  bit          rate_check;
  int unsigned pop_delay;
  int unsigned wr_delay;

  // results
  int unsigned errors;
  int unsigned checks;
  longint      cycle;
  int unsigned pops_total;
  int unsigned bypass_total;
  int unsigned mc_frames;
  int unsigned filtered_mc_frames;
  longint      rate_takes;
  longint      rate_stalls;

  function automatic bit chance(input int unsigned percent);
    return $urandom_range(0, 99) < percent;
  endfunction

  function automatic int max2(input int a, input int b);
    return (a > b) ? a : b;
  endfunction

  function automatic int min2(input int a, input int b);
    return (a < b) ? a : b;
  endfunction

  task automatic fail(input string message);
    errors++;
    if (errors <= 30) $error("cycle %0d: %s", cycle, message);
  endtask

  task automatic check(input bit condition, input string message);
    checks++;
    if (!condition) fail(message);
  endtask

  // The reference held by each buffer, as codes per pixel, and the beats of each row that the
  // frame which wrote it stored.
  bit                              comp;
  longint                          buffer_base     [ 2];
  logic            [         15:0] buffer_image    [ 2]      [];
  int                              buffer_row_beats[ 2]      [];
  bit                              buffer_state;
  logic            [BEAT_BITS-1:0] memory          [longint];

  // frame
  bit                              frame_mc;
  bit                              frame_filtering;
  int                              dx;
  int                              dy;
  int                              read_buffer;
  int                              write_buffer;
  int                              row_first;
  int                              row_last;
  int                              col_first;
  int                              col_last;
  bit                              window_empty;
  expected_read_t                  expected        [ $];
  logic            [         15:0] new_image       [];
  int                              new_row_beats   [];
  longint                          bytes_written;

  // memory slave
  read_burst_t                     reads           [ $];
  write_burst_t                    aw_queue        [ $];
  write_response_t                 responses       [ $];
  int                              r_current;
  bit                              b_held;

  task automatic take_ar();
    read_burst_t burst;
    burst.id          = axi_req.ar.id;
    burst.addr        = longint'(axi_req.ar.addr);
    burst.beats       = int'(axi_req.ar.len) + 1;
    burst.sent        = 0;
    burst.ready_cycle = cycle + $urandom_range(latency_min, latency_max);
    check(frame_filtering, "read in a frame that does not filter");
    if (expected.size() == 0) begin
      fail($sformatf("read of %08h beyond the frame's reads", axi_req.ar.addr));
    end else begin
      expected_read_t next;
      next = expected.pop_front();
      check(burst.addr == next.addr && burst.beats == next.beats, $sformatf(
            "read of %08h, %0d beats, expected %08h, %0d beats",
            axi_req.ar.addr,
            burst.beats,
            next.addr,
            next.beats
            ));
    end
    reads.push_back(burst);
  endtask

  task automatic take_aw();
    write_burst_t burst;
    longint       offset;
    burst.addr  = longint'(axi_req.aw.addr);
    burst.beats = int'(axi_req.aw.len) + 1;
    burst.got   = 0;
    offset      = burst.addr - buffer_base[write_buffer];
    check(
        offset >= 0 && offset < longint'(height) * stride && offset % stride + 16 * burst.beats
          <= 2 * width,
        $sformatf(
        "write of %08h, %0d beats, outside buffer %0d", axi_req.aw.addr, burst.beats, write_buffer
        ));
    aw_queue.push_back(burst);
  endtask

  task automatic take_w();
    longint offset;
    int     row;
    if (aw_queue.size() == 0) begin
      fail("write data before its address");
      return;
    end
    memory[aw_queue[0].addr/16+aw_queue[0].got] = axi_req.w.data;
    offset = aw_queue[0].addr - buffer_base[write_buffer];
    row = int'(offset / stride);
    if (row >= 0 && row < height) new_row_beats[row]++;
    bytes_written += 16;
    aw_queue[0].got++;
    check(axi_req.w.last == (aw_queue[0].got == aw_queue[0].beats), "WLAST out of place");
    if (aw_queue[0].got == aw_queue[0].beats) begin
      responses.push_back('{ready_cycle: cycle + $urandom_range(latency_min, latency_max)});
      void'(aw_queue.pop_front());
    end
  endtask

  // write responses go by the IDs of the bursts in address order
  logic [3:0] aw_ids[$];

  task automatic drive_slave();
    int candidates[$];
    axi_rsp = '0;
    axi_rsp.ar_ready = !chance(stall_percent);
    axi_rsp.aw_ready = !chance(stall_percent);
    // write data is taken once its address has been
    axi_rsp.w_ready = !chance(stall_percent) && aw_queue.size() != 0;
    if (r_current < 0) begin
      foreach (reads[index]) if (reads[index].ready_cycle <= cycle) candidates.push_back(index);
      if (candidates.size() != 0) r_current = candidates[$urandom_range(0, candidates.size()-1)];
    end
    if (r_current >= 0 && !chance(stall_percent)) begin
      longint beat;
      beat = reads[r_current].addr / 16 + reads[r_current].sent;
      axi_rsp.r_valid = 1'b1;
      axi_rsp.r.id = reads[r_current].id;
      axi_rsp.r.last = reads[r_current].sent == reads[r_current].beats - 1;
      axi_rsp.r.resp = 2'b00;
      axi_rsp.r.data = memory.exists(beat) ? memory[beat] : {8{16'(beat)}};
    end
    if (responses.size() != 0 && responses[0].ready_cycle <= cycle && aw_ids.size() != 0) begin
      axi_rsp.b_valid = 1'b1;
      axi_rsp.b.id    = aw_ids[0];
      axi_rsp.b.resp  = 2'b00;
    end
  endtask

  // the frame's window and reads, from the specification's formulas
  task automatic plan_frame();
    read_buffer  = buffer_state;
    write_buffer = frame_mc ? 1 - buffer_state : buffer_state;
    row_first    = max2(0, 2 * dy);
    row_last     = min2(height - 1, height - 1 + 2 * dy);
    col_first    = max2(0, 2 * dx);
    col_last     = min2(width - 1, width - 1 + 2 * dx);
    window_empty = 2 * (dx < 0 ? -dx : dx) >= width || 2 * (dy < 0 ? -dy : dy) >= height;
    expected.delete();
    if (frame_filtering && !(frame_mc && window_empty)) begin
      for (
          int row = (frame_mc ? row_first : 0); row <= (frame_mc ? row_last : height - 1); row++
      ) begin
        longint row_addr;
        row_addr = buffer_base[read_buffer] + longint'(row) * stride;
        if (comp) begin
          int length;
          length = buffer_row_beats[read_buffer][row];
          for (int burst = 0; 16 * burst < length; burst++) begin
            expected.push_back('{addr: row_addr + 256 * burst,
                               beats: min2(16, length - 16 * burst)});
          end
        end else begin
          int first;
          int last;
          first = frame_mc ? col_first / 128 : 0;
          last  = frame_mc ? col_last / 128 : (width - 1) / 128;
          for (int burst = first; burst <= last; burst++) begin
            expected.push_back('{addr: row_addr + 256 * burst,
                               beats: min2(128, width - 128 * burst) / 8});
          end
        end
      end
    end
  endtask

  task automatic run_frame(input int index);
    msa_cfg_t     set;
    int           takes;
    int           pixels;
    bit           end_sent;
    longint       idle_cycles;
    pixel_event_t pops        [$];
    pixel_event_t codes       [$];
    bit           done_seen;
    logic  [15:0] flat_code;

    frame_mc = chance(mc_percent);
    dx = frame_mc ? $urandom_range(0, 2 * dx_limit) - dx_limit : 0;
    dy = frame_mc ? $urandom_range(0, 2 * dy_limit) - dy_limit : 0;
    if (positive) begin
      dx = (dx < 0) ? -dx : dx;
      dy = (dy < 0) ? -dy : dy;
    end
    if (frame_mc && chance(15)) begin
      dx = 0;
      dy = 0;
    end
    // the first frame has no reference, and a frame without a written buffer cannot filter
    frame_filtering = index > 0 && chance(filter_percent);
    plan_frame();
    mc_frames += frame_mc;
    filtered_mc_frames += frame_mc && frame_filtering && !window_empty;

    set            = msa_cfg_t'(0);
    set.enable     = 1'b1;
    set.tnr_en     = 1'b1;
    set.ref_comp   = comp;
    set.width      = 12'(width);
    set.height     = 12'(height);
    set.ref_base   = 32'(buffer_base[0]);
    set.ref_base_b = 32'(buffer_base[1]);
    set.ref_stride = 24'(stride);
    set.la_max     = (la_max_option >= 0) ? 4'(la_max_option) : 4'($urandom);
    set.wr_max     = (wr_max_option >= 0) ? 4'(wr_max_option) : 4'($urandom);
    set.mc         = frame_mc;
    set.mc_dx      = MSA_MC_DX_W'(dx);
    set.mc_dy      = MSA_MC_DY_W'(dy);

    new_image      = new[width * height];
    new_row_beats  = new[height];
    foreach (new_row_beats[row]) new_row_beats[row] = 0;
    bytes_written = 0;
    takes = 0;
    pixels = width * height;
    end_sent = 1'b0;
    idle_cycles = 0;
    done_seen = 1'b0;
    r_current = -1;
    flat_code = flat ? 16'($urandom) : '0;

    @(negedge clk);
    cfg = set;
    frame_start = 1'b1;
    frame_filters = frame_filtering;
    @(negedge clk);
    frame_start   = 1'b0;
    frame_filters = 1'b0;
    // BUF reads through the start pulse, so it is sampled once the pulse has dropped
    #1;
    check(ref_buffer == (frame_mc ? !buffer_state : buffer_state), $sformatf(
          "frame %0d: BUF %0d after entry", index, ref_buffer));

    forever begin
      bit want;
      bit has_ref;
      int x;
      int y;
      x = takes % width;
      y = takes / width;
      has_ref = !frame_mc || (x + 2 * dx >= 0 && x + 2 * dx <= width - 1 && y + 2 * dy >= 0 &&
                              y + 2 * dy <= height - 1);

      // filter and write side of pixels taken earlier
      ref_pop = pops.size() != 0 && pops[0].due == cycle;
      wr_valid = codes.size() != 0 && codes[0].due == cycle;
      wr_code = wr_valid ? codes[0].code : 'x;
      wr_row_end = wr_valid ? codes[0].pixel % width == width - 1 : 1'bx;
      drive_slave();
      #1;

      // head
      want = takes < pixels && !chance(head_gap_percent);
      take = want && wr_ready && (!filter || ref_ready);
      take_filter = take && filter;
      // the rate counts from row 1, as row 0 waits for the first reads
      if (rate_check && frame_filtering && want && y >= 1) begin
        if (take) rate_takes++;
        else rate_stalls++;
      end
      @(posedge clk);

      if (take) begin
        logic [15:0] code;
        check(filter == (frame_filtering && has_ref), $sformatf(
              "frame %0d: pixel (%0d, %0d) taken with filter %0d, reference position %0d",
              index,
              x,
              y,
              filter,
              has_ref
              ));
        if (take_filter) begin
          pops.push_back('{due: cycle + pop_delay, pixel: (y + 2 * dy) * width + x + 2 * dx,
                         code: buffer_image[read_buffer][(y+2*dy)*width+x+2*dx]});
        end else begin
          bypass_total++;
        end
        code = flat ? flat_code : 16'($urandom);
        new_image[takes] = code;
        codes.push_back('{due: cycle + wr_delay, pixel: takes, code: code});
        takes++;
      end
      if (ref_pop) begin
        pixel_event_t entry;
        entry = pops.pop_front();
        check(ref_code === entry.code, $sformatf(
              "frame %0d: reference pixel %0d read as %04h, expected %04h",
              index,
              entry.pixel,
              ref_code,
              entry.code
              ));
        pops_total++;
      end
      if (wr_valid) void'(codes.pop_front());
      if (axi_req.ar_valid && axi_rsp.ar_ready) take_ar();
      if (axi_req.aw_valid && axi_rsp.aw_ready) begin
        take_aw();
        aw_ids.push_back(axi_req.aw.id);
      end
      if (axi_req.w_valid && axi_rsp.w_ready) take_w();
      if (axi_rsp.r_valid && axi_req.r_ready) begin
        reads[r_current].sent++;
        if (axi_rsp.r.last) begin
          reads.delete(r_current);
          r_current = -1;
        end
      end
      if (axi_rsp.b_valid && axi_req.b_ready) begin
        void'(responses.pop_front());
        void'(aw_ids.pop_front());
      end
      check(!rd_error && !wr_error && !fmt_error, $sformatf("frame %0d: error raised", index));
      if (frame_done) done_seen = 1'b1;
      @(negedge clk);
      cycle++;
      frame_end = 1'b0;
      // the last output beat
      if (takes == pixels && pops.size() == 0 && codes.size() == 0 && !end_sent) begin
        frame_end = 1'b1;
        end_sent  = 1'b1;
      end
      if (done_seen) break;
      if (take || ref_pop || wr_valid || axi_rsp.r_valid) idle_cycles = 0;
      else idle_cycles++;
      if (idle_cycles > WATCHDOG_IDLE) begin
        fail($sformatf("frame %0d: no progress, %0d of %0d pixels", index, takes, pixels));
        break;
      end
    end
    frame_end = 1'b0;
    take = 1'b0;
    take_filter = 1'b0;
    ref_pop = 1'b0;
    wr_valid = 1'b0;
    repeat (2) @(negedge clk);
    head_end = 1'b1;
    @(negedge clk);
    head_end = 1'b0;
    repeat (3) @(negedge clk);

    // totals
    check(expected.size() == 0, $sformatf(
          "frame %0d: %0d reads never requested", index, expected.size()));
    if (!comp) begin
      check(bytes_written == 2 * longint'(width) * height, $sformatf(
            "frame %0d: %0d bytes written", index, bytes_written));
    end
    buffer_image[write_buffer] = new_image;
    buffer_row_beats[write_buffer] = new_row_beats;
    if (frame_mc) buffer_state = !buffer_state;
    $display("frame %0d: %s%s, DX %0d, DY %0d, %s, buffer %0d read, %0d written", index,
             comp ? "compressed" : "uncompressed", frame_mc ? " with MC" : "", dx, dy,
             frame_filtering ? "filters" : "does not filter", read_buffer, write_buffer);
  endtask

  initial begin
    frames           = 12;
    width            = 384;
    height           = 16;
    stride           = 0;
    comp_option      = -1;
    dx_limit         = 20;
    dy_limit         = 4;
    mc_percent       = 80;
    filter_percent   = 90;
    latency_min      = 1;
    latency_max      = 80;
    stall_percent    = 20;
    head_gap_percent = 10;
    la_max_option    = -1;
    wr_max_option    = -1;
    pop_delay        = 30;
    wr_delay         = 40;
    void'($value$plusargs("frames=%d", frames));
    void'($value$plusargs("width=%d", width));
    void'($value$plusargs("height=%d", height));
    void'($value$plusargs("stride=%d", stride));
    void'($value$plusargs("comp=%d", comp_option));
    void'($value$plusargs("dx_limit=%d", dx_limit));
    void'($value$plusargs("dy_limit=%d", dy_limit));
    void'($value$plusargs("mc_percent=%d", mc_percent));
    void'($value$plusargs("filter_percent=%d", filter_percent));
    void'($value$plusargs("latency_min=%d", latency_min));
    void'($value$plusargs("latency_max=%d", latency_max));
    void'($value$plusargs("stall_percent=%d", stall_percent));
    void'($value$plusargs("head_gap_percent=%d", head_gap_percent));
    void'($value$plusargs("la_max=%d", la_max_option));
    void'($value$plusargs("wr_max=%d", wr_max_option));
    positive   = $test$plusargs("positive");
    flat       = $test$plusargs("flat");
    rate_check = $test$plusargs("rate_check");
    if (stride == 0) stride = 256 * ((2 * width + 255) / 256 + 1);
    comp = (comp_option >= 0) ? comp_option[0] : chance(50);
    // two buffers that do not overlap, in either order
    buffer_base[0] = 256 * longint'($urandom_range(0, 1 << 12));
    buffer_base[1] = buffer_base[0] + longint'(height) * stride + 256 * $urandom_range(0, 64);
    if (chance(50)) begin
      longint swap;
      swap = buffer_base[0];
      buffer_base[0] = buffer_base[1];
      buffer_base[1] = swap;
    end
    buffer_state       = 1'b0;

    errors             = 0;
    checks             = 0;
    cycle              = 0;
    pops_total         = 0;
    bypass_total       = 0;
    mc_frames          = 0;
    filtered_mc_frames = 0;
    rate_takes         = 0;
    rate_stalls        = 0;
    cfg                = msa_cfg_t'(0);
    frame_start        = 1'b0;
    frame_filters      = 1'b0;
    frame_end          = 1'b0;
    head_end           = 1'b0;
    take               = 1'b0;
    take_filter        = 1'b0;
    ref_pop            = 1'b0;
    wr_valid           = 1'b0;
    wr_code            = '0;
    wr_row_end         = 1'b0;
    axi_rsp            = '0;
    rst_n              = 1'b1;
    #1;
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    for (int index = 0; index < frames; index++) run_frame(index);

    $display("frames with MC %0d (%0d filtered with a window), codes read %0d, bypassed %0d",
             mc_frames, filtered_mc_frames, pops_total, bypass_total);
    if (pops_total == 0 || checks == 0) fail("nothing was checked");
    if (mc_percent != 0) check(filtered_mc_frames != 0, "no frame with MC filtered");
    if (rate_check) begin
      $display("takes from row 1 %0d, head waited %0d clocks", rate_takes, rate_stalls);
      check(rate_takes != 0, "no take counted for the rate");
      check(rate_stalls == 0, $sformatf("head waited %0d clocks after row 0", rate_stalls));
    end
    $display("checks %0d, errors %0d", checks, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
