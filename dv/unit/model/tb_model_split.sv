module tb_model_split;
  import msa_pkg::*;
  import msa_model_pkg::*;

  `include "tb_model_checks.svh"

  function automatic void check_list(input string what, input int got[$], input int expected[$]);
    checks++;
    if (got != expected) begin
      errors++;
      $error("%s: got %p, expected %p", what, got, expected);
    end
  endfunction

  // c = (M - 40000) >> 6 up to 56384, c2 = (M2 - 30000) >> 6 up to 46384, RATIO 16, RATIO_VS 256, and
  // a noise model of v = 1, so that any mean difference gives m = 63 outside split frames
  function automatic msa_cfg_t hand_cfg(bit triple);
    msa_cfg_t cfg;
    cfg = msa_model_default_cfg();
    cfg.split = 1'b1;
    cfg.triple = triple;
    cfg.motion_en = 1'b1;
    cfg.lfm = 1'b1;
    cfg.lfm_min = 6'd1;
    cfg.clip_lo = 16'd40000;
    cfg.clip_hi = 16'd56384;
    cfg.clip_gain = 16'd1;
    cfg.clip_shift = 5'd6;
    cfg.clip2_lo = 16'd30000;
    cfg.clip2_hi = 16'd46384;
    cfg.clip2_gain = 16'd1;
    cfg.clip2_shift = 5'd6;
    cfg.ratio = 16'h0800;
    cfg.ratio_vs = 16'h8000;
    cfg.mot_gain.offset = 12'sd0;
    cfg.mot_gain.gain = 8'd1;
    cfg.mot_gain.shift = 4'd0;
    for (int ch = 0; ch < 4; ch++) begin
      cfg.mot_a[ch] = 24'd0;
      cfg.mot_b[ch] = 32'd1;
      cfg.mot2_a[ch] = 24'd0;
      cfg.mot2_b[ch] = 32'd1;
    end
    return cfg;
  endfunction

  task automatic test_merge();
    msa_cfg_t         cfg;
    msa_model_pixel_t pixel;
    msa_model_pixel_t staggered;

    // stage 1: w1 = c with a mean difference that gives m = 63 and f1 in a triple frame
    cfg = hand_cfg(1'b1);
    pixel = msa_model_pixel3(cfg, 1'b0, 1'b1, 2'd0, flat(16'd48000), flat(16'd2000), flat(16'd200));
    check("stage 1: c", pixel.clip_weight, 125);
    check("stage 1: m", pixel.confidence, 0);
    check("stage 1: f1", pixel.flicker, 0);
    check("stage 1: w1", pixel.weight, 125);
    check("stage 1: Sn'", pixel.short_floor, 32000);
    check("stage 1: V1", pixel.value1, 40188);
    check("stage 1: c2 below CLIP2_LO", pixel.short_clip_weight, 0);
    check("stage 1: w2", pixel.weight2, 0);
    check("stage 1: value", pixel.value, 40188);
    check("stage 1: side", pixel.side, 8'h07);
    cfg.split = 1'b0;
    staggered = msa_model_pixel3(cfg, 1'b0, 1'b1, 2'd0, flat(16'd48000), flat(16'd2000), flat(16'd200));
    check("stage 1: the triple frame sees motion", staggered.confidence, 63);
    check("stage 1: the triple frame flags flicker", staggered.flicker, 1);

    // stage 2: c2 from CLIP2, where the shared thresholds give 0, and m2 forced to 0
    cfg = hand_cfg(1'b1);
    pixel = msa_model_pixel3(cfg, 1'b0, 1'b1, 2'd1, flat(16'd60000), flat(16'd38000), flat(16'd3000));
    check("stage 2: w1", pixel.weight, 256);
    check("stage 2: V1", pixel.value1, 608000);
    check("stage 2: c2", pixel.short_clip_weight, 125);
    check("stage 2: m2", pixel.confidence2, 0);
    check("stage 2: w2", pixel.weight2, 125);
    check("stage 2: VSn", pixel.vshort_norm, 768000);
    check("stage 2: value", pixel.value, 686125);
    check("stage 2: combined", pixel.weight_combined, 256);
    check("stage 2: side", pixel.side, 8'h1F);
    cfg.split = 1'b0;
    staggered = msa_model_pixel3(cfg, 1'b0, 1'b1, 2'd1, flat(16'd60000), flat(16'd38000), flat(16'd3000));
    check("stage 2: CLIP gives c2 0 in a triple frame", staggered.short_clip_weight, 0);
    check("stage 2: the triple frame sees motion", staggered.confidence2, 63);

    // a darker very short: f2 would be set in a triple frame
    cfg = hand_cfg(1'b1);
    pixel = msa_model_pixel3(cfg, 1'b0, 1'b1, 2'd2, flat(16'd60000), flat(16'd38000), flat(16'd2000));
    check("darker VS: f2", pixel.flicker2, 0);
    check("darker VS: VSn'", pixel.vshort_floor, 512000);
    check("darker VS: value", pixel.value, 561125);

    // w2 = 0 where w1 = 0, even with a clipped low-gain capture
    pixel = msa_model_pixel3(cfg, 1'b0, 1'b1, 2'd3, flat(16'd30000), flat(16'd60000), flat(16'd100));
    check("w1 zero: c2", pixel.short_clip_weight, 256);
    check("w1 zero: w2", pixel.weight2, 0);
    check("w1 zero: value is L", pixel.value, 30000);
    check("w1 zero: side", pixel.side, 8'h00);

    // split dual
    cfg = hand_cfg(1'b0);
    pixel = msa_model_pixel3(cfg, 1'b0, 1'b0, 2'd0, flat(16'd50000), flat(16'd1000), flat(16'd0));
    check("split dual: w", pixel.weight, 156);
    check("split dual: value", pixel.value, 29281);
    check("split dual: side", pixel.side, 8'h09);

    // a clipped long pixel with a dark short takes Sn without the flicker floor
    pixel = msa_model_pixel3(cfg, 1'b0, 1'b0, 2'd0, flat(16'd60000), flat(16'd100), flat(16'd0));
    check("no floor: w", pixel.weight, 256);
    check("no floor: value", pixel.value, 1600);
    check("no floor: side", pixel.side, 8'h1F);
    cfg.split = 1'b0;
    staggered = msa_model_pixel3(cfg, 1'b0, 1'b0, 2'd0, flat(16'd60000), flat(16'd100), flat(16'd0));
    check("no floor: the dual frame raises Sn to CLIP_HI", staggered.value, 56384);

    // LINEAR wins over SPLIT
    cfg = hand_cfg(1'b1);
    cfg.linear_force = 1'b1;
    check("linear is not split", msa_model_is_split(cfg), 0);
    sections++;
  endtask

  task automatic test_decode();
    msa_cfg_t cfg;
    cfg = hand_cfg(1'b1);
    for (int ch = 0; ch < 4; ch++) begin
      cfg.black_level[ch] = 16'd100;
      cfg.black_s[ch] = 16'(200 + ch);
      cfg.black_vs[ch] = 16'(300 + ch);
    end

    // default table: value = code << 4
    check("long", msa_model_decode(cfg, 12'd50, 2'd1, 0), 700);
    check("low gain", msa_model_decode(cfg, 12'd50, 2'd1, 1), 599);
    check("small photodiode", msa_model_decode(cfg, 12'd50, 2'd1, 2), 499);
    check("small photodiode ch 3", msa_model_decode(cfg, 12'd50, 2'd3, 2), 497);
    check("low gain below black", msa_model_decode(cfg, 12'd10, 2'd0, 1), 0);
    check("default exposure is long", msa_model_decode(cfg, 12'd50, 2'd1), 700);
    cfg.split = 1'b0;
    check("triple short uses BLACK_LEVEL", msa_model_decode(cfg, 12'd50, 2'd1, 1), 700);
    cfg.split = 1'b1;
    cfg.linear_force = 1'b1;
    check("linear short uses BLACK_LEVEL", msa_model_decode(cfg, 12'd50, 2'd1, 1), 700);
    sections++;
  endtask

  task automatic test_registers_and_commit();
    msa_cfg_t cfg;
    msa_cfg_t pending;
    int       clamps;

    pending = msa_model_default_cfg();
    check("CLIP2_LO reset", pending.clip2_lo, 16'hE000);
    check("CLIP2_HI reset", pending.clip2_hi, 16'hF000);
    check("CLIP2_GAIN reset", {pending.clip2_shift, pending.clip2_gain}, {5'd4, 16'd1});
    pending = msa_model_reg_write(pending, MSA_REG_CTRL, 32'h0000_00A1);
    check("CTRL.SPLIT", pending.split, 1);
    check("CTRL.TRIPLE", pending.triple, 1);
    pending = msa_model_reg_write(pending, MSA_REG_CLIP2_LO, 32'hFFFF_1234);
    pending = msa_model_reg_write(pending, MSA_REG_CLIP2_HI, 32'hFFFF_5678);
    pending = msa_model_reg_write(pending, MSA_REG_CLIP2_GAIN, 32'hFFEB_0203);
    check("CLIP2_LO", pending.clip2_lo, 16'h1234);
    check("CLIP2_HI", pending.clip2_hi, 16'h5678);
    check("CLIP2_GAIN.GAIN", pending.clip2_gain, 16'h0203);
    check("CLIP2_GAIN.SHIFT", pending.clip2_shift, 5'h0B);
    pending = msa_model_reg_write(pending, MSA_REG_BLACK_S01, 32'h0002_0001);
    pending = msa_model_reg_write(pending, MSA_REG_BLACK_S23, 32'h0004_0003);
    pending = msa_model_reg_write(pending, MSA_REG_BLACK_VS01, 32'h0006_0005);
    pending = msa_model_reg_write(pending, MSA_REG_BLACK_VS23, 32'h0008_0007);
    for (int ch = 0; ch < 4; ch++) begin
      check($sformatf("BLACK_S ch %0d", ch), pending.black_s[ch], ch + 1);
      check($sformatf("BLACK_VS ch %0d", ch), pending.black_vs[ch], ch + 5);
    end

    // STAGGER and STAGGER_VS are never clamped for a split frame
    pending = msa_model_default_cfg();
    pending.split = 1'b1;
    pending.height = 12'd16;
    pending.stagger = 6'd0;
    pending.stagger_vs = 4'd0;
    pending.ratio_vs = 16'h0000;
    cfg = msa_model_commit_count(pending, clamps);
    check("split dual clamps", clamps, 0);
    check("split dual STAGGER", cfg.stagger, 0);
    check("split dual STAGGER_VS", cfg.stagger_vs, 0);
    check("split dual RATIO_VS", cfg.ratio_vs, 0);
    pending.stagger = 6'd63;
    pending.stagger_vs = 4'd15;
    cfg = msa_model_commit_count(pending, clamps);
    check("split dual large stagger clamps", clamps, 0);
    check("split dual STAGGER 63", cfg.stagger, 63);

    // split triple: RATIO_VS only, and no fall to dual at a full stagger
    pending.triple = 1'b1;
    cfg = msa_model_commit_count(pending, clamps);
    check("split triple clamps", clamps, 1);
    check("split triple RATIO_VS", cfg.ratio_vs, 16'h0800);
    check("split triple stays triple", cfg.triple, 1);
    check("split triple STAGGER_VS", cfg.stagger_vs, 15);
    pending.ratio_vs = 16'hFFFF;
    pending.ratio = 16'h0001;
    cfg = msa_model_commit_count(pending, clamps);
    check("split triple ratio clamps", clamps, 2);
    check("split triple RATIO", cfg.ratio, 16'h0080);
    check("split triple RATIO_VS high", cfg.ratio_vs, 16'h8000);
    pending.ratio = 16'h0800;
    pending.ratio_vs = 16'h1000;
    pending.height = 12'd2;
    cfg = msa_model_commit_count(pending, clamps);
    check("split height clamp only", clamps, 1);
    check("split HEIGHT", cfg.height, 3);

    // with LINEAR the frame is linear and STAGGER is clamped
    pending.height = 12'd16;
    pending.linear_force = 1'b1;
    cfg = msa_model_commit_count(pending, clamps);
    check("linear split clamps", clamps, 1);
    check("linear split STAGGER", cfg.stagger, 15);
    sections++;
  endtask

  function automatic msa_cfg_t order_cfg(bit triple);
    msa_cfg_t cfg;
    cfg = msa_model_default_cfg();
    cfg.enable = 1'b1;
    cfg.split = 1'b1;
    cfg.triple = triple;
    cfg.height = 12'd4;
    cfg.stagger = 6'd2;
    cfg.stagger_vs = 4'd1;
    return cfg;
  endfunction

  task automatic test_order();
    msa_cfg_t         cfg;
    int               exposures[$];
    int               rows[$];
    msa_model_order_t result;

    // split dual: L0 S0 L1 S1 L2 S2 L3 S3, whatever STAGGER says
    cfg = order_cfg(1'b0);
    msa_model_line_order(cfg, MSA_MODEL_DUAL, exposures, rows);
    check_list("split dual order", exposures, '{0, 1, 0, 1, 0, 1, 0, 1});
    check_list("split dual rows", rows, '{0, 0, 1, 1, 2, 2, 3, 3});
    result = msa_model_order(cfg, exposures);
    check_order("split dual", result, MSA_MODEL_DUAL, 0, 0, -1, 1, 0);

    // split triple
    cfg = order_cfg(1'b1);
    msa_model_line_order(cfg, MSA_MODEL_TRIPLE, exposures, rows);
    check_list("split triple order", exposures, '{0, 1, 2, 0, 1, 2, 0, 1, 2, 0, 1, 2});
    check_list("split triple rows", rows, '{0, 0, 0, 1, 1, 1, 2, 2, 2, 3, 3, 3});
    result = msa_model_order(cfg, exposures);
    check_order("split triple", result, MSA_MODEL_TRIPLE, 0, 0, -1, 1, 0);
    check_list("split triple kept", result.kept, '{4, 4, 4});
    exposures.push_back(0);
    result = msa_model_order(cfg, exposures);
    check_order("split triple extra row", result, MSA_MODEL_TRIPLE, 0, 0, -1, 1, 1);

    // lost lines: the next line of the frame is the order error
    result = msa_model_order(cfg, '{0, 1, 2, 0, 2, 0, 1, 2});
    check_order("lost S1", result, MSA_MODEL_TRIPLE, 0, 0, 4, 0, 0);
    result = msa_model_order(cfg, '{0, 1, 2, 1, 2, 0});
    check_order("lost L1", result, MSA_MODEL_TRIPLE, 0, 0, 3, 0, 0);
    result = msa_model_order(cfg, '{0, 1, 2, 0, 1, 0, 1, 2});
    check_order("lost VS1", result, MSA_MODEL_TRIPLE, 0, 0, 5, 0, 0);
    result = msa_model_order(cfg, '{0, 1, 2, 0, 1, 2, 0, 1, 2, 0, 1});
    check_order("lost last line", result, MSA_MODEL_TRIPLE, 0, 0, -1, 0, 0);

    // lost S0 runs linear at L1 and breaks at S1; lost VS0 runs split dual and breaks at VS1
    result = msa_model_order(cfg, '{0, 0, 1, 2});
    check_order("lost S0", result, MSA_MODEL_LINEAR, 1, 0, 2, 0, 0);
    result = msa_model_order(cfg, '{0, 1, 0, 1, 2, 0});
    check_order("lost VS0", result, MSA_MODEL_DUAL, 0, 1, 4, 0, 0);
    result = msa_model_order(cfg, '{0, 1, 0, 1, 0, 1, 0, 1});
    check_order("no very short", result, MSA_MODEL_DUAL, 0, 1, -1, 1, 0);
    result = msa_model_order(cfg, '{0, 0, 0, 0});
    check_order("long only", result, MSA_MODEL_LINEAR, 1, 0, -1, 1, 0);
    result = msa_model_order(cfg, '{0, 1, 1});
    check_order("S1 before L1", result, MSA_MODEL_TRIPLE, 0, 0, 2, 0, 0);
    result = msa_model_order(cfg, '{0, 2, 1});
    check_order("VS0 before S0", result, MSA_MODEL_TRIPLE, 0, 0, 1, 0, 0);

    // id 3 is an order error, even in place of a line the frame does not keep
    result = msa_model_order(order_cfg(1'b0), '{0, 1, 3, 0, 1});
    check_order("id 3", result, MSA_MODEL_DUAL, 0, 0, 2, 0, 0);

    // a split dual frame discards very-short lines
    msa_model_line_order(order_cfg(1'b1), MSA_MODEL_TRIPLE, exposures, rows);
    result = msa_model_order(order_cfg(1'b0), exposures);
    check_order("split dual with very short", result, MSA_MODEL_DUAL, 0, 0, -1, 1, 0);

    // staggered order into a split frame, and split order into a staggered frame
    cfg = order_cfg(1'b0);
    cfg.split = 1'b0;
    msa_model_line_order(cfg, MSA_MODEL_DUAL, exposures, rows);
    check_list("dual order at S 2", exposures, '{0, 0, 1, 0, 1, 0, 1, 1});
    result = msa_model_order(order_cfg(1'b0), exposures);
    check_order("staggered into split", result, MSA_MODEL_LINEAR, 1, 0, 2, 0, 0);
    result = msa_model_order(cfg, '{0, 1, 0, 1, 0, 1, 0, 1});
    check_order("split into staggered", result, MSA_MODEL_DUAL, 0, 0, 1, 0, 0);
    sections++;
  endtask

  task automatic test_frame_and_stats();
    msa_cfg_t    cfg;
    msa_code_t   long_px[];
    msa_code_t   short_px[];
    msa_code_t   vshort_px[];
    logic [31:0] beats[];
    longint      hist_long[MSA_MODEL_HIST_BINS];
    longint      hist_short[MSA_MODEL_HIST_BINS];
    longint      hist_vshort[MSA_MODEL_HIST_BINS];
    longint      zone_long[MSA_MODEL_ZONES];
    longint      zone_short[MSA_MODEL_ZONES];
    int          counted;

    // identity decode, unclipped long: every pixel is L with motion and LFM on
    cfg = hand_cfg(1'b1);
    cfg.width = 12'd8;
    cfg.height = 12'd3;
    cfg.dec[0].shift = 4'd0;
    for (int ch = 0; ch < 4; ch++) begin
      cfg.black_level[ch] = 16'd10;
      cfg.black_s[ch] = 16'd200;
      cfg.black_vs[ch] = 16'd40;
    end
    long_px = new[24];
    short_px = new[24];
    vshort_px = new[24];
    foreach (long_px[i]) begin
      long_px[i] = msa_code_t'(100 + 7 * i);
      short_px[i] = msa_code_t'(4000 - 9 * i);
      vshort_px[i] = msa_code_t'(i);
    end
    msa_model_frame3(cfg, 1'b1, 1'b0, 1'b1, long_px, short_px, vshort_px, beats);
    check("frame size", beats.size(), 24);
    foreach (beats[i]) check($sformatf("static beat %0d", i), beats[i], {8'h40, 24'(90 + 7 * i)});

    // clipped long: V1 = Sn with BLACK_S, c2 = 50 from CLIP2, VSn with BLACK_VS
    cfg.clip_lo = 16'd1000;
    cfg.clip_hi = 16'd2000;
    cfg.clip2_lo = 16'd250;
    cfg.clip2_hi = 16'd350;
    cfg.clip2_shift = 5'd0;
    foreach (long_px[i]) begin
      long_px[i] = 12'd3000;
      short_px[i] = 12'd500;
      vshort_px[i] = 12'd100;
    end
    msa_model_frame3(cfg, 1'b1, 1'b0, 1'b1, long_px, short_px, vshort_px, beats);
    foreach (beats[i]) check($sformatf("clipped beat %0d", i), beats[i], {8'h5F, 24'd6863});
    msa_model_frame3(cfg, 1'b0, 1'b0, 1'b0, long_px, short_px, vshort_px, beats);
    check("split dual companion beat", beats[5][15:12], 4'h1);

    // histograms of the kept captures with their own black levels, the short count against CLIP2_HI
    foreach (short_px[i]) short_px[i] = (i % 2 == 0) ? 12'd500 : 12'd600;
    cfg.zone_width = 12'd0;
    cfg.zone_height = 12'd0;
    msa_model_stats3(cfg, 1'b0, 1'b1, long_px, short_px, vshort_px, hist_long, hist_short, hist_vshort, zone_long,
                     zone_short);
    check("long bin of 2990", hist_long[int'(msa_model_log2q4(48'd2990))], 24);
    check("short bin of 300", hist_short[130], 12);
    check("short bin of 400", hist_short[int'(msa_model_log2q4(48'd400))], 12);
    check("very-short bin of 60", hist_vshort[int'(msa_model_log2q4(48'd60))], 24);
    check("clipped long count", zone_long[63], 24);
    check("short count at CLIP2_HI", zone_short[63], 12);
    cfg.split = 1'b0;
    msa_model_stats3(cfg, 1'b0, 1'b1, long_px, short_px, vshort_px, hist_long, hist_short, hist_vshort, zone_long,
                     zone_short);
    check("triple short count at CLIP_HI", zone_short[63], 0);
    check("triple short bin of 490", hist_short[int'(msa_model_log2q4(48'd490))], 12);
    cfg.split = 1'b1;

    // split dual: no very-short histogram, VS_VALID in split triple only
    msa_model_stats3(cfg, 1'b0, 1'b0, long_px, short_px, vshort_px, hist_long, hist_short, hist_vshort, zone_long,
                     zone_short);
    counted = 0;
    foreach (hist_vshort[i]) counted += int'(hist_vshort[i]);
    check("split dual very-short histogram", counted, 0);
    check("VS_VALID split triple", msa_model_stats_valid(1'b1, MSA_MODEL_TRIPLE), 2'b11);
    check("VS_VALID split dual", msa_model_stats_valid(1'b1, MSA_MODEL_DUAL), 2'b01);
    sections++;
  endtask

  // The static split scenes of the scene script against the double model: 99.9% within 1 LSB or
  // 2^-12, which is what the top-level accuracy test expects of a correct design
  task automatic test_scenes();
    string       folder;
    int          fd;
    string       name;
    string       kind;
    real         ratio;
    real         ratio_vs;
    int          width;
    int          height;
    longint      total = 0;
    longint      outside = 0;
    int          scenes[2] = '{0, 0};
    if (!$value$plusargs("split_scenes=%s", folder)) folder = "build/scenes/split";
    fd = $fopen({folder, "/scenes.txt"}, "r");
    if (fd == 0) begin
      folder = "../../scenes/split";
      fd = $fopen({folder, "/scenes.txt"}, "r");
    end
    if (fd == 0) begin
      errors++;
      $error("cannot open the split scene list");
      return;
    end
    while ($fscanf(fd, "%s %s %f %f %d %d", name, kind, ratio, ratio_vs, width, height) == 6) begin
      msa_cfg_t    cfg;
      logic [31:0] words[];
      logic [31:0] expected[];
      msa_code_t   codes[3][];
      logic [31:0] beats[];
      int          scene_outside = 0;
      bit          cfg_err;
      if (kind != "static") continue;
      if (msa_model_read_registers({folder, "/", name, ".cfg"}, msa_model_default_cfg(), cfg) <= 0) begin
        errors++;
        continue;
      end
      foreach (codes[exposure]) begin
        string suffix = (exposure == 0) ? "long" : (exposure == 1) ? "short" : "vshort";
        if (!msa_model_read_hex({folder, "/", name, ".", suffix, ".hex"}, width, height, words)) begin
          errors++;
          continue;
        end
        codes[exposure] = new[words.size()];
        foreach (words[i]) codes[exposure][i] = msa_code_t'(words[i]);
      end
      if (!msa_model_read_hex({folder, "/", name, ".expect.hex"}, width, height, expected)) begin
        errors++;
        continue;
      end
      cfg = msa_model_commit(cfg, cfg_err);
      check({name, " is split"}, msa_model_is_split(cfg), 1);
      scenes[cfg.triple]++;
      msa_model_frame3(cfg, 1'b1, 1'b0, cfg.triple, codes[0], codes[1], codes[2], beats);
      for (int row = 0; row < height; row++) begin
        for (int col = 0; col < width; col++) begin
          int     index = row * width + col;
          longint error_q8 = longint'(beats[index][23:0]) * 256 - longint'(expected[index]);
          real    limit = real'(expected[index]) / 4096.0;
          if (error_q8 < 0) error_q8 = -error_q8;
          if (limit < 256.0) limit = 256.0;
          total++;
          if (real'(error_q8) > limit) begin
            outside++;
            scene_outside++;
            if (scene_outside <= 10)
              $display("%s (%0d,%0d): model %0d, double %.3f", name, row, col, beats[index][23:0],
                       real'(expected[index]) / 256.0);
          end
        end
      end
      $display("%s: %0d of %0d pixels outside 1 LSB or 2^-12", name, scene_outside, width * height);
    end
    $fclose(fd);
    $display("split scenes: %0d of %0d pixels within the bound", total - outside, total);
    check("static split dual scenes", scenes[0] > 0, 1);
    check("static split triple scenes", scenes[1] > 0, 1);
    check("split scenes within the bound", real'(outside) <= 0.001 * real'(total) && total > 0, 1);
    sections++;
  endtask

  initial begin
    test_merge();
    test_decode();
    test_registers_and_commit();
    test_order();
    test_frame_and_stats();
    test_scenes();
    $display("split model self-test: %0d sections, %0d checks, %0d errors", sections, checks, errors);
    if (errors == 0 && sections == 6) $display("TEST PASSED");
    else $error("split model self-test failed");
    $finish;
  end
endmodule
