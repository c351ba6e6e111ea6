module tb_motion;
  import msa_pkg::*;

  localparam int unsigned LATENCY = 13;
  localparam int unsigned WATCHDOG_CYCLES = 600_000;
  localparam int unsigned RANDOM_VECTORS = 60_000;
  localparam int unsigned VECTORS_PER_CONFIG = 300;
  localparam int unsigned CHANNELS = 4;
  localparam int signed CONF_MAX = 63;

  typedef struct {
    msa_motion_t     motion;
    msa_meta_t       meta;
    longint unsigned diff;
    longint unsigned noise;
    longint signed   shifted;
    bit              forced;
  } expected_t;

  logic        clk;
  logic        rst_n;
  msa_cfg_t    cfg;
  logic        in_valid;
  msa_window_t win;
  logic        out_valid;
  msa_motion_t motion;
  msa_meta_t   meta;
  logic        busy;

  msa_motion dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .cfg_pipe (cfg),
      .in_valid (in_valid),
      .win      (win),
      .out_valid(out_valid),
      .motion   (motion),
      .meta     (meta),
      .busy     (busy)
  );

  expected_t   expected_q     [       $];
  int unsigned issue_cycles   [       $];
  int unsigned cycle;
  int unsigned errors;
  int unsigned sent;
  int unsigned checked;
  int unsigned lost_in_reset;

  // outcome counts, to show the stimulus reached every branch of the arithmetic
  int unsigned hit_diff_zero;
  int unsigned hit_forced;
  int unsigned hit_below;
  int unsigned hit_above;
  int unsigned hit_between;
  int unsigned hit_noise_zero;
  int unsigned hit_noise_wide;
  int unsigned hit_diff_wide;
  int unsigned hit_channel    [CHANNELS];
  int unsigned hit_flicker;
  int unsigned hit_flicker_below_min;
  int unsigned hit_flicker_brighter;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // model from the specification

  function automatic int unsigned ref_log2q4(input longint unsigned x);
    int unsigned position;
    if (x == 0) return 0;
    position = 63;
    while (((x >> position) & 1) == 0) position--;
    return 16 * position + int'(((x << 4) >> position) & 15);
  endfunction

  function automatic expected_t model(input msa_cfg_t config_set, input msa_window_t window);
    expected_t       result;
    int unsigned     kernel     [3][3] = '{'{1, 2, 1}, '{2, 4, 2}, '{1, 2, 1}};
    longint unsigned sum_long;
    longint unsigned sum_short;
    longint unsigned mean_long;
    longint unsigned mean_short;
    longint unsigned mean_norm;
    longint signed   z;
    longint signed   t;
    int unsigned     channel;

    sum_long  = 0;
    sum_short = 0;
    for (int row = 0; row < 3; row++) begin
      for (int col = 0; col < 3; col++) begin
        sum_long += kernel[row][col] * window.taps_long[row][col];
        sum_short += kernel[row][col] * window.taps_short[row][col];
      end
    end
    mean_long = (sum_long + 8) >> 4;
    mean_short = (sum_short + 8) >> 4;
    mean_norm = (mean_short * config_set.ratio + 64) >> 7;
    result.diff = (mean_norm > mean_long) ? mean_norm - mean_long : mean_long - mean_norm;

    channel = window.meta.channel;
    result.noise = ((longint'(config_set.mot_a[channel]) * mean_long) >> 8) +
        config_set.mot_b[channel];

    z = 2 * longint'(ref_log2q4(result.diff)) - longint'(ref_log2q4(result.noise));
    t = (z - longint'(config_set.mot_gain.offset)) * longint'(config_set.mot_gain.gain);
    result.shifted = t >>> config_set.mot_gain.shift;

    result.forced = !config_set.motion_en || window.meta.linear || window.meta.fill;
    if (result.diff == 0 || result.forced || result.shifted < 0) begin
      result.motion.confidence = 0;
    end else if (result.shifted > CONF_MAX) begin
      result.motion.confidence = msa_conf_t'(CONF_MAX);
    end else begin
      result.motion.confidence = msa_conf_t'(result.shifted);
    end
    result.motion.mean_long = msa_lin_t'(mean_long);
    result.motion.flicker = config_set.lfm && (mean_norm < mean_long) &&
        (result.motion.confidence >= 1) && (result.motion.confidence >= config_set.lfm_min);
    result.meta = window.meta;
    return result;
  endfunction

  function automatic void count_outcome(input msa_cfg_t config_set, input expected_t result,
                                       input msa_meta_t window_meta);
    hit_channel[window_meta.channel]++;
    if (result.motion.flicker) hit_flicker++;
    else if (config_set.lfm && result.motion.confidence != 0 && config_set.lfm_min != 0) begin
      if (result.motion.confidence < config_set.lfm_min) hit_flicker_below_min++;
      else hit_flicker_brighter++;
    end
    if (result.noise == 0) hit_noise_zero++;
    if (result.noise >= 64'h1_0000_0000) hit_noise_wide++;
    if (result.diff >= 64'h80_0000) hit_diff_wide++;
    if (result.forced) hit_forced++;
    else if (result.diff == 0) hit_diff_zero++;
    else if (result.shifted <= 0) hit_below++;
    else if (result.shifted >= CONF_MAX) hit_above++;
    else hit_between++;
  endfunction

  // stimulus

  function automatic msa_meta_t random_meta();
    msa_meta_t window_meta;
    window_meta.sof = 1'($urandom);
    window_meta.eol = 1'($urandom);
    window_meta.eof = 1'($urandom);
    window_meta.fill = ($urandom_range(0, 15) == 0);
    window_meta.linear = ($urandom_range(0, 15) == 0);
    window_meta.filter = 1'($urandom);
    window_meta.err = 1'($urandom);
    window_meta.channel = 2'($urandom);
    window_meta.row = msa_row_idx_t'($urandom);
    window_meta.col = msa_col_idx_t'($urandom);
    window_meta.triple = 1'($urandom);
    return window_meta;
  endfunction

  function automatic msa_meta_t plain_meta(input int unsigned channel);
    msa_meta_t window_meta;
    window_meta = random_meta();
    window_meta.fill = 1'b0;
    window_meta.linear = 1'b0;
    window_meta.channel = 2'(channel);
    return window_meta;
  endfunction

  function automatic msa_lin_t clip16(input longint signed value);
    if (value < 0) return 0;
    if (value > 16'hFFFF) return 16'hFFFF;
    return msa_lin_t'(value);
  endfunction

  function automatic msa_window_t flat_window(
      input msa_lin_t long_value, input msa_lin_t short_value, input int unsigned channel);
    msa_window_t window;
    window.meta = plain_meta(channel);
    for (int row = 0; row < 3; row++) begin
      for (int col = 0; col < 3; col++) begin
        window.taps_long[row][col]  = long_value;
        window.taps_short[row][col] = short_value;
      end
    end
    return window;
  endfunction

  // a level seen by both exposures, with noise on each tap and now and then a moving edge
  function automatic msa_window_t scene_window(input msa_cfg_t config_set);
    msa_window_t     window;
    longint unsigned level;
    longint unsigned short_level;
    int unsigned     noise;
    int unsigned     pick;

    window.meta = random_meta();
    level = longint'($urandom_range(0, 16'hFFFF)) >> $urandom_range(0, 15);
    short_level = (level << 7) / config_set.ratio;
    noise = 1 << $urandom_range(0, 10);
    pick = $urandom_range(0, 7);
    for (int row = 0; row < 3; row++) begin
      for (int col = 0; col < 3; col++) begin
        case (pick)
          0: begin
            window.taps_long[row][col]  = msa_lin_t'($urandom);
            window.taps_short[row][col] = msa_lin_t'($urandom);
          end
          1: begin
            window.taps_long[row][col]  = msa_lin_t'($urandom);
            window.taps_short[row][col] = clip16(longint'(short_level));
          end
          default: begin
            window.taps_long[row][col] =
                clip16(longint'(level) + longint'($urandom_range(0, noise)) - longint'(noise / 2));
            window.taps_short[row][col] = clip16(
                longint'(short_level) + longint'($urandom_range(0, noise)) - longint'(noise / 2));
          end
        endcase
      end
    end
    return window;
  endfunction

  function automatic msa_cfg_t random_config();
    msa_cfg_t config_set;
    config_set = '0;
    config_set.motion_en = ($urandom_range(0, 15) != 0);
    config_set.ratio = 16'($urandom_range(16'h0080, 16'h8000));
    if ($urandom_range(0, 7) == 0) config_set.ratio = 16'h0080;
    if ($urandom_range(0, 7) == 0) config_set.ratio = 16'h8000;
    for (int channel = 0; channel < CHANNELS; channel++) begin
      config_set.mot_a[channel] = 24'($urandom) >> $urandom_range(0, 23);
      config_set.mot_b[channel] = 32'($urandom) >> $urandom_range(0, 31);
      if ($urandom_range(0, 15) == 0) config_set.mot_a[channel] = '0;
      if ($urandom_range(0, 15) == 0) config_set.mot_b[channel] = '0;
      if ($urandom_range(0, 15) == 0) config_set.mot_a[channel] = '1;
      if ($urandom_range(0, 15) == 0) config_set.mot_b[channel] = '1;
    end
    if ($urandom_range(0, 1) == 0) begin
      config_set.mot_gain.offset = 12'($urandom);
      config_set.mot_gain.gain   = 8'($urandom);
      config_set.mot_gain.shift  = 4'($urandom);
    end else begin
      // near the working point, so that the result lands between the limits often
      config_set.mot_gain.offset = 12'($urandom_range(0, 400) - 200);
      config_set.mot_gain.gain   = 8'($urandom_range(1, 255));
      config_set.mot_gain.shift  = 4'($urandom_range(5, 12));
    end
    config_set.lfm = ($urandom_range(0, 2) != 0);
    config_set.lfm_min = ($urandom_range(0, 3) == 0) ? '0 : msa_conf_t'($urandom_range(1, 63));
    return config_set;
  endfunction

  task automatic send(input msa_window_t window);
    expected_t result;
    result = model(cfg, window);
    win = window;
    in_valid = 1'b1;
    expected_q.push_back(result);
    count_outcome(cfg, result, window.meta);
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

  // every channel, and a spread of differences around each level
  task automatic send_levels(input msa_lin_t long_value);
    longint signed short_value;
    for (int channel = 0; channel < CHANNELS; channel++) begin
      send(flat_window(long_value, msa_lin_t'((longint'(long_value) << 7) / cfg.ratio), channel));
      for (int step = 0; step < 6; step++) begin
        short_value = (longint'(long_value) << 7) / cfg.ratio + (longint'(1) << (2 * step)) - 1;
        send(flat_window(long_value, clip16(short_value), channel));
        short_value = (longint'(long_value) << 7) / cfg.ratio - (longint'(1) << (2 * step));
        send(flat_window(long_value, clip16(short_value), channel));
      end
    end
  endtask

  task automatic directed();
    msa_cfg_t config_set;
    msa_window_t window;
    expected_t per_channel[CHANNELS];
    logic [15:0] ratios[] = '{16'h0080, 16'h8000};
    logic signed [11:0] offsets[] = '{12'sh800, -12'sd1, 12'sd0, 12'sd1, 12'sd2047};
    logic [7:0] gains[] = '{8'd0, 8'd1, 8'd255};
    logic [3:0] shifts[] = '{4'd0, 4'd15};
    msa_lin_t levels[] = '{16'd0, 16'd1, 16'd2, 16'd17, 16'd300, 16'h7FFF, 16'hFFFF};

    // equal means: d is 0, under settings that would otherwise give 63
    config_set = '0;
    config_set.motion_en = 1'b1;
    config_set.lfm = 1'b1;
    config_set.ratio = 16'h0080;
    config_set.mot_gain.offset = 12'sh800;
    config_set.mot_gain.gain = 8'd255;
    config_set.mot_gain.shift = 4'd0;
    set_config(config_set);
    for (int vector = 0; vector < 64; vector++) begin
      window = scene_window(cfg);
      window.meta.fill = 1'b0;
      window.meta.linear = 1'b0;
      window.taps_short = window.taps_long;
      send(window);
    end
    send(flat_window(16'hFFFF, 16'hFFFF, 3));
    send(flat_window(16'd0, 16'd0, 0));

    // no noise term: v is 0 and z is twice the log of d
    config_set.mot_gain.offset = 12'sd0;
    config_set.mot_gain.gain   = 8'd1;
    config_set.mot_gain.shift  = 4'd0;
    set_config(config_set);
    foreach (levels[index]) send_levels(levels[index]);

    // largest noise term, 33 bits, against the largest difference
    for (int channel = 0; channel < CHANNELS; channel++) begin
      config_set.mot_a[channel] = 24'hFF_FFFF;
      config_set.mot_b[channel] = 32'hFFFF_FFFF;
    end
    foreach (ratios[ratio_index]) begin
      config_set.ratio = ratios[ratio_index];
      foreach (offsets[offset_index]) begin
        config_set.mot_gain.offset = offsets[offset_index];
        config_set.mot_gain.gain   = 8'd255;
        config_set.mot_gain.shift  = 4'd4;
        set_config(config_set);
        for (int channel = 0; channel < CHANNELS; channel++) begin
          send(flat_window(16'hFFFF, 16'hFFFF, channel));
          send(flat_window(16'hFFFF, 16'd0, channel));
          send(flat_window(16'd0, 16'hFFFF, channel));
          send(flat_window(16'hFFFF, 16'hFFFE, channel));
        end
      end
    end

    // offset, gain and shift at their ends, against ratio 1 and 256
    for (int channel = 0; channel < CHANNELS; channel++) begin
      config_set.mot_a[channel] = 24'h00_0400;
      config_set.mot_b[channel] = 32'd64;
    end
    foreach (ratios[ratio_index]) begin
      foreach (offsets[offset_index]) begin
        foreach (gains[gain_index]) begin
          foreach (shifts[shift_index]) begin
            config_set.ratio = ratios[ratio_index];
            config_set.mot_gain.offset = offsets[offset_index];
            config_set.mot_gain.gain = gains[gain_index];
            config_set.mot_gain.shift = shifts[shift_index];
            set_config(config_set);
            send_levels(16'd1000);
            send(flat_window(16'd0, 16'hFFFF, 1));
            send(flat_window(16'hFFFF, 16'd0, 2));
          end
        end
      end
    end

    // linear, fill and the disabled detector, under settings that would otherwise give 63
    config_set.ratio = 16'h0100;
    config_set.mot_gain.offset = 12'sh800;
    config_set.mot_gain.gain = 8'd255;
    config_set.mot_gain.shift = 4'd0;
    set_config(config_set);
    for (int vector = 0; vector < 16; vector++) begin
      window = flat_window(16'd5000, 16'd100, vector % CHANNELS);
      window.meta.linear = vector[0];
      window.meta.fill = vector[1];
      send(window);
    end
    config_set.motion_en = 1'b0;
    set_config(config_set);
    for (int vector = 0; vector < 16; vector++) begin
      window = flat_window(16'd5000, 16'd100, vector % CHANNELS);
      send(window);
    end

    // one noise model per channel: the same window must give four different confidences
    config_set.motion_en = 1'b1;
    config_set.ratio = 16'h0100;
    config_set.mot_a[0] = 24'h00_1000;
    config_set.mot_b[0] = 32'd28_000;
    config_set.mot_a[1] = 24'h00_2000;
    config_set.mot_b[1] = 32'd100_000;
    config_set.mot_a[2] = 24'h00_4000;
    config_set.mot_b[2] = 32'd280_000;
    config_set.mot_a[3] = 24'h00_8000;
    config_set.mot_b[3] = 32'd400_000;
    config_set.mot_gain.offset = 12'sd0;
    config_set.mot_gain.gain = 8'd16;
    config_set.mot_gain.shift = 4'd4;
    set_config(config_set);
    window = flat_window(16'd4000, 16'd2600, 0);
    for (int channel = 0; channel < CHANNELS; channel++) begin
      window.meta.channel  = 2'(channel);
      per_channel[channel] = model(cfg, window);
    end
    for (int first = 0; first < CHANNELS; first++) begin
      for (int second = first + 1; second < CHANNELS; second++) begin
        if (per_channel[first].motion.confidence == per_channel[second].motion.confidence) begin
          errors++;
          $error("channel stimulus: channels %0d and %0d give the same confidence", first, second);
        end
      end
    end
    for (int repeat_index = 0; repeat_index < 4; repeat_index++) begin
      for (int channel = 0; channel < CHANNELS; channel++) begin
        window.meta.channel = 2'(channel);
        send(window);
      end
    end
    drain();
  endtask

  task automatic random_vectors(input int unsigned count);
    for (int unsigned vector = 0; vector < count; vector++) begin
      if (vector % VECTORS_PER_CONFIG == 0) set_config(random_config());
      send(scene_window(cfg));
      if ($urandom_range(0, 3) == 0) idle($urandom_range(1, 3));
    end
    drain();
  endtask

  // a new set arrives with the first pixel after the unit has drained, with no idle clock between
  task automatic config_without_gap(input int unsigned count);
    for (int unsigned change = 0; change < count; change++) begin
      drain();
      cfg = random_config();
      repeat ($urandom_range(1, 12)) send(scene_window(cfg));
    end
    drain();
  endtask

  // reset in the middle of traffic drops the pixels in flight, and the next clock takes a pixel
  task automatic reset_in_traffic();
    repeat ($urandom_range(3, 8)) send(scene_window(cfg));
    rst_n = 1'b0;
    #1;
    if (out_valid !== 1'b0 || busy !== 1'b0) begin
      errors++;
      $error("reset did not clear the outputs before the next clock");
    end
    @(negedge clk);
    lost_in_reset += expected_q.size();
    expected_q.delete();
    issue_cycles.delete();
    @(negedge clk);
    rst_n = 1'b1;
    repeat (20) send(scene_window(cfg));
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
          errors++;
          $error("unexpected output at cycle %0d", cycle);
        end else begin
          expected_t   expected;
          int unsigned issued;
          expected = expected_q.pop_front();
          issued   = issue_cycles.pop_front();
          checked++;
          if (motion !== expected.motion || meta !== expected.meta) begin
            errors++;
            if (errors < 20) begin
              $error(
                  "mismatch: got m=%0d f=%0d xL=%0d meta=%h, expected m=%0d f=%0d xL=%0d meta=%h (d=%0d v=%0d t>>>s=%0d)",
                  motion.confidence, motion.flicker, motion.mean_long, meta,
                  expected.motion.confidence, expected.motion.flicker, expected.motion.mean_long,
                  expected.meta, expected.diff, expected.noise, expected.shifted);
            end
          end
          if (cycle - issued != LATENCY) begin
            errors++;
            $error("latency %0d, expected %0d", cycle - issued, LATENCY);
          end
        end
      end

      if (in_valid) issue_cycles.push_back(cycle);
    end else if (out_valid !== 1'b0 || busy !== 1'b0) begin
      errors++;
      $error("outputs not idle in reset");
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
    lost_in_reset = 0;
    cycle = 0;
    in_valid = 1'b0;
    cfg = '0;
    cfg.ratio = 16'h0080;
    win = 'x;

    // a falling edge on the reset before the first clock, also from a random start state
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    directed();
    set_config(random_config());
    reset_in_traffic();
    random_vectors(RANDOM_VECTORS);
    config_without_gap(40);

    $display("sent %0d, checked %0d, lost in reset %0d, errors %0d", sent, checked, lost_in_reset,
             errors);
    $display(
        "outcomes: d zero %0d, forced %0d, below %0d, above %0d, between %0d, v zero %0d, v 33 bits %0d, d 24 bits %0d",
        hit_diff_zero, hit_forced, hit_below, hit_above, hit_between, hit_noise_zero,
        hit_noise_wide, hit_diff_wide);
    $display("flicker: flagged %0d, below LFM_MIN %0d, short brighter %0d", hit_flicker,
             hit_flicker_below_min, hit_flicker_brighter);
    if (checked + lost_in_reset != sent) begin
      errors++;
      $error("%0d pixels sent but %0d checked and %0d lost in reset", sent, checked, lost_in_reset);
    end
    if (hit_diff_zero == 0 || hit_forced == 0 || hit_below == 0 || hit_above == 0 ||
        hit_between < 100 || hit_noise_zero == 0 || hit_noise_wide == 0 || hit_diff_wide == 0 ||
        hit_flicker == 0 || hit_flicker_below_min == 0 || hit_flicker_brighter == 0)
    begin
      errors++;
      $error("stimulus missed an outcome");
    end
    for (int channel = 0; channel < CHANNELS; channel++) begin
      if (hit_channel[channel] == 0) begin
        errors++;
        $error("stimulus missed channel %0d", channel);
      end
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
