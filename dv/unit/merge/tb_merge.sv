module tb_merge;
  import msa_pkg::*;

  localparam int unsigned SAT_LATENCY = 7;
  localparam int unsigned DUAL_LATENCY = 20;
  localparam int unsigned TRIPLE_LATENCY = MSA_MERGE_LATENCY;
  localparam int unsigned WATCHDOG_CYCLES = 1_500_000;
  localparam int unsigned CHANNELS = 4;
  localparam int unsigned FULL_WEIGHT = 256;
  localparam int signed CONF_MAX = 63;

  typedef enum int unsigned {
    MODE_DUAL,
    MODE_TRIPLE,
    MODE_LINEAR_FORCED,
    MODE_LINEAR_AUTO,
    MODE_SPLIT_DUAL,
    MODE_SPLIT_TRIPLE
  } mode_e;

  localparam int unsigned MODES = 6;

  // reference values of one pixel, kept beside the expected output for the outcome counts
  typedef struct {
    msa_merged_t     merged;
    msa_sat_t        sat;
    int unsigned     latency;
    int unsigned     clip;
    int unsigned     weight1;
    int unsigned     confidence;
    bit              flicker1;
    bit              floor1_raised;
    int unsigned     clip2;
    int unsigned     weight2;
    int unsigned     confidence2;
    longint signed   shifted2;
    longint unsigned diff2;
    longint unsigned noise2;
    bit              flicker2;
    bit              floor2_raised;
    bit              detector_masked;
  } expected_t;

  logic         clk;
  logic         rst_n;
  msa_cfg_t     cfg;
  msa_unit_en_t run_en;
  logic         win_valid;
  msa_window_t  win;
  logic         sat_valid;
  msa_sat_t     sat;
  logic         out_valid;
  msa_merged_t  out;
  logic         busy;

  msa_merge dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .cfg_pipe (cfg),
      .run_en   (run_en),
      .win_valid(win_valid),
      .win      (win),
      .sat_valid(sat_valid),
      .sat      (sat),
      .out_valid(out_valid),
      .out      (out),
      .busy     (busy)
  );

  expected_t   expected_q        [$];
  expected_t   sat_expected_q    [$];
  int unsigned issue_cycles      [$];
  int unsigned sat_issue_cycles  [$];
  int unsigned cycle;
  int unsigned errors;
  int unsigned sent;
  int unsigned checked;
  int unsigned sat_checked;
  mode_e       mode;
  int unsigned sent_by_mode      [MODES];
  int unsigned stage2_enables    [MODES];
  int unsigned motion_enables    [MODES];
  int unsigned motion2_enables   [MODES];

  // outcome counts
  int unsigned hit_w1_zero_triple;
  int unsigned hit_w2_zero_forced;
  int unsigned hit_c2_full;
  int unsigned hit_c2_ramp;
  int unsigned hit_m2_zero_moving;
  int unsigned hit_m2_max;
  int unsigned hit_m2_between;
  int unsigned hit_clamp2_edge_low;
  int unsigned hit_clamp2_edge_high;
  int unsigned hit_d2_zero;
  int unsigned hit_v2_wide;
  int unsigned hit_f1;
  int unsigned hit_f2;
  int unsigned hit_floor1_raised;
  int unsigned hit_floor2_raised;
  int unsigned hit_f2_below_min;
  int unsigned hit_lean2_up;
  int unsigned hit_lean2_down;
  int unsigned hit_lean2_level;
  int unsigned hit_fill_triple;
  int unsigned hit_motion_from_m2_only;
  int unsigned hit_weight_from_stage2;
  int unsigned hit_split_masked;
  int unsigned hit_split_long_exact;
  int unsigned hit_split_c2_ramp;
  int unsigned hit_split_c2_full;
  int unsigned hit_split_w2_zero;
  int unsigned hit_split_after_motion;
  int unsigned hit_split_first;
  int unsigned hit_split_stale;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // model from the specification

  function automatic int unsigned ref_log2q4(input longint unsigned x);
    int unsigned position;
    if (x == 0) return 0;
    position = 63;
    while (((x >> position) & 1) == 0) position--;
    return 16 * position + int'(((x << 4) >> position) & 15);
  endfunction

  function automatic int unsigned ref_clip(input msa_cfg_t config_set, input msa_tap3_t taps);
    int unsigned maximum;
    longint unsigned ramp;
    maximum = 0;
    for (int row = 0; row < 3; row++) begin
      for (int col = 0; col < 3; col++) begin
        if (taps[row][col] > maximum) maximum = taps[row][col];
      end
    end
    if (maximum >= config_set.clip_hi) return FULL_WEIGHT;
    if (maximum <= config_set.clip_lo) return 0;
    ramp = (longint'(maximum - config_set.clip_lo) * config_set.clip_gain) >> config_set.clip_shift;
    return (ramp > FULL_WEIGHT) ? FULL_WEIGHT : int'(ramp);
  endfunction

  function automatic bit ref_split(input msa_cfg_t config_set);
    return config_set.split && !config_set.linear_force;
  endfunction

  // c2 of a split frame ramps over CLIP2_LO to CLIP2_HI
  function automatic int unsigned ref_clip2(input msa_cfg_t config_set, input msa_tap3_t taps);
    msa_cfg_t thresholds;
    thresholds = config_set;
    if (ref_split(config_set)) begin
      thresholds.clip_lo = config_set.clip2_lo;
      thresholds.clip_hi = config_set.clip2_hi;
      thresholds.clip_gain = config_set.clip2_gain;
      thresholds.clip_shift = config_set.clip2_shift;
    end
    return ref_clip(thresholds, taps);
  endfunction

  function automatic longint unsigned ref_mean(input msa_tap3_t taps);
    int unsigned kernel[3][3] = '{'{1, 2, 1}, '{2, 4, 2}, '{1, 2, 1}};
    longint unsigned sum;
    sum = 0;
    for (int row = 0; row < 3; row++) begin
      for (int col = 0; col < 3; col++) sum += kernel[row][col] * taps[row][col];
    end
    return (sum + 8) >> 4;
  endfunction

  function automatic longint unsigned ref_norm(input longint unsigned value,
                                               input logic [15:0] ratio);
    return (value * ratio + 64) >> 7;
  endfunction

  function automatic longint signed ref_shifted(input msa_cfg_t config_set,
                                                input longint unsigned diff,
                                                input longint unsigned noise);
    longint signed z;
    longint signed t;
    z = 2 * longint'(ref_log2q4(diff)) - longint'(ref_log2q4(noise));
    t = (z - longint'(config_set.mot_gain.offset)) * longint'(config_set.mot_gain.gain);
    return t >>> config_set.mot_gain.shift;
  endfunction

  function automatic int unsigned ref_clamp(input longint signed shifted);
    if (shifted < 0) return 0;
    if (shifted > CONF_MAX) return CONF_MAX;
    return int'(shifted);
  endfunction

  function automatic int unsigned ref_weight(input int unsigned clip, input int unsigned confidence,
                                             input bit lean_up);
    if (clip == FULL_WEIGHT) return FULL_WEIGHT;
    if (lean_up) return clip + (((FULL_WEIGHT - clip) * confidence) >> 6);
    return clip - ((clip * confidence) >> 6);
  endfunction

  function automatic expected_t model(input msa_cfg_t config_set, input msa_window_t window);
    expected_t       result;
    msa_meta_t       meta;
    int unsigned     channel;
    longint unsigned long_centre;
    longint unsigned short_centre;
    longint unsigned short_norm;
    longint unsigned short_floored;
    longint unsigned mean_long;
    longint unsigned mean_short_norm;
    longint unsigned diff;
    longint unsigned noise;
    longint unsigned value1;
    longint unsigned vshort_norm;
    longint unsigned vshort_floored;
    longint unsigned mean_vshort_norm;
    longint unsigned short_floor;
    longint unsigned value;
    int unsigned     combined;
    logic [7:0]      side;

    meta = window.meta;
    channel = meta.channel;
    long_centre = window.taps_long[1][1];
    short_centre = window.taps_short[1][1];

    // sat results
    result.sat = 'x;
    result.sat.meta = meta;
    result.sat.long_px = window.taps_long[1][1];
    result.sat.short_px = window.taps_short[1][1];
    result.clip = ref_clip(config_set, window.taps_long);
    result.sat.clip_weight = msa_weight_t'(result.clip);
    result.sat.clipped = (result.clip == FULL_WEIGHT);
    short_norm = ref_norm(short_centre, config_set.ratio);
    result.sat.short_norm = msa_out_t'(short_norm);
    result.sat.long_at_clip = config_set.lfm && (long_centre >= config_set.clip_hi);

    // stage 1
    mean_long = ref_mean(window.taps_long);
    mean_short_norm = ref_norm(ref_mean(window.taps_short), config_set.ratio);
    diff = (mean_short_norm > mean_long) ? mean_short_norm - mean_long : mean_long - mean_short_norm;
    noise = ((longint'(config_set.mot_a[channel]) * mean_long) >> 8) + config_set.mot_b[channel];
    if (diff == 0 || !config_set.motion_en || meta.linear || meta.fill) result.confidence = 0;
    else result.confidence = ref_clamp(ref_shifted(config_set, diff, noise));
    result.flicker1 = config_set.lfm && (mean_short_norm < mean_long) &&
        (result.confidence >= 1) && (result.confidence >= config_set.lfm_min);
    // the staggered rule would have found motion here, which a split frame never takes
    result.detector_masked = ref_split(config_set) && (result.confidence != 0 || result.flicker1);
    if (ref_split(config_set)) begin
      result.confidence = 0;
      result.flicker1 = 0;
    end

    if (meta.linear || meta.fill) result.weight1 = 0;
    else result.weight1 = ref_weight(result.clip, result.confidence,
                                     (mean_long >= config_set.lean_level) && !result.flicker1);

    short_floored = short_norm;
    if (result.flicker1 && long_centre >= config_set.clip_hi && short_norm < config_set.clip_hi) begin
      short_floored = config_set.clip_hi;
    end
    result.floor1_raised = (short_floored != short_norm);
    value1 = ((FULL_WEIGHT - result.weight1) * long_centre + result.weight1 * short_floored + 128) >> 8;
    if (meta.fill) value1 = 0;

    // stage 2
    result.clip2 = 0;
    result.weight2 = 0;
    result.confidence2 = 0;
    result.shifted2 = 0;
    result.diff2 = 0;
    result.noise2 = 0;
    result.flicker2 = 0;
    result.floor2_raised = 0;
    value = value1;
    combined = result.weight1;
    if (meta.triple) begin
      result.clip2 = ref_clip2(config_set, window.taps_short);
      vshort_norm = ref_norm(window.taps_vshort[1][1], config_set.ratio_vs);
      result.sat.vshort_px = window.taps_vshort[1][1];
      result.sat.vshort_norm = msa_out_t'(vshort_norm);
      result.sat.short_clip_weight = msa_weight_t'(result.clip2);
      result.sat.short_at_clip = (short_centre >= config_set.clip_hi);

      mean_vshort_norm = ref_norm(ref_mean(window.taps_vshort), config_set.ratio_vs);
      result.diff2 = (mean_vshort_norm > mean_short_norm) ? mean_vshort_norm - mean_short_norm :
          mean_short_norm - mean_vshort_norm;
      result.noise2 = ((longint'(config_set.mot2_a[channel]) * mean_short_norm) >> 8) +
          config_set.mot2_b[channel];
      result.shifted2 = ref_shifted(config_set, result.diff2, result.noise2);
      if (result.diff2 == 0 || !config_set.motion_en || meta.linear || meta.fill) result.confidence2 = 0;
      else result.confidence2 = ref_clamp(result.shifted2);
      result.flicker2 = config_set.lfm && (mean_vshort_norm < mean_short_norm) &&
          (result.confidence2 >= 1) && (result.confidence2 >= config_set.lfm_min);
      if (ref_split(config_set)) begin
        if (result.confidence2 != 0 || result.flicker2) result.detector_masked = 1;
        result.confidence2 = 0;
        result.flicker2 = 0;
      end

      if (result.weight1 == 0) result.weight2 = 0;
      else result.weight2 = ref_weight(result.clip2, result.confidence2,
                                       (mean_short_norm >= config_set.lean_level2) && !result.flicker2);

      short_floor = ref_norm(config_set.clip_hi, config_set.ratio);
      vshort_floored = vshort_norm;
      if (result.flicker2 && short_centre >= config_set.clip_hi && vshort_norm < short_floor) begin
        vshort_floored = short_floor;
      end
      result.floor2_raised = (vshort_floored != vshort_norm);
      value = ((FULL_WEIGHT - result.weight2) * value1 + result.weight2 * vshort_floored + 128) >> 8;
      combined = FULL_WEIGHT -
          (((FULL_WEIGHT - result.weight1) * (FULL_WEIGHT - result.weight2)) >> 8);
    end

    side = '0;
    if (meta.fill) begin
      side[MSA_SIDE_ERROR] = 1'b1;
    end else begin
      side[3:0] = ((combined >> 4) > 15) ? 4'd15 : 4'(combined >> 4);
      side[MSA_SIDE_CLIPPED] = (result.clip == FULL_WEIGHT);
      side[MSA_SIDE_MOTION] = (result.confidence != 0) || (meta.triple && result.confidence2 != 0);
      side[MSA_SIDE_ERROR] = meta.err;
    end
    result.merged.meta = meta;
    result.merged.value = msa_out_t'(value);
    result.merged.side = side;
    result.latency = meta.triple ? TRIPLE_LATENCY : DUAL_LATENCY;
    return result;
  endfunction

  function automatic void count_outcome(input msa_cfg_t config_set, input expected_t result,
                                       input msa_meta_t meta, input msa_tap3_t window_short_taps);
    if (result.flicker1) hit_f1++;
    if (result.floor1_raised) hit_floor1_raised++;
    if (ref_split(config_set) && !meta.fill) begin
      if (result.detector_masked) hit_split_masked++;
      if (result.clip == 0 && result.merged.value == msa_out_t'(result.sat.long_px)) begin
        hit_split_long_exact++;
      end
      if (meta.triple && result.clip2 == FULL_WEIGHT) hit_split_c2_full++;
      else if (meta.triple && result.clip2 != 0) hit_split_c2_ramp++;
      if (meta.triple && result.weight1 == 0 && result.clip2 != 0) hit_split_w2_zero++;
      return;
    end
    if (!meta.triple) return;
    if (meta.fill) begin
      hit_fill_triple++;
      return;
    end
    if (result.weight1 == 0) begin
      hit_w1_zero_triple++;
      if (result.clip2 != 0 || result.confidence2 != 0) hit_w2_zero_forced++;
    end
    if (result.clip2 == FULL_WEIGHT) hit_c2_full++;
    else if (result.clip2 != 0) hit_c2_ramp++;
    if (result.diff2 == 0) hit_d2_zero++;
    if (result.noise2 >= 64'h1_0000_0000) hit_v2_wide++;
    if (config_set.motion_en && result.diff2 != 0) begin
      if (result.confidence2 == 0) hit_m2_zero_moving++;
      else if (result.confidence2 == CONF_MAX) hit_m2_max++;
      else hit_m2_between++;
      if (result.shifted2 == 0) hit_clamp2_edge_low++;
      if (result.shifted2 == CONF_MAX || result.shifted2 == CONF_MAX + 1) hit_clamp2_edge_high++;
    end
    if (result.flicker2) hit_f2++;
    if (result.floor2_raised) hit_floor2_raised++;
    if (config_set.lfm && config_set.lfm_min > 1 && result.confidence2 != 0 &&
        result.confidence2 < config_set.lfm_min) begin
      hit_f2_below_min++;
    end
    if (result.weight1 != 0 && result.clip2 != FULL_WEIGHT && result.confidence2 != 0) begin
      if (result.weight2 > result.clip2) hit_lean2_up++;
      if (result.weight2 < result.clip2) hit_lean2_down++;
    end
    if (result.weight1 != 0 && result.clip2 != 0 && result.clip2 != FULL_WEIGHT &&
        result.confidence2 != 0 && !result.flicker2 &&
        ref_norm(ref_mean(window_short_taps), config_set.ratio) == config_set.lean_level2) begin
      hit_lean2_level++;
    end
    if (result.confidence == 0 && result.confidence2 != 0) hit_motion_from_m2_only++;
    if (result.weight2 != 0 && result.weight2 != FULL_WEIGHT && result.weight1 != FULL_WEIGHT)
      hit_weight_from_stage2++;
  endfunction

  // stimulus

  function automatic msa_lin_t clip16(input longint signed value);
    if (value < 0) return 0;
    if (value > 16'hFFFF) return 16'hFFFF;
    return msa_lin_t'(value);
  endfunction

  function automatic msa_meta_t random_meta(input mode_e pixel_mode);
    msa_meta_t meta;
    meta.sof = 1'($urandom);
    meta.eol = 1'($urandom);
    meta.eof = 1'($urandom);
    meta.fill = ($urandom_range(0, 31) == 0);
    meta.linear = (pixel_mode == MODE_LINEAR_FORCED) || (pixel_mode == MODE_LINEAR_AUTO);
    meta.filter = 1'($urandom);
    meta.err = ($urandom_range(0, 15) == 0);
    meta.channel = 2'($urandom);
    meta.row = msa_row_idx_t'($urandom);
    meta.col = msa_col_idx_t'($urandom);
    meta.triple = (pixel_mode == MODE_TRIPLE) || (pixel_mode == MODE_SPLIT_TRIPLE);
    return meta;
  endfunction

  // A level seen by all three exposures with noise on each tap. Some windows darken one shorter
  // exposure (a LED off in its exposure time), others move, clip or are drawn at random.
  function automatic msa_window_t scene_window(input msa_cfg_t config_set, input mode_e pixel_mode);
    msa_window_t     window;
    longint unsigned level;
    longint signed   short_level;
    longint signed   vshort_level;
    int unsigned     noise;
    int unsigned     pick;

    window.meta = random_meta(pixel_mode);
    pick = $urandom_range(0, 9);
    case ($urandom_range(0, 3))
      0: level = longint'(config_set.clip_hi) + $urandom_range(0, 512) - 256;
      1: level = longint'($urandom_range(0, 16'hFFFF)) * config_set.ratio / 128;
      default: level = longint'($urandom_range(0, 16'hFFFF)) >> $urandom_range(0, 15);
    endcase
    short_level = longint'((level << 7) / config_set.ratio);
    vshort_level = longint'((level << 7) / config_set.ratio_vs);
    if (pick == 2) vshort_level = vshort_level * $urandom_range(0, 7) / 8;
    if (pick == 3) short_level = short_level * $urandom_range(0, 7) / 8;
    if (pick == 4) vshort_level = vshort_level * $urandom_range(9, 16) / 8;
    noise = 1 << $urandom_range(0, 10);
    for (int row = 0; row < 3; row++) begin
      for (int col = 0; col < 3; col++) begin
        case (pick)
          0: begin
            window.taps_long[row][col] = msa_lin_t'($urandom);
            window.taps_short[row][col] = msa_lin_t'($urandom);
            window.taps_vshort[row][col] = msa_lin_t'($urandom);
          end
          1: begin
            window.taps_long[row][col] = clip16(longint'(level));
            window.taps_short[row][col] = clip16(short_level);
            window.taps_vshort[row][col] = clip16(vshort_level);
          end
          default: begin
            window.taps_long[row][col] =
                clip16(longint'(level) + longint'($urandom_range(0, noise)) - longint'(noise / 2));
            window.taps_short[row][col] =
                clip16(short_level + longint'($urandom_range(0, noise)) - longint'(noise / 2));
            window.taps_vshort[row][col] =
                clip16(vshort_level + longint'($urandom_range(0, noise)) - longint'(noise / 2));
          end
        endcase
      end
    end
    // short centre at the clip level now and then, for the stage-2 floor
    if ($urandom_range(0, 7) == 0) window.taps_short[1][1] = clip16(longint'(config_set.clip_hi) +
                                                                    $urandom_range(0, 2) - 1);
    // in split frames, short taps on the ramp of CLIP2 and long taps below CLIP_LO now and then
    if (pixel_mode == MODE_SPLIT_TRIPLE && $urandom_range(0, 3) == 0) begin
      window.taps_short[$urandom_range(0, 2)][$urandom_range(0, 2)] =
          msa_lin_t'($urandom_range(int'(config_set.clip2_lo), int'(config_set.clip2_hi)));
    end
    if ((pixel_mode == MODE_SPLIT_DUAL || pixel_mode == MODE_SPLIT_TRIPLE) &&
        $urandom_range(0, 3) == 0) begin
      for (int row = 0; row < 3; row++) begin
        for (int col = 0; col < 3; col++) begin
          if (window.taps_long[row][col] > config_set.clip_lo) window.taps_long[row][col] = config_set.clip_lo;
        end
      end
    end
    return window;
  endfunction

  function automatic msa_cfg_t random_config(input mode_e pixel_mode);
    msa_cfg_t config_set;
    int unsigned width;
    config_set = '0;
    config_set.enable = 1'b1;
    config_set.motion_en = ($urandom_range(0, 9) != 0);
    config_set.triple = (pixel_mode == MODE_TRIPLE) || (pixel_mode == MODE_SPLIT_TRIPLE);
    config_set.linear_force = (pixel_mode == MODE_LINEAR_FORCED);
    // a split frame forced linear is a linear frame
    config_set.split = (pixel_mode == MODE_SPLIT_DUAL) || (pixel_mode == MODE_SPLIT_TRIPLE) ||
        ((pixel_mode == MODE_LINEAR_FORCED) && ($urandom_range(0, 1) == 0));
    config_set.ratio = 16'($urandom_range(16'h0080, 16'h2000));
    if ($urandom_range(0, 7) == 0) config_set.ratio = 16'h0080;
    if ($urandom_range(0, 7) == 0) config_set.ratio = 16'($urandom_range(16'h0080, 16'h8000));
    config_set.ratio_vs = 16'($urandom_range(int'(config_set.ratio), 16'h8000));
    if ($urandom_range(0, 7) == 0) config_set.ratio_vs = config_set.ratio;
    if ($urandom_range(0, 7) == 0) config_set.ratio_vs = 16'h8000;

    config_set.clip_hi = msa_lin_t'($urandom_range(16'h1000, 16'hFFFF));
    width = $urandom_range(1, int'(config_set.clip_hi));
    config_set.clip_lo = msa_lin_t'(int'(config_set.clip_hi) - width);
    config_set.clip_shift = 5'($urandom_range(0, 16));
    config_set.clip_gain = 16'((longint'(256) << config_set.clip_shift) / width);
    if ($urandom_range(0, 3) == 0) config_set.clip_gain = 16'($urandom);
    if ($urandom_range(0, 15) == 0) config_set.clip_lo = config_set.clip_hi;

    for (int channel = 0; channel < CHANNELS; channel++) begin
      config_set.mot_a[channel] = 24'($urandom) >> $urandom_range(8, 23);
      config_set.mot_b[channel] = 32'($urandom) >> $urandom_range(4, 31);
      config_set.mot2_a[channel] = 24'($urandom) >> $urandom_range(0, 23);
      config_set.mot2_b[channel] = 32'($urandom) >> $urandom_range(0, 31);
      if ($urandom_range(0, 15) == 0) config_set.mot2_a[channel] = '0;
      if ($urandom_range(0, 15) == 0) config_set.mot2_b[channel] = '0;
      if ($urandom_range(0, 15) == 0) config_set.mot2_a[channel] = '1;
      if ($urandom_range(0, 15) == 0) config_set.mot2_b[channel] = '1;
    end
    if ($urandom_range(0, 3) == 0) begin
      config_set.mot_gain.offset = 12'($urandom);
      config_set.mot_gain.gain   = 8'($urandom);
      config_set.mot_gain.shift  = 4'($urandom);
    end else begin
      config_set.mot_gain.offset = 12'($urandom_range(0, 400) - 200);
      config_set.mot_gain.gain   = 8'($urandom_range(1, 255));
      config_set.mot_gain.shift  = 4'($urandom_range(4, 10));
    end
    config_set.lean_level = msa_lin_t'($urandom);
    config_set.lean_level2 = 24'($urandom) >> $urandom_range(0, 12);
    if ($urandom_range(0, 7) == 0) config_set.lean_level2 = '0;
    if ($urandom_range(0, 7) == 0) config_set.lean_level2 = '1;
    config_set.lfm = ($urandom_range(0, 2) != 0);
    config_set.lfm_min = ($urandom_range(0, 2) == 0) ? '0 : msa_conf_t'($urandom_range(1, 63));

    config_set.clip2_hi = msa_lin_t'($urandom_range(16'h1000, 16'hFFFF));
    width = $urandom_range(1, int'(config_set.clip2_hi));
    config_set.clip2_lo = msa_lin_t'(int'(config_set.clip2_hi) - width);
    config_set.clip2_shift = 5'($urandom_range(0, 16));
    config_set.clip2_gain = 16'((longint'(256) << config_set.clip2_shift) / width);
    if ($urandom_range(0, 3) == 0) config_set.clip2_gain = 16'($urandom);
    return config_set;
  endfunction

  // drive on the falling edge
  task automatic send(input msa_window_t window);
    expected_t result;
    result = model(cfg, window);
    win = window;
    win_valid = 1'b1;
    expected_q.push_back(result);
    sat_expected_q.push_back(result);
    count_outcome(cfg, result, window.meta, window.taps_short);
    sent_by_mode[mode]++;
    sent++;
    @(negedge clk);
    win_valid = 1'b0;
    win = 'x;
  endtask

  task automatic drain();
    while (expected_q.size() != 0 || busy) @(negedge clk);
    @(negedge clk);
  endtask

  // run enables as the control block derives them from the pipeline set; a triple frame that
  // fell back to dual keeps stage 2 enabled but sends no triple pixel. In split frames both
  // detector enables are drawn at random, because the merge must stop the detectors on its own.
  task automatic start_segment(input mode_e segment_mode, input msa_cfg_t config_set);
    drain();
    mode = segment_mode;
    cfg = config_set;
    run_en = '0;
    run_en.merge = 1'b1;
    run_en.motion = (segment_mode != MODE_LINEAR_FORCED);
    run_en.stage2 = (segment_mode == MODE_TRIPLE) || (segment_mode == MODE_SPLIT_TRIPLE) ||
        ((segment_mode == MODE_DUAL) && ($urandom_range(0, 1) == 0));
    run_en.motion2 = (segment_mode == MODE_TRIPLE) || ((segment_mode == MODE_DUAL) && run_en.stage2);
    if (segment_mode == MODE_SPLIT_DUAL || segment_mode == MODE_SPLIT_TRIPLE) begin
      run_en.motion = 1'($urandom);
      run_en.motion2 = 1'($urandom);
    end
    @(negedge clk);
  endtask

  task automatic segment(input mode_e segment_mode, input int unsigned count);
    msa_cfg_t config_set;
    config_set = random_config(segment_mode);
    start_segment(segment_mode, config_set);
    for (int unsigned index = 0; index < count; index++) begin
      send(scene_window(cfg, segment_mode));
      if ($urandom_range(0, 7) == 0) repeat ($urandom_range(1, 30)) @(negedge clk);
    end
  endtask

  // a triple frame whose windows give w1 = 0 with a clipped short (c2 = 256): stage 2 must pass V1
  task automatic directed_w1_zero();
    msa_cfg_t    config_set;
    msa_window_t window;
    config_set = random_config(MODE_TRIPLE);
    config_set.clip_lo = 16'h8000;
    config_set.clip_hi = 16'h9000;
    config_set.clip_gain = 16'd1;
    config_set.clip_shift = 5'd4;
    config_set.motion_en = 1'b0;
    start_segment(MODE_TRIPLE, config_set);
    for (int index = 0; index < 200; index++) begin
      window = scene_window(cfg, MODE_TRIPLE);
      for (int row = 0; row < 3; row++) begin
        for (int col = 0; col < 3; col++) begin
          window.taps_long[row][col] = msa_lin_t'($urandom_range(0, 16'h8000));
          window.taps_short[row][col] = msa_lin_t'($urandom_range(16'h9000, 16'hFFFF));
        end
      end
      send(window);
    end
  endtask

  // LED flicker: the very short dark, the short clipped, so that the floor F2 is taken
  task automatic directed_flicker();
    msa_cfg_t    config_set;
    msa_window_t window;
    for (int pass = 0; pass < 8; pass++) begin
      config_set = random_config(MODE_TRIPLE);
      config_set.motion_en = 1'b1;
      config_set.lfm = 1'b1;
      config_set.lfm_min = msa_conf_t'(pass * 8);
      config_set.mot_gain.offset = 12'sd0;
      config_set.mot_gain.gain = 8'd16;
      config_set.mot_gain.shift = 4'd4;
      for (int channel = 0; channel < CHANNELS; channel++) begin
        config_set.mot_a[channel] = 24'h00_0100;
        config_set.mot_b[channel] = 32'd16;
        config_set.mot2_a[channel] = 24'h00_0100;
        config_set.mot2_b[channel] = 32'd16;
      end
      start_segment(MODE_TRIPLE, config_set);
      for (int index = 0; index < 200; index++) begin
        window = scene_window(cfg, MODE_TRIPLE);
        for (int row = 0; row < 3; row++) begin
          for (int col = 0; col < 3; col++) begin
            window.taps_long[row][col] = 16'hFFFF;
            window.taps_short[row][col] = msa_lin_t'($urandom_range(int'(cfg.clip_hi), 16'hFFFF));
            window.taps_vshort[row][col] = msa_lin_t'($urandom_range(0, 16'h0100 << (index % 8)));
          end
        end
        send(window);
      end
    end
  endtask

  // LEAN_LEVEL2 at the normalized short mean of flat windows, and one step either side
  task automatic directed_lean_level();
    msa_cfg_t        config_set;
    msa_window_t     window;
    longint unsigned short_level;
    config_set = random_config(MODE_TRIPLE);
    config_set.motion_en = 1'b1;
    config_set.lfm = 1'b0;
    config_set.clip_lo = 16'h1000;
    config_set.clip_hi = 16'h8000;
    config_set.clip_gain = 16'd599;
    config_set.clip_shift = 5'd16;
    config_set.mot_gain.offset = 12'sd0;
    config_set.mot_gain.gain = 8'd16;
    config_set.mot_gain.shift = 4'd5;
    for (int channel = 0; channel < CHANNELS; channel++) begin
      config_set.mot2_a[channel] = 24'h00_0100;
      config_set.mot2_b[channel] = 32'd64;
    end
    for (int pass = 0; pass < 16; pass++) begin
      short_level = $urandom_range(16'h1100, 16'h7F00);
      config_set.lean_level2 = 24'(ref_norm(short_level, config_set.ratio));
      start_segment(MODE_TRIPLE, config_set);
      for (int index = 0; index < 24; index++) begin
        window = scene_window(cfg, MODE_TRIPLE);
        window.meta.fill = 1'b0;
        for (int row = 0; row < 3; row++) begin
          for (int col = 0; col < 3; col++) begin
            window.taps_long[row][col] = 16'hFFFF;
            window.taps_short[row][col] = msa_lin_t'(short_level + index % 3 - 1);
            window.taps_vshort[row][col] = msa_lin_t'(short_level * cfg.ratio / cfg.ratio_vs / 2);
          end
        end
        send(window);
      end
    end
  endtask

  // stage-2 clamp edges: a flat short and very short a set difference apart, no noise term
  task automatic directed_clamp();
    msa_cfg_t    config_set;
    msa_window_t window;
    config_set = random_config(MODE_TRIPLE);
    config_set.motion_en = 1'b1;
    config_set.ratio = 16'h0080;
    config_set.ratio_vs = 16'h0080;
    config_set.clip_lo = 16'hFFFE;
    config_set.clip_hi = 16'hFFFF;
    config_set.mot_gain.offset = 12'sd0;
    config_set.mot_gain.gain = 8'd1;
    config_set.mot_gain.shift = 4'd0;
    for (int channel = 0; channel < CHANNELS; channel++) begin
      config_set.mot2_a[channel] = '0;
      config_set.mot2_b[channel] = '0;
    end
    start_segment(MODE_TRIPLE, config_set);
    // with v2 = 0, m2 = 2 LOG2Q4(d2): d2 of 1 gives 0, 2 and 3 give 32 and 48, and from 4 on the
    // result reaches 64 and is limited to 63
    for (int step = 0; step < 64; step++) begin
      window = scene_window(cfg, MODE_TRIPLE);
      window.meta.fill = 1'b0;
      for (int row = 0; row < 3; row++) begin
        for (int col = 0; col < 3; col++) begin
          window.taps_long[row][col] = 16'h4000;
          window.taps_short[row][col] = 16'h4000;
          window.taps_vshort[row][col] = msa_lin_t'(16'h4000 + step / 8);
        end
      end
      send(window);
    end
  endtask

  // Staggered dual and triple frames with motion and LFM, each followed by a split frame of the
  // same mode with the same scene and settings: the detectors end the staggered frame with large
  // confidence and flicker flags, which the split frame must not take.
  task automatic directed_split_after_motion();
    msa_cfg_t    config_set;
    msa_window_t window;
    mode_e       staggered_mode;
    mode_e       split_mode;
    for (int pass = 0; pass < 4; pass++) begin
      staggered_mode = (pass % 2 == 0) ? MODE_DUAL : MODE_TRIPLE;
      split_mode = (pass % 2 == 0) ? MODE_SPLIT_DUAL : MODE_SPLIT_TRIPLE;
      config_set = random_config(staggered_mode);
      config_set.motion_en = 1'b1;
      config_set.lfm = 1'b1;
      config_set.lfm_min = 6'd1;
      config_set.ratio = 16'h0800;
      config_set.ratio_vs = 16'h2000;
      config_set.clip_lo = 16'hC000;
      config_set.clip_hi = 16'hE000;
      config_set.clip_gain = 16'd1;
      config_set.clip_shift = 5'd5;
      config_set.clip2_lo = 16'h0800;
      config_set.clip2_hi = 16'h0C00;
      config_set.clip2_gain = 16'd1;
      config_set.clip2_shift = 5'd4;
      config_set.mot_gain.offset = 12'sd0;
      config_set.mot_gain.gain = 8'd16;
      config_set.mot_gain.shift = 4'd4;
      for (int channel = 0; channel < CHANNELS; channel++) begin
        config_set.mot_a[channel] = 24'h00_0100;
        config_set.mot_b[channel] = 32'd16;
        config_set.mot2_a[channel] = 24'h00_0100;
        config_set.mot2_b[channel] = 32'd16;
      end
      for (int frame = 0; frame < 2; frame++) begin
        config_set.split = (frame == 1);
        config_set.triple = (pass % 2 == 1);
        start_segment(frame == 0 ? staggered_mode : split_mode, config_set);
        // the detectors hold the last result of the staggered frame
        if (frame == 1 && dut.u_motion.motion.confidence != 0 &&
            (pass % 2 == 0 || dut.u_motion2.motion.confidence != 0)) begin
          hit_split_stale++;
        end
        for (int index = 0; index < 120; index++) begin
          window = scene_window(cfg, mode);
          window.meta.fill = 1'b0;
          // flat unclipped long, darker short and very short: LED flicker at both stages
          for (int row = 0; row < 3; row++) begin
            for (int col = 0; col < 3; col++) begin
              window.taps_long[row][col] = msa_lin_t'(16'h4000 + (index % 7) * 16'h0800);
              window.taps_short[row][col] = msa_lin_t'(window.taps_long[row][col] >> (5 + index % 3));
              window.taps_vshort[row][col] = msa_lin_t'(window.taps_long[row][col] >> (8 + index % 4));
            end
          end
          if (index % 4 == 3) window.taps_short[1][1] = 16'h0A00;
          send(window);
        end
        if (frame == 1) hit_split_after_motion += 120;
      end
    end
  endtask

  // checker
  always @(posedge clk) begin
    if (rst_n) begin
      cycle <= cycle + 1;

      // busy must cover every pixel in flight, or a clock gate would strand one
      if (busy !== (issue_cycles.size() != 0)) begin
        errors++;
        $error("busy %b with %0d pixels in flight", busy, issue_cycles.size());
      end

      if (dut.u_stage2_gate.en === 1'b1) stage2_enables[mode]++;
      if (dut.u_motion_gate.en !== 1'b0) motion_enables[mode]++;
      if (dut.u_stage2_motion_gate.en !== 1'b0) motion2_enables[mode]++;

      if (sat_valid) begin
        if (sat_expected_q.size() == 0) begin
          errors++;
          $error("unexpected sat result at cycle %0d", cycle);
        end else begin
          expected_t   expected;
          int unsigned issued;
          expected = sat_expected_q.pop_front();
          issued = sat_issue_cycles.pop_front();
          sat_checked++;
          if ({sat.meta, sat.long_px, sat.short_px, sat.short_norm, sat.clip_weight, sat.clipped,
               sat.long_at_clip} !== {expected.sat.meta, expected.sat.long_px,
               expected.sat.short_px, expected.sat.short_norm, expected.sat.clip_weight,
               expected.sat.clipped, expected.sat.long_at_clip} ||
              (expected.sat.meta.triple &&
               {sat.vshort_px, sat.vshort_norm, sat.short_clip_weight, sat.short_at_clip} !==
               {expected.sat.vshort_px, expected.sat.vshort_norm, expected.sat.short_clip_weight,
                expected.sat.short_at_clip})) begin
            errors++;
            if (errors < 20) $error("sat mismatch: got %h, expected %h", sat, expected.sat);
          end
          if (cycle - issued != SAT_LATENCY) begin
            errors++;
            $error("sat latency %0d, expected %0d", cycle - issued, SAT_LATENCY);
          end
        end
      end

      if (out_valid) begin
        if (expected_q.size() == 0) begin
          errors++;
          $error("unexpected output at cycle %0d", cycle);
        end else begin
          expected_t   expected;
          int unsigned issued;
          expected = expected_q.pop_front();
          issued = issue_cycles.pop_front();
          checked++;
          if (out !== expected.merged) begin
            errors++;
            if (errors < 20) begin
              $error({"mismatch (triple %0d fill %0d): got value=%h side=%h, expected value=%h ",
                      "side=%h (c=%0d w1=%0d m=%0d f1=%0d c2=%0d w2=%0d m2=%0d f2=%0d)"},
                     expected.merged.meta.triple, expected.merged.meta.fill, out.value, out.side,
                     expected.merged.value, expected.merged.side, expected.clip, expected.weight1,
                     expected.confidence, expected.flicker1, expected.clip2, expected.weight2,
                     expected.confidence2, expected.flicker2);
            end
          end
          if (cycle - issued != expected.latency) begin
            errors++;
            $error("latency %0d, expected %0d", cycle - issued, expected.latency);
          end
        end
      end

      if (win_valid) begin
        issue_cycles.push_back(cycle);
        sat_issue_cycles.push_back(cycle);
      end
    end
  end

  // watchdog
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $error("watchdog: no end after %0d cycles", WATCHDOG_CYCLES);
    $finish;
  end

  initial begin
    int unsigned segments;
    int unsigned segments_arg;
    errors = 0;
    sent = 0;
    checked = 0;
    sat_checked = 0;
    cycle = 0;
    mode = MODE_DUAL;
    win_valid = 1'b0;
    win = 'x;
    cfg = '0;
    cfg.ratio = 16'h0080;
    cfg.ratio_vs = 16'h0080;
    run_en = '0;
    segments = 200;
    if ($value$plusargs("segments=%d", segments_arg)) segments = segments_arg;

    // a falling edge on the reset before the first clock, also from a random start state
    rst_n = 1'b1;
    #0.5 rst_n = 1'b0;
    repeat (4) @(negedge clk);
    if (out_valid !== 1'b0 || busy !== 1'b0 || sat_valid !== 1'b0) begin
      errors++;
      $error("outputs not idle in reset");
    end
    rst_n = 1'b1;
    @(negedge clk);

    // split frames first after reset, with the detectors never clocked: their outputs are
    // unknown here, or random with a random start state
    $display("detector outputs unknown before the first split frame: stage 1 %0b, stage 2 %0b",
             $isunknown(dut.u_motion.motion), $isunknown(dut.u_motion2.motion));
    segment(MODE_SPLIT_TRIPLE, 300);
    segment(MODE_SPLIT_DUAL, 200);
    hit_split_first = sent;
    directed_split_after_motion();
    directed_w1_zero();
    directed_flicker();
    directed_clamp();
    directed_lean_level();
    for (int unsigned index = 0; index < segments; index++) begin
      case ($urandom_range(0, 9))
        0, 1, 2: segment(MODE_DUAL, $urandom_range(1, 400));
        3, 4, 5: segment(MODE_TRIPLE, $urandom_range(1, 400));
        6: segment(MODE_LINEAR_FORCED, $urandom_range(1, 200));
        7: segment(MODE_LINEAR_AUTO, $urandom_range(1, 200));
        8: segment(MODE_SPLIT_DUAL, $urandom_range(1, 400));
        default: segment(MODE_SPLIT_TRIPLE, $urandom_range(1, 400));
      endcase
    end
    drain();

    $display("sent %0d (dual %0d, triple %0d, linear %0d + %0d), checked %0d, sat %0d, errors %0d",
             sent, sent_by_mode[MODE_DUAL], sent_by_mode[MODE_TRIPLE],
             sent_by_mode[MODE_LINEAR_FORCED], sent_by_mode[MODE_LINEAR_AUTO], checked, sat_checked,
             errors);
    $display("split: dual %0d, triple %0d, first after reset %0d, after a moving frame %0d (%0d of 4 with confidence held)",
             sent_by_mode[MODE_SPLIT_DUAL], sent_by_mode[MODE_SPLIT_TRIPLE], hit_split_first,
             hit_split_after_motion, hit_split_stale);
    $display("stage-2 gate enables: dual %0d, triple %0d, linear %0d + %0d, split dual %0d, split triple %0d",
             stage2_enables[MODE_DUAL], stage2_enables[MODE_TRIPLE],
             stage2_enables[MODE_LINEAR_FORCED], stage2_enables[MODE_LINEAR_AUTO],
             stage2_enables[MODE_SPLIT_DUAL], stage2_enables[MODE_SPLIT_TRIPLE]);
    $display("detector gate enables: stage 1 dual %0d, triple %0d, split dual %0d, split triple %0d",
             motion_enables[MODE_DUAL], motion_enables[MODE_TRIPLE],
             motion_enables[MODE_SPLIT_DUAL], motion_enables[MODE_SPLIT_TRIPLE]);
    $display("detector gate enables: stage 2 dual %0d, triple %0d, split dual %0d, split triple %0d",
             motion2_enables[MODE_DUAL], motion2_enables[MODE_TRIPLE],
             motion2_enables[MODE_SPLIT_DUAL], motion2_enables[MODE_SPLIT_TRIPLE]);
    $display("split outcomes: detector masked %0d, value L %0d, c2 ramp %0d, c2 256 %0d, w2 0 with c2 set %0d",
             hit_split_masked, hit_split_long_exact, hit_split_c2_ramp, hit_split_c2_full,
             hit_split_w2_zero);
    $display("outcomes: w1 0 %0d (w2 forced to 0 %0d), c2 256 %0d, c2 ramp %0d, d2 0 %0d, v2 above 32 bits %0d",
             hit_w1_zero_triple, hit_w2_zero_forced, hit_c2_full, hit_c2_ramp, hit_d2_zero,
             hit_v2_wide);
    $display("m2: 0 while moving %0d, 63 %0d, between %0d, clamp edge 0 %0d, clamp edge 63 %0d",
             hit_m2_zero_moving, hit_m2_max, hit_m2_between, hit_clamp2_edge_low,
             hit_clamp2_edge_high);
    $display("flicker: f1 %0d, f2 %0d, f2 below LFM_MIN %0d, floor 1 raised %0d, floor 2 raised %0d",
             hit_f1, hit_f2, hit_f2_below_min, hit_floor1_raised, hit_floor2_raised);
    $display("stage 2: lean up %0d, lean down %0d, at LEAN_LEVEL2 %0d, fill %0d, MOTION from m2 alone %0d, weight from stage 2 %0d",
             hit_lean2_up, hit_lean2_down, hit_lean2_level, hit_fill_triple,
             hit_motion_from_m2_only, hit_weight_from_stage2);

    if (checked != sent || sat_checked != sent) begin
      errors++;
      $error("%0d pixels sent but %0d merged and %0d sat results checked", sent, checked,
             sat_checked);
    end
    if (stage2_enables[MODE_DUAL] != 0 || stage2_enables[MODE_LINEAR_FORCED] != 0 ||
        stage2_enables[MODE_LINEAR_AUTO] != 0 || stage2_enables[MODE_SPLIT_DUAL] != 0) begin
      errors++;
      $error("stage-2 clock gate enabled outside triple frames");
    end
    if (stage2_enables[MODE_TRIPLE] == 0 || stage2_enables[MODE_SPLIT_TRIPLE] == 0) begin
      errors++;
      $error("stage-2 clock gate never enabled");
    end
    if (motion_enables[MODE_SPLIT_DUAL] != 0 || motion_enables[MODE_SPLIT_TRIPLE] != 0 ||
        motion2_enables[MODE_SPLIT_DUAL] != 0 || motion2_enables[MODE_SPLIT_TRIPLE] != 0 ||
        motion2_enables[MODE_DUAL] != 0 || motion2_enables[MODE_LINEAR_FORCED] != 0 ||
        motion2_enables[MODE_LINEAR_AUTO] != 0 || motion_enables[MODE_LINEAR_FORCED] != 0) begin
      errors++;
      $error("a motion detector clock gate enabled in a mode that stops it");
    end
    if (motion_enables[MODE_DUAL] == 0 || motion_enables[MODE_TRIPLE] == 0 ||
        motion2_enables[MODE_TRIPLE] == 0) begin
      errors++;
      $error("a motion detector clock gate never enabled");
    end
    if (hit_split_first == 0 || hit_split_after_motion == 0 || hit_split_stale == 0 ||
        hit_split_masked == 0 ||
        hit_split_long_exact == 0 || hit_split_c2_ramp == 0 || hit_split_c2_full == 0 ||
        hit_split_w2_zero == 0) begin
      errors++;
      $error("stimulus missed a split outcome");
    end
    for (int index = 0; index < MODES; index++) begin
      if (sent_by_mode[index] == 0) begin
        errors++;
        $error("stimulus missed mode %0d", index);
      end
    end
    if (hit_w1_zero_triple == 0 || hit_w2_zero_forced == 0 || hit_c2_full == 0 ||
        hit_c2_ramp == 0 || hit_d2_zero == 0 || hit_v2_wide == 0 || hit_m2_zero_moving == 0 ||
        hit_m2_max == 0 || hit_m2_between == 0 || hit_clamp2_edge_low == 0 ||
        hit_clamp2_edge_high == 0 || hit_f1 == 0 || hit_f2 == 0 || hit_f2_below_min == 0 ||
        hit_floor1_raised == 0 || hit_floor2_raised == 0 || hit_lean2_up == 0 ||
        hit_lean2_down == 0 || hit_lean2_level == 0 || hit_fill_triple == 0 || hit_motion_from_m2_only == 0 ||
        hit_weight_from_stage2 == 0) begin
      errors++;
      $error("stimulus missed a stage-2 outcome");
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
