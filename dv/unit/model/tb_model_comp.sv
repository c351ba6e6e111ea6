module tb_model_comp;
  import msa_pkg::*;
  import msa_model_pkg::*;

  `include "tb_model_checks.svh"

  function automatic void check_beats(input string what, input logic [127:0] got[], input logic [127:0] expected[]);
    checks++;
    if (got.size() != expected.size()) begin
      errors++;
      $error("%s: %0d beats, expected %0d", what, got.size(), expected.size());
      return;
    end
    foreach (expected[i]) begin
      if (got[i] !== expected[i]) begin
        errors++;
        $error("%s: beat %0d is %032h, expected %032h", what, i, got[i], expected[i]);
      end
    end
  endfunction

  function automatic void check_codes(input string what, input logic [15:0] got[], input logic [15:0] expected[],
                                      input int count);
    int wrong;
    checks++;
    wrong = 0;
    for (int i = 0; i < count; i++) begin
      if (got[i] !== expected[i]) begin
        wrong++;
        if (wrong <= 4) $error("%s: code %0d is %04h, expected %04h", what, i, got[i], expected[i]);
      end
    end
    if (wrong != 0) errors++;
  endfunction

  // encode, compare with the hand-packed beats, then decode back
  task automatic check_row(input string what, input logic [15:0] codes[], input logic [127:0] expected[],
                           input int length, input int raw_start);
    logic [127:0]   beats[];
    logic [15:0]    decoded[];
    int             got_length;
    int             got_raw;
    msa_model_fmt_t result;
    msa_model_ref_encode_row(codes, beats, got_length, got_raw);
    check({what, " L"}, got_length, length);
    check({what, " R"}, got_raw, raw_start);
    check_beats(what, beats, expected);
    result = msa_model_ref_decode_row(beats, codes.size(), got_length, got_raw, decoded);
    check({what, " decode error"}, result.kind, MSA_MODEL_FMT_NONE);
    check_codes({what, " decoded"}, decoded, codes, codes.size());
  endtask

  task automatic check_error(input string what, input logic [127:0] beats[], input int width, input int length,
                             input int raw_start, input msa_model_fmt_e kind, input int pixel);
    logic [15:0]    decoded[];
    msa_model_fmt_t result;
    result = msa_model_ref_decode_row(beats, width, length, raw_start, decoded);
    check({what, " kind"}, result.kind, kind);
    check({what, " pixel"}, result.pixel, pixel);
  endtask

  // rows packed by hand, field by field from bit 0
  task automatic test_hand_rows();
    logic [15:0]  codes[];
    logic [127:0] beats[];

    // W = 8 flat at 1000: n = 0 at 0, c0 at 5, c1 at 21, P = 37
    codes = '{1000, 1000, 1000, 1000, 1000, 1000, 1000, 1000};
    beats = '{128'h7D00_7D00};
    check_row("flat W8", codes, beats, 1, 1);

    // W = 16 ramp 100 + 3i: every u is 12, n = 4 in both blocks. Block 0 is n, c0 100, c1 103 and six
    // 4-bit fields (61 bits), block 1 is n and eight fields (37 bits), so P = 98 and L = 1.
    codes = new[16];
    foreach (codes[i]) codes[i] = 16'(100 + 3 * i);
    beats = '{128'h3_3333_3330_9999_9980_0CE0_0C84};
    check_row("ramp W16", codes, beats, 1, 2);

    // a step of 0x8000 at column 2 folds to 65535, n = 16 and 5 + 32 + 96 > 128, so block 0 is plain
    // and the row is stored as an uncompressed row
    codes = '{0, 0, 16'h8000, 1, 2, 3, 4, 5};
    beats = '{128'h0005_0004_0003_0002_0001_8000_0000_0000};
    check_row("raw from block 0", codes, beats, 1, 0);

    // W = 32: block 0 codes 0, 0, 16383, 0, 0, 0, 0, 0 fold to 32766, 0, 32765, 0, 0, 0, so n = 15
    // and P = 127; block 1 starts with 0x8000 (u 65535, n 16), 127 + 133 > 256, so blocks 1 to 3 are
    // plain from bit 127 and P = 511
    codes = new[32];
    foreach (codes[i]) codes[i] = '0;
    codes[2] = 16'd16383;
    codes[8] = 16'h8000;
    for (int i = 9; i < 32; i++) codes[i] = 16'(257 * (i - 8));
    beats = '{
        128'h0000_0000_0003_FFE8_000F_FFC0_0000_000F,
        128'h0383_8303_0282_8202_0181_8101_0080_C000,
        128'h0787_8707_0686_8606_0585_8505_0484_8404,
        128'h0B8B_8B0B_0A8A_8A0A_0989_8909_0888_8808
    };
    check_row("raw from block 1", codes, beats, 4, 1);

    // wrap-around: 0xFFFF after 0x0000 is e = -1, u = 1; 0x0000 after 0xFFFF is e = 1, u = 2
    check("fold -1", msa_model_ref_fold(16'hFFFF, 16'h0000), 1);
    check("fold +1 across zero", msa_model_ref_fold(16'h0000, 16'hFFFF), 2);
    check("fold -32768", msa_model_ref_fold(16'h8000, 16'h0000), 65535);
    check("fold +32767", msa_model_ref_fold(16'h7FFF, 16'h0000), 65534);
    check("unfold 65535", msa_model_ref_unfold(16'hFFFF, 16'h0000), 16'h8000);
    check("unfold 2", msa_model_ref_unfold(16'd2, 16'hFFFF), 16'h0000);
    check("bitlen 0", msa_model_bitlen(16'd0), 0);
    check("bitlen 1", msa_model_bitlen(16'd1), 1);
    check("bitlen 65535", msa_model_bitlen(16'hFFFF), 16);
    sections++;
  endtask

  // full-width rows: flat takes 37 + 5 x 479 = 2432 bits, a ramp of u = 12 takes 61 + 37 x 479 = 17784
  task automatic test_wide_rows();
    logic [15:0]  codes[];
    logic [127:0] beats[];
    int           length;
    int           raw_start;
    codes = new[3840];
    foreach (codes[i]) codes[i] = 16'd1234;
    msa_model_ref_encode_row(codes, beats, length, raw_start);
    check("flat W3840 L", length, 19);
    check("flat W3840 R", raw_start, 480);
    foreach (codes[i]) codes[i] = 16'(100 + 3 * i);
    msa_model_ref_encode_row(codes, beats, length, raw_start);
    check("ramp W3840 L", length, 139);
    check("ramp W3840 R", raw_start, 480);
    sections++;
  endtask

  // each framing error on a hand-packed row
  task automatic test_errors();
    logic [127:0] ramp[];
    logic [127:0] raw[];
    logic [127:0] beats[];
    ramp = '{128'h3_3333_3330_9999_9980_0CE0_0C84};
    check_error("length 0", ramp, 16, 0, 2, MSA_MODEL_FMT_ENTRY, 0);
    check_error("length above B", ramp, 16, 3, 2, MSA_MODEL_FMT_ENTRY, 0);
    check_error("raw start above B", ramp, 16, 1, 3, MSA_MODEL_FMT_ENTRY, 0);

    // width field of block 1 (bits 61 to 65) made 17
    beats = ramp;
    beats[0] ^= 128'(4 ^ 17) << 61;
    check_error("width 17", beats, 16, 1, 2, MSA_MODEL_FMT_WIDTH, 8);

    // width field of block 1 made 16: 66 + 128 bits do not fit one beat
    beats = ramp;
    beats[0] ^= 128'(4 ^ 16) << 61;
    check_error("width 16 in one beat", beats, 16, 1, 2, MSA_MODEL_FMT_LONG, 8);

    // two beats for a row of 98 bits
    beats = '{ramp[0], '0};
    check_error("unused beat", beats, 16, 2, 2, MSA_MODEL_FMT_SHORT, 15);

    // the W = 32 row of 511 bits in three beats: plain block 3 would end at bit 511
    raw = '{
        128'h0000_0000_0003_FFE8_000F_FFC0_0000_000F,
        128'h0383_8303_0282_8202_0181_8101_0080_C000,
        128'h0787_8707_0686_8606_0585_8505_0484_8404,
        128'h0B8B_8B0B_0A8A_8A0A_0989_8909_0888_8808
    };
    check_error("one beat short", raw, 32, 3, 1, MSA_MODEL_FMT_LONG, 24);
    check_error("whole row", raw, 32, 4, 1, MSA_MODEL_FMT_NONE, -1);
    sections++;
  endtask

  // random rows of every kind: decode returns the codes, L and R keep their bounds, and the charge
  // that the encoder keeps never falls, rises by at most one beat a block and ends at L
  task automatic test_random_rows(input int count);
    logic [15:0]    codes[];
    logic [15:0]    decoded[];
    logic [127:0]   beats[];
    logic [127:0]   plain[];
    int             width;
    int             blocks;
    int             length;
    int             raw_start;
    int             kinds[6];
    int             middle;
    msa_model_fmt_t result;
    foreach (kinds[i]) kinds[i] = 0;
    middle = 0;
    for (int n = 0; n < count; n++) begin
      int kind = n % 6;
      int level = $urandom_range(0, 65535);
      int noise = 1 << $urandom_range(0, 16);
      width = 8 * $urandom_range(1, (n % 7 == 0 || n % 6 == 4) ? 480 : 40);
      blocks = width / 8;
      codes = new[width];
      foreach (codes[i]) begin
        case (kind)
          0: codes[i] = 16'(level);
          1: codes[i] = 16'(level + 7 * i);
          2: codes[i] = 16'($urandom_range(0, 65535));
          3: codes[i] = 16'(level + $urandom_range(0, noise - 1));
          4: codes[i] = (i < 8 * (n % 3 + 1)) ? 16'(level) : 16'($urandom_range(0, 65535));
          default: codes[i] = (i / 64) % 2 == 0 ? 16'(level) : 16'($urandom_range(0, 65535));
        endcase
      end
      msa_model_ref_encode_row(codes, beats, length, raw_start);
      checks++;
      if (length < 1 || length > blocks || raw_start < 0 || raw_start > blocks ||
          (raw_start < blocks && length != blocks)) begin
        errors++;
        $error("row %0d (kind %0d, W %0d): L %0d R %0d", n, kind, width, length, raw_start);
      end
      result = msa_model_ref_decode_row(beats, width, length, raw_start, decoded);
      check($sformatf("row %0d decode error", n), result.kind, MSA_MODEL_FMT_NONE);
      check_codes($sformatf("row %0d (kind %0d, W %0d)", n, kind, width), decoded, codes, width);
      if (raw_start == 0) begin
        plain = new[blocks];
        foreach (plain[j]) for (int i = 0; i < 8; i++) plain[j][16*i+:16] = codes[8*j+i];
        check_beats($sformatf("row %0d stored as uncompressed", n), beats, plain);
      end
      check_hold(n, codes, length, raw_start);
      kinds[kind] += (raw_start == blocks);
      middle += (raw_start > 0 && raw_start < blocks);
    end
    $display("random rows: %0d rows, all-coded rows per kind %p, %0d rows plain from a middle block", count, kinds,
             middle);
    checks++;
    if (middle == 0) begin
      errors++;
      $error("no random row went plain in a middle block");
    end
    sections++;
  endtask

  // row bits after each block, worked again from the sizes, against the kept charge
  task automatic check_hold(input int n, input logic [15:0] codes[], input int length, input int raw_start);
    int blocks;
    int position;
    int held;
    int kept;
    int bits;
    blocks = codes.size() / 8;
    position = 0;
    held = 0;
    for (int k = 0; k < blocks; k++) begin
      bits = 0;
      for (int j = (k == 0) ? 2 : 0; j < 8; j++) begin
        int len = msa_model_bitlen(msa_model_ref_fold(codes[8*k+j], codes[8*k+j-2]));
        if (len > bits) bits = len;
      end
      if (k < raw_start) position += (k == 0) ? 37 + 6 * bits : 5 + 8 * bits;
      else position += 128;
      kept = msa_model_ref_hold(blocks, k, position);
      checks++;
      if (kept < held || kept > held + 1 || kept > k + 1 || position / 128 > kept) begin
        errors++;
        $error("row %0d block %0d: kept %0d after %0d, %0d bits packed", n, k, kept, held, position);
        return;
      end
      held = kept;
    end
    check($sformatf("row %0d bits", n), (position + 127) / 128, length);
    check($sformatf("row %0d charge at the end", n), held, length);
  endtask

  // frame image and traffic: three 16-wide rows, flat, ramp and raw from block 0
  task automatic test_frame();
    msa_cfg_t        cfg;
    logic [15:0]     codes[];
    logic [127:0]    rows[];
    int              lengths[];
    int              raw_starts[];
    longint unsigned addrs[$];
    logic [127:0]    words[$];
    cfg = msa_model_default_cfg();
    cfg.width = 12'd16;
    cfg.height = 12'd3;
    cfg.ref_base = 32'h0010_0000;
    cfg.ref_stride = 24'h00_0100;
    codes = new[48];
    for (int i = 0; i < 16; i++) begin
      codes[i] = 16'd500;
      codes[16+i] = 16'(100 + 3 * i);
      codes[32+i] = (i % 2 == 0) ? 16'h0000 : 16'hFFFF;
    end
    codes[34] = 16'h8000;
    msa_model_ref_encode_frame(cfg, codes, rows, lengths, raw_starts);
    check("frame rows", rows.size(), 6);
    check("flat L", lengths[0], 1);
    check("flat R", raw_starts[0], 2);
    check("ramp L", lengths[1], 1);
    check("ramp R", raw_starts[1], 2);
    check("raw L", lengths[2], 2);
    check("raw R", raw_starts[2], 0);
    check("flat second beat unused", rows[1] == '0, 1);
    check("ramp beat", rows[2] == 128'h3_3333_3330_9999_9980_0CE0_0C84, 1);
    check("raw beat", rows[4][47:0] == 48'h8000_FFFF_0000 && rows[5][127:112] == 16'hFFFF, 1);
    check("bytes", msa_model_ref_bytes(lengths), 64);
    msa_model_ref_image(cfg, codes, addrs, words);
    check("image beats", addrs.size(), 4);
    check("image row 0", addrs[0], 64'h10_0000);
    check("image row 1", addrs[1], 64'h10_0100);
    check("image row 2", addrs[2], 64'h10_0200);
    check("image row 2 beat 1", addrs[3], 64'h10_0210);
    check("image word", words[1] == rows[2], 1);
    check("bursts of 17 beats", msa_model_ref_bursts(17), 2);
    check("last burst of 17 beats", msa_model_ref_burst_beats(17, 1), 1);
    check("bursts of 16 beats", msa_model_ref_bursts(16), 1);
    check("first burst of 480 beats", msa_model_ref_burst_beats(480, 0), 16);
    sections++;
  endtask

  // REF_COMP is a field of CTRL and of the reference key
  task automatic test_key();
    msa_cfg_t a;
    msa_cfg_t b;
    a = msa_model_default_cfg();
    a = msa_model_reg_write(a, MSA_REG_CTRL, 32'h0000_0105);
    check("CTRL bit 8", a.ref_comp, 1);
    b = a;
    check("same key", msa_model_ref_key_same(a, b), 1);
    b.ref_comp = 1'b0;
    check("REF_COMP in the key", msa_model_ref_key_same(a, b), 0);
    sections++;
  endtask

  initial begin
    test_hand_rows();
    test_wide_rows();
    test_errors();
    test_random_rows(400);
    test_frame();
    test_key();
    $display("model compression test: %0d sections, %0d checks, %0d errors", sections, checks, errors);
    if (errors == 0 && sections == 6) $display("TEST PASSED");
    else $error("model compression test failed");
    $finish;
  end

endmodule
