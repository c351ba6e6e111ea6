module tb_stats;
  import msa_pkg::*;

  localparam int unsigned COUNT_MAX = (1 << 24) - 1;
  localparam int unsigned BINS = 256;
  localparam int unsigned ZONES = 64;
  localparam int unsigned LAST_ZONE = 7;
  localparam int unsigned EXPOSURES = 3;
  localparam int unsigned LONG = 0;
  localparam int unsigned SHORT = 1;
  localparam int unsigned VSHORT = 2;
  localparam int unsigned RAMS = 8;
  localparam int unsigned READ_TIMEOUT = 200;
  localparam int unsigned UPDATE_DRAIN = 6;
  localparam int unsigned DROP_RETIRE = 4;
  localparam int unsigned DROP_IDLE = 8;
  localparam int unsigned DROP_HOLD_MAX = 3;
  localparam logic [MSA_APB_ADDR_W-1:0] LONG_HIST_BASE = 13'h1000;
  localparam logic [MSA_APB_ADDR_W-1:0] SHORT_HIST_BASE = 13'h1400;
  localparam logic [MSA_APB_ADDR_W-1:0] LONG_ZONE_BASE = 13'h1800;
  localparam logic [MSA_APB_ADDR_W-1:0] SHORT_ZONE_BASE = 13'h1900;
  localparam logic [MSA_APB_ADDR_W-1:0] VALID_ADDR = 13'h1A00;
  localparam logic [MSA_APB_ADDR_W-1:0] VSHORT_HIST_BASE = 13'h1C00;
  localparam int unsigned WINDOW_WORDS = 3 * BINS + 2 * ZONES + 1;

  typedef enum int unsigned {
    DROP_ASLEEP,
    DROP_AWAKE,
    DROP_RETRY,
    DROP_KINDS
  } drop_kind_e;

  logic           clk;
  logic           gated_clk;
  logic           gate_en;
  logic           rst_n;
  msa_cfg_t       cfg;
  logic           in_valid;
  msa_sat_t       sat;
  msa_lin_t       short_px;
  logic           frame_done;
  logic           frame_end;
  logic           frame_bad;
  logic           sleep;
  msa_stats_req_t stats_req;
  msa_stats_rsp_t stats_rsp;
  logic           busy;
  logic           window_busy;
  logic           run_en;

  // the unit runs on its own gated clock, enabled as in the core
  assign run_en  = (cfg.enable & cfg.stats_en) | stats_req.valid;
  assign gate_en = (run_en & (in_valid | busy)) | window_busy;

  msa_clk_gate u_gate (
      .clk    (clk),
      .en     (gate_en),
      .test_en(1'b0),
      .gclk   (gated_clk)
  );

  msa_stats u_dut (
      .clk       (gated_clk),
      .rst_n     (rst_n),
      .cfg_pipe  (cfg),
      .in_valid  (in_valid),
      .sat       (sat),
      .short_px  (short_px),
      .frame_done(frame_done),
      .frame_end (frame_end),
      .frame_bad (frame_bad),
      .sleep     (sleep),
      .stats_req (stats_req),
      .stats_rsp  (stats_rsp),
      .busy       (busy),
      .window_busy(window_busy)
  );

  // knobs
  int unsigned frames;
  int unsigned watchdog_cycles;
  int unsigned flat_percent;
  int unsigned linear_percent;
  int unsigned bad_percent;
  int unsigned blank_percent;
  int unsigned early_done_percent;
  int unsigned abort_percent;
  int unsigned disable_percent;
  int unsigned gap_percent;
  int unsigned wide_percent;
  int unsigned zone_edges;
  int unsigned saturate;
  int unsigned sleep_probe;
  int unsigned bad_at_done_percent;
  int unsigned triple_percent;
  int unsigned split_percent;
  int unsigned dropped_reads;

  // model state
  int unsigned running_hist        [EXPOSURES][ BINS];
  int unsigned running_zone        [EXPOSURES][ZONES];
  bit          running_bad;
  bit          running_triple;
  int unsigned finished_hist       [EXPOSURES][ BINS];
  int unsigned finished_zone       [EXPOSURES][ZONES];
  bit          finished_valid;
  bit          finished_vshort_valid;
  int unsigned triple_frames;
  int unsigned vshort_reads_zero;
  int unsigned vshort_reads_counted;
  int unsigned vshort_quiet_frames;
  int unsigned previous_last_pixel_cycle;
  // split frames run, dual then triple, and short pixels whose zone count differs between the
  // CLIP2_HI and CLIP_HI thresholds
  int unsigned split_frames        [    2];
  int unsigned split_limit_pixels;
  int unsigned split_vshort_counted;

  int unsigned cycle;
  int unsigned errors;
  int unsigned reads_checked;
  int unsigned reads_waited;
  int unsigned reads_abandoned;
  int unsigned reads_dropped     [DROP_KINDS][DROP_HOLD_MAX];
  int unsigned errors_seen;
  int unsigned max_count_seen;
  int unsigned saturated_reads;
  int unsigned same_bin_runs;
  int unsigned probes;
  bit          hold_reads;
  bit          reader_busy;
  bit          stop_reader;
  int unsigned sweep_index;
  bit          sweep_complete;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // LOG2Q4 as the specification defines it
  function automatic int unsigned log2q4(input int unsigned value);
    int unsigned position;
    int unsigned fraction;
    if (value == 0) return 0;
    position = 0;
    for (int bit_index = 0; bit_index < 32; bit_index++) begin
      if (value[bit_index]) position = bit_index;
    end
    if (position >= 4) fraction = (value >> (position - 4)) & 15;
    else fraction = (value << (4 - position)) & 15;
    return 16 * position + fraction;
  endfunction

  function automatic int unsigned zone_index(input int unsigned position, input int unsigned size);
    int unsigned zone;
    if (size == 0) return LAST_ZONE;
    zone = position / size;
    return (zone > LAST_ZONE) ? LAST_ZONE : zone;
  endfunction

  function automatic int unsigned bump(input int unsigned count);
    return (count >= COUNT_MAX) ? COUNT_MAX : count + 1;
  endfunction

  function automatic void clear_running();
    foreach (running_hist[exposure, bin]) running_hist[exposure][bin] = 0;
    foreach (running_zone[exposure, zone]) running_zone[exposure][zone] = 0;
    running_bad = 1'b0;
    running_triple = 1'b0;
  endfunction

  // window contents expected from the finished bank
  function automatic bit expected_word(input logic [MSA_APB_ADDR_W-1:0] addr,
                                       output int unsigned value);
    int unsigned offset;
    value = 0;
    if (addr >= LONG_HIST_BASE && addr < SHORT_HIST_BASE) begin
      offset = (addr - LONG_HIST_BASE) / 4;
      value  = finished_hist[LONG][offset];
    end else if (addr >= SHORT_HIST_BASE && addr < LONG_ZONE_BASE) begin
      offset = (addr - SHORT_HIST_BASE) / 4;
      value  = finished_hist[SHORT][offset];
    end else if (addr >= LONG_ZONE_BASE && addr < SHORT_ZONE_BASE) begin
      offset = (addr - LONG_ZONE_BASE) / 4;
      value  = finished_zone[LONG][offset];
    end else if (addr >= SHORT_ZONE_BASE && addr < SHORT_ZONE_BASE + 4 * ZONES) begin
      offset = (addr - SHORT_ZONE_BASE) / 4;
      value  = finished_zone[SHORT][offset];
    end else if (addr == VALID_ADDR) begin
      value = {finished_vshort_valid, finished_valid};
    end else if (addr >= VSHORT_HIST_BASE && addr < VSHORT_HIST_BASE + 4 * BINS) begin
      // a bank whose frame did not run triple reads zero
      offset = (addr - VSHORT_HIST_BASE) / 4;
      value  = finished_vshort_valid ? finished_hist[VSHORT][offset] : 0;
    end else begin
      return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic logic [MSA_APB_ADDR_W-1:0] sweep_addr(input int unsigned index);
    if (index < BINS) return LONG_HIST_BASE + MSA_APB_ADDR_W'(4 * index);
    if (index < 2 * BINS) return SHORT_HIST_BASE + MSA_APB_ADDR_W'(4 * (index - BINS));
    if (index < 2 * BINS + ZONES) return LONG_ZONE_BASE + MSA_APB_ADDR_W'(4 * (index - 2 * BINS));
    if (index < 2 * BINS + 2 * ZONES) begin
      return SHORT_ZONE_BASE + MSA_APB_ADDR_W'(4 * (index - 2 * BINS - ZONES));
    end
    if (index < 3 * BINS + 2 * ZONES) begin
      return VSHORT_HIST_BASE + MSA_APB_ADDR_W'(4 * (index - 2 * BINS - 2 * ZONES));
    end
    return VALID_ADDR;
  endfunction

  // a random value with its leading one spread evenly over the 16 bits
  function automatic msa_lin_t spread_value();
    int unsigned position;
    if ($urandom_range(0, 31) == 0) return '0;
    position = $urandom_range(0, MSA_LIN_W - 1);
    return msa_lin_t'((1 << position) | ($urandom() & ((1 << position) - 1)));
  endfunction

  // window reads, as msa_ctrl makes them
  // Window reads as msa_ctrl makes them: the request changes just after a clock edge and is
  // held until an edge at which ready is high, which ends the transfer.
  task automatic window_read(input logic [MSA_APB_ADDR_W-1:0] addr, input bit may_abandon);
    int unsigned waited;
    int unsigned expected;
    bit          mapped;
    bit          abandon;
    abandon = may_abandon && ($urandom_range(0, 15) == 0);
    @(posedge clk);
    #0.1;
    stats_req.valid = 1'b1;
    stats_req.addr = addr;
    waited = 0;
    forever begin
      @(negedge clk);
      if (stats_rsp.ready) break;
      waited++;
      if (abandon) begin
        @(posedge clk);
        #0.1;
        stats_req = '0;
        reads_abandoned++;
        return;
      end
      if (waited > READ_TIMEOUT) begin
        $error("read of 0x%04h got no response", addr);
        errors++;
        break;
      end
    end
    if (waited > 2) reads_waited++;
    mapped = expected_word(addr, expected);
    if (stats_rsp.error !== !mapped) begin
      $error("read of 0x%04h: error %b, expected %b", addr, stats_rsp.error, !mapped);
      errors++;
    end else if (mapped && stats_rsp.data !== 32'(expected)) begin
      $error("read of 0x%04h: 0x%08h, expected 0x%08h", addr, stats_rsp.data, expected);
      errors++;
    end else begin
      reads_checked++;
      if (!mapped) errors_seen++;
      if (mapped && expected > max_count_seen && addr != VALID_ADDR) max_count_seen = expected;
      if (mapped && expected == COUNT_MAX) saturated_reads++;
      if (mapped && addr >= VSHORT_HIST_BASE) begin
        if (finished_vshort_valid) vshort_reads_counted++;
        else vshort_reads_zero++;
      end
    end
    @(posedge clk);
    #0.1;
    stats_req = '0;
  endtask

  // A reader that sweeps the finished bank and reads random words while frames run. Every
  // finished bank is swept whole before the next frame ends.
  initial begin : reader
    reader_busy = 1'b0;
    sweep_index = 0;
    sweep_complete = 1'b0;
    wait (rst_n === 1'b1);
    while (!stop_reader) begin
      @(negedge clk);
      if (hold_reads || sleep) continue;
      reader_busy = 1'b1;
      case ($urandom_range(
          0, 9
      ))
        0: window_read(MSA_APB_ADDR_W'(13'h1000 + 4 * $urandom_range(0, 1023)), 1'b1);
        1: window_read(MSA_APB_ADDR_W'(13'h1A04 + 4 * $urandom_range(0, 382)), 1'b1);
        2: window_read(VALID_ADDR, 1'b1);
        default: begin
          window_read(sweep_addr(sweep_index), 1'b0);
          sweep_index = (sweep_index + 1) % WINDOW_WORDS;
          if (sweep_index == 0) sweep_complete = 1'b1;
        end
      endcase
      reader_busy = 1'b0;
      repeat ($urandom_range(0, 3)) @(negedge clk);
    end
  end

  task automatic quiet_reader();
    hold_reads = 1'b1;
    while (reader_busy) @(negedge clk);
  endtask

  task automatic full_sweep();
    for (int unsigned index = 0; index < WINDOW_WORDS; index++) begin
      window_read(sweep_addr(index), 1'b0);
    end
  endtask

  // Preload one bin of the running bank, written straight into the RAM model, after its first
  // hit of the frame has set the bin's written flag. Only the long histogram is preloaded.
  task automatic preload_long_bin(input int unsigned bin, input int unsigned value);
    logic bank;
    bank = u_dut.running_q;
    if (bank == 1'b0) begin
      if (bin < 128)
        u_dut.g_array[0].u_counts.g_bank[0].u_ram.g_macros.g_row[0].g_col[0].g_tile.u_macro.u_model.mem[bin] = 64'(value);
      else
        u_dut.g_array[0].u_counts.g_bank[0].u_ram.g_macros.g_row[1].g_col[0].g_tile.u_macro.u_model.mem[bin-128] = 64'(value);
    end else begin
      if (bin < 128)
        u_dut.g_array[0].u_counts.g_bank[1].u_ram.g_macros.g_row[0].g_col[0].g_tile.u_macro.u_model.mem[bin] = 64'(value);
      else
        u_dut.g_array[0].u_counts.g_bank[1].u_ram.g_macros.g_row[1].g_col[0].g_tile.u_macro.u_model.mem[bin-128] = 64'(value);
    end
    running_hist[LONG][bin] = value;
  endtask

  task automatic idle_cycles(input int unsigned count);
    repeat (count) begin
      @(negedge clk);
      in_valid = 1'b0;
      sat = '0;
      short_px = '0;
    end
  endtask

  // one frame of raster pixels, then frame_done and blanking
  task automatic run_frame(input int unsigned number);
    int unsigned width;
    int unsigned height;
    int unsigned bad_row;
    int unsigned bad_col;
    bit          bad;
    bit          bad_level;
    bit          bad_at_done;
    bit          failed;
    bit          flat;
    bit          linear;
    bit          triple;
    bit          split;
    msa_lin_t    short_limit;
    int unsigned vshort_before;
    bit          vshort_sampled;
    bit          enabled;
    bit          early_done;
    bit          aborted;
    bit          blank;
    msa_lin_t    flat_long;
    msa_lin_t    flat_short;
    bit          flat_clipped;
    int unsigned saturate_bin;
    int unsigned last_pixel_cycle;
    int unsigned run_length;
    int unsigned last_bin;
    int unsigned zone_sizes       [6];

    // frame setup
    width  = $urandom_range(8, 48);
    height = $urandom_range(3, 24);
    if ($urandom_range(1, 100) <= wide_percent) begin
      width  = MSA_MAX_WIDTH;
      height = $urandom_range(3, 4);
    end
    flat = $urandom_range(1, 100) <= flat_percent;
    linear = $urandom_range(1, 100) <= linear_percent;
    triple = !linear && $urandom_range(1, 100) <= triple_percent;
    if (triple) triple_frames++;
    bad = $urandom_range(1, 100) <= bad_percent;
    enabled = !($urandom_range(1, 100) <= disable_percent);
    early_done = $urandom_range(1, 100) <= early_done_percent;
    aborted = $urandom_range(1, 100) <= abort_percent;
    blank = $urandom_range(1, 100) <= blank_percent;
    bad_level = $urandom_range(0, 1);
    bad_at_done = $urandom_range(1, 100) <= bad_at_done_percent;
    bad_row = $urandom_range(0, height - 1);
    bad_col = $urandom_range(0, width - 1);
    split = 1'b0;

    cfg.stats_en = enabled;
    cfg.clip_hi = spread_value();
    if (zone_edges != 0) begin
      zone_sizes = '{0, 1, width / 8, width / 8 + 1, width, width + $urandom_range(1, 9)};
      cfg.zone_width = MSA_COL_W'(zone_sizes[$urandom_range(0, 5)]);
      zone_sizes = '{0, 1, height / 8, height / 8 + 1, height, height + $urandom_range(1, 9)};
      cfg.zone_height = MSA_ROW_W'(zone_sizes[$urandom_range(0, 5)]);
    end else begin
      cfg.zone_width  = MSA_COL_W'($urandom_range(0, width / 4 + 1));
      cfg.zone_height = MSA_ROW_W'($urandom_range(0, height / 4 + 1));
    end
    flat_long = spread_value();
    flat_short = spread_value();
    flat_clipped = $urandom_range(0, 1);
    saturate_bin = log2q4(flat_long);

    // A split frame counts short pixels at or above CLIP2_HI. LINEAR wins over SPLIT, and a split
    // triple frame that fell back to dual carries pixels that are not triple.
    cfg.split = 1'b0;
    cfg.linear_force = 1'b0;
    cfg.triple = triple;
    if (split_percent != 0) begin
      cfg.split = $urandom_range(1, 100) <= split_percent;
      cfg.linear_force = linear && $urandom_range(0, 1);
      cfg.triple = triple || cfg.split && !linear && $urandom_range(0, 3) == 0;
      cfg.clip2_hi = spread_value();
      if ($urandom_range(0, 3) == 0) cfg.clip2_hi = cfg.clip_hi;
      if (flat && $urandom_range(0, 1)) flat_short = $urandom_range(0, 1) ? cfg.clip2_hi : cfg.clip_hi;
      split = cfg.split && !cfg.linear_force;
      if (split && !linear) split_frames[triple]++;
    end
    short_limit = split ? cfg.clip2_hi : cfg.clip_hi;

    $display(
        "frame %0d: %0dx%0d zones %0dx%0d stats_en %0b flat %0b linear %0b triple %0b bad %0b early %0b blank %0b",
        number, width, height, cfg.zone_width, cfg.zone_height, enabled, flat, linear, triple, bad,
        early_done, blank);
    if (split_percent != 0) begin
      $display("frame %0d: split %0b linear_force %0b committed triple %0b clip_hi %0d clip2_hi %0d",
               number, cfg.split, cfg.linear_force, cfg.triple, cfg.clip_hi, cfg.clip2_hi);
    end
    // the previous frame's last updates can still be in flight without blanking
    vshort_sampled = 1'b0;

    // pixels
    failed = 1'b0;
    run_length = 0;
    last_bin = BINS;
    for (int unsigned row = 0; row < height && !failed; row++) begin
      for (int unsigned col = 0; col < width; col++) begin
        bit fill;
        while ($urandom_range(1, 100) <= gap_percent) idle_cycles(1);
        // the early frame end follows the last pixel at once, so the sweep finishes before it
        if (early_done && row == height - 1 && col == width - 1) begin
          while (!sweep_complete) idle_cycles(1);
        end
        @(negedge clk);
        if (!vshort_sampled && cycle >= previous_last_pixel_cycle + UPDATE_DRAIN) begin
          vshort_before  = vshort_ram_accesses();
          vshort_sampled = 1'b1;
        end
        if (bad && row == bad_row && col == bad_col) failed = 1'b1;
        fill = failed && !(row == bad_row && col == bad_col);
        frame_bad = bad_level ? failed : (bad && row == bad_row && col == bad_col);
        in_valid = 1'b1;
        sat = '0;
        sat.meta.sof = row == 0 && col == 0;
        sat.meta.eol = col == width - 1;
        sat.meta.eof = row == height - 1 && col == width - 1;
        sat.meta.fill = fill;
        sat.meta.linear = linear;
        sat.meta.triple = triple;
        // outside triple frames the very-short field carries noise that must not be counted
        sat.vshort_px = spread_value();
        sat.meta.row = MSA_ROW_W'(row);
        sat.meta.col = MSA_COL_W'(col);
        if (fill) begin
          sat.long_px = '0;
          short_px = '0;
          sat.clipped = 1'b0;
          sat.vshort_px = '0;
        end else if (flat) begin
          sat.long_px = flat_long;
          short_px = flat_short;
          sat.clipped = flat_clipped;
        end else begin
          sat.long_px = spread_value();
          short_px = $urandom_range(0, 3) == 0 ? cfg.clip_hi : spread_value();
          sat.clipped = $urandom_range(0, 3) == 0;
          // values at and next to both thresholds
          if (split_percent != 0) begin
            case ($urandom_range(0, 5))
              0: short_px = cfg.clip2_hi;
              1: short_px = cfg.clip2_hi - msa_lin_t'(cfg.clip2_hi != 0);
              2: short_px = cfg.clip_hi - msa_lin_t'(cfg.clip_hi != 0);
              default: ;
            endcase
          end
        end
        sat.short_norm = $urandom();

        // model
        if (enabled && !fill) begin
          int unsigned zone;
          int unsigned bin;
          zone = 8 * zone_index(row, cfg.zone_height) + zone_index(col, cfg.zone_width);
          bin = log2q4(sat.long_px);
          running_hist[LONG][bin] = bump(running_hist[LONG][bin]);
          if (sat.clipped) running_zone[LONG][zone] = bump(running_zone[LONG][zone]);
          if (!linear) begin
            running_hist[SHORT][log2q4(short_px)] = bump(running_hist[SHORT][log2q4(short_px)]);
            if (short_px >= short_limit)
              running_zone[SHORT][zone] = bump(running_zone[SHORT][zone]);
            if (split && (short_px >= cfg.clip2_hi) != (short_px >= cfg.clip_hi))
              split_limit_pixels++;
          end
          if (triple) begin
            running_hist[VSHORT][log2q4(sat.vshort_px)] =
                bump(running_hist[VSHORT][log2q4(sat.vshort_px)]);
            running_triple = 1'b1;
            if (split) split_vshort_counted++;
          end
          run_length = (bin == last_bin) ? run_length + 1 : 1;
          last_bin   = bin;
          if (run_length == 3) same_bin_runs++;
        end
        if (enabled && frame_bad) running_bad = 1'b1;

        // saturation: a short pause after the first pixel, then a count near the limit
        if (saturate != 0 && flat && enabled && row == 0 && col == 0 && !fill) begin
          idle_cycles(UPDATE_DRAIN);
          preload_long_bin(saturate_bin, COUNT_MAX - 1 - $urandom_range(0, 2));
        end
        if (failed && col == width - 1) break;
      end
    end
    last_pixel_cycle = cycle;
    previous_last_pixel_cycle = cycle;
    @(negedge clk);
    in_valid = 1'b0;
    sat = '0;
    short_px = '0;
    if (!bad_level) frame_bad = 1'b0;

    // Outside triple frames the very-short RAMs see only window reads of a valid finished bank.
    if (!triple && !finished_vshort_valid && vshort_sampled) begin
      idle_cycles(UPDATE_DRAIN);
      if (vshort_ram_accesses() != vshort_before) begin
        $error("%0d very-short RAM accesses in a frame that is not triple",
               vshort_ram_accesses() - vshort_before);
        errors++;
      end
      vshort_quiet_frames++;
    end

    // frame end
    // A frame without statistics keeps its banks, so a read may meet its frame_done there.
    while (!sweep_complete) idle_cycles(1);
    quiet_reader();
    idle_cycles(early_done ? 0 : $urandom_range(6, 20));
    if (!enabled) begin
      fork
        begin
          reader_busy = 1'b1;
          window_read(sweep_addr($urandom_range(0, WINDOW_WORDS - 1)), 1'b0);
          reader_busy = 1'b0;
        end
      join_none
    end
    // the head ends such a frame only after its last pixel has passed every stage
    if (aborted) idle_cycles(UPDATE_DRAIN);
    @(negedge clk);
    if (aborted) begin
      // a bad frame that ends at the head without frame_done: its counts are dropped and the
      // finished bank stays as it was
      frame_end = 1'b1;
      clear_running();
    end else begin
      frame_done = 1'b1;
      if (bad_at_done) frame_bad = 1'b1;
      if (enabled && frame_bad) running_bad = 1'b1;
      if (enabled) begin
        finished_hist  = running_hist;
        finished_zone  = running_zone;
        finished_valid = !running_bad;
        finished_vshort_valid = !running_bad && running_triple;
        clear_running();
      end
    end
    @(negedge clk);
    frame_done = 1'b0;
    frame_end = 1'b0;
    frame_bad  = 1'b0;
    quiet_reader();
    sweep_index = 0;
    sweep_complete = 1'b0;

    // reads dropped with the run enable low
    if (!enabled && dropped_reads != 0) begin
      while (cycle < last_pixel_cycle + UPDATE_DRAIN) @(negedge clk);
      repeat (dropped_reads) drop_read();
    end

    // blanking, no earlier than the unit's last write
    if (blank) begin
      while (cycle < last_pixel_cycle + UPDATE_DRAIN) @(negedge clk);
      sleep = 1'b1;
      begin
        int unsigned accesses_before;
        int unsigned blanking_cycles;
        accesses_before = ram_accesses();
        blanking_cycles = $urandom_range(4, 40);
        for (int unsigned index = 0; index < blanking_cycles; index++) begin
          @(negedge clk);
          if (index == 3 && busy !== 1'b0) begin
            $error("busy %b in blanking with nothing to do", busy);
            errors++;
          end
        end
        if (sleep_probe != 0) probe_asleep();
        if (ram_accesses() != accesses_before) begin
          $error("%0d RAM accesses in blanking", ram_accesses() - accesses_before);
          errors++;
        end
      end
      @(negedge clk);
      sleep = 1'b0;
    end
    hold_reads = 1'b0;
    idle_cycles($urandom_range(0, 5));
  endtask

  // A request held during blanking must wait without touching a RAM and end when dropped.
  task automatic probe_asleep();
    @(posedge clk);
    #0.1;
    stats_req.valid = 1'b1;
    stats_req.addr  = sweep_addr($urandom_range(0, WINDOW_WORDS - 1));
    repeat ($urandom_range(
        2, 6
    )) begin
      @(negedge clk);
      if (stats_rsp.ready) begin
        $error("window read answered in blanking");
        errors++;
      end
    end
    @(posedge clk);
    #0.1;
    stats_req = '0;
    probes++;
  endtask

  // A read dropped before its answer while the run enable follows the request alone, as blanking
  // or a register reset drops it in a frame with STATS_EN 0. Sleep rises with the drop, stays
  // low, or another read follows at once and must be answered from the model.
  task automatic drop_read();
    drop_kind_e                kind;
    int unsigned               hold;
    int unsigned               accesses_before;
    bit                        answered;
    logic [MSA_APB_ADDR_W-1:0] addr;
    logic [MSA_APB_ADDR_W-1:0] retry_addr;
    kind = drop_kind_e'($urandom_range(0, DROP_KINDS - 1));
    hold = $urandom_range(1, DROP_HOLD_MAX);
    addr = sweep_addr($urandom_range(0, WINDOW_WORDS - 1));
    retry_addr = $urandom_range(0, 1) ? addr : sweep_addr($urandom_range(0, WINDOW_WORDS - 1));
    answered = 1'b0;

    @(posedge clk);
    #0.1;
    stats_req.valid = 1'b1;
    stats_req.addr  = addr;
    repeat (hold) begin
      @(negedge clk);
      if (stats_rsp.ready) answered = 1'b1;
    end
    @(posedge clk);
    #0.1;
    stats_req = '0;
    if (kind == DROP_ASLEEP) sleep = 1'b1;
    accesses_before = ram_accesses();
    if (!answered) reads_dropped[kind][hold-1]++;

    if (kind == DROP_RETRY) window_read(retry_addr, 1'b0);
    expect_idle($sformatf("read of 0x%04h dropped after %0d clocks (%s)", addr, hold, kind.name()));
    if (kind == DROP_ASLEEP && ram_accesses() != accesses_before) begin
      $error("%0d RAM accesses after a read dropped as sleep rose",
             ram_accesses() - accesses_before);
      errors++;
    end
    @(negedge clk);
    sleep = 1'b0;
  endtask

  // busy falls within DROP_RETIRE clocks and the unit then stays idle with its clock closed
  task automatic expect_idle(input string what);
    int unsigned waited;
    waited = 0;
    do begin
      @(negedge clk);
      waited++;
    end while ((busy !== 1'b0 || window_busy !== 1'b0) && waited < DROP_RETIRE);
    if (busy !== 1'b0 || window_busy !== 1'b0) begin
      $error("%s: busy %b, window_busy %b after %0d clocks", what, busy, window_busy, waited);
      errors++;
      return;
    end
    repeat (DROP_IDLE) begin
      @(negedge clk);
      if (busy !== 1'b0 || gate_en !== 1'b0) begin
        $error("%s: busy %b, clock enable %b while idle", what, busy, gate_en);
        errors++;
        return;
      end
    end
  endtask

  function automatic int unsigned ram_accesses();
    int unsigned total;
    total = 0;
    total += u_dut.g_array[0].u_counts.g_bank[0].u_ram.access_count;
    total += u_dut.g_array[0].u_counts.g_bank[1].u_ram.access_count;
    total += u_dut.g_array[1].u_counts.g_bank[0].u_ram.access_count;
    total += u_dut.g_array[1].u_counts.g_bank[1].u_ram.access_count;
    total += u_dut.g_array[2].u_counts.g_bank[0].u_ram.access_count;
    total += u_dut.g_array[2].u_counts.g_bank[1].u_ram.access_count;
    total += u_dut.g_array[3].u_counts.g_bank[0].u_ram.access_count;
    total += u_dut.g_array[3].u_counts.g_bank[1].u_ram.access_count;
    total += vshort_ram_accesses();
    return total;
  endfunction

  function automatic int unsigned vshort_ram_accesses();
    return u_dut.u_vshort_counts.g_bank[0].u_ram.access_count +
        u_dut.u_vshort_counts.g_bank[1].u_ram.access_count;
  endfunction

  function automatic int unsigned ram_sleep_accesses();
    int unsigned total;
    total = 0;
    total += u_dut.g_array[0].u_counts.g_bank[0].u_ram.sleep_access_count;
    total += u_dut.g_array[0].u_counts.g_bank[1].u_ram.sleep_access_count;
    total += u_dut.g_array[1].u_counts.g_bank[0].u_ram.sleep_access_count;
    total += u_dut.g_array[1].u_counts.g_bank[1].u_ram.sleep_access_count;
    total += u_dut.g_array[2].u_counts.g_bank[0].u_ram.sleep_access_count;
    total += u_dut.g_array[2].u_counts.g_bank[1].u_ram.sleep_access_count;
    total += u_dut.g_array[3].u_counts.g_bank[0].u_ram.sleep_access_count;
    total += u_dut.g_array[3].u_counts.g_bank[1].u_ram.sleep_access_count;
    total += u_dut.u_vshort_counts.g_bank[0].u_ram.sleep_access_count;
    total += u_dut.u_vshort_counts.g_bank[1].u_ram.sleep_access_count;
    return total;
  endfunction

  // watchdog
  initial begin
    wait (watchdog_cycles != 0 && cycle >= watchdog_cycles);
    $error("watchdog: no end after %0d cycles", watchdog_cycles);
    $finish;
  end

  initial begin
    if (!$value$plusargs("frames=%d", frames)) frames = 12;
    if (!$value$plusargs("watchdog=%d", watchdog_cycles)) watchdog_cycles = 2_000_000;
    if (!$value$plusargs("flat_percent=%d", flat_percent)) flat_percent = 20;
    if (!$value$plusargs("linear_percent=%d", linear_percent)) linear_percent = 20;
    if (!$value$plusargs("bad_percent=%d", bad_percent)) bad_percent = 20;
    if (!$value$plusargs("blank_percent=%d", blank_percent)) blank_percent = 60;
    if (!$value$plusargs("early_done_percent=%d", early_done_percent)) early_done_percent = 20;
    if (!$value$plusargs("abort_percent=%d", abort_percent)) abort_percent = 0;
    if (!$value$plusargs("disable_percent=%d", disable_percent)) disable_percent = 10;
    if (!$value$plusargs("gap_percent=%d", gap_percent)) gap_percent = 10;
    if (!$value$plusargs("wide_percent=%d", wide_percent)) wide_percent = 5;
    if (!$value$plusargs("zone_edges=%d", zone_edges)) zone_edges = 0;
    if (!$value$plusargs("saturate=%d", saturate)) saturate = 0;
    if (!$value$plusargs("sleep_probe=%d", sleep_probe)) sleep_probe = 0;
    if (!$value$plusargs("bad_at_done_percent=%d", bad_at_done_percent)) bad_at_done_percent = 10;
    if (!$value$plusargs("triple_percent=%d", triple_percent)) triple_percent = 0;
    if (!$value$plusargs("split_percent=%d", split_percent)) split_percent = 0;
    if (!$value$plusargs("dropped_reads=%d", dropped_reads)) dropped_reads = 0;

    cycle = 0;
    errors = 0;
    reads_checked = 0;
    reads_waited = 0;
    reads_abandoned = 0;
    reads_dropped = '{default: 0};
    errors_seen = 0;
    max_count_seen = 0;
    saturated_reads = 0;
    same_bin_runs = 0;
    probes = 0;
    hold_reads = 1'b1;
    stop_reader = 1'b0;
    clear_running();
    foreach (finished_hist[exposure, bin]) finished_hist[exposure][bin] = 0;
    foreach (finished_zone[exposure, zone]) finished_zone[exposure][zone] = 0;
    finished_valid = 1'b0;
    finished_vshort_valid = 1'b0;
    triple_frames = 0;
    vshort_reads_zero = 0;
    vshort_reads_counted = 0;
    vshort_quiet_frames = 0;
    previous_last_pixel_cycle = 0;
    split_frames = '{0, 0};
    split_limit_pixels = 0;
    split_vshort_counted = 0;

    cfg = '0;
    cfg.enable = 1'b1;
    cfg.stats_en = 1'b1;
    in_valid = 1'b0;
    sat = '0;
    short_px = '0;
    frame_done = 1'b0;
    frame_end = 1'b0;
    frame_bad = 1'b0;
    sleep = 1'b1;
    stats_req = '0;
    // a falling edge before the first clock, so a random start state is reset at once
    rst_n = 1'b1;
    #0.2 rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    sleep = 1'b0;

    // the finished bank after reset reads as empty and not valid
    full_sweep();
    hold_reads = 1'b0;

    for (int unsigned number = 0; number < frames; number++) run_frame(number);

    // the last finished bank, whole
    quiet_reader();
    stop_reader = 1'b1;
    full_sweep();

    // every scenario the test asked for must have happened
    if (reads_checked < WINDOW_WORDS) begin
      $error("only %0d window reads checked", reads_checked);
      errors++;
    end
    if (errors_seen == 0) begin
      $error("no unmapped window read was made");
      errors++;
    end
    if (flat_percent == 100 && same_bin_runs == 0) begin
      $error("no run of hits on one bin was made");
      errors++;
    end
    if (saturate != 0 && saturated_reads == 0) begin
      $error("no saturated count was read");
      errors++;
    end
    if (sleep_probe != 0 && probes == 0) begin
      $error("no read was held in blanking");
      errors++;
    end
    if (triple_percent != 0 && vshort_reads_counted == 0) begin
      $error("no very-short bin of a triple frame was read");
      errors++;
    end
    if (triple_percent < 100 && vshort_reads_zero == 0) begin
      $error("no very-short bin of a bank without VS_VALID was read");
      errors++;
    end
    if (triple_percent < 100 && vshort_quiet_frames == 0) begin
      $error("no frame checked for very-short RAM accesses outside triple frames");
      errors++;
    end
    if (ram_sleep_accesses() != 0) begin
      $error("%0d RAM accesses while sleep was high", ram_sleep_accesses());
      errors++;
    end
    if (dropped_reads != 0) begin
      for (drop_kind_e kind = DROP_ASLEEP; kind < DROP_KINDS; kind = drop_kind_e'(kind + 1)) begin
        for (int unsigned hold = 0; hold < DROP_HOLD_MAX; hold++) begin
          if (reads_dropped[kind][hold] == 0) begin
            $error("no %s read dropped after %0d clocks", kind.name(), hold + 1);
            errors++;
          end
        end
      end
      $display("reads dropped with the run enable low (asleep, awake, retry by clocks held): %p",
               reads_dropped);
    end
    if (split_percent != 0) begin
      if (split_frames[0] == 0 || triple_percent != 0 && split_frames[1] == 0) begin
        $error("split frames run: %0d dual, %0d triple", split_frames[0], split_frames[1]);
        errors++;
      end
      if (split_limit_pixels == 0) begin
        $error("no short pixel of a split frame between CLIP_HI and CLIP2_HI");
        errors++;
      end
      if (triple_percent != 0 && split_vshort_counted == 0) begin
        $error("no very-short pixel of a split triple frame counted");
        errors++;
      end
      $display(
          "split frames %0d dual and %0d triple, %0d short pixels between the thresholds, %0d very-short pixels counted",
          split_frames[0], split_frames[1], split_limit_pixels, split_vshort_counted);
    end

    $display(
        "frames %0d, reads checked %0d (%0d waited, %0d abandoned, %0d unmapped), largest count %0d, saturated reads %0d, same-bin runs %0d, blanking probes %0d, RAM accesses %0d",
        frames, reads_checked, reads_waited, reads_abandoned, errors_seen, max_count_seen,
        saturated_reads, same_bin_runs, probes, ram_accesses());
    $display(
        "triple frames %0d, very-short reads %0d counted and %0d zero, frames without very-short access %0d",
        triple_frames, vshort_reads_counted, vshort_reads_zero, vshort_quiet_frames);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
