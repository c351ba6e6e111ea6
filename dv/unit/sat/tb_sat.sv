module tb_sat;
  import msa_pkg::*;

  localparam int unsigned LATENCY = 7;
  localparam int unsigned WATCHDOG_CYCLES = 400_000;
  localparam int unsigned RANDOM_VECTORS = 40_000;
  localparam int unsigned VECTORS_PER_CONFIG = 400;
  localparam int unsigned FULL_WEIGHT = 256;

  logic        clk;
  logic        rst_n;
  msa_cfg_t    cfg;
  logic        in_valid;
  msa_window_t win;
  logic        out_valid;
  msa_sat_t    sat;
  logic        busy;

  msa_sat dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .cfg_pipe (cfg),
      .in_valid (in_valid),
      .win      (win),
      .out_valid(out_valid),
      .sat      (sat),
      .busy     (busy)
  );

  msa_sat_t    expected_q[$];
  int unsigned issue_cycles[$];
  int unsigned cycle;
  int unsigned errors;
  int unsigned sent;
  int unsigned checked;

  // outcome counts, to show the random stimulus reached every branch
  int unsigned hit_low;
  int unsigned hit_high;
  int unsigned hit_ramp;
  int unsigned hit_ramp_limit;
  int unsigned hit_triple;
  int unsigned hit_short_clipped;
  int unsigned hit_short_ramp;
  int unsigned hit_long_at_clip;
  int unsigned hit_split_short_low;
  int unsigned hit_split_short_ramp;
  int unsigned hit_split_short_high;
  int unsigned hit_split_long_ramp;
  int unsigned hit_split_linear;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // model from the specification
  typedef struct {
    int unsigned low;
    int unsigned high;
    int unsigned gain;
    int unsigned shift;
  } ramp_t;

  function automatic bit split_frame(input msa_cfg_t config_set);
    return config_set.split && !config_set.linear_force;
  endfunction

  // c in every mode, and c2 outside split frames
  function automatic ramp_t ramp_c(input msa_cfg_t config_set);
    return '{config_set.clip_lo, config_set.clip_hi, config_set.clip_gain, config_set.clip_shift};
  endfunction

  function automatic ramp_t ramp_c2(input msa_cfg_t config_set);
    if (!split_frame(config_set)) return ramp_c(config_set);
    return '{config_set.clip2_lo, config_set.clip2_hi, config_set.clip2_gain, config_set.clip2_shift};
  endfunction

  function automatic int unsigned window_max(input msa_tap3_t taps);
    int unsigned maximum;
    maximum = 0;
    for (int row = 0; row < 3; row++) begin
      for (int col = 0; col < 3; col++) begin
        if (taps[row][col] > maximum) maximum = taps[row][col];
      end
    end
    return maximum;
  endfunction

  function automatic int unsigned ramp_of(input ramp_t ramp, input msa_tap3_t taps);
    int unsigned maximum;
    longint unsigned weight;
    maximum = window_max(taps);
    if (maximum >= ramp.high) return FULL_WEIGHT;
    if (maximum <= ramp.low) return 0;
    weight = (longint'(maximum - ramp.low) * ramp.gain) >> ramp.shift;
    return (weight > FULL_WEIGHT) ? FULL_WEIGHT : int'(weight);
  endfunction

  function automatic int unsigned clip_of(input msa_cfg_t config_set, input msa_tap3_t taps);
    return ramp_of(ramp_c(config_set), taps);
  endfunction

  function automatic int unsigned clip2_of(input msa_cfg_t config_set, input msa_tap3_t taps);
    return ramp_of(ramp_c2(config_set), taps);
  endfunction

  function automatic msa_sat_t model(input msa_cfg_t config_set, input msa_window_t window);
    msa_sat_t    result;
    longint unsigned short_product;

    result = 'x;
    result.clip_weight = msa_weight_t'(clip_of(config_set, window.taps_long));
    result.clipped = (result.clip_weight == FULL_WEIGHT);
    short_product = longint'(window.taps_short[1][1]) * config_set.ratio;
    result.short_norm = msa_out_t'((short_product + 64) >> 7);
    result.long_px = window.taps_long[1][1];
    result.short_px = window.taps_short[1][1];
    result.long_at_clip = config_set.lfm && (window.taps_long[1][1] >= config_set.clip_hi);
    result.meta = window.meta;

    // stage-2 fields, defined for triple pixels only
    if (window.meta.triple) begin
      result.short_clip_weight = msa_weight_t'(clip2_of(config_set, window.taps_short));
      result.short_at_clip = (window.taps_short[1][1] >= config_set.clip_hi);
      result.vshort_px = window.taps_vshort[1][1];
      result.vshort_norm = msa_out_t'((longint'(window.taps_vshort[1][1]) * config_set.ratio_vs + 64) >> 7);
    end
    return result;
  endfunction

  function automatic bit sat_equal(input msa_sat_t got, input msa_sat_t expected);
    if ({got.meta, got.long_px, got.short_px, got.short_norm, got.clip_weight, got.clipped,
         got.long_at_clip} !== {expected.meta, expected.long_px, expected.short_px,
         expected.short_norm, expected.clip_weight, expected.clipped, expected.long_at_clip}) begin
      return 1'b0;
    end
    if (expected.meta.triple &&
        {got.vshort_px, got.vshort_norm, got.short_clip_weight, got.short_at_clip} !==
        {expected.vshort_px, expected.vshort_norm, expected.short_clip_weight,
         expected.short_at_clip}) begin
      return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic void count_outcome(input msa_cfg_t config_set, input msa_window_t window);
    int unsigned maximum;
    longint unsigned ramp;
    int unsigned short_clip;
    if (window.meta.triple) begin
      hit_triple++;
      short_clip = clip2_of(config_set, window.taps_short);
      if (short_clip == FULL_WEIGHT) hit_short_clipped++;
      else if (short_clip != 0) hit_short_ramp++;
      if (split_frame(config_set)) begin
        if (short_clip == FULL_WEIGHT) hit_split_short_high++;
        else if (short_clip != 0) hit_split_short_ramp++;
        else hit_split_short_low++;
        if (clip_of(config_set, window.taps_long) != 0 &&
            clip_of(config_set, window.taps_long) != FULL_WEIGHT) begin
          hit_split_long_ramp++;
        end
      end else if (config_set.split) begin
        hit_split_linear++;
      end
    end
    if (config_set.lfm && window.taps_long[1][1] >= config_set.clip_hi) hit_long_at_clip++;
    maximum = 0;
    for (int row = 0; row < 3; row++) begin
      for (int col = 0; col < 3; col++) begin
        if (window.taps_long[row][col] > maximum) maximum = window.taps_long[row][col];
      end
    end
    if (maximum >= config_set.clip_hi) begin
      hit_high++;
    end else if (maximum <= config_set.clip_lo) begin
      hit_low++;
    end else begin
      ramp = (longint'(maximum - config_set.clip_lo) * config_set.clip_gain) >> config_set.clip_shift;
      if (ramp >= FULL_WEIGHT) hit_ramp_limit++;
      else hit_ramp++;
    end
  endfunction

  function automatic msa_meta_t random_meta();
    msa_meta_t meta;
    meta.sof = 1'($urandom);
    meta.eol = 1'($urandom);
    meta.eof = 1'($urandom);
    meta.fill = 1'($urandom);
    meta.linear = 1'($urandom);
    meta.filter = 1'($urandom);
    meta.err = 1'($urandom);
    meta.channel = 2'($urandom);
    meta.row = msa_row_idx_t'($urandom);
    meta.col = msa_col_idx_t'($urandom);
    meta.triple = 1'($urandom);
    return meta;
  endfunction

  // long taps drawn near the thresholds half of the time
  function automatic msa_lin_t random_long(input msa_cfg_t config_set);
    int unsigned pick;
    int signed   value;
    pick = $urandom_range(0, 5);
    case (pick)
      0: value = int'(config_set.clip_lo) + $urandom_range(0, 4) - 2;
      1: value = int'(config_set.clip_hi) + $urandom_range(0, 4) - 2;
      2: value = $urandom_range(int'(config_set.clip_lo), int'(config_set.clip_hi));
      default: value = $urandom_range(0, 16'hFFFF);
    endcase
    if (value < 0) value = 0;
    if (value > 16'hFFFF) value = 16'hFFFF;
    return msa_lin_t'(value);
  endfunction

  // short taps drawn near the thresholds of c2
  function automatic msa_lin_t random_short(input msa_cfg_t config_set);
    ramp_t     ramp;
    int signed value;
    ramp = ramp_c2(config_set);
    case ($urandom_range(0, 5))
      0: value = int'(ramp.low) + $urandom_range(0, 4) - 2;
      1: value = int'(ramp.high) + $urandom_range(0, 4) - 2;
      2: value = $urandom_range(int'(ramp.low), int'(ramp.high));
      default: value = $urandom_range(0, 16'hFFFF);
    endcase
    if (value < 0) value = 0;
    if (value > 16'hFFFF) value = 16'hFFFF;
    return msa_lin_t'(value);
  endfunction

  function automatic msa_window_t random_window(input msa_cfg_t config_set);
    msa_window_t window;
    window.meta = random_meta();
    for (int row = 0; row < 3; row++) begin
      for (int col = 0; col < 3; col++) begin
        window.taps_long[row][col] = ($urandom_range(0, 3) == 0) ? random_long(config_set) :
            msa_lin_t'($urandom_range(0, int'(config_set.clip_lo)));
        window.taps_short[row][col] = ($urandom_range(0, 3) == 0) ? random_long(config_set) :
            msa_lin_t'($urandom);
        if (config_set.split && $urandom_range(0, 1) == 0) begin
          window.taps_short[row][col] = random_short(config_set);
        end
        window.taps_vshort[row][col] = msa_lin_t'($urandom);
      end
    end
    if ($urandom_range(0, 7) == 0) window.taps_short[1][1] = 16'hFFFF;
    if ($urandom_range(0, 7) == 0) window.taps_vshort[1][1] = 16'hFFFF;
    return window;
  endfunction

  function automatic msa_cfg_t random_config();
    msa_cfg_t config_set;
    config_set = '0;
    config_set.ratio = 16'($urandom_range(16'h0080, 16'h8000));
    if ($urandom_range(0, 7) == 0) config_set.ratio = 16'h0080;
    if ($urandom_range(0, 7) == 0) config_set.ratio = 16'h8000;
    config_set.clip_lo = msa_lin_t'($urandom);
    config_set.clip_hi = msa_lin_t'($urandom_range(int'(config_set.clip_lo), 16'hFFFF));
    if ($urandom_range(0, 9) == 0) config_set.clip_hi = config_set.clip_lo;
    if ($urandom_range(0, 9) == 0) config_set.clip_hi = msa_lin_t'($urandom);
    config_set.clip_gain = 16'($urandom);
    if ($urandom_range(0, 3) == 0) config_set.clip_gain = 16'($urandom_range(0, 64));
    config_set.clip_shift = 5'($urandom);
    if ($urandom_range(0, 3) == 0) config_set.clip_shift = 5'($urandom_range(0, 12));
    config_set.ratio_vs = 16'($urandom_range(int'(config_set.ratio), 16'h8000));
    if ($urandom_range(0, 7) == 0) config_set.ratio_vs = 16'h8000;
    config_set.lfm = 1'($urandom);

    // split frames with c2 thresholds of their own, now and then forced linear
    if ($urandom_range(0, 2) == 0) begin
      config_set.split = 1'b1;
      config_set.linear_force = ($urandom_range(0, 7) == 0);
      config_set.clip2_lo = msa_lin_t'($urandom);
      config_set.clip2_hi = msa_lin_t'($urandom_range(int'(config_set.clip2_lo), 16'hFFFF));
      if ($urandom_range(0, 9) == 0) config_set.clip2_hi = msa_lin_t'($urandom);
      config_set.clip2_gain = 16'($urandom);
      if ($urandom_range(0, 3) == 0) config_set.clip2_gain = 16'($urandom_range(0, 64));
      config_set.clip2_shift = 5'($urandom);
      if ($urandom_range(0, 3) == 0) config_set.clip2_shift = 5'($urandom_range(0, 12));
    end
    return config_set;
  endfunction

  // stimulus, driven on the falling edge
  task automatic send(input msa_window_t window_in);
    msa_window_t window;
    window = window_in;
    win = window;
    in_valid = 1'b1;
    expected_q.push_back(model(cfg, window));
    count_outcome(cfg, window);
    sent++;
    @(negedge clk);
    in_valid = 1'b0;
    win = 'x;
  endtask

  task automatic idle(input int unsigned cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic drain();
    while (expected_q.size() != 0 || busy) @(negedge clk);
    @(negedge clk);
  endtask

  task automatic set_config(input msa_cfg_t config_set);
    drain();
    cfg = config_set;
    @(negedge clk);
  endtask

  function automatic msa_window_t flat_window(input msa_lin_t long_value,
                                              input msa_lin_t short_value);
    msa_window_t window;
    window.meta = random_meta();
    for (int row = 0; row < 3; row++) begin
      for (int col = 0; col < 3; col++) begin
        window.taps_long[row][col]  = long_value;
        window.taps_short[row][col] = short_value;
        window.taps_vshort[row][col] = short_value;
      end
    end
    return window;
  endfunction

  task automatic directed();
    msa_cfg_t config_set;
    msa_window_t window;
    logic [15:0] ratios[] = '{16'h0080, 16'h0081, 16'h0800, 16'h7FFF, 16'h8000};
    msa_lin_t shorts[] = '{16'd0, 16'd1, 16'd2, 16'd127, 16'd128, 16'hFFFE, 16'hFFFF};
    msa_lin_t near_thresholds[] = '{
        16'h0FFF,
        16'h1000,
        16'h1001,
        16'h1010,
        16'h1FFF,
        16'h2000,
        16'h2001,
        16'hFFFF
    };
    msa_lin_t near_equal[] = '{16'h3FFF, 16'h4000, 16'h4001, 16'h0000, 16'hFFFF};
    msa_lin_t near_crossed[] = '{16'h3FFF, 16'h4000, 16'h4800, 16'h5000, 16'h5001};
    msa_lin_t split_shorts[] = '{
        16'h1FFF,
        16'hDFFF,
        16'hE000,
        16'hE001,
        16'hE555,
        16'hEAAA,
        16'hEFFF,
        16'hF000,
        16'hF001,
        16'hFFFF
    };

    // ratio at both ends
    config_set = '0;
    config_set.ratio_vs = 16'h8000;
    config_set.lfm = 1'b1;
    config_set.clip_lo = 16'hE000;
    config_set.clip_hi = 16'hF000;
    config_set.clip_gain = 16'd1;
    config_set.clip_shift = 5'd4;
    foreach (ratios[index]) begin
      config_set.ratio = ratios[index];
      set_config(config_set);
      foreach (shorts[short_index]) send(flat_window(16'd0, shorts[short_index]));
      repeat (50) send(flat_window(16'd0, msa_lin_t'($urandom)));
    end

    // thresholds, each tap position carrying the maximum
    config_set.ratio = 16'h0800;
    config_set.clip_lo = 16'h1000;
    config_set.clip_hi = 16'h2000;
    config_set.clip_gain = 16'd1;
    config_set.clip_shift = 5'd4;
    set_config(config_set);
    foreach (near_thresholds[value_index]) begin
      for (int position = 0; position < 9; position++) begin
        window = flat_window(16'h0000, 16'h1234);
        window.taps_long[position/3][position%3] = near_thresholds[value_index];
        send(window);
      end
    end

    // ramp reaching 256 before the high threshold
    config_set.clip_gain  = 16'd64;
    config_set.clip_shift = 5'd0;
    set_config(config_set);
    for (int offset = 0; offset <= 8; offset++) begin
      send(flat_window(msa_lin_t'(16'h1000 + offset), 16'd0));
    end

    // equal thresholds
    config_set.clip_lo   = 16'h4000;
    config_set.clip_hi   = 16'h4000;
    config_set.clip_gain = 16'hFFFF;
    set_config(config_set);
    foreach (near_equal[value_index]) send(flat_window(near_equal[value_index], 16'd7));

    // low threshold above the high one
    config_set.clip_lo = 16'h5000;
    config_set.clip_hi = 16'h4000;
    set_config(config_set);
    foreach (near_crossed[value_index]) send(flat_window(near_crossed[value_index], 16'd7));

    // widest ramp product, every shift
    config_set.ratio = 16'h8000;
    config_set.clip_lo = 16'h0000;
    config_set.clip_hi = 16'hFFFF;
    config_set.clip_gain = 16'hFFFF;
    for (int shift = 0; shift < 32; shift++) begin
      config_set.clip_shift = 5'(shift);
      set_config(config_set);
      send(flat_window(16'hFFFE, 16'hFFFF));
      send(flat_window(16'h0001, 16'hFFFF));
      send(flat_window(16'hFFFF, 16'hFFFF));
      send(flat_window(16'h8000, 16'h8000));
    end

    // zero gain keeps the ramp at zero
    config_set.clip_gain  = 16'd0;
    config_set.clip_shift = 5'd0;
    set_config(config_set);
    send(flat_window(16'hFFFE, 16'd1));
    send(flat_window(16'hFFFF, 16'd1));

    // c2 below, on and above the ramp of CLIP2 in a split triple frame, then the same short
    // windows in a triple frame, where c2 takes CLIP_* as c does, and in a split frame forced
    // linear; the long taps sit in the ramp of CLIP_* throughout
    config_set = '0;
    config_set.ratio = 16'h0800;
    config_set.ratio_vs = 16'h2000;
    config_set.clip_lo = 16'h1000;
    config_set.clip_hi = 16'h2000;
    config_set.clip_gain = 16'd1;
    config_set.clip_shift = 5'd4;
    config_set.clip2_lo = 16'hE000;
    config_set.clip2_hi = 16'hF000;
    config_set.clip2_gain = 16'd3;
    config_set.clip2_shift = 5'd6;
    for (int pass = 0; pass < 3; pass++) begin
      config_set.split = (pass != 1);
      config_set.linear_force = (pass == 2);
      set_config(config_set);
      foreach (split_shorts[value_index]) begin
        for (int position = 0; position < 9; position += 4) begin
          window = flat_window(16'h1800, 16'h0100);
          window.meta.triple = 1'b1;
          window.taps_short[position/3][position%3] = split_shorts[value_index];
          send(window);
        end
      end
    end
    drain();
  endtask

  task automatic random_vectors(input int unsigned count);
    msa_cfg_t config_set;
    for (int unsigned vector = 0; vector < count; vector++) begin
      if (vector % VECTORS_PER_CONFIG == 0) begin
        config_set = random_config();
        set_config(config_set);
      end
      send(random_window(cfg));
      if ($urandom_range(0, 3) == 0) idle($urandom_range(1, 3));
    end
    drain();
  endtask

  // checker
  always @(posedge clk) begin
    if (rst_n) begin
      cycle <= cycle + 1;

      // busy must cover every pixel in flight, or the clock gate would strand one
      if (busy !== (issue_cycles.size() != 0)) begin
        errors++;
        $error("busy %b with %0d pixels in flight", busy, issue_cycles.size());
      end

      if (out_valid) begin
        if (expected_q.size() == 0 || issue_cycles.size() == 0) begin
          $error("unexpected output at cycle %0d", cycle);
          errors++;
        end else begin
          msa_sat_t    expected;
          int unsigned issued;
          expected = expected_q.pop_front();
          issued   = issue_cycles.pop_front();
          checked++;
          if (!sat_equal(sat, expected)) begin
            errors++;
            if (errors < 20) begin
              $error(
                  "mismatch: got c=%0d c2=%0d clipped=%0d sn=%h long=%h meta=%h, expected c=%0d c2=%0d clipped=%0d sn=%h long=%h meta=%h",
                  sat.clip_weight, sat.short_clip_weight, sat.clipped, sat.short_norm, sat.long_px,
                  sat.meta, expected.clip_weight, expected.short_clip_weight, expected.clipped,
                  expected.short_norm, expected.long_px, expected.meta);
            end
          end
          if (cycle - issued != LATENCY) begin
            errors++;
            $error("latency %0d, expected %0d", cycle - issued, LATENCY);
          end
        end
      end

      if (in_valid) issue_cycles.push_back(cycle);
    end
  end

  // watchdog
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $error("watchdog: no end after %0d cycles", WATCHDOG_CYCLES);
    $finish;
  end

  initial begin
    errors = 0;
    sent = 0;
    checked = 0;
    cycle = 0;
    in_valid = 1'b0;
    cfg = '0;
    win = 'x;
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    if (out_valid !== 1'b0 || busy !== 1'b0) begin
      errors++;
      $error("outputs not idle in reset");
    end
    rst_n = 1'b1;
    @(negedge clk);

    directed();
    random_vectors(RANDOM_VECTORS);

    $display("sent %0d, checked %0d, errors %0d", sent, checked, errors);
    $display("outcomes: low %0d, high %0d, ramp %0d, ramp limited %0d", hit_low, hit_high,
             hit_ramp, hit_ramp_limit);
    $display("stage 2: triple %0d, short clipped %0d, short ramp %0d, long at clip %0d", hit_triple,
             hit_short_clipped, hit_short_ramp, hit_long_at_clip);
    $display("split triple: c2 0 %0d, ramp %0d, 256 %0d, c in ramp %0d, forced linear %0d",
             hit_split_short_low, hit_split_short_ramp, hit_split_short_high, hit_split_long_ramp,
             hit_split_linear);
    if (checked != sent) begin
      errors++;
      $error("%0d pixels sent but %0d checked", sent, checked);
    end
    if (hit_low == 0 || hit_high == 0 || hit_ramp == 0 || hit_ramp_limit == 0 || hit_triple == 0 ||
        hit_short_clipped == 0 || hit_short_ramp == 0 || hit_long_at_clip == 0 ||
        hit_split_short_low == 0 || hit_split_short_ramp == 0 || hit_split_short_high == 0 ||
        hit_split_long_ramp == 0 || hit_split_linear == 0) begin
      errors++;
      $error("stimulus missed a clip outcome");
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
