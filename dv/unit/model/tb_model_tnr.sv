module tb_model_tnr;
  import msa_pkg::*;
  import msa_model_pkg::*;

  int    errors = 0;
  int    checks = 0;
  int    sections = 0;
  string part;

  function automatic void check(input string what, input longint got, input longint expected);
    checks++;
    if (got !== expected) begin
      errors++;
      $error("%s: got %0d (0x%0h), expected %0d (0x%0h)", what, got, got, expected, expected);
    end
  endfunction

  // reference decode (code << 4), noise model 1.6 x + 16, TNR_PARAM offset -20, gain 3, shift 1
  function automatic msa_cfg_t filter_cfg();
    msa_cfg_t cfg;
    cfg = msa_model_default_cfg();
    cfg.enable = 1'b1;
    cfg.tnr_en = 1'b1;
    cfg.refc[0].shift = 5'd4;
    cfg.tnr_a = 24'd410;
    cfg.tnr_b = 32'd16;
    cfg.tnr_gain.offset = -12'sd20;
    cfg.tnr_gain.gain = 8'd3;
    cfg.tnr_gain.shift = 4'd1;
    cfg.k_min = 9'd0;
    cfg.k_max = 9'd256;
    return cfg;
  endfunction

  task automatic check_pixel(input string what, input msa_cfg_t cfg, input int value, input int prev_code,
                             input int gain, input int out4, input int out, input int ref_code);
    msa_model_tnr_t result;
    result = msa_model_tnr_pixel(cfg, 24'(value), 16'(prev_code), 1'b1);
    check({what, " k"}, result.gain, gain);
    check({what, " out4"}, result.value4, out4);
    check({what, " out"}, result.value, out);
    check({what, " ref"}, result.ref_code, ref_code);
    check({what, " bypass"}, result.bypass, 0);
  endtask

  // single pixels worked from the arithmetic of the temporal filter
  task automatic test_pixel();
    msa_cfg_t cfg;

    // identity noise model (TNR_A 1.0, TNR_B 0), g = z, reference decode code << 4
    cfg = filter_cfg();
    cfg.tnr_a = 24'd256;
    cfg.tnr_b = 32'd0;
    cfg.tnr_gain.offset = 12'sd0;
    cfg.tnr_gain.gain = 8'd1;
    cfg.tnr_gain.shift = 4'd0;

    // cur4 17600, prev 16000, d 100, v 1000, z = 2 x 105 - 159 = 51, k 51
    // P = 205 x 16000 + 51 x 17600 = 4177600, out4 = 4177728 >> 8 = 16319
    // out = 4177600 / 4096 = 1019.92 -> 1020, ref = (16319 + 8) >> 4 = 1020
    check_pixel("plain", cfg, 1100, 1000, 51, 16319, 1020, 1020);

    // same pixel with K_MIN 200 above K_MAX 100: max(51, 200) = 200, then K_MAX wins, k 100
    // P = 156 x 16000 + 100 x 17600 = 4256000, out4 16625, out 1039.06 -> 1039, ref 16633 >> 4 = 1039
    cfg.k_min = 9'd200;
    cfg.k_max = 9'd100;
    check_pixel("k_min above k_max", cfg, 1100, 1000, 100, 16625, 1039, 1039);

    // g below K_MIN 0: cur4 16000, prev 16016, d 1, z = 0 - 159, k 0, out = prev = 1001 exactly
    cfg.k_min = 9'd0;
    cfg.k_max = 9'd256;
    check_pixel("negative g", cfg, 1000, 1001, 0, 16016, 1001, 1001);

    // k limited to 256: value 123457 over prev 0, v 0, z = 2 x 270, g = 540 x 255 far above K_MAX 511
    // out = value, out4 = cur4 1975312, ref (1975312 + 8) >> 4 = 123457 saturates to 65535
    cfg.k_max = 9'd511;
    cfg.tnr_gain.gain = 8'd255;
    check_pixel("k limited to 256", cfg, 123457, 0, 256, 1975312, 123457, 65535);

    // d = 0 takes K_MIN although the 24.4 values differ: identity reference curve, cur4 16000,
    // prev 16010, d = 10 >> 4 = 0. The offset -2048 with gain 255 would give k = K_MAX from z alone.
    // P = 224 x 16010 + 32 x 16000 = 4098240, out4 16009, out 1000.55 -> 1001, ref 16009
    cfg.refc[0].shift = 5'd0;
    cfg.tnr_gain.offset = -12'sd2048;
    cfg.k_min = 9'd32;
    cfg.k_max = 9'd256;
    check_pixel("zero d", cfg, 1000, 16010, 32, 16009, 1001, 16009);

    // d = 0 with K_MIN 300 and K_MAX 400: min(300, 400, 256) = 256, out = value
    cfg.k_min = 9'd300;
    cfg.k_max = 9'd400;
    check_pixel("zero d k_min above 256", cfg, 1000, 16010, 256, 16000, 1000, 16000);

    // half to even at k 128: out = (prev + 16 value) / 32, out4 = (prev + 16 value + 1) >> 1
    cfg.k_min = 9'd128;
    cfg.k_max = 9'd128;
    check_pixel("1000.5 to even", cfg, 1000, 16016, 128, 16008, 1000, 16008);
    check_pixel("1001.5 to even", cfg, 1001, 16032, 128, 16024, 1002, 16024);
    check_pixel("1000.53 up", cfg, 1000, 16017, 128, 16009, 1001, 16009);

    // out saturates at 24 bits: prev 2^28 - 1 from a saturated decode, cur4 2^28 - 16, k 64
    // P = 192 (2^28 - 1) + 64 (2^28 - 16) = 2^36 - 1216, out = 2^24 - 0.30 -> 2^24 -> 2^24 - 1
    // out4 = (2^36 - 1088) >> 8 = 2^28 - 5, ref = (2^28 - 5 + 2^15) >> 16 = 4096
    cfg.refc[0].shift = 5'd16;
    cfg.k_min = 9'd64;
    cfg.k_max = 9'd64;
    check_pixel("saturation", cfg, 24'hFF_FFFF, 16'hFFFF, 64, 28'hFFF_FFFB, 24'hFF_FFFF, 4096);

    // programmed noise model: cur4 16000, prev 17600, d 100, v = (410 x 1100 >> 8) + 16 = 1777
    // z = 210 - 171 = 39, g = ((39 + 20) x 3) >> 1 = 88, P = 168 x 17600 + 88 x 16000 = 4364800
    // out4 17050, out 1065.63 -> 1066, ref (17050 + 8) >> 4 = 1066
    cfg = filter_cfg();
    check_pixel("noise model", cfg, 1000, 1100, 88, 17050, 1066, 1066);

    // v to its full 41 bits: TNR_A 2^24 - 1, TNR_B 2^32 - 1, decode code << 12, prev = 0xF000 << 12
    // v = ((2^24 - 1) x (2^24 - 2^12) >> 8) + 2^32 - 1 = 1035087056895, LOG2Q4 = 16 x 39 + 14 = 638
    // cur4 2^27, d = 0x700000, LOG2Q4 = 16 x 22 + 12 = 364, z = 728 - 638 = 90, k 90
    // P = 166 x 0xF000000 + 90 x 2^27 = 53854863360, out4 = P >> 8 = 210370560, out = P >> 12 = 13148160
    // ref = (210370560 + 2048) >> 12 = 51360
    cfg.tnr_a = 24'hFF_FFFF;
    cfg.tnr_b = 32'hFFFF_FFFF;
    cfg.tnr_gain.offset = 12'sd0;
    cfg.tnr_gain.gain = 8'd1;
    cfg.tnr_gain.shift = 4'd0;
    cfg.refc[0].shift = 5'd12;
    check_pixel("wide noise model", cfg, 24'h80_0000, 16'hF000, 90, 210370560, 13148160, 51360);
    sections++;
  endtask

  // reference curve segments, picked by START_VALUE to encode and by START_CODE to decode
  task automatic test_curve_arithmetic();
    msa_cfg_t cfg;
    cfg = msa_model_default_cfg();
    cfg.ref_nseg = 5'd3;
    cfg.refc[0] = '{start_code: 16'd0, start_value: 28'd0, shift: 5'd0};
    cfg.refc[1] = '{start_code: 16'd1024, start_value: 28'd1024, shift: 5'd5};
    cfg.refc[2] = '{start_code: 16'd1056, start_value: 28'd2048, shift: 5'd6};

    // encode: code = START_CODE + ((y - START_VALUE + half) >> SHIFT), ties up
    check("enc 1023", msa_model_encode_ref(cfg, 28'd1023), 1023);
    check("enc 1039", msa_model_encode_ref(cfg, 28'd1039), 1024);
    check("enc 1040 tie", msa_model_encode_ref(cfg, 28'd1040), 1025);
    check("enc 2047 end of segment 1", msa_model_encode_ref(cfg, 28'd2047), 1056);
    check("enc 2079", msa_model_encode_ref(cfg, 28'd2079), 1056);
    check("enc 2080 tie", msa_model_encode_ref(cfg, 28'd2080), 1057);

    // decode: 1055 is segment 1 (1024 + 31 x 32 = 2016), 65535 is 2048 + 64479 x 64 = 4128704
    check("dec 1055", msa_model_decode_ref(cfg, 16'd1055), 2016);
    check("dec 1056", msa_model_decode_ref(cfg, 16'd1056), 2048);
    check("dec 1057", msa_model_decode_ref(cfg, 16'd1057), 2112);
    check("dec 65535", msa_model_decode_ref(cfg, 16'hFFFF), 4128704);

    // PWL_NSEG.REF 0 acts as 1: segment 0 alone, code = y
    cfg.ref_nseg = 5'd0;
    check("nseg 0 enc", msa_model_encode_ref(cfg, 28'd5000), 5000);
    check("nseg 0 dec", msa_model_decode_ref(cfg, 16'd5000), 5000);

    // PWL_NSEG.REF 31 acts as 16: entries 3 to 15 keep their reset value (start 0, shift 12) and
    // entry 15 wins as the last index, (5000 + 2048) >> 12 = 1
    cfg.ref_nseg = 5'd31;
    check("nseg 31 enc", msa_model_encode_ref(cfg, 28'd5000), 1);
    check("nseg 31 dec", msa_model_decode_ref(cfg, 16'd1), 4096);
    sections++;
  endtask

  // frame of nine pixels under filter_cfg, worked as above
  task automatic test_frame();
    msa_cfg_t    cfg;
    logic [31:0] merged[];
    logic [15:0] prev_ref[];
    logic [15:0] empty_ref[];
    logic [31:0] beats[];
    logic [15:0] ref_out[];
    int          value[9] = '{1000, 1000, 5000, 0, 70000, 1000, 1234, 0, 3};
    int          prev[9] = '{1100, 1000, 1000, 500, 65000, 1001, 77, 500, 2};
    logic [7:0]  side[9] = '{8'h5A, 8'h4F, 8'h70, 8'h40, 8'h43, 8'h44, 8'h41, 8'hC0, 8'h05};

    // filtered results
    //   0: k 88 as in the noise model case
    //   1: d 0, K_MIN 0, out = prev
    //   2: d 4000, v 1617, z = 2 x 187 - 170 = 204, g 336, k 256, out = value
    //   3: d 500, v 816, z = 286 - 153 = 133, g 229, P = 27 x 8000 = 216000, out4 844, out 52.7 -> 53
    //   4: d 5000, v 104117, z = 390 - 265 = 125, g 217, P = 39 x 1040000 + 217 x 1120000 = 283600000,
    //      out 69238.3 -> 69238, out4 1107813, ref beyond 16 bits -> 65535
    //   5: d 1, z negative, k 0, out = prev 1001
    //   6: d 1157, v 139, k 256, out 1234
    //   7: as pixel 3, ERROR kept
    //   8: d 1, v 19, k 0, out = prev 2
    int          out_filtered[9] = '{1066, 1000, 5000, 53, 69238, 1001, 1234, 53, 2};
    int          ref_filtered[9] = '{1066, 1000, 5000, 53, 65535, 1001, 1234, 53, 2};

    cfg = filter_cfg();
    merged = new[9];
    prev_ref = new[9];
    foreach (merged[i]) begin
      merged[i] = {side[i], 24'(value[i])};
      prev_ref[i] = 16'(prev[i]);
    end

    // six leading pixels filtered, the rest pass value and side with BYPASS set
    msa_model_tnr_frame(cfg, merged, prev_ref, 6, beats, ref_out);
    check("partial beats", beats.size(), 9);
    check("partial refs", ref_out.size(), 9);
    for (int i = 0; i < 9; i++) begin
      if (i < 6) begin
        check($sformatf("partial %0d value", i), beats[i][23:0], out_filtered[i]);
        check($sformatf("partial %0d side", i), beats[i][31:24], side[i] & 8'hBF);
        check($sformatf("partial %0d ref", i), ref_out[i], ref_filtered[i]);
      end else begin
        check($sformatf("partial %0d value", i), beats[i][23:0], value[i]);
        check($sformatf("partial %0d side", i), beats[i][31:24], side[i] | 8'h40);
        // reference encode of cur4 = value << 4 with decode code << 4: code = value, within 16 bits
        check($sformatf("partial %0d ref", i), ref_out[i], (value[i] > 65535) ? 65535 : value[i]);
      end
    end

    // a filter count beyond the frame filters every pixel
    msa_model_tnr_frame(cfg, merged, prev_ref, 100, beats, ref_out);
    for (int i = 0; i < 9; i++) begin
      check($sformatf("full %0d value", i), beats[i][23:0], out_filtered[i]);
      check($sformatf("full %0d side", i), beats[i][31:24], side[i] & 8'hBF);
      check($sformatf("full %0d ref", i), ref_out[i], ref_filtered[i]);
    end

    // no filtered pixel needs no reference
    msa_model_tnr_frame(cfg, merged, empty_ref, 0, beats, ref_out);
    check("bypass beats", beats.size(), 9);
    for (int i = 0; i < 9; i++) begin
      check($sformatf("bypass %0d beat", i), beats[i], {side[i] | 8'h40, 24'(value[i])});
      check($sformatf("bypass %0d ref", i), ref_out[i], (value[i] > 65535) ? 65535 : value[i]);
    end
    sections++;
  endtask

  // one pipeline frame with no event in it
  function automatic bit run_frame(inout msa_model_ref_state_t state, input msa_cfg_t cfg, input bit frame_done);
    bit filter;
    filter = msa_model_ref_start(state, cfg, 1'b0);
    msa_model_ref_end(state, frame_done);
    return filter;
  endfunction

  // reference validity, one sequence per rule
  task automatic test_validity();
    msa_model_ref_state_t state;
    msa_cfg_t             base;
    msa_cfg_t             other;
    msa_cfg_t             key_change[$];
    msa_cfg_t             free_change[$];
    string                key_name[$];
    string                free_name[$];

    base = filter_cfg();
    base.width = 12'd64;
    base.height = 12'd8;
    base.stagger = 6'd4;
    base.ref_base = 32'h0010_0000;
    base.ref_stride = 24'h00_0100;
    base.ref_nseg = 5'd3;
    base.refc[1] = '{start_code: 16'd1024, start_value: 28'd1024, shift: 5'd5};
    base.refc[2] = '{start_code: 16'd1056, start_value: 28'd2048, shift: 5'd6};

    // core reset: invalid, and the first frame after it does not filter
    msa_model_ref_reset(state);
    check("reset valid", msa_model_ref_valid(state), 0);
    check("first frame filters", msa_model_ref_start(state, base, 1'b0), 0);
    check("valid inside first frame", msa_model_ref_valid(state), 0);
    msa_model_ref_end(state, 1'b1);
    check("valid after good frame", msa_model_ref_valid(state), 1);
    check("second frame filters", msa_model_ref_start(state, base, 1'b0), 1);
    check("valid inside second frame", msa_model_ref_valid(state), 1);
    msa_model_ref_end(state, 1'b1);
    check("valid after second frame", msa_model_ref_valid(state), 1);

    // a frame with TNR_EN 0 does not filter, and its end clears the reference
    other = base;
    other.tnr_en = 1'b0;
    check("tnr off filters", run_frame(state, other, 1'b1), 0);
    check("valid after tnr off", msa_model_ref_valid(state), 0);
    check("after tnr off filters", run_frame(state, base, 1'b1), 0);
    check("valid again", msa_model_ref_valid(state), 1);

    // an end without FRAME_DONE clears it
    check("undone frame filters", run_frame(state, base, 1'b0), 1);
    check("valid after undone", msa_model_ref_valid(state), 0);
    check("after undone filters", run_frame(state, base, 1'b1), 0);
    check("after undone valid", msa_model_ref_valid(state), 1);

    // FRAME_BAD, ENABLE 0 commit and write error inside a frame: cleared at once and not set at the end
    for (int kind = 0; kind < 3; kind++) begin
      string name;
      name = (kind == 0) ? "frame bad" : (kind == 1) ? "disabled commit" : "write error";
      check({name, " frame filters"}, msa_model_ref_start(state, base, 1'b0), 1);
      msa_model_ref_event(state, kind == 0, kind == 1, kind == 2);
      check({name, " clears at once"}, msa_model_ref_valid(state), 0);
      msa_model_ref_end(state, 1'b1);
      check({name, " frame leaves it clear"}, msa_model_ref_valid(state), 0);
      check({name, " next frame filters"}, run_frame(state, base, 1'b1), 0);
      check({name, " next frame sets it"}, msa_model_ref_valid(state), 1);
    end

    // the same three between frames: cleared, and the next frame sets it again
    for (int kind = 0; kind < 3; kind++) begin
      string name;
      name = (kind == 0) ? "frame bad" : (kind == 1) ? "disabled commit" : "write error";
      msa_model_ref_event(state, kind == 0, kind == 1, kind == 2);
      check({name, " between frames clears"}, msa_model_ref_valid(state), 0);
      check({name, " between frames, next filters"}, run_frame(state, base, 1'b1), 0);
      check({name, " between frames, next sets"}, msa_model_ref_valid(state), 1);
    end

    // a read error is no validity event: the frame stops filtering but its end sets the reference
    check("read error frame filters", msa_model_ref_start(state, base, 1'b0), 1);
    msa_model_ref_event(state, 1'b0, 1'b0, 1'b0);
    check("read error keeps valid", msa_model_ref_valid(state), 1);
    msa_model_ref_end(state, 1'b1);
    check("read error frame sets", msa_model_ref_valid(state), 1);

    // core reset between frames
    msa_model_ref_reset(state);
    check("reset clears", msa_model_ref_valid(state), 0);
    check("after reset filters", run_frame(state, base, 1'b1), 0);
    check("after reset valid", msa_model_ref_valid(state), 1);

    // a frame that is bad when it enters does not filter
    check("bad at start filters", msa_model_ref_start(state, base, 1'b1), 0);
    msa_model_ref_event(state, 1'b1, 1'b0, 1'b0);
    msa_model_ref_end(state, 1'b0);
    check("bad at start valid", msa_model_ref_valid(state), 0);
    void'(run_frame(state, base, 1'b1));

    // ENABLE 0 in the frame's own set
    other = base;
    other.enable = 1'b0;
    check("disabled set filters", msa_model_ref_start(state, other, 1'b0), 0);
    msa_model_ref_end(state, 1'b0);
    void'(run_frame(state, base, 1'b1));

    // every key field, including a table entry beyond PWL_NSEG.REF
    other = base; other.width = 12'd72; key_change.push_back(other); key_name.push_back("width");
    other = base; other.height = 12'd10; key_change.push_back(other); key_name.push_back("height");
    other = base; other.ref_base = 32'h0020_0000; key_change.push_back(other); key_name.push_back("ref base");
    other = base; other.ref_stride = 24'h00_0200; key_change.push_back(other); key_name.push_back("ref stride");
    other = base; other.ref_nseg = 5'd4; key_change.push_back(other); key_name.push_back("ref nseg");
    other = base; other.refc[1].start_code = 16'd1025; key_change.push_back(other); key_name.push_back("ref code");
    other = base; other.refc[2].start_value = 28'd2049; key_change.push_back(other); key_name.push_back("ref value");
    other = base; other.refc[0].shift = 5'd1; key_change.push_back(other); key_name.push_back("ref shift");
    other = base; other.refc[15].shift = 5'd3; key_change.push_back(other); key_name.push_back("unused ref entry");
    foreach (key_change[i]) begin
      check({key_name[i], " differs"}, msa_model_ref_key_same(key_change[i], base), 0);
      check({key_name[i], " change filters"}, run_frame(state, key_change[i], 1'b1), 0);
      check({key_name[i], " change sets"}, msa_model_ref_valid(state), 1);
      check({key_name[i], " kept filters"}, run_frame(state, key_change[i], 1'b1), 1);
      check({key_name[i], " back filters"}, run_frame(state, base, 1'b1), 0);
    end

    // fields outside the key
    other = base; other.ratio = 16'h0100; free_change.push_back(other); free_name.push_back("ratio");
    other = base; other.k_min = 9'd10; other.k_max = 9'd20; free_change.push_back(other); free_name.push_back("k");
    other = base; other.tnr_a = 24'd1; other.tnr_b = 32'd2; free_change.push_back(other); free_name.push_back("noise");
    other = base; other.tnr_gain.gain = 8'd9; free_change.push_back(other); free_name.push_back("tnr param");
    other = base; other.dec[3].shift = 4'd1; free_change.push_back(other); free_name.push_back("dec table");
    other = base; other.enc_nseg = 5'd4; free_change.push_back(other); free_name.push_back("enc nseg");
    other = base; other.stagger = 6'd2; free_change.push_back(other); free_name.push_back("stagger");
    other = base; other.motion_en = 1'b1; other.stats_en = 1'b1; free_change.push_back(other); free_name.push_back("ctrl");
    other = base; other.la_max = 4'd1; other.wr_max = 4'd2; free_change.push_back(other); free_name.push_back("dma limit");
    other = base; other.clip_lo = 16'd5; free_change.push_back(other); free_name.push_back("clip");
    foreach (free_change[i]) begin
      check({free_name[i], " same key"}, msa_model_ref_key_same(free_change[i], base), 1);
      check({free_name[i], " change filters"}, run_frame(state, free_change[i], 1'b1), 1);
    end
    sections++;
  endtask

  function automatic string scene_folder();
    string folder;
    if (!$value$plusargs("denoise=%s", folder)) folder = "build/scenes/denoise";
    return folder;
  endfunction

  // reference curve of the denoise scene against the noise model it is programmed with
  task automatic test_curve();
    msa_cfg_t pending;
    msa_cfg_t cfg;
    bit       cfg_err;
    int       count;
    real      level;
    real      step;
    real      sigma4;
    real      worst;
    int       worst_code;
    int       failed;
    longint   value;
    longint   next;

    count = msa_model_read_registers({scene_folder(), "/registers.txt"}, msa_model_default_cfg(), pending);
    check("denoise registers read", count > 0, 1);
    if (count <= 0) return;
    cfg = msa_model_commit(pending, cfg_err);
    check("denoise registers clamp", cfg_err, 0);
    check("denoise tnr", cfg.tnr_en, 1);
    check("denoise k", {cfg.k_max, cfg.k_min}, {9'd64, 9'd64});
    check("denoise width", cfg.width, 3840);
    check("denoise stagger", cfg.stagger, 32);
    check("denoise height at least 40", cfg.height >= 40, 1);
    check("denoise ref segments", cfg.ref_nseg, 16);
    check("denoise noise model set", cfg.tnr_a != 0 && cfg.tnr_b != 0, 1);

    // every code: the step to the next code in 24.4 at most sigma / 4 of the level, sigma^2 = a x + b
    worst = 0.0;
    worst_code = 0;
    failed = 0;
    for (int code = 0; code < 65535; code++) begin
      value = longint'(msa_model_decode_ref(cfg, 16'(code)));
      next = longint'(msa_model_decode_ref(cfg, 16'(code + 1)));
      if (next < value) begin
        failed++;
        if (failed < 10) $error("reference curve falls from code %0d to %0d", code, code + 1);
        continue;
      end
      level = real'(value) / 16.0;
      step = real'(next - value) / 16.0;
      sigma4 = $sqrt(real'(cfg.tnr_a) / 256.0 * level + real'(cfg.tnr_b)) / 4.0;
      if (step / sigma4 > worst) begin
        worst = step / sigma4;
        worst_code = code;
      end
      if (step > sigma4) begin
        failed++;
        if (failed < 10) $error("reference step %0.3f LSB at code %0d (%0.1f LSB) above sigma / 4 = %0.3f",
                                step, code, level, sigma4);
      end

      // the encoder maps every code's level back to the code below the saturated top
      if (value < 64'hFFF_FFFF && msa_model_encode_ref(cfg, 28'(value)) != 16'(code)) begin
        failed++;
        if (failed < 10) $error("reference code %0d decodes to %0d, which encodes to %0d", code, value,
                                msa_model_encode_ref(cfg, 28'(value)));
      end
    end
    check("reference curve steps", failed, 0);
    check("reference curve reaches 28 bits", msa_model_decode_ref(cfg, 16'hFFFF), 28'hFFF_FFFF);
    $display("reference curve: largest step %0.3f of sigma / 4 at code %0d (%0d in 24.4)", worst, worst_code,
             msa_model_decode_ref(cfg, 16'(worst_code)));
    sections++;
  endtask

  // packed scene file: short code in bits 23:12, long code in bits 11:0
  function automatic bit read_scene(input string path, input msa_cfg_t cfg, output msa_code_t long_px[],
                                    output msa_code_t short_px[]);
    logic [31:0] words[];
    int          width;
    int          height;
    if (!msa_model_read_hex(path, width, height, words)) return 1'b0;
    if (width != int'(cfg.width) || height != int'(cfg.height)) begin
      $error("%s: %0dx%0d codes for a %0dx%0d frame", path, width, height, cfg.width, cfg.height);
      return 1'b0;
    end
    long_px = new[words.size()];
    short_px = new[words.size()];
    foreach (words[i]) begin
      long_px[i] = words[i][11:0];
      short_px[i] = words[i][23:12];
    end
    return 1'b1;
  endfunction

  // denoise figure of the bit-exact model over the 16 frames of the scene
  task automatic test_denoise();
    msa_cfg_t             pending;
    msa_cfg_t             cfg;
    bit                   cfg_err;
    msa_model_ref_state_t state;
    msa_code_t            long_px[];
    msa_code_t            short_px[];
    logic [31:0]          clean[];
    logic [31:0]          merged[];
    logic [31:0]          beats[];
    logic [31:0]          first[];
    logic [15:0]          prev_ref[];
    logic [15:0]          ref_out[];
    bit                   filter;
    int                   pixels;
    int                   bypassed;
    real                  k;
    real                  expected;
    real                  residual;

    if (msa_model_read_registers({scene_folder(), "/registers.txt"}, msa_model_default_cfg(), pending) <= 0) begin
      errors++;
      return;
    end
    cfg = msa_model_commit(pending, cfg_err);
    pixels = int'(cfg.width) * int'(cfg.height);
    if (!read_scene({scene_folder(), "/clean.hex"}, cfg, long_px, short_px)) begin
      errors++;
      return;
    end
    msa_model_frame(cfg, 1'b1, 1'b0, long_px, short_px, clean);

    msa_model_ref_reset(state);
    for (int frame = 0; frame < 16; frame++) begin
      if (!read_scene({scene_folder(), $sformatf("/frame_%02d.hex", frame)}, cfg, long_px, short_px)) begin
        errors++;
        return;
      end
      msa_model_frame(cfg, 1'b1, 1'b0, long_px, short_px, merged);
      filter = msa_model_ref_start(state, cfg, 1'b0);
      check($sformatf("frame %0d filters", frame), filter, frame != 0);
      msa_model_tnr_frame(cfg, merged, prev_ref, filter ? pixels : 0, beats, ref_out);
      msa_model_ref_end(state, 1'b1);
      bypassed = 0;
      foreach (beats[i]) bypassed += int'(beats[i][MSA_SIDE_BYPASS+24]);
      check($sformatf("frame %0d bypassed pixels", frame), bypassed, filter ? 0 : pixels);
      if (frame == 0) first = beats;
      prev_ref = ref_out;
    end

    // residual = std(out_16 - clean) / std(out_1 - clean), target sqrt(k / (2 - k)) within 10 %
    k = real'(cfg.k_min) / 256.0;
    expected = $sqrt(k / (2.0 - k));
    residual = deviation(beats, clean) / deviation(first, clean);
    $display("denoise: %0dx%0d, %0d frames, input sigma %0.2f LSB, output sigma %0.2f LSB", cfg.width, cfg.height,
             16, deviation(first, clean), deviation(beats, clean));
    $display("denoise: residual %0.4f, sqrt(k / (2 - k)) = %0.4f, ratio %0.4f", residual, expected,
             residual / expected);
    check("denoise residual within 10 %", residual / expected >= 0.9 && residual / expected <= 1.1, 1);
    sections++;
  endtask

  // population standard deviation of the 24-bit values of a minus those of b
  function automatic real deviation(input logic [31:0] a[], input logic [31:0] b[]);
    real sum;
    real square;
    real diff;
    sum = 0.0;
    square = 0.0;
    foreach (a[i]) begin
      diff = real'(a[i][23:0]) - real'(b[i][23:0]);
      sum += diff;
      square += diff * diff;
    end
    return $sqrt(square / a.size() - (sum / a.size()) * (sum / a.size()));
  endfunction

  initial begin
    int expected_sections;
    if (!$value$plusargs("part=%s", part)) part = "directed";
    expected_sections = 0;
    case (part)
      "directed": begin
        test_pixel();
        test_curve_arithmetic();
        test_frame();
        test_validity();
        expected_sections = 4;
      end
      "curve": begin
        test_curve();
        expected_sections = 1;
      end
      "denoise": begin
        test_denoise();
        expected_sections = 1;
      end
      default: $error("unknown part '%s'", part);
    endcase

    $display("model filter test (%s): %0d sections, %0d checks, %0d errors", part, sections, checks, errors);
    if (errors == 0 && expected_sections != 0 && sections == expected_sections) $display("TEST PASSED");
    else $error("model filter test failed");
    $finish;
  end

endmodule
