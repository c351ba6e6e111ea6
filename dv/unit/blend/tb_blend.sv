module tb_blend;
  import msa_pkg::*;

  localparam int unsigned LATENCY = 7;
  localparam int unsigned WATCHDOG_CYCLES = 600_000;
  localparam int unsigned RANDOM_VECTORS = 40_000;
  localparam int unsigned VECTORS_PER_CONFIG = 500;
  localparam int unsigned FULL_WEIGHT = 256;
  localparam int unsigned MAX_CONFIDENCE = 63;

  logic        clk;
  logic        rst_n;
  msa_cfg_t    cfg;
  logic        in_valid;
  msa_sat_t    sat;
  msa_motion_t motion;
  logic        out_valid;
  msa_merged_t merged;
  msa_weight_t weight;
  logic        busy;

  msa_blend dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .cfg_pipe (cfg),
      .in_valid (in_valid),
      .sat      (sat),
      .motion   (motion),
      .out_valid(out_valid),
      .merged   (merged),
      .weight   (weight),
      .busy     (busy)
  );

  typedef struct {
    msa_merged_t merged;
    int unsigned weight;
  } expected_t;

  expected_t   expected_q[$];
  int unsigned issue_cycles[$];
  int unsigned cycle;
  int unsigned errors;
  int unsigned sent;
  int unsigned checked;

  // outcome counts
  int unsigned hit_lean_up;
  int unsigned hit_lean_down;
  int unsigned hit_clipped;
  int unsigned hit_long_exact;
  int unsigned hit_short_exact;
  int unsigned hit_flicker_lean;
  int unsigned hit_floor_raised;
  int unsigned hit_floor_kept;
  int unsigned hit_split_forced;
  int unsigned hit_split_unknown;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // model from the specification
  // m and f1 are 0 with motion off, in linear mode and in split frames, where the detector is
  // stopped and its output is never read
  function automatic bit split_frame(input msa_cfg_t config_set);
    return config_set.split && !config_set.linear_force;
  endfunction

  function automatic bit detector_used(input msa_cfg_t config_set, input msa_sat_t pixel);
    return config_set.motion_en && !pixel.meta.linear && !split_frame(config_set);
  endfunction

  function automatic bit model_flicker(input msa_cfg_t config_set, input msa_sat_t pixel,
                                       input msa_motion_t motion_in);
    if (!detector_used(config_set, pixel)) return 1'b0;
    return motion_in.flicker;
  endfunction

  function automatic int unsigned model_confidence(input msa_cfg_t config_set,
                                                   input msa_sat_t pixel,
                                                   input msa_motion_t motion_in);
    if (!detector_used(config_set, pixel)) return 0;
    return motion_in.confidence;
  endfunction

  function automatic int unsigned model_weight(input msa_cfg_t config_set, input msa_sat_t pixel,
                                               input msa_motion_t motion_in);
    int unsigned confidence;
    int unsigned clip_weight;
    confidence  = model_confidence(config_set, pixel, motion_in);
    clip_weight = pixel.clip_weight;
    if (pixel.meta.linear || pixel.meta.fill) return 0;
    if (clip_weight == FULL_WEIGHT) return FULL_WEIGHT;
    if (confidence == 0) return clip_weight;
    if (motion_in.mean_long >= config_set.lean_level && !model_flicker(config_set, pixel, motion_in))
      return clip_weight + (((FULL_WEIGHT - clip_weight) * confidence) >> 6);
    return clip_weight - ((clip_weight * confidence) >> 6);
  endfunction

  function automatic longint unsigned model_short(input msa_cfg_t config_set, input msa_sat_t pixel,
                                                 input msa_motion_t motion_in);
    if (model_flicker(config_set, pixel, motion_in) && pixel.long_at_clip &&
        pixel.short_norm < config_set.clip_hi) begin
      return config_set.clip_hi;
    end
    return pixel.short_norm;
  endfunction

  function automatic msa_merged_t model(input msa_cfg_t config_set, input msa_sat_t pixel,
                                        input msa_motion_t motion_in);
    msa_merged_t     result;
    int unsigned     weight;
    int unsigned     confidence;
    longint unsigned total;

    confidence = model_confidence(config_set, pixel, motion_in);
    weight = model_weight(config_set, pixel, motion_in);
    result.meta = pixel.meta;
    if (pixel.meta.fill) begin
      result.value = '0;
      result.side  = 8'h80;
      return result;
    end
    total = longint'(FULL_WEIGHT - weight) * pixel.long_px +
        longint'(weight) * model_short(config_set, pixel, motion_in) + 128;
    result.value = msa_out_t'(total >> 8);
    result.side = '0;
    result.side[3:0] = ((weight >> 4) > 15) ? 4'd15 : 4'(weight >> 4);
    result.side[MSA_SIDE_CLIPPED] = (pixel.clip_weight == FULL_WEIGHT);
    result.side[MSA_SIDE_MOTION] = (confidence != 0);
    result.side[MSA_SIDE_BYPASS] = 1'b0;
    result.side[MSA_SIDE_ERROR] = pixel.meta.err;
    return result;
  endfunction

  function automatic msa_meta_t random_meta(input bit allow_fill, input bit allow_linear);
    msa_meta_t meta;
    meta.sof = 1'($urandom);
    meta.eol = 1'($urandom);
    meta.eof = 1'($urandom);
    meta.fill = allow_fill && ($urandom_range(0, 15) == 0);
    meta.linear = allow_linear && ($urandom_range(0, 7) == 0);
    meta.filter = 1'($urandom);
    meta.err = ($urandom_range(0, 7) == 0);
    meta.channel = 2'($urandom);
    meta.row = msa_row_idx_t'($urandom);
    meta.col = msa_col_idx_t'($urandom);
    meta.triple = 1'($urandom);
    return meta;
  endfunction

  function automatic msa_sat_t make_pixel(input int unsigned clip_weight,
                                          input msa_lin_t long_value, input msa_out_t short_value);
    msa_sat_t pixel;
    pixel.meta = random_meta(1'b0, 1'b0);
    pixel.long_px = long_value;
    pixel.short_norm = short_value;
    pixel.clip_weight = msa_weight_t'(clip_weight);
    pixel.clipped = (clip_weight == FULL_WEIGHT);
    pixel.long_at_clip = 1'b0;
    return pixel;
  endfunction

  function automatic msa_motion_t make_motion(input int unsigned confidence,
                                              input msa_lin_t mean_long);
    msa_motion_t motion_out;
    motion_out.confidence = msa_conf_t'(confidence);
    motion_out.mean_long  = mean_long;
    motion_out.flicker    = 1'b0;
    return motion_out;
  endfunction

  function automatic int unsigned random_clip_weight();
    case ($urandom_range(
        0, 5
    ))
      0: return 0;
      1: return FULL_WEIGHT;
      2: return $urandom_range(FULL_WEIGHT - 4, FULL_WEIGHT - 1);
      default: return $urandom_range(0, FULL_WEIGHT);
    endcase
  endfunction

  function automatic msa_out_t random_short();
    case ($urandom_range(
        0, 4
    ))
      0: return msa_out_t'(24'hFFFFFF - $urandom_range(0, 3));
      1: return msa_out_t'($urandom_range(0, 16'hFFFF));
      default: return msa_out_t'($urandom);
    endcase
  endfunction

  // stimulus, driven on the falling edge
  task automatic send(input msa_sat_t pixel_in, input msa_motion_t motion_argument);
    expected_t   expected;
    int unsigned weight;
    msa_sat_t    pixel;
    msa_motion_t motion_in;
    pixel = pixel_in;
    motion_in = motion_argument;
    sat = pixel;
    motion = motion_in;
    in_valid = 1'b1;
    expected.merged = model(cfg, pixel, motion_in);
    expected.weight = model_weight(cfg, pixel, motion_in);
    expected_q.push_back(expected);
    weight = expected.weight;
    if (!pixel.meta.fill && !pixel.meta.linear && !pixel.clipped &&
        model_flicker(cfg, pixel, motion_in) && motion_in.mean_long >= cfg.lean_level &&
        motion_in.confidence != 0 && pixel.clip_weight != 0) begin
      hit_flicker_lean++;
    end
    if (!pixel.meta.fill && model_flicker(cfg, pixel, motion_in) && pixel.long_at_clip &&
        weight != 0) begin
      if (pixel.short_norm < cfg.clip_hi) hit_floor_raised++;
      else hit_floor_kept++;
    end
    if (!pixel.meta.fill && pixel.clip_weight != FULL_WEIGHT && detector_used(cfg, pixel) &&
        motion_in.confidence != 0) begin
      if (motion_in.mean_long >= cfg.lean_level) hit_lean_up++;
      else hit_lean_down++;
    end
    if (!pixel.meta.fill && pixel.clipped && !pixel.meta.linear) hit_clipped++;
    if (!pixel.meta.fill && weight == 0) hit_long_exact++;
    if (!pixel.meta.fill && weight == FULL_WEIGHT) hit_short_exact++;
    if (split_frame(cfg) && !pixel.meta.fill && !pixel.meta.linear && cfg.motion_en &&
        motion_in.confidence != 0 && pixel.clip_weight != 0 && pixel.clip_weight != FULL_WEIGHT) begin
      hit_split_forced++;
    end
    if (split_frame(cfg) && !pixel.meta.fill && $isunknown(motion_in)) hit_split_unknown++;
    sent++;
    @(negedge clk);
    in_valid = 1'b0;
    sat = 'x;
    motion = 'x;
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

  // flicker flags and the long clip flag, with short values around CLIP_HI
  task automatic flicker_directed();
    msa_cfg_t    config_set;
    msa_sat_t    pixel;
    msa_motion_t motion_in;
    msa_lin_t    lean_levels_lfm[] = '{16'h0000, 16'h8000, 16'hFFFF, 16'h1234};
    config_set = '0;
    config_set.motion_en = 1'b1;
    config_set.lfm = 1'b1;
    foreach (lean_levels_lfm[level_index]) begin
      config_set.lean_level = lean_levels_lfm[level_index];
      config_set.clip_hi = msa_lin_t'($urandom);
      if (level_index == 0) config_set.clip_hi = 16'hFFFF;
      if (level_index == 1) config_set.clip_hi = 16'h0000;
      set_config(config_set);
      for (int index = 0; index < 400; index++) begin
        pixel = make_pixel(random_clip_weight(), msa_lin_t'($urandom), random_short());
        if (index % 3 == 0) begin
          pixel.short_norm = msa_out_t'(int'(config_set.clip_hi) + $urandom_range(0, 2) - 1);
        end
        pixel.long_at_clip = 1'($urandom);
        pixel.meta.linear = (index % 16 == 5);
        motion_in = make_motion($urandom_range(1, 63), msa_lin_t'($urandom));
        if (index % 2 == 0) motion_in.mean_long = msa_lin_t'(int'(config_set.lean_level) + index % 4);
        motion_in.flicker = (index % 5 != 0);
        send(pixel, motion_in);
      end
    end
    // motion off masks the flag as well
    config_set.motion_en = 1'b0;
    set_config(config_set);
    for (int index = 0; index < 100; index++) begin
      pixel = make_pixel(random_clip_weight(), msa_lin_t'($urandom), random_short());
      pixel.long_at_clip = 1'b1;
      motion_in = make_motion($urandom_range(1, 63), 16'hFFFF);
      motion_in.flicker = 1'b1;
      send(pixel, motion_in);
    end
    drain();
  endtask

  task automatic directed();
    msa_cfg_t    config_set;
    msa_sat_t    pixel;
    int unsigned clip_weights[] = '{0, 1, 15, 16, 128, 240, 255, 256};
    int unsigned confidences[] = '{0, 1, 63};
    msa_lin_t    lean_levels[] = '{16'h8000, 16'h0000, 16'hFFFF, 16'h0001};

    config_set = '0;
    config_set.motion_en = 1'b1;

    // lean on both sides of the level
    foreach (lean_levels[level_index]) begin
      config_set.lean_level = lean_levels[level_index];
      set_config(config_set);
      foreach (clip_weights[weight_index]) begin
        foreach (confidences[confidence_index]) begin
          for (int offset = -1; offset <= 1; offset++) begin
            int signed mean;
            mean = int'(config_set.lean_level) + offset;
            if (mean < 0 || mean > 16'hFFFF) continue;
            send(make_pixel(clip_weights[weight_index], msa_lin_t'($urandom), random_short()),
                 make_motion(confidences[confidence_index], msa_lin_t'(mean)));
          end
        end
      end
    end

    // every clip weight and confidence on both sides
    config_set.lean_level = 16'h8000;
    set_config(config_set);
    for (int clip_weight = 0; clip_weight <= 256; clip_weight++) begin
      for (int confidence = 0; confidence <= MAX_CONFIDENCE; confidence++) begin
        send(make_pixel(clip_weight, msa_lin_t'($urandom), random_short()), make_motion(
             confidence, 16'h7FFF));
        send(make_pixel(clip_weight, msa_lin_t'($urandom), random_short()), make_motion(
             confidence, 16'h8000));
      end
    end

    // zero weight gives the long value exactly, full weight the short value
    for (int index = 0; index < 200; index++) begin
      send(make_pixel(0, msa_lin_t'($urandom), random_short()), make_motion(0, msa_lin_t'($urandom)
           ));
      send(make_pixel(256, msa_lin_t'($urandom), random_short()), make_motion(
           $urandom_range(0, 63), msa_lin_t'($urandom)));
    end

    // largest operands
    for (int clip_weight = 0; clip_weight <= 256; clip_weight++) begin
      send(make_pixel(clip_weight, 16'hFFFF, 24'hFFFFFF), make_motion(0, 16'h0000));
      send(make_pixel(clip_weight, 16'hFFFF, 24'h000000), make_motion(0, 16'h0000));
      send(make_pixel(clip_weight, 16'h0000, 24'hFFFFFF), make_motion(0, 16'h0000));
      send(make_pixel(clip_weight, 16'hFFFF, 24'h000FFF), make_motion(63, 16'hFFFF));
      send(make_pixel(clip_weight, 16'hFFFF, 24'hFFF000), make_motion(63, 16'h0000));
    end

    // fill, error and linear pixels
    for (int index = 0; index < 64; index++) begin
      pixel = make_pixel(random_clip_weight(), msa_lin_t'($urandom), random_short());
      pixel.meta.fill = index[0];
      pixel.meta.linear = index[1];
      pixel.meta.err = index[2];
      send(pixel, make_motion($urandom_range(0, 63), msa_lin_t'($urandom)));
    end

    // motion off masks the confidence
    config_set.motion_en = 1'b0;
    set_config(config_set);
    for (int index = 0; index < 200; index++) begin
      send(make_pixel(random_clip_weight(), msa_lin_t'($urandom), random_short()), make_motion(
           $urandom_range(1, 63), msa_lin_t'($urandom)));
    end
    drain();
  endtask

  // Split frames: the detector presents large confidence, flicker flags and then unknown values,
  // with CTRL.MOTION and LFM set, and both blend inputs must read as zero. A dual frame with
  // motion runs first, so that the detector output is a live one.
  task automatic split_directed();
    msa_cfg_t    config_set;
    msa_sat_t    pixel;
    msa_motion_t motion_in;
    config_set = '0;
    config_set.motion_en = 1'b1;
    config_set.lfm = 1'b1;
    config_set.lfm_min = 6'd1;
    config_set.lean_level = 16'h4000;
    config_set.clip_hi = 16'hC000;
    for (int pass = 0; pass < 6; pass++) begin
      config_set.split = (pass % 2 == 1);
      config_set.linear_force = (pass == 5);
      set_config(config_set);
      for (int index = 0; index < 300; index++) begin
        pixel = make_pixel(random_clip_weight(), msa_lin_t'($urandom), random_short());
        if (index % 4 == 0) pixel.clip_weight = msa_weight_t'($urandom_range(1, FULL_WEIGHT - 1));
        pixel.clipped = (pixel.clip_weight == FULL_WEIGHT);
        pixel.long_at_clip = (index % 3 != 0);
        pixel.meta.linear = config_set.linear_force;
        if (index % 3 == 0) pixel.short_norm = msa_out_t'($urandom_range(0, 16'hBFFF));
        motion_in = make_motion($urandom_range(40, 63), msa_lin_t'($urandom));
        motion_in.flicker = (index % 2 == 0);
        if (config_set.split && index % 5 == 0) motion_in = 'x;
        if (config_set.split && index % 5 == 1) motion_in.mean_long = 'x;
        if (config_set.split && index % 5 == 2) motion_in.flicker = 1'bx;
        send(pixel, motion_in);
      end
    end
    drain();
  endtask

  task automatic random_vectors(input int unsigned count);
    msa_cfg_t    config_set;
    msa_sat_t    pixel;
    msa_motion_t motion_in;
    config_set = '0;
    for (int unsigned vector = 0; vector < count; vector++) begin
      if (vector % VECTORS_PER_CONFIG == 0) begin
        config_set.motion_en  = ($urandom_range(0, 5) != 0);
        config_set.lean_level = msa_lin_t'($urandom);
        config_set.lfm = 1'($urandom);
        config_set.clip_hi = msa_lin_t'($urandom);
        config_set.split = ($urandom_range(0, 3) == 0);
        config_set.linear_force = config_set.split && ($urandom_range(0, 3) == 0);
        set_config(config_set);
      end
      pixel.meta = random_meta(1'b1, 1'b1);
      pixel.long_px = msa_lin_t'($urandom);
      pixel.short_norm = random_short();
      pixel.clip_weight = msa_weight_t'(random_clip_weight());
      pixel.clipped = (pixel.clip_weight == FULL_WEIGHT);
      // the flags come from units that set them only with flicker mitigation on
      pixel.long_at_clip = config_set.lfm && ($urandom_range(0, 2) == 0);
      if ($urandom_range(0, 7) == 0) pixel.short_norm = msa_out_t'(config_set.clip_hi) - 1;
      motion_in.confidence = ($urandom_range(0, 3) == 0) ? '0 : msa_conf_t'($urandom);
      motion_in.mean_long = ($urandom_range(0, 3) == 0) ?
          msa_lin_t'(int'(config_set.lean_level) + $urandom_range(0, 2) - 1) : msa_lin_t'($urandom);
      motion_in.flicker = config_set.lfm && motion_in.confidence != 0 && ($urandom_range(0, 1) == 0);
      send(pixel, motion_in);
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
          expected_t   expected;
          int unsigned issued;
          expected = expected_q.pop_front();
          issued   = issue_cycles.pop_front();
          checked++;
          if (merged !== expected.merged) begin
            errors++;
            if (errors < 20) begin
              $error("mismatch: got value=%h side=%h meta=%h, expected value=%h side=%h meta=%h",
                     merged.value, merged.side, merged.meta, expected.merged.value,
                     expected.merged.side, expected.merged.meta);
            end
          end
          // the weight is handed to stage 2 for triple pixels only
          if (expected.merged.meta.triple && weight !== msa_weight_t'(expected.weight)) begin
            errors++;
            if (errors < 20) $error("weight %0d, expected %0d", weight, expected.weight);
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
    sat = 'x;
    motion = 'x;
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    if (out_valid !== 1'b0 || busy !== 1'b0) begin
      errors++;
      $error("outputs not idle in reset");
    end
    rst_n = 1'b1;
    @(negedge clk);

    directed();
    flicker_directed();
    split_directed();
    random_vectors(RANDOM_VECTORS);

    $display("sent %0d, checked %0d, errors %0d", sent, checked, errors);
    $display("outcomes: lean up %0d, lean down %0d, clipped %0d, long exact %0d, short exact %0d",
             hit_lean_up, hit_lean_down, hit_clipped, hit_long_exact, hit_short_exact);
    $display("flicker: leaned down above the level %0d, floor raised %0d, floor kept %0d",
             hit_flicker_lean, hit_floor_raised, hit_floor_kept);
    $display("split: detector confidence forced to 0 %0d, detector unknown %0d", hit_split_forced,
             hit_split_unknown);
    if (checked != sent) begin
      errors++;
      $error("%0d pixels sent but %0d checked", sent, checked);
    end
    if (hit_lean_up == 0 || hit_lean_down == 0 || hit_clipped == 0 || hit_long_exact == 0 ||
        hit_short_exact == 0 || hit_flicker_lean == 0 || hit_floor_raised == 0 ||
        hit_floor_kept == 0 || hit_split_forced == 0 || hit_split_unknown == 0) begin
      errors++;
      $error("stimulus missed a weight outcome");
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
