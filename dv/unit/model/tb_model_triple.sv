module tb_model_triple;
  import msa_pkg::*;
  import msa_model_pkg::*;

  `include "tb_model_checks.svh"

  // clip ramp from 40000 to 56384 with c = (M - 40000) >> 6, RATIO 16, RATIO_VS 256, and a noise
  // model of v = 1, so that m = clamp(2 x LOG2Q4(d), 0, 63)
  function automatic msa_cfg_t hand_cfg();
    msa_cfg_t cfg;
    cfg = msa_model_default_cfg();
    cfg.triple = 1'b1;
    cfg.motion_en = 1'b1;
    cfg.clip_lo = 16'd40000;
    cfg.clip_hi = 16'd56384;
    cfg.clip_gain = 16'd1;
    cfg.clip_shift = 5'd6;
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

  task automatic test_stage2();
    msa_cfg_t         cfg;
    msa_model_pixel_t pixel;

    // clip ramp of stage 2 with no motion
    cfg = hand_cfg();
    cfg.motion_en = 1'b0;
    pixel = msa_model_pixel3(cfg, 1'b0, 1'b1, 2'd0, flat(16'd60000), flat(16'd48000), flat(16'd3100));
    check("ramp w1", pixel.weight, 256);
    check("ramp V1", pixel.value1, 768000);
    check("ramp c2", pixel.short_clip_weight, 125);
    check("ramp VSn", pixel.vshort_norm, 793600);
    check("ramp w2", pixel.weight2, 125);
    check("ramp value", pixel.value, 780500);
    check("ramp side", pixel.side, 8'h1F);

    // w2 = 0 wherever w1 = 0, even with a clipped short
    pixel = msa_model_pixel3(cfg, 1'b0, 1'b1, 2'd0, flat(16'd30000), flat(16'd60000), flat(16'd3000));
    check("w1 zero: w1", pixel.weight, 0);
    check("w1 zero: c2", pixel.short_clip_weight, 256);
    check("w1 zero: w2", pixel.weight2, 0);
    check("w1 zero: value is L", pixel.value, 30000);
    check("w1 zero: side", pixel.side, 8'h00);

    // c2 = 256 takes the very short alone
    pixel = msa_model_pixel3(cfg, 1'b0, 1'b1, 2'd0, flat(16'd60000), flat(16'd60000), flat(16'd3800));
    check("c2 256: w2", pixel.weight2, 256);
    check("c2 256: value", pixel.value, 972800);
    check("c2 256: combined", pixel.weight_combined, 256);

    // lean of stage 2 on both sides of LEAN_LEVEL2: d2 = 256 and v2 = 12288 give m2 = 256 - 216
    cfg = hand_cfg();
    for (int ch = 0; ch < 4; ch++) cfg.mot2_b[ch] = 32'd12288;
    cfg.lean_level2 = 24'd768000;
    pixel = msa_model_pixel3(cfg, 1'b0, 1'b1, 2'd0, flat(16'd60000), flat(16'd48000), flat(16'd3001));
    check("lean up: d2", pixel.motion_diff2, 256);
    check("lean up: m2", pixel.confidence2, 40);
    check("lean up: f2", pixel.flicker2, 0);
    check("lean up: w2", pixel.weight2, 206);
    check("lean up: value", pixel.value, 768206);
    cfg.lean_level2 = 24'd768001;
    pixel = msa_model_pixel3(cfg, 1'b0, 1'b1, 2'd0, flat(16'd60000), flat(16'd48000), flat(16'd3001));
    check("lean down: w2", pixel.weight2, 47);
    check("lean down: value", pixel.value, 768047);

    // v2 follows the normalized short mean: 768000 + 12288
    for (int ch = 0; ch < 4; ch++) cfg.mot2_a[ch] = 24'h00_0100;
    pixel = msa_model_pixel3(cfg, 1'b0, 1'b1, 2'd0, flat(16'd60000), flat(16'd48000), flat(16'd3001));
    check("v2 from xSn", pixel.noise_var2, 780288);
    check("v2 from xSn: z2", pixel.log_ratio2, 256 - 311);
    check("v2 from xSn: m2", pixel.confidence2, 0);
    check("v2 from xSn: w2", pixel.weight2, 125);
    for (int ch = 0; ch < 4; ch++) cfg.mot2_a[ch] = 24'd0;

    // CTRL.MOTION 0 clears m2
    cfg.motion_en = 1'b0;
    pixel = msa_model_pixel3(cfg, 1'b0, 1'b1, 2'd0, flat(16'd60000), flat(16'd48000), flat(16'd3001));
    check("motion off: m2", pixel.confidence2, 0);
    check("motion off: w2", pixel.weight2, 125);

    // combined weight: 256 - ((156 x 206) >> 8)
    check("combined 100 50", msa_model_combined_weight(9'd100, 9'd50), 131);
    check("combined 0 0", msa_model_combined_weight(9'd0, 9'd0), 0);
    check("combined 0 256", msa_model_combined_weight(9'd0, 9'd256), 256);
    check("side of 131", msa_model_side(9'd131, 9'd0, 6'd0, 1'b0, 1'b0), 8'h08);

    // a dual frame ignores the very short
    cfg = hand_cfg();
    pixel = msa_model_pixel3(cfg, 1'b0, 1'b0, 2'd0, flat(16'd60000), flat(16'd48000), flat(16'd3001));
    check("dual: value is V1", pixel.value, 768000);
    check("dual: w2", pixel.weight2, 0);
    sections++;
  endtask

  task automatic test_lfm();
    msa_cfg_t         cfg;
    msa_model_pixel_t pixel;

    // stage 1: a darker short with m = 63 is flagged and raised to CLIP_HI under a clipped long
    cfg = hand_cfg();
    cfg.triple = 1'b0;
    cfg.lfm = 1'b1;
    pixel = msa_model_pixel3(cfg, 1'b0, 1'b0, 2'd0, flat(16'd60000), flat(16'd3000), '0);
    check("floor 1 taken: m", pixel.confidence, 63);
    check("floor 1 taken: f1", pixel.flicker, 1);
    check("floor 1 taken: Sn'", pixel.short_floor, 56384);
    check("floor 1 taken: value", pixel.value, 56384);
    check("floor 1 taken: side", pixel.side, 8'h3F);
    pixel = msa_model_pixel3(cfg, 1'b0, 1'b0, 2'd0, flat(16'd60000), flat(16'd3600), '0);
    check("floor 1 not taken: f1", pixel.flicker, 1);
    check("floor 1 not taken: value", pixel.value, 57600);
    cfg.lfm = 1'b0;
    pixel = msa_model_pixel3(cfg, 1'b0, 1'b0, 2'd0, flat(16'd60000), flat(16'd3000), '0);
    check("lfm off: f1", pixel.flicker, 0);
    check("lfm off: value", pixel.value, 48000);

    // a flagged pixel leans long above LEAN_LEVEL, and an unclipped long takes no floor
    cfg.lfm = 1'b1;
    pixel = msa_model_pixel3(cfg, 1'b0, 1'b0, 2'd0, flat(16'd50000), flat(16'd2000), '0);
    check("lean long: c", pixel.clip_weight, 156);
    check("lean long: w1", pixel.weight, 3);
    check("lean long: value", pixel.value, 49789);
    cfg.lfm = 1'b0;
    pixel = msa_model_pixel3(cfg, 1'b0, 1'b0, 2'd0, flat(16'd50000), flat(16'd2000), '0);
    check("lean short: w1", pixel.weight, 254);
    check("lean short: value", pixel.value, 32141);

    // LFM.MIN against m = 48 (d = 3 at RATIO 1)
    cfg.lfm = 1'b1;
    cfg.ratio = 16'h0080;
    cfg.lfm_min = 6'd48;
    pixel = msa_model_pixel3(cfg, 1'b0, 1'b0, 2'd0, flat(16'd50000), flat(16'd49997), '0);
    check("min 48: m", pixel.confidence, 48);
    check("min 48: f1", pixel.flicker, 1);
    check("min 48: w1", pixel.weight, 39);
    check("min 48: value", pixel.value, 50000);
    cfg.lfm_min = 6'd49;
    pixel = msa_model_pixel3(cfg, 1'b0, 1'b0, 2'd0, flat(16'd50000), flat(16'd49997), '0);
    check("min 49: f1", pixel.flicker, 0);
    check("min 49: w1", pixel.weight, 231);
    check("min 49: value", pixel.value, 49997);

    // LFM.MIN 0 acts as 1, so m = 0 (d = 1) is never flagged
    cfg.lfm_min = 6'd0;
    pixel = msa_model_pixel3(cfg, 1'b0, 1'b0, 2'd0, flat(16'd50000), flat(16'd49999), '0);
    check("min 0: m", pixel.confidence, 0);
    check("min 0: f1", pixel.flicker, 0);

    // a brighter short is never flagged
    cfg.lfm_min = 6'd1;
    pixel = msa_model_pixel3(cfg, 1'b0, 1'b0, 2'd0, flat(16'd50000), flat(16'd50010), '0);
    check("brighter: m", pixel.confidence, 63);
    check("brighter: f1", pixel.flicker, 0);

    // linear mode flags nothing
    pixel = msa_model_pixel3(cfg, 1'b1, 1'b1, 2'd0, flat(16'd60000), flat(16'd3000), flat(16'd10));
    check("linear: f1", pixel.flicker, 0);
    check("linear: f2", pixel.flicker2, 0);
    check("linear: value", pixel.value, 60000);
    check("linear: side", pixel.side, 8'h10);

    // stage 2: F2 = CLIP_HI x 16 = 902144 under a clipped short
    cfg = hand_cfg();
    cfg.lfm = 1'b1;
    check("F2", msa_model_vshort_floor(cfg), 902144);
    pixel = msa_model_pixel3(cfg, 1'b0, 1'b1, 2'd0, flat(16'd60000), flat(16'd60000), flat(16'd3000));
    check("floor 2 taken: f1", pixel.flicker, 0);
    check("floor 2 taken: m2", pixel.confidence2, 63);
    check("floor 2 taken: f2", pixel.flicker2, 1);
    check("floor 2 taken: w2", pixel.weight2, 256);
    check("floor 2 taken: value", pixel.value, 902144);
    check("floor 2 taken: side", pixel.side, 8'h3F);
    pixel = msa_model_pixel3(cfg, 1'b0, 1'b1, 2'd0, flat(16'd60000), flat(16'd60000), flat(16'd3600));
    check("floor 2 not taken: f2", pixel.flicker2, 1);
    check("floor 2 not taken: value", pixel.value, 921600);
    cfg.lfm = 1'b0;
    pixel = msa_model_pixel3(cfg, 1'b0, 1'b1, 2'd0, flat(16'd60000), flat(16'd60000), flat(16'd3000));
    check("lfm off: f2", pixel.flicker2, 0);
    check("lfm off: value", pixel.value, 768000);

    // flicker at stage 2 where w1 = 0: the value stays L and MOTION is set
    cfg.lfm = 1'b1;
    pixel = msa_model_pixel3(cfg, 1'b0, 1'b1, 2'd0, flat(16'd30000), flat(16'd1875), flat(16'd100));
    check("stage 2 only: m", pixel.confidence, 0);
    check("stage 2 only: w1", pixel.weight, 0);
    check("stage 2 only: m2", pixel.confidence2, 63);
    check("stage 2 only: f2", pixel.flicker2, 1);
    check("stage 2 only: value", pixel.value, 30000);
    check("stage 2 only: side", pixel.side, 8'h20);
    sections++;
  endtask

  task automatic test_commit();
    msa_cfg_t pending;
    msa_cfg_t cfg;
    int       clamps;

    pending = msa_model_default_cfg();
    pending.triple = 1'b1;
    pending.height = 12'd100;
    pending.stagger = 6'd4;
    pending.stagger_vs = 4'd3;
    pending.ratio_vs = 16'h0800;
    cfg = msa_model_commit_count(pending, clamps);
    check("legal triple clamps", clamps, 0);
    check("legal triple kept", cfg.triple, 1);

    pending.ratio_vs = 16'h0400;
    cfg = msa_model_commit_count(pending, clamps);
    check("ratio_vs below ratio", cfg.ratio_vs, 16'h0800);
    check("ratio_vs below ratio clamps", clamps, 1);
    pending.ratio_vs = 16'h9000;
    cfg = msa_model_commit_count(pending, clamps);
    check("ratio_vs high", cfg.ratio_vs, 16'h8000);
    pending.ratio = 16'h0010;
    pending.ratio_vs = 16'h0050;
    cfg = msa_model_commit_count(pending, clamps);
    check("ratio_vs against the clamped ratio", cfg.ratio_vs, 16'h0080);
    check("ratio and ratio_vs clamps", clamps, 2);
    pending.ratio = 16'h0800;
    pending.ratio_vs = 16'h8000;

    pending.stagger_vs = 4'd0;
    cfg = msa_model_commit_count(pending, clamps);
    check("stagger_vs 0", cfg.stagger_vs, 1);
    check("stagger_vs 0 clamps", clamps, 1);
    pending.stagger_vs = 4'd12;
    cfg = msa_model_commit_count(pending, clamps);
    check("stagger_vs 12", cfg.stagger_vs, 8);
    pending.stagger = 6'd30;
    pending.stagger_vs = 4'd5;
    cfg = msa_model_commit_count(pending, clamps);
    check("D limited to 32", cfg.stagger_vs, 2);
    check("D limited to 32 triple", cfg.triple, 1);

    pending.stagger = 6'd32;
    pending.stagger_vs = 4'd8;
    cfg = msa_model_commit_count(pending, clamps);
    check("stagger 32 falls to dual", cfg.triple, 0);
    check("stagger 32 clamps", clamps, 1);

    pending.height = 12'd3;
    pending.stagger = 6'd2;
    pending.stagger_vs = 4'd1;
    cfg = msa_model_commit_count(pending, clamps);
    check("stagger H - 1 falls to dual", cfg.triple, 0);
    pending.stagger = 6'd1;
    pending.stagger_vs = 4'd8;
    cfg = msa_model_commit_count(pending, clamps);
    check("H 3 stagger 1", cfg.stagger_vs, 1);
    check("H 3 stagger 1 triple", cfg.triple, 1);

    // six clamps in one commit
    pending.ratio = 16'h0010;
    pending.width = 12'd4;
    pending.height = 12'd2;
    pending.stagger = 6'd0;
    pending.ratio_vs = 16'h0000;
    pending.stagger_vs = 4'd0;
    cfg = msa_model_commit_count(pending, clamps);
    check("six clamps", clamps, 6);
    check("six clamps stagger_vs", cfg.stagger_vs, 1);

    // dual and linear frames keep STAGGER_VS and RATIO_VS as written
    pending = msa_model_default_cfg();
    pending.stagger_vs = 4'd0;
    pending.ratio_vs = 16'h0000;
    cfg = msa_model_commit_count(pending, clamps);
    check("dual ignores the triple clamps", clamps, 0);
    pending.triple = 1'b1;
    pending.linear_force = 1'b1;
    cfg = msa_model_commit_count(pending, clamps);
    check("linear ignores the triple clamps", clamps, 0);
    check("linear keeps ratio_vs", cfg.ratio_vs, 0);
    sections++;
  endtask

  function automatic msa_cfg_t order_cfg(bit triple);
    msa_cfg_t cfg;
    cfg = msa_model_default_cfg();
    cfg.enable = 1'b1;
    cfg.triple = triple;
    cfg.height = 12'd6;
    cfg.stagger = 6'd2;
    cfg.stagger_vs = 4'd1;
    return cfg;
  endfunction

  task automatic test_order();
    msa_cfg_t         cfg;
    int               exposures[$];
    int               rows[$];
    msa_model_order_t result;

    // H 6, S 2, V 1: L0 L1 | S0 L2 | VS0 S1 L3 | VS1 S2 L4 | VS2 S3 L5 | VS3 S4 | VS4 S5 | VS5
    cfg = order_cfg(1'b1);
    msa_model_line_order(cfg, MSA_MODEL_TRIPLE, exposures, rows);
    check("triple order size", exposures.size(), 18);
    check("triple order", exposures == '{0, 0, 1, 0, 2, 1, 0, 2, 1, 0, 2, 1, 0, 2, 1, 2, 1, 2}, 1);
    check("triple rows", rows == '{0, 1, 0, 2, 0, 1, 3, 1, 2, 4, 2, 3, 5, 3, 4, 4, 5, 5}, 1);
    result = msa_model_order(cfg, exposures);
    check_order("triple", result, MSA_MODEL_TRIPLE, 0, 0, -1, 1, 0);
    check("triple kept", result.kept == '{6, 6, 6}, 1);

    // a line after completion is an extra row, and id 3 is an error even then
    exposures.push_back(2);
    result = msa_model_order(cfg, exposures);
    check_order("extra row", result, MSA_MODEL_TRIPLE, 0, 0, -1, 1, 1);
    exposures.push_back(3);
    result = msa_model_order(cfg, exposures);
    check_order("id 3 after completion", result, MSA_MODEL_TRIPLE, 0, 0, 19, 1, 1);

    // the long exposure alone runs linear and raises LINEAR only
    result = msa_model_order(cfg, '{0, 0, 0, 0, 0, 0});
    check_order("long only", result, MSA_MODEL_LINEAR, 1, 0, -1, 1, 0);
    result = msa_model_order(cfg, '{0, 0, 0, 1, 0, 0, 0});
    check_order("short after linear", result, MSA_MODEL_LINEAR, 1, 0, 3, 0, 0);

    // S1 in the place of VS0 runs dual; a very-short line then breaks the frame
    result = msa_model_order(cfg, '{0, 0, 1, 0, 1, 0, 1, 0, 1, 0, 1, 1});
    check_order("no very short", result, MSA_MODEL_DUAL, 0, 1, -1, 1, 0);
    result = msa_model_order(cfg, '{0, 0, 1, 0, 1, 0, 2, 1, 0});
    check_order("very short after dual", result, MSA_MODEL_DUAL, 0, 1, 6, 0, 0);

    // S1 in the place of L2 is an order error: one short line is counted, but two long lines, not
    // three, so the line is not in the place of very-short row 0
    result = msa_model_order(cfg, '{0, 0, 1, 1, 0, 2, 1});
    check_order("short in place of long", result, MSA_MODEL_TRIPLE, 0, 0, 3, 0, 0);

    // id 3 anywhere, and the first line counts as long whatever its id
    result = msa_model_order(cfg, '{3, 0, 1, 0, 3});
    check_order("id 3", result, MSA_MODEL_TRIPLE, 0, 0, 4, 0, 0);

    // a lost long line in the three-exposure part
    result = msa_model_order(cfg, '{0, 0, 1, 0, 2, 1, 2, 1, 0});
    check_order("lost long", result, MSA_MODEL_TRIPLE, 0, 0, 6, 0, 0);

    // dual and linear frames discard very-short lines without error
    cfg = order_cfg(1'b0);
    msa_model_line_order(order_cfg(1'b1), MSA_MODEL_TRIPLE, exposures, rows);
    result = msa_model_order(cfg, exposures);
    check_order("dual with very short", result, MSA_MODEL_DUAL, 0, 0, -1, 1, 0);
    cfg.linear_force = 1'b1;
    result = msa_model_order(cfg, exposures);
    check_order("linear with very short", result, MSA_MODEL_LINEAR, 0, 0, -1, 1, 0);
    sections++;
  endtask

  task automatic test_frame_and_stats();
    msa_cfg_t          cfg;
    msa_code_t         long_px[];
    msa_code_t         short_px[];
    msa_code_t         vshort_px[];
    logic [31:0]       beats[];
    longint            hist_long[MSA_MODEL_HIST_BINS];
    longint            hist_short[MSA_MODEL_HIST_BINS];
    longint            hist_vshort[MSA_MODEL_HIST_BINS];
    longint            zone_long[MSA_MODEL_ZONES];
    longint            zone_short[MSA_MODEL_ZONES];
    logic [1:0]        valid;

    // identity decode: a static unclipped frame with no motion passes L in a triple frame with LFM
    cfg = hand_cfg();
    cfg.lfm = 1'b1;
    cfg.motion_en = 1'b0;
    cfg.width = 12'd8;
    cfg.height = 12'd3;
    cfg.dec[0].shift = 4'd0;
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
    foreach (beats[i]) check($sformatf("static beat %0d", i), beats[i], {8'h40, 24'(100 + 7 * i)});

    // statistics: the very-short histogram counts in triple frames only
    vshort_px[5] = 12'd256;
    msa_model_stats3(cfg, 1'b0, 1'b1, long_px, short_px, vshort_px, hist_long, hist_short, hist_vshort, zone_long,
                     zone_short);
    check("vshort bin 0", hist_vshort[0], 2);
    check("vshort bin 128", hist_vshort[128], 1);
    check("vshort bin 64", hist_vshort[64], 1);
    msa_model_stats3(cfg, 1'b0, 1'b0, long_px, short_px, vshort_px, hist_long, hist_short, hist_vshort, zone_long,
                     zone_short);
    check("dual vshort bin 0", hist_vshort[0], 0);
    valid = msa_model_stats_valid(1'b1, MSA_MODEL_TRIPLE);
    check("valid triple", valid, 2'b11);
    check("valid dual", msa_model_stats_valid(1'b1, MSA_MODEL_DUAL), 2'b01);
    check("valid bad triple", msa_model_stats_valid(1'b0, MSA_MODEL_TRIPLE), 2'b00);
    check("bin without VS_VALID", msa_model_vshort_bin(2'b01, hist_long, 64), 0);
    sections++;
  endtask

  initial begin
    test_stage2();
    test_lfm();
    test_commit();
    test_order();
    test_frame_and_stats();
    $display("triple model self-test: %0d sections, %0d checks, %0d errors", sections, checks, errors);
    if (errors == 0 && sections == 5) $display("TEST PASSED");
    else $error("triple model self-test failed");
    $finish;
  end
endmodule
