module tb_model;
  import msa_pkg::*;
  import msa_model_pkg::*;

  localparam int WATCHDOG_CYCLES = 100_000;

  logic clk = 1'b0;
  int   errors = 0;
  int   checks = 0;
  int   sections = 0;
  bit   finished = 1'b0;

  always #5 clk = ~clk;

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $error("watchdog: the self-test did not finish in %0d cycles", WATCHDOG_CYCLES);
    $finish;
  end

  function automatic void check(input string what, input longint got, input longint expected);
    checks++;
    if (got !== expected) begin
      errors++;
      $error("%s: got %0d (0x%0h), expected %0d (0x%0h)", what, got, got, expected, expected);
    end
  endfunction

  function automatic void check_taps(input string what, input msa_tap3_t got, input msa_tap3_t expected);
    checks++;
    if (got !== expected) begin
      errors++;
      $error("%s: got %h, expected %h", what, got, expected);
    end
  endfunction

  // realistic 12-bit sensor companding, exact to 16 bits
  function automatic msa_cfg_t sensor_cfg();
    msa_cfg_t cfg;
    cfg = msa_model_default_cfg();
    cfg.dec_nseg = 5'd7;
    for (int i = 0; i < 7; i++) begin
      cfg.dec[i].start_code = (i == 0) ? 12'd0 : 12'(1024 + 512 * (i - 1));
      cfg.dec[i].start_value = (i == 0) ? 16'd0 : 16'(1024 << (i - 1));
      cfg.dec[i].shift = 4'(i);
    end
    return cfg;
  endfunction

  function automatic msa_tap3_t flat_taps(input msa_lin_t value);
    msa_tap3_t taps;
    for (int i = 0; i < 3; i++) begin
      for (int j = 0; j < 3; j++) taps[i][j] = value;
    end
    return taps;
  endfunction

  task automatic test_commit();
    msa_cfg_t pending;
    msa_cfg_t cfg;
    bit       cfg_err;

    pending = msa_model_default_cfg();
    cfg = msa_model_commit(pending, cfg_err);
    check("commit defaults error", cfg_err, 0);
    check("commit defaults unchanged", cfg == pending, 1);

    pending.ratio = 16'h0010;
    cfg = msa_model_commit(pending, cfg_err);
    check("ratio low", cfg.ratio, 16'h0080);
    check("ratio low error", cfg_err, 1);
    pending.ratio = 16'h9000;
    cfg = msa_model_commit(pending, cfg_err);
    check("ratio high", cfg.ratio, 16'h8000);
    check("ratio high error", cfg_err, 1);
    pending.ratio = 16'h8000;
    cfg = msa_model_commit(pending, cfg_err);
    check("ratio 256 kept", cfg.ratio, 16'h8000);
    check("ratio 256 no error", cfg_err, 0);

    pending = msa_model_default_cfg();
    pending.width = 12'd4000;
    cfg = msa_model_commit(pending, cfg_err);
    check("width high", cfg.width, 3840);
    check("width high error", cfg_err, 1);
    pending.width = 12'd100;
    cfg = msa_model_commit(pending, cfg_err);
    check("width rounded down", cfg.width, 96);
    check("width rounded error", cfg_err, 1);
    pending.width = 12'd0;
    cfg = msa_model_commit(pending, cfg_err);
    check("width low", cfg.width, 8);
    pending.width = 12'd64;
    cfg = msa_model_commit(pending, cfg_err);
    check("width 64 kept", cfg.width, 64);
    check("width 64 no error", cfg_err, 0);

    pending.height = 12'd2;
    cfg = msa_model_commit(pending, cfg_err);
    check("height low", cfg.height, 3);
    check("stagger limited by height", cfg.stagger, 2);
    check("height low error", cfg_err, 1);

    pending.height = 12'd10;
    pending.stagger = 6'd0;
    cfg = msa_model_commit(pending, cfg_err);
    check("stagger low", cfg.stagger, 1);
    check("stagger low error", cfg_err, 1);
    pending.stagger = 6'd40;
    pending.height = 12'd4095;
    cfg = msa_model_commit(pending, cfg_err);
    check("stagger high", cfg.stagger, 32);
    pending.stagger = 6'd32;
    pending.height = 12'd10;
    cfg = msa_model_commit(pending, cfg_err);
    check("stagger height - 1", cfg.stagger, 9);
    check("stagger height - 1 error", cfg_err, 1);
    pending.stagger = 6'd9;
    cfg = msa_model_commit(pending, cfg_err);
    check("stagger 9 of 10 rows", cfg.stagger, 9);
    check("stagger 9 of 10 no error", cfg_err, 0);

    cfg = msa_model_default_cfg();
    check("reset ratio", cfg.ratio, 16'h0800);
    check("reset clip lo", cfg.clip_lo, 16'hE000);
    check("reset clip hi", cfg.clip_hi, 16'hF000);
    check("reset clip gain", {cfg.clip_shift, cfg.clip_gain}, {5'd4, 16'd1});
    check("reset lean", cfg.lean_level, 16'h8000);
    check("reset k", {cfg.k_max, cfg.k_min}, {9'd256, 9'd64});
    check("reset stride", cfg.ref_stride, 24'h1E00);
    check("reset zone", {cfg.zone_height, cfg.zone_width}, {12'd270, 12'd480});
    check("reset nseg", {cfg.ref_nseg, cfg.enc_nseg, cfg.dec_nseg}, {5'd1, 5'd1, 5'd1});
    check("reset dec shift", cfg.dec[15].shift, 4);
    check("reset enc shift", cfg.enc[7].shift, 12);
    check("reset ref shift", cfg.refc[0].shift, 12);

    cfg = msa_model_reg_write(cfg, MSA_REG_MOT_PARAM, 32'h0308_0FEC);
    check("mot offset", $signed(cfg.mot_gain.offset), -20);
    check("mot gain", cfg.mot_gain.gain, 8);
    check("mot shift", cfg.mot_gain.shift, 3);
    cfg = msa_model_reg_write(cfg, 13'h188, 32'h0005_0123);
    check("enc seg 1 code", cfg.enc[1].start_code, 12'h123);
    check("enc seg 1 shift", cfg.enc[1].shift, 5);
    cfg = msa_model_reg_write(cfg, 13'h27C, 32'h0ABC_DEF1);
    check("ref seg 15 value", cfg.refc[15].start_value, 28'hABC_DEF1);
    cfg = msa_model_reg_write(cfg, 13'h06C, 32'hDEAD_BEEF);
    check("mot b 3", cfg.mot_b[3], 32'hDEAD_BEEF);
    sections++;
  endtask

  task automatic test_decode();
    msa_cfg_t cfg;
    cfg = sensor_cfg();

    // segments of the sensor curve
    check("decode 0", msa_model_decode(cfg, 12'd0, 2'd0), 0);
    check("decode 1023", msa_model_decode(cfg, 12'd1023, 2'd0), 1023);
    check("decode 1024", msa_model_decode(cfg, 12'd1024, 2'd0), 1024);
    check("decode 1025", msa_model_decode(cfg, 12'd1025, 2'd0), 1026);
    check("decode 1535", msa_model_decode(cfg, 12'd1535, 2'd0), 2046);
    check("decode 1536", msa_model_decode(cfg, 12'd1536, 2'd0), 2048);
    check("decode 3000", msa_model_decode(cfg, 12'd3000, 2'd0), 15232);
    check("decode 3584", msa_model_decode(cfg, 12'd3584, 2'd0), 32768);
    check("decode 4095", msa_model_decode(cfg, 12'd4095, 2'd0), 65472);

    // black level per channel, floor at zero
    cfg.black_level[0] = 16'd64;
    cfg.black_level[3] = 16'd2000;
    check("black 10 ch0", msa_model_decode(cfg, 12'd10, 2'd0), 0);
    check("black 64 ch0", msa_model_decode(cfg, 12'd64, 2'd0), 0);
    check("black 65 ch0", msa_model_decode(cfg, 12'd65, 2'd0), 1);
    check("black 1025 ch0", msa_model_decode(cfg, 12'd1025, 2'd0), 962);
    check("black 1025 ch1", msa_model_decode(cfg, 12'd1025, 2'd1), 1026);
    check("black 1025 ch3", msa_model_decode(cfg, 12'd1025, 2'd3), 0);
    check("black 1536 ch3", msa_model_decode(cfg, 12'd1536, 2'd3), 48);

    // saturation to 16 bits before black level
    cfg.dec[6].start_value = 16'd65000;
    cfg.dec[6].shift = 4'd4;
    check("decode sat", msa_model_decode(cfg, 12'd3684, 2'd1), 65535);
    check("decode sat black", msa_model_decode(cfg, 12'd3684, 2'd0), 65471);

    // segment count limits and the choice of the largest index
    cfg = sensor_cfg();
    cfg.dec[15].start_code = 12'd4000;
    cfg.dec[15].start_value = 16'd100;
    cfg.dec[15].shift = 4'd0;
    for (int i = 7; i < 15; i++) cfg.dec[i].start_code = 12'd4095;
    check("nseg 7 ignores seg 15", msa_model_decode(cfg, 12'd4001, 2'd0), 59456);
    cfg.dec_nseg = 5'd20;
    check("nseg 20 is 16", msa_model_decode(cfg, 12'd4001, 2'd0), 101);
    cfg.dec_nseg = 5'd0;
    check("nseg 0 is 1", msa_model_decode(cfg, 12'd4001, 2'd0), 4001);
    cfg.dec_nseg = 5'd1;
    cfg.dec[0].start_code = 12'd100;
    cfg.dec[0].start_value = 16'd7;
    check("below segment 0", msa_model_decode(cfg, 12'd50, 2'd0), 7);
    cfg.dec_nseg = 5'd2;
    cfg.dec[1].start_code = 12'd10;
    cfg.dec[1].start_value = 16'd500;
    cfg.dec[1].shift = 4'd1;
    check("unsorted table", msa_model_decode(cfg, 12'd200, 2'd0), 880);
    sections++;
  endtask

  task automatic test_encode();
    msa_cfg_t cfg;
    cfg = msa_model_default_cfg();

    // 12-bit encode, ties round up
    cfg.enc_nseg = 5'd2;
    cfg.enc[0].start_code = 12'd0;
    cfg.enc[0].start_value = 24'd0;
    cfg.enc[0].shift = 5'd4;
    cfg.enc[1].start_code = 12'd1000;
    cfg.enc[1].start_value = 24'd16000;
    cfg.enc[1].shift = 5'd8;
    check("enc 7", msa_model_encode12(cfg, 24'd7), 0);
    check("enc 8 tie", msa_model_encode12(cfg, 24'd8), 1);
    check("enc 23", msa_model_encode12(cfg, 24'd23), 1);
    check("enc 24 tie", msa_model_encode12(cfg, 24'd24), 2);
    check("enc 15999", msa_model_encode12(cfg, 24'd15999), 1000);
    check("enc 16127", msa_model_encode12(cfg, 24'd16127), 1000);
    check("enc 16128 tie", msa_model_encode12(cfg, 24'd16128), 1001);
    check("enc sat", msa_model_encode12(cfg, 24'hFF_FFFF), 4095);
    cfg.enc[1].shift = 5'd0;
    check("enc shift 0", msa_model_encode12(cfg, 24'd16005), 1005);
    cfg.enc_nseg = 5'd1;
    cfg.enc[0].shift = 5'd12;
    check("enc reset curve", msa_model_encode12(cfg, 24'h80_0800), 12'h801);
    check("enc reset curve below tie", msa_model_encode12(cfg, 24'h80_07FF), 12'h800);
    check("enc reset curve top", msa_model_encode12(cfg, 24'hFF_FFFF), 12'hFFF);

    // reference encode and decode
    cfg.ref_nseg = 5'd2;
    cfg.refc[0].start_code = 16'd0;
    cfg.refc[0].start_value = 28'd0;
    cfg.refc[0].shift = 5'd0;
    cfg.refc[1].start_code = 16'd1024;
    cfg.refc[1].start_value = 28'd1024;
    cfg.refc[1].shift = 5'd2;
    check("ref enc 1023", msa_model_encode_ref(cfg, 28'd1023), 1023);
    check("ref enc 1025", msa_model_encode_ref(cfg, 28'd1025), 1024);
    check("ref enc 1026 tie", msa_model_encode_ref(cfg, 28'd1026), 1025);
    check("ref enc sat", msa_model_encode_ref(cfg, 28'hFFF_FFFF), 16'hFFFF);
    check("ref dec 1025", msa_model_decode_ref(cfg, 16'd1025), 1028);
    check("ref dec 65535", msa_model_decode_ref(cfg, 16'hFFFF), 1024 + 64511 * 4);
    cfg.refc[1].shift = 5'd31;
    check("ref dec sat", msa_model_decode_ref(cfg, 16'd1025), 28'hFFF_FFFF);
    sections++;
  endtask

  task automatic test_log2q4();
    logic [47:0] value;
    check("log2q4 0", msa_model_log2q4(48'd0), 0);
    check("log2q4 1", msa_model_log2q4(48'd1), 0);
    check("log2q4 2", msa_model_log2q4(48'd2), 16);
    check("log2q4 3", msa_model_log2q4(48'd3), 24);
    check("log2q4 7", msa_model_log2q4(48'd7), 44);
    check("log2q4 16", msa_model_log2q4(48'd16), 64);
    check("log2q4 17", msa_model_log2q4(48'd17), 65);
    check("log2q4 31", msa_model_log2q4(48'd31), 79);
    check("log2q4 120", msa_model_log2q4(48'd120), 110);
    check("log2q4 1000", msa_model_log2q4(48'd1000), 159);
    check("log2q4 17000", msa_model_log2q4(48'd17000), 224);
    check("log2q4 ffff", msa_model_log2q4(48'hFFFF), 255);
    check("log2q4 2^47", msa_model_log2q4(48'h8000_0000_0000), 752);
    check("log2q4 3x2^46", msa_model_log2q4(48'hC000_0000_0000), 760);
    check("log2q4 all ones", msa_model_log2q4('1), 767);

    // the shared package helper must agree
    for (int i = 0; i < 2000; i++) begin
      value = {$urandom, $urandom} >> ($urandom_range(0, 63));
      check($sformatf("msa_log2q4 0x%0h", value), msa_log2q4(value), msa_model_log2q4(value));
    end
    sections++;
  endtask

  task automatic test_clip_and_short();
    msa_cfg_t cfg;
    cfg = msa_model_default_cfg();

    // default ramp 0xE000 to 0xF000, gain 1, shift 4
    check("clip at lo", msa_model_clip_weight(cfg, 16'hE000), 0);
    check("clip lo + 1", msa_model_clip_weight(cfg, 16'hE001), 0);
    check("clip lo + 16", msa_model_clip_weight(cfg, 16'hE010), 1);
    check("clip hi - 1", msa_model_clip_weight(cfg, 16'hEFFF), 255);
    check("clip at hi", msa_model_clip_weight(cfg, 16'hF000), 256);
    check("clip top", msa_model_clip_weight(cfg, 16'hFFFF), 256);
    check("clip zero", msa_model_clip_weight(cfg, 16'h0000), 0);
    cfg.clip_gain = 16'd3;
    check("clip gain 3 mid", msa_model_clip_weight(cfg, 16'hE000 + 16'd1000), 187);
    check("clip gain 3 limit", msa_model_clip_weight(cfg, 16'hE000 + 16'd2000), 256);
    cfg.clip_lo = 16'd1000;
    cfg.clip_hi = 16'd500;
    check("clip crossed hi wins", msa_model_clip_weight(cfg, 16'd700), 256);
    check("clip crossed below", msa_model_clip_weight(cfg, 16'd400), 0);

    // normalized short at the ratio limits
    cfg.ratio = 16'h0080;
    check("Sn r1 0", msa_model_norm_short(cfg, 16'd0), 0);
    check("Sn r1 1234", msa_model_norm_short(cfg, 16'd1234), 1234);
    check("Sn r1 max", msa_model_norm_short(cfg, 16'hFFFF), 65535);
    cfg.ratio = 16'h8000;
    check("Sn r256 1", msa_model_norm_short(cfg, 16'd1), 256);
    check("Sn r256 max", msa_model_norm_short(cfg, 16'hFFFF), 24'hFF_FF00);
    cfg.ratio = 16'h0800;
    check("Sn r16 100", msa_model_norm_short(cfg, 16'd100), 1600);
    cfg.ratio = 16'h00C1;
    check("Sn r1.508 1", msa_model_norm_short(cfg, 16'd1), 2);
    check("Sn r1.508 2", msa_model_norm_short(cfg, 16'd2), 3);
    check("Sn r1.508 3", msa_model_norm_short(cfg, 16'd3), 5);
    cfg.ratio = 16'h0040;
    check("Sn r0.5 tie", msa_model_norm_short(cfg, 16'd1), 1);
    sections++;
  endtask

  task automatic test_weight_and_merge();
    msa_tap3_t taps;

    // lean
    check("lean up", msa_model_lean(9'd100, 6'd32, 16'h8000, 16'h8000), 178);
    check("lean down", msa_model_lean(9'd100, 6'd32, 16'h7FFF, 16'h8000), 50);
    check("lean clipped", msa_model_lean(9'd256, 6'd63, 16'd0, 16'h8000), 256);
    check("lean up from 0", msa_model_lean(9'd0, 6'd63, 16'hFFFF, 16'h8000), 252);
    check("lean down from 0", msa_model_lean(9'd0, 6'd63, 16'd0, 16'h8000), 0);
    check("lean m 0", msa_model_lean(9'd77, 6'd0, 16'd0, 16'h8000), 77);
    check("lean down 255", msa_model_lean(9'd255, 6'd63, 16'd0, 16'h8000), 4);

    // merge
    check("merge w 0", msa_model_merge(16'd1234, 24'd99999, 9'd0), 1234);
    check("merge w 256", msa_model_merge(16'd1234, 24'd99999, 9'd256), 99999);
    check("merge w 128 tie", msa_model_merge(16'd1234, 24'd99999, 9'd128), 50617);
    check("merge w 256 max", msa_model_merge(16'hFFFF, 24'hFF_FFFF, 9'd256), 24'hFF_FFFF);
    check("merge w 1", msa_model_merge(16'd0, 24'd127, 9'd1), 0);
    check("merge w 1 up", msa_model_merge(16'd0, 24'd128, 9'd1), 1);

    // side byte
    check("side w 256", msa_model_side(9'd256, 9'd256, 6'd0, 1'b0, 1'b0), 8'h1F);
    check("side w 239", msa_model_side(9'd239, 9'd0, 6'd1, 1'b1, 1'b0), 8'h6E);
    check("side error", msa_model_side(9'd15, 9'd255, 6'd0, 1'b0, 1'b1), 8'h80);

    // binomial mean
    taps = {16'd9, 16'd8, 16'd7, 16'd6, 16'd5, 16'd4, 16'd3, 16'd2, 16'd1};
    check("mean 1..9", msa_model_mean(taps), 5);
    taps = '0;
    taps[1][1] = 16'd1;
    check("mean centre 1", msa_model_mean(taps), 0);
    taps[1][1] = 16'd2;
    check("mean centre 2 tie", msa_model_mean(taps), 1);
    taps = flat_taps(16'hFFFF);
    check("mean max", msa_model_mean(taps), 16'hFFFF);
    sections++;
  endtask

  task automatic test_pixel();
    msa_cfg_t         cfg;
    msa_model_pixel_t pixel;

    // flat long just above T_lo, short agrees
    cfg = msa_model_default_cfg();
    cfg.ratio = 16'h0800;
    pixel = msa_model_pixel(cfg, 1'b0, 2'd0, flat_taps(16'd57600), flat_taps(16'd3600));
    check("pixel a weight", pixel.weight, 16);
    check("pixel a value", pixel.value, 57600);
    check("pixel a side", pixel.side, 8'h01);

    // short slightly low, motion off
    pixel = msa_model_pixel(cfg, 1'b0, 2'd0, flat_taps(16'd57600), flat_taps(16'd3590));
    check("pixel b diff", pixel.motion_diff, 160);
    check("pixel b m", pixel.confidence, 0);
    check("pixel b value", pixel.value, 57590);

    // same with motion, leaning to the short
    cfg.motion_en = 1'b1;
    cfg.mot_b[0] = 32'd1000;
    cfg.mot_gain.offset = 12'sd9;
    cfg.mot_gain.gain = 8'd1;
    cfg.mot_gain.shift = 4'd1;
    pixel = msa_model_pixel(cfg, 1'b0, 2'd0, flat_taps(16'd57600), flat_taps(16'd3590));
    check("pixel c z", pixel.log_ratio, 73);
    check("pixel c m", pixel.confidence, 32);
    check("pixel c weight", pixel.weight, 136);
    check("pixel c value", pixel.value, 57515);
    check("pixel c side", pixel.side, 8'h28);

    // the noise model is per channel
    pixel = msa_model_pixel(cfg, 1'b0, 2'd1, flat_taps(16'd57600), flat_taps(16'd3590));
    check("pixel c ch1 z", pixel.log_ratio, 232);
    check("pixel c ch1 m", pixel.confidence, 63);

    // dark pixel leans to the long
    cfg.mot_b[0] = 32'd0;
    cfg.mot_a[0] = 24'd4352;
    cfg.mot_gain.offset = -12'sd20;
    cfg.mot_gain.gain = 8'd8;
    cfg.mot_gain.shift = 4'd2;
    cfg.clip_lo = 16'd0;
    cfg.clip_hi = 16'd2000;
    cfg.clip_gain = 16'd1;
    cfg.clip_shift = 5'd3;
    pixel = msa_model_pixel(cfg, 1'b0, 2'd0, flat_taps(16'd1000), flat_taps(16'd70));
    check("pixel d xSn", pixel.mean_short_norm, 1120);
    check("pixel d v", pixel.noise_var, 17000);
    check("pixel d z", pixel.log_ratio, -4);
    check("pixel d m", pixel.confidence, 32);
    check("pixel d c", pixel.clip_weight, 125);
    check("pixel d weight", pixel.weight, 63);
    check("pixel d value", pixel.value, 1030);
    cfg.mot_gain.offset = 12'sd0;
    pixel = msa_model_pixel(cfg, 1'b0, 2'd0, flat_taps(16'd1000), flat_taps(16'd70));
    check("pixel d negative t", pixel.confidence, 0);
    cfg.mot_gain.offset = -12'sd2000;
    cfg.mot_gain.gain = 8'd255;
    pixel = msa_model_pixel(cfg, 1'b0, 2'd0, flat_taps(16'd1000), flat_taps(16'd70));
    check("pixel d m limit", pixel.confidence, 63);
    pixel = msa_model_pixel(cfg, 1'b0, 2'd0, flat_taps(16'd2000), flat_taps(16'd125));
    check("pixel d zero diff", pixel.confidence, 0);
    cfg.motion_en = 1'b0;
    pixel = msa_model_pixel(cfg, 1'b0, 2'd0, flat_taps(16'd1000), flat_taps(16'd70));
    check("pixel d motion off", pixel.confidence, 0);

    // clipped neighbour forces the short
    cfg = msa_model_default_cfg();
    cfg.ratio = 16'h8000;
    cfg.motion_en = 1'b1;
    cfg.mot_gain.offset = -12'sd2000;
    cfg.mot_gain.gain = 8'd255;
    begin
      msa_tap3_t taps;
      taps = flat_taps(16'd100);
      taps[2][0] = 16'hF000;
      pixel = msa_model_pixel(cfg, 1'b0, 2'd0, taps, flat_taps(16'd3));
      check("pixel e weight", pixel.weight, 256);
      check("pixel e value", pixel.value, 768);
      check("pixel e side", pixel.side, 8'h3F);
      pixel = msa_model_pixel(cfg, 1'b1, 2'd0, taps, flat_taps(16'd3));
      check("pixel e linear value", pixel.value, 100);
      check("pixel e linear side", pixel.side, 8'h10);
    end
    sections++;
  endtask

  task automatic test_tnr();
    msa_cfg_t       cfg;
    msa_model_tnr_t result;

    cfg = msa_model_default_cfg();
    cfg.refc[0].shift = 5'd0;
    cfg.tnr_b = 32'd100;
    cfg.tnr_gain.offset = 12'sd41;
    cfg.tnr_gain.gain = 8'd2;
    cfg.tnr_gain.shift = 4'd1;
    cfg.k_min = 9'd0;
    cfg.k_max = 9'd256;

    result = msa_model_tnr_pixel(cfg, 24'd1100, 16'd16000, 1'b1);
    check("tnr k", result.gain, 64);
    check("tnr out4", result.value4, 16400);
    check("tnr out", result.value, 1025);
    check("tnr ref", result.ref_code, 16400);
    check("tnr bypass", result.bypass, 0);

    // equal input takes K_MIN
    cfg.k_min = 9'd64;
    result = msa_model_tnr_pixel(cfg, 24'd1000, 16'd16000, 1'b1);
    check("tnr zero diff k", result.gain, 64);
    check("tnr zero diff out", result.value, 1000);

    // K_MAX
    cfg.k_max = 9'd200;
    cfg.tnr_gain.gain = 8'd255;
    result = msa_model_tnr_pixel(cfg, 24'd3000, 16'd16000, 1'b1);
    check("tnr k max", result.gain, 200);

    // half to even on the stream, half up on the reference
    cfg.k_min = 9'd128;
    cfg.k_max = 9'd128;
    result = msa_model_tnr_pixel(cfg, 24'd2, 16'd16, 1'b1);
    check("tnr 1.5", result.value, 2);
    result = msa_model_tnr_pixel(cfg, 24'd3, 16'd32, 1'b1);
    check("tnr 2.5", result.value, 2);
    check("tnr 2.5 out4", result.value4, 40);
    result = msa_model_tnr_pixel(cfg, 24'd0, 16'd16, 1'b1);
    check("tnr 0.5", result.value, 0);
    result = msa_model_tnr_pixel(cfg, 24'd4, 16'd48, 1'b1);
    check("tnr 3.5", result.value, 4);
    result = msa_model_tnr_pixel(cfg, 24'd0, 16'd1, 1'b1);
    check("tnr out4 tie", result.value4, 1);
    check("tnr 1/32", result.value, 0);

    // k 256 passes the value
    cfg.k_min = 9'd256;
    cfg.k_max = 9'd256;
    result = msa_model_tnr_pixel(cfg, 24'd123457, 16'd9, 1'b1);
    check("tnr k 256", result.value, 123457);

    // saturation at 24 bits
    cfg.k_min = 9'd0;
    cfg.k_max = 9'd0;
    cfg.refc[0].shift = 5'd16;
    result = msa_model_tnr_pixel(cfg, 24'hFF_FFFF, 16'hFFFF, 1'b1);
    check("tnr sat out4", result.value4, 28'hFFF_FFFF);
    check("tnr sat out", result.value, 24'hFF_FFFF);

    // not filtered
    cfg.refc[0].shift = 5'd4;
    result = msa_model_tnr_pixel(cfg, 24'd1000, 16'd5, 1'b0);
    check("tnr bypass value", result.value, 1000);
    check("tnr bypass flag", result.bypass, 1);
    check("tnr bypass ref", result.ref_code, 1000);
    sections++;
  endtask

  task automatic test_ramp_bound();
    msa_cfg_t cfg;
    cfg = msa_model_default_cfg();
    check("ramp E 64", msa_model_ramp_bound(cfg, 64), 2);
    check("ramp E 256", msa_model_ramp_bound(cfg, 256), 17);
    check("ramp E 16", msa_model_ramp_bound(cfg, 16), 1);
    check("ramp E 0", msa_model_ramp_bound(cfg, 0), 0);
    cfg.clip_lo = 16'd1000;
    cfg.clip_hi = 16'd1128;
    check("ramp E 256 W 128", msa_model_ramp_bound(cfg, 256), 513);
    sections++;
  endtask

  // 8x3 frame with lin = 100 row + col + 1 and an identity decode
  task automatic test_border();
    msa_cfg_t         cfg;
    msa_code_t        long_px[];
    msa_code_t        short_px[];
    msa_lin_t         lin[];
    logic [31:0]      beats[];
    msa_tap3_t        taps;
    msa_model_pixel_t pixel;

    cfg = msa_model_default_cfg();
    cfg.width = 12'd8;
    cfg.height = 12'd3;
    cfg.stagger = 6'd1;
    cfg.dec[0].shift = 4'd0;
    cfg.clip_lo = 16'd0;
    cfg.clip_hi = 16'hFFFF;
    cfg.clip_gain = 16'd1;
    cfg.clip_shift = 5'd0;
    long_px = new[24];
    short_px = new[24];
    foreach (long_px[i]) begin
      long_px[i] = 12'(100 * (i / 8) + i % 8 + 1);
      short_px[i] = '0;
    end
    msa_model_decode_frame(cfg, long_px, lin);

    taps = msa_model_taps(lin, 8, 3, 0, 0);
    check_taps("taps (0,0)", taps, {16'd203, 16'd201, 16'd203, 16'd3, 16'd1, 16'd3, 16'd203, 16'd201, 16'd203});
    taps = msa_model_taps(lin, 8, 3, 1, 7);
    check_taps("taps (1,7)", taps, {16'd106, 16'd108, 16'd106, 16'd106, 16'd108, 16'd106, 16'd106, 16'd108, 16'd106});
    taps = msa_model_taps(lin, 8, 3, 2, 6);
    check_taps("taps (2,6)", taps, {16'd7, 16'd7, 16'd5, 16'd207, 16'd207, 16'd205, 16'd7, 16'd7, 16'd5});
    taps = msa_model_taps(lin, 8, 3, 1, 1);
    check_taps("taps (1,1)", taps, {16'd104, 16'd102, 16'd102, 16'd104, 16'd102, 16'd102, 16'd104, 16'd102, 16'd102});
    taps = msa_model_taps(lin, 8, 3, 0, 3);
    check_taps("taps (0,3)", taps, {16'd206, 16'd204, 16'd202, 16'd6, 16'd4, 16'd2, 16'd206, 16'd204, 16'd202});

    // front frame: c = M, Sn = 0, so value = ((256 - M) L + 128) >> 8
    msa_model_frame(cfg, 1'b1, 1'b0, long_px, short_px, beats);
    check("frame size", beats.size(), 24);
    check("beat (0,0)", beats[0], 32'h4C00_0000);
    check("beat (0,3)", beats[3], 32'h4C00_0001);
    check("beat (1,7)", beats[15], 32'h4600_003E);
    check("beat (2,6)", beats[22], 32'h4C00_0028);

    // the frame gather agrees with the tap helper everywhere
    for (int row = 0; row < 3; row++) begin
      for (int col = 0; col < 8; col++) begin
        pixel = msa_model_pixel(cfg, 1'b0, msa_model_channel(cfg, row, col), msa_model_taps(lin, 8, 3, row, col),
                                '0);
        check($sformatf("frame pixel (%0d,%0d)", row, col), beats[row*8+col], {pixel.side | 8'h40, pixel.value});
      end
    end

    // companion frame with an identity encode and a clipped corner
    cfg.enc[0].shift = 5'd0;
    cfg.clip_hi = 16'd201;
    msa_model_frame(cfg, 1'b0, 1'b0, long_px, short_px, beats);
    check("companion (0,0)", beats[0], 32'h0000_1000);
    check("companion (1,7)", beats[15], 32'h0000_003E);
    check("companion (1,0)", beats[8], 32'h0000_003C);

    // linear front frame passes the centre long value
    msa_model_frame(cfg, 1'b1, 1'b1, long_px, short_px, beats);
    check("linear (1,4)", beats[12], 32'h4000_0069);
    check("linear (2,6)", beats[22], 32'h5000_00CF);
    sections++;
  endtask

  task automatic test_stats();
    msa_cfg_t  cfg;
    msa_code_t long_px[];
    msa_code_t short_px[];
    longint    hist_long[MSA_MODEL_HIST_BINS];
    longint    hist_short[MSA_MODEL_HIST_BINS];
    longint    zone_long[MSA_MODEL_ZONES];
    longint    zone_short[MSA_MODEL_ZONES];
    longint    total;

    cfg = msa_model_default_cfg();
    cfg.width = 12'd8;
    cfg.height = 12'd3;
    cfg.zone_width = 12'd4;
    cfg.zone_height = 12'd2;
    long_px = new[24];
    short_px = new[24];
    foreach (long_px[i]) begin
      long_px[i] = 12'd1;
      short_px[i] = 12'd0;
    end
    long_px[0] = 12'hF00;
    short_px[13] = 12'hF00;

    msa_model_stats(cfg, 1'b0, long_px, short_px, hist_long, hist_short, zone_long, zone_short);
    check("hist long 64", hist_long[64], 23);
    check("hist long 254", hist_long[254], 1);
    check("hist short 0", hist_short[0], 23);
    check("hist short 254", hist_short[254], 1);
    check("zone long 0", zone_long[0], 2);
    check("zone long 8", zone_long[8], 2);
    check("zone short 1", zone_short[1], 1);
    total = 0;
    foreach (zone_long[i]) total += zone_long[i];
    check("zone long total", total, 4);
    total = 0;
    foreach (zone_short[i]) total += zone_short[i];
    check("zone short total", total, 1);

    msa_model_stats(cfg, 1'b1, long_px, short_px, hist_long, hist_short, zone_long, zone_short);
    check("linear hist long 64", hist_long[64], 23);
    total = 0;
    foreach (hist_short[i]) total += hist_short[i];
    check("linear hist short empty", total, 0);

    check("zone beyond grid", msa_model_zone(cfg, 50, 100), 63);
    check("zone (3,5)", msa_model_zone(cfg, 3, 5), 9);
    sections++;
  endtask


  function automatic bit read_codes(input string path, input int width, input int height,
                                    output logic [31:0] values[]);
    int file_width;
    int file_height;
    if (!msa_model_read_hex(path, file_width, file_height, values)) return 1'b0;
    if (file_width != width || file_height != height) begin
      $error("%s: %0dx%0d values, expected %0dx%0d", path, file_width, file_height, width, height);
      return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic bit read_config(input string path, output msa_cfg_t cfg);
    msa_cfg_t pending;
    bit       cfg_err;
    int       count;
    count = msa_model_read_registers(path, msa_model_default_cfg(), pending);
    cfg = msa_model_commit(pending, cfg_err);
    if (count <= 0 || cfg_err) begin
      $error("%s: %0d register lines, clamp %0d", path, count, cfg_err);
      return 1'b0;
    end
    return 1'b1;
  endfunction

  // one scene of the double model: accuracy bound on static scenes, exact where the double is exact
  task automatic check_scene(input string folder, input string name, input string kind);
    msa_cfg_t         cfg;
    logic [31:0]      long_words[];
    logic [31:0]      short_words[];
    logic [31:0]      expected[];
    msa_lin_t         long_lin[];
    msa_lin_t         short_lin[];
    msa_tap3_t        taps_long;
    msa_tap3_t        taps_short;
    msa_model_pixel_t pixel;
    int               width;
    int               height;
    int               index;
    int               outside;
    int               exact;
    int               clipped;
    logic [23:0]      values[];
    longint           error_q8;
    longint           worst_q8;
    real              limit;

    if (!read_config({folder, "/", name, ".cfg"}, cfg)) begin
      errors++;
      return;
    end
    width = int'(cfg.width);
    height = int'(cfg.height);
    if (!read_codes({folder, "/", name, ".long.hex"}, width, height, long_words) ||
        !read_codes({folder, "/", name, ".short.hex"}, width, height, short_words) ||
        !read_codes({folder, "/", name, ".expect.hex"}, width, height, expected)) begin
      errors++;
      return;
    end

    long_lin = new[width * height];
    short_lin = new[width * height];
    for (int row = 0; row < height; row++) begin
      for (int col = 0; col < width; col++) begin
        index = row * width + col;
        long_lin[index] = msa_model_decode(cfg, long_words[index][11:0], msa_model_channel(cfg, row, col));
        short_lin[index] = msa_model_decode(cfg, short_words[index][11:0], msa_model_channel(cfg, row, col));
      end
    end

    values = new[width * height];
    outside = 0;
    worst_q8 = 0;
    exact = 0;
    clipped = 0;
    for (int row = 0; row < height; row++) begin
      for (int col = 0; col < width; col++) begin
        for (int i = 0; i < 3; i++) begin
          for (int j = 0; j < 3; j++) begin
            index = msa_model_mirror(row + 2 * i - 2, height) * width + msa_model_mirror(col + 2 * j - 2, width);
            taps_long[i][j] = long_lin[index];
            taps_short[i][j] = short_lin[index];
          end
        end
        pixel = msa_model_pixel(cfg, cfg.linear_force, msa_model_channel(cfg, row, col), taps_long, taps_short);
        index = row * width + col;
        values[index] = pixel.value;
        error_q8 = longint'(pixel.value) * 256 - longint'(expected[index]);
        if (error_q8 < 0) error_q8 = -error_q8;
        limit = real'(expected[index]) / 4096.0;
        if (limit < 256.0) limit = 256.0;
        if (error_q8 > worst_q8) worst_q8 = error_q8;

        if (kind == "static" && real'(error_q8) > limit) begin
          outside++;
          if (outside <= 20) begin
            $display("%s (%0d,%0d): model %0d, double %.3f", name, row, col, pixel.value,
                     real'(expected[index]) / 256.0);
          end
        end
        // below T_lo the double's clip weight is exactly zero as well
        if (kind == "static" && pixel.clip_max <= cfg.clip_lo && pixel.confidence == 0) begin
          exact++;
          check($sformatf("%s (%0d,%0d) unclipped", name, row, col), longint'(pixel.value) * 256,
                expected[index]);
        end
        if (pixel.clip_weight == 256) begin
          clipped++;
          checks++;
          if (error_q8 > 128) begin
            errors++;
            $error("%s (%0d,%0d): clipped pixel %0d, double %.3f", name, row, col, pixel.value,
                   real'(expected[index]) / 256.0);
          end
        end
      end
    end

    // at most 0.1% of pixels outside the bound
    if (kind == "static") begin
      checks++;
      if (outside * 1000 > width * height) begin
        errors++;
        $error("%s: %0d of %0d pixels outside the accuracy bound", name, outside, width * height);
      end
    end
    if (kind == "static" && (name.substr(0, 5) == "ramp_h" || name.substr(0, 10) == "unit_ramp_h")) begin
      check_ramp(name, cfg, values);
    end
    $display("%s: %0dx%0d %s, %0d outside the bound, largest difference %.3f LSB, %0d exact, %0d clipped",
             name, width, height, kind, outside, real'(worst_q8) / 256.0, exact, clipped);
  endtask

  // short step at the clip level in long LSB, the larger of the steps at T_lo and T_hi
  function automatic int clip_short_step(input msa_cfg_t cfg);
    longint level;
    int     step;
    int     largest;
    largest = 0;
    for (int k = 0; k < 2; k++) begin
      level = (k == 0) ? longint'(cfg.clip_lo) : longint'(cfg.clip_hi);
      level = level * 128 / longint'(cfg.ratio) + longint'(cfg.black_level[0]);
      step = 1;
      for (int i = 0; i < msa_model_nseg(cfg.dec_nseg); i++) begin
        if (longint'(cfg.dec[i].start_value) <= level) step = 1 << cfg.dec[i].shift;
      end
      if (step > largest) largest = step;
    end
    return largest * int'(cfg.ratio) / 128;
  endfunction

  // monotone ramp invariant along each row, per colour
  task automatic check_ramp(input string name, input msa_cfg_t cfg, input logic [23:0] values[]);
    int     width;
    int     bound;
    int     worst;
    longint highest[2];
    longint drop;
    width = int'(cfg.width);
    bound = msa_model_ramp_bound(cfg, clip_short_step(cfg));
    worst = 0;
    for (int row = 0; row < int'(cfg.height); row++) begin
      highest = '{0, 0};
      for (int col = 0; col < width; col++) begin
        drop = highest[col%2] - longint'(values[row*width+col]);
        if (drop > worst) worst = int'(drop);
        if (values[row*width+col] > highest[col%2]) highest[col%2] = values[row*width+col];
      end
    end
    check($sformatf("%s ramp drop within %0d", name, bound), worst <= bound, 1);
    $display("%s: short step %0d long LSB at the clip level, ramp bound %0d, largest drop %0d", name,
             clip_short_step(cfg), bound, worst);
  endtask

  task automatic test_double();
    string folder;
    string name;
    string kind;
    int    fd;
    int    ratio;
    int    width;
    int    height;
    int    scenes;
    if (!$value$plusargs("scenes=%s", folder)) folder = "dv/tests/cases/model";
    fd = $fopen({folder, "/scenes.txt"}, "r");
    if (fd == 0) begin
      errors++;
      $error("cannot open %s/scenes.txt", folder);
      return;
    end
    scenes = 0;
    while ($fscanf(fd, "%s %s %d %d %d", name, kind, ratio, width, height) == 5) begin
      check_scene(folder, name, kind);
      scenes++;
    end
    $fclose(fd);
    check("double scenes read", scenes > 0, 1);
    sections++;
  endtask

  initial begin
    test_commit();
    @(posedge clk);
    test_decode();
    @(posedge clk);
    test_encode();
    @(posedge clk);
    test_log2q4();
    @(posedge clk);
    test_clip_and_short();
    @(posedge clk);
    test_weight_and_merge();
    @(posedge clk);
    test_pixel();
    @(posedge clk);
    test_tnr();
    @(posedge clk);
    test_ramp_bound();
    @(posedge clk);
    test_border();
    @(posedge clk);
    test_stats();
    @(posedge clk);
    test_double();
    @(posedge clk);

    $display("model self-test: %0d sections, %0d checks, %0d errors", sections, checks, errors);
    if (errors == 0 && sections == 12) $display("TEST PASSED");
    else $error("model self-test failed");
    $finish;
  end

endmodule
