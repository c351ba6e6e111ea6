module tb_model_mc;
  import msa_pkg::*;
  import msa_model_pkg::*;

  `include "tb_model_checks.svh"

  function automatic msa_cfg_t mc_cfg(input int width, input int height, input int dx, input int dy);
    msa_cfg_t cfg;
    cfg = msa_model_default_cfg();
    cfg.enable = 1'b1;
    cfg.tnr_en = 1'b1;
    cfg.mc = 1'b1;
    cfg.width = 12'(width);
    cfg.height = 12'(height);
    cfg.stagger = 6'd2;
    cfg.mc_dx = MSA_MC_DX_W'(dx);
    cfg.mc_dy = MSA_MC_DY_W'(dy);
    cfg.ref_base = 32'h0100_0000;
    cfg.ref_base_b = 32'h0180_0000;
    return cfg;
  endfunction

  task automatic check_window(input string what, input msa_cfg_t cfg, input int r0, input int r1, input int c0,
                              input int c1, input bit empty);
    int got_r0;
    int got_r1;
    int got_c0;
    int got_c1;
    bit got_empty;
    msa_model_mc_window(cfg, got_r0, got_r1, got_c0, got_c1, got_empty);
    check({what, " r0"}, got_r0, r0);
    check({what, " r1"}, got_r1, r1);
    check({what, " c0"}, got_c0, c0);
    check({what, " c1"}, got_c1, c1);
    check({what, " empty"}, got_empty, empty);
  endtask

  // registers
  task automatic test_registers();
    msa_cfg_t cfg;
    cfg = msa_model_default_cfg();
    cfg = msa_model_reg_write(cfg, MSA_REG_CTRL, 32'h0000_0205);
    check("CTRL.MC", cfg.mc, 1);
    check("CTRL.TNR_EN", cfg.tnr_en, 1);
    check("CTRL.REF_COMP", cfg.ref_comp, 0);
    cfg = msa_model_reg_write(cfg, MSA_REG_MC_VEC, 32'hFFE0_FFF0);
    check("MC_VEC.DX -16", int'($signed(cfg.mc_dx)), -16);
    check("MC_VEC.DY -32", int'($signed(cfg.mc_dy)), -32);
    cfg = msa_model_reg_write(cfg, MSA_REG_MC_VEC, 32'h001F_0080);
    check("MC_VEC.DX 128", int'($signed(cfg.mc_dx)), 128);
    check("MC_VEC.DY 31", int'($signed(cfg.mc_dy)), 31);
    cfg = msa_model_reg_write(cfg, MSA_REG_REF_BASE_B, 32'h1234_56FF);
    check("REF_BASE_B low byte dropped", cfg.ref_base_b, 32'h1234_5600);
    check("REF_BASE kept", cfg.ref_base, 0);
    cfg = msa_model_reg_write(cfg, MSA_REG_CTRL, 32'h0000_0005);
    check("CTRL.MC cleared", cfg.mc, 0);
    check("MC_VEC kept", int'($signed(cfg.mc_dx)), 128);
  endtask

  // clamps of the vector: front only, frames with MC and TNR_EN, each field on its own
  task automatic test_clamp();
    msa_cfg_t pending;
    msa_cfg_t cfg;
    int       clamps;
    bit       cfg_err;

    pending = mc_cfg(64, 16, 0, 0);
    pending.mc_dx = 9'h0FF;
    pending.mc_dy = 7'h21;
    cfg = msa_model_commit_count(pending, clamps);
    check("DX 255 clamped", int'($signed(cfg.mc_dx)), 128);
    check("DY 33 clamped", int'($signed(cfg.mc_dy)), 32);
    check("two clamps", clamps, 2);

    pending.mc_dx = 9'h17F;
    pending.mc_dy = 7'h60;
    cfg = msa_model_commit_count(pending, clamps);
    check("DX -129 clamped", int'($signed(cfg.mc_dx)), -128);
    check("DY -32 kept", int'($signed(cfg.mc_dy)), -32);
    check("one clamp", clamps, 1);

    pending.mc_dx = 9'h180;
    pending.mc_dy = 7'h20;
    cfg = msa_model_commit(pending, cfg_err);
    check("DX -128 kept", int'($signed(cfg.mc_dx)), -128);
    check("DY 32 kept", int'($signed(cfg.mc_dy)), 32);
    check("no CFG_ERR at the limits", cfg_err, 0);

    pending.mc_dx = 9'h100;
    pending.mc_dy = 7'h40;
    pending.width = 12'd3841;
    pending.height = 12'd2;
    cfg = msa_model_commit_count(pending, clamps);
    check("DX -256 clamped", int'($signed(cfg.mc_dx)), -128);
    check("DY -64 clamped", int'($signed(cfg.mc_dy)), -32);
    check("vector and size clamps", clamps, 4);

    pending = mc_cfg(64, 16, 200, 40);
    cfg = msa_model_commit_count(pending, clamps, 1'b0);
    check("companion keeps DX", int'($signed(cfg.mc_dx)), 200);
    check("companion keeps DY", int'($signed(cfg.mc_dy)), 40);
    check("companion clamps nothing", clamps, 0);
    pending.tnr_en = 1'b0;
    cfg = msa_model_commit_count(pending, clamps);
    check("TNR_EN clear keeps DX", int'($signed(cfg.mc_dx)), 200);
    check("TNR_EN clear clamps nothing", clamps, 0);
    pending.tnr_en = 1'b1;
    pending.mc = 1'b0;
    cfg = msa_model_commit_count(pending, clamps);
    check("MC clear keeps DY", int'($signed(cfg.mc_dy)), 40);
    check("MC clear clamps nothing", clamps, 0);
    pending.mc = 1'b1;
    pending.enable = 1'b0;
    cfg = msa_model_commit_count(pending, clamps);
    check("ENABLE 0 still clamps", clamps, 2);

    // a split frame returns early from the stagger clamps
    pending = mc_cfg(64, 16, -130, 0);
    pending.split = 1'b1;
    cfg = msa_model_commit_count(pending, clamps);
    check("split frame clamps DX", int'($signed(cfg.mc_dx)), -128);
    check("split frame, one clamp", clamps, 1);
  endtask

  // BUF and the buffers fixed at entry, REF_BASE_B in the key
  task automatic test_buffers();
    msa_model_ref_state_t state;
    msa_cfg_t             cfg;
    msa_cfg_t             plain;
    msa_cfg_t             other;
    bit                   filter;

    msa_model_ref_reset(state);
    cfg = mc_cfg(64, 16, 1, 1);
    plain = cfg;
    plain.mc = 1'b0;

    filter = msa_model_ref_start(state, cfg, 1'b0);
    check("first frame does not filter", filter, 0);
    check("first MC frame reads buffer 0", state.read_buffer, 0);
    check("first MC frame writes buffer 1", state.write_buffer, 1);
    check("BUF 1 after it", msa_model_ref_buffer(state), 1);
    msa_model_ref_end(state, 1'b1);
    check("REF_VALID after the first frame", msa_model_ref_valid(state), 1);

    filter = msa_model_ref_start(state, plain, 1'b0);
    check("MC off costs no frame", filter, 1);
    check("in-place frame reads BUF", state.read_buffer, 1);
    check("in-place frame writes BUF", state.write_buffer, 1);
    check("BUF kept", msa_model_ref_buffer(state), 1);
    msa_model_ref_end(state, 1'b1);

    other = cfg;
    other.mc_dx = 9'h1F0;
    other.mc_dy = 7'h05;
    filter = msa_model_ref_start(state, other, 1'b0);
    check("a new vector costs no frame", filter, 1);
    check("MC frame reads buffer 1", state.read_buffer, 1);
    check("MC frame writes buffer 0", state.write_buffer, 0);
    msa_model_ref_event(state, 1'b1, 1'b0, 1'b0);
    msa_model_ref_end(state, 1'b0);
    check("BUF stays toggled after a bad frame", msa_model_ref_buffer(state), 0);

    filter = msa_model_ref_start(state, cfg, 1'b0);
    check("after a bad frame", filter, 0);
    check("BUF 1 again", msa_model_ref_buffer(state), 1);
    msa_model_ref_end(state, 1'b1);

    other = cfg;
    other.tnr_en = 1'b0;
    filter = msa_model_ref_start(state, other, 1'b0);
    check("TNR_EN clear leaves BUF", msa_model_ref_buffer(state), 1);
    msa_model_ref_end(state, 1'b1);
    check("TNR_EN clear clears REF_VALID", msa_model_ref_valid(state), 0);

    filter = msa_model_ref_start(state, cfg, 1'b0);
    msa_model_ref_end(state, 1'b1);
    other = cfg;
    other.ref_base_b = cfg.ref_base_b + 32'h0010_0000;
    filter = msa_model_ref_start(state, other, 1'b0);
    check("REF_BASE_B in the key", filter, 0);
    msa_model_ref_end(state, 1'b1);
    filter = msa_model_ref_start(state, other, 1'b0);
    check("same REF_BASE_B filters", filter, 1);

    msa_model_ref_reset(state);
    check("core reset clears BUF", msa_model_ref_buffer(state), 0);
    check("buffer 0 base", msa_model_buffer_base(cfg, 1'b0), 32'h0100_0000);
    check("buffer 1 base", msa_model_buffer_base(cfg, 1'b1), 32'h0180_0000);
  endtask

  // reference positions at the window's edges
  task automatic test_window();
    msa_cfg_t cfg;

    cfg = mc_cfg(64, 16, 3, -2);
    check_window("DX 3 DY -2", cfg, 0, 11, 6, 63, 0);
    check("(57, 4) at column 63", msa_model_mc_has_ref(cfg, 57, 4), 1);
    check("(58, 4) past the last column", msa_model_mc_has_ref(cfg, 58, 4), 0);
    check("(0, 4) at row 0", msa_model_mc_has_ref(cfg, 0, 4), 1);
    check("(0, 3) above row 0", msa_model_mc_has_ref(cfg, 0, 3), 0);
    check("(57, 15) at row 11", msa_model_mc_has_ref(cfg, 57, 15), 1);

    cfg = mc_cfg(64, 16, -3, 2);
    check_window("DX -3 DY 2", cfg, 4, 15, 0, 57, 0);
    check("(6, 0) at column 0", msa_model_mc_has_ref(cfg, 6, 0), 1);
    check("(5, 0) left of column 0", msa_model_mc_has_ref(cfg, 5, 0), 0);
    check("(63, 11) at row 15", msa_model_mc_has_ref(cfg, 63, 11), 1);
    check("(63, 12) below the last row", msa_model_mc_has_ref(cfg, 63, 12), 0);

    cfg = mc_cfg(64, 16, 31, 0);
    check_window("DX 31 leaves two columns", cfg, 0, 15, 62, 63, 0);
    cfg = mc_cfg(64, 16, 32, 0);
    check_window("DX 32 leaves none", cfg, 0, 15, 64, 63, 1);
    check("(0, 0) without position", msa_model_mc_has_ref(cfg, 0, 0), 0);
    cfg = mc_cfg(64, 16, -32, 0);
    check_window("DX -32 leaves none", cfg, 0, 15, 0, -1, 1);
    cfg = mc_cfg(64, 16, 0, 8);
    check_window("DY 8 leaves none", cfg, 16, 15, 0, 63, 1);
    cfg = mc_cfg(64, 16, 0, -7);
    check_window("DY -7 leaves two rows", cfg, 0, 1, 0, 63, 0);

    cfg = mc_cfg(64, 16, 5, 5);
    cfg.mc = 1'b0;
    check_window("MC clear ignores the vector", cfg, 0, 15, 0, 63, 0);
  endtask

  // traffic of a filtering frame, from the specification's table
  task automatic test_traffic();
    msa_cfg_t     cfg;
    int           none[];
    int           lengths[];
    logic [15:0]  codes[];
    logic [127:0] beats[];
    int           raw_start;
    int           b0;
    int           b1;

    cfg = mc_cfg(3840, 6, 128, 1);
    msa_model_mc_bursts(cfg, b0, b1);
    check("3840 DX 128 b0", b0, 2);
    check("3840 DX 128 b1", b1, 29);
    check("3840 DX 128 bursts of row 2", msa_model_mc_row_bursts(cfg, 2, none), 28);
    check("3840 DX 128 no burst of row 1", msa_model_mc_row_bursts(cfg, 1, none), 0);
    check("3840 DX 128 bytes of row 5", msa_model_mc_row_read_bytes(cfg, 5, none), 2 * (3840 - 256));
    check("3840 DX 128 DY 1 bytes", msa_model_mc_read_bytes(cfg, none), 4 * 2 * (3840 - 256));

    cfg = mc_cfg(3840, 6, -128, 0);
    check("3840 DX -128 bursts", msa_model_mc_row_bursts(cfg, 0, none), 28);
    check("3840 DX -128 bytes", msa_model_mc_read_bytes(cfg, none), 6 * 2 * 3584);

    // random codes leave every row at W/8 beats
    cfg = mc_cfg(3840, 6, 128, 0);
    codes = new[3840];
    lengths = new[6];
    for (int row = 0; row < 6; row++) begin
      foreach (codes[i]) codes[i] = 16'($urandom());
      msa_model_ref_encode_row(codes, beats, lengths[row], raw_start);
      check($sformatf("random row %0d at W/8 beats", row), lengths[row], 480);
    end
    check("3840 DX 128 compressed bursts", msa_model_mc_row_bursts(cfg, 3, lengths), 30);
    check("3840 DX 128 compressed bytes", msa_model_mc_read_bytes(cfg, lengths), 6 * 16 * 480);
    lengths[0] = 3;
    lengths[5] = 17;
    cfg = mc_cfg(3840, 6, 0, -1);
    check("compressed DY -1 reads rows 0 to 3", msa_model_mc_read_bytes(cfg, lengths), 16 * (3 + 3 * 480));
    check("compressed row of 17 beats", msa_model_mc_row_bursts(mc_cfg(3840, 6, 0, 0), 5, lengths), 2);

    cfg = mc_cfg(1000, 4, -64, 0);
    msa_model_mc_bursts(cfg, b0, b1);
    check("1000 DX -64 b1", b1, 6);
    check("1000 DX -64 bytes", msa_model_mc_read_bytes(cfg, none), 4 * 2 * 896);
    cfg = mc_cfg(1000, 4, 64, 0);
    check("1000 DX 64 bursts", msa_model_mc_row_bursts(cfg, 0, none), 7);
    check("1000 DX 64 bytes", msa_model_mc_read_bytes(cfg, none), 4 * 2 * (1000 - 128));
    cfg = mc_cfg(1000, 4, 63, 0);
    check("1000 DX 63 keeps burst 0", msa_model_mc_row_bursts(cfg, 0, none), 8);

    cfg = mc_cfg(384, 12, 0, 0);
    check("zero vector reads 2 bytes a pixel", msa_model_mc_read_bytes(cfg, none), 2 * 384 * 12);
    cfg.mc = 1'b0;
    check("MC clear reads 2 bytes a pixel", msa_model_mc_read_bytes(cfg, none), 2 * 384 * 12);
    cfg = mc_cfg(384, 12, 0, 6);
    check("empty window reads nothing", msa_model_mc_read_bytes(cfg, none), 0);
    check("empty window, no bursts", msa_model_mc_row_bursts(cfg, 11, none), 0);
  endtask

  // filtering against the displaced reference
  task automatic test_filter();
    msa_cfg_t       cfg;
    msa_cfg_t       plain;
    logic [31:0]    merged[];
    logic [15:0]    prev[];
    logic [31:0]    beats[];
    logic [15:0]    ref_out[];
    logic [31:0]    plain_beats[];
    logic [15:0]    plain_ref[];
    msa_model_tnr_t expected;
    int             width;
    int             height;
    int             wrong;

    width = 16;
    height = 4;
    cfg = mc_cfg(width, height, 1, -1);
    cfg.tnr_a = 24'd16;
    cfg.tnr_b = 32'd4;
    cfg.tnr_gain.gain = 8'd32;
    cfg.tnr_gain.shift = 4'd3;
    cfg.k_min = 9'd32;
    merged = new[width * height];
    prev = new[width * height];
    foreach (merged[i]) merged[i] = {8'h05, 24'(1000 + 37 * i)};
    foreach (prev[i]) prev[i] = 16'(900 + 53 * i);

    msa_model_mc_tnr_frame(cfg, merged, prev, 1'b1, width * height, beats, ref_out);
    expected = msa_model_tnr_pixel(cfg, merged[2*width+3][23:0], prev[0*width+5], 1'b1);
    check("(3, 2) against (5, 0)", beats[2*width+3][23:0], expected.value);
    check("(3, 2) not bypassed", beats[2*width+3][24+MSA_SIDE_BYPASS], 0);
    check("(3, 2) code", ref_out[2*width+3], expected.ref_code);
    expected = msa_model_tnr_pixel(cfg, merged[3*width+13][23:0], prev[1*width+15], 1'b1);
    check("(13, 3) against (15, 1)", beats[3*width+13][23:0], expected.value);
    expected = msa_model_tnr_pixel(cfg, merged[2*width+14][23:0], 16'h0, 1'b0);
    check("(14, 2) without position", beats[2*width+14][23:0], merged[2*width+14][23:0]);
    check("(14, 2) bypassed", beats[2*width+14][24+MSA_SIDE_BYPASS], 1);
    check("(14, 2) code of cur4", ref_out[2*width+14], expected.ref_code);
    check("(3, 1) above the reference", beats[1*width+3][24+MSA_SIDE_BYPASS], 1);
    check("(3, 1) side byte kept", beats[1*width+3][31:24] & ~(8'd1 << MSA_SIDE_BYPASS), 8'h05 & ~(8'd1 << MSA_SIDE_BYPASS));

    // stopped at pixel 40
    msa_model_mc_tnr_frame(cfg, merged, prev, 1'b1, 40, beats, ref_out);
    check("pixel 39 filtered", beats[39][24+MSA_SIDE_BYPASS], 0);
    check("pixel 40 bypassed", beats[40][24+MSA_SIDE_BYPASS], 1);
    msa_model_mc_tnr_frame(cfg, merged, prev, 1'b0, width * height, beats, ref_out);
    wrong = 0;
    foreach (beats[i]) wrong += (beats[i][24+MSA_SIDE_BYPASS] != 1'b1);
    check("frame that does not filter", wrong, 0);

    // a zero vector, and MC clear, are the frame without MC
    plain = cfg;
    plain.mc = 1'b0;
    msa_model_tnr_frame(plain, merged, prev, 50, plain_beats, plain_ref);
    msa_model_mc_tnr_frame(plain, merged, prev, 1'b1, 50, beats, ref_out);
    check("MC clear as without MC", beats == plain_beats && ref_out == plain_ref, 1);
    plain = cfg;
    plain.mc_dx = '0;
    plain.mc_dy = '0;
    msa_model_mc_tnr_frame(plain, merged, prev, 1'b1, 50, beats, ref_out);
    check("zero vector as without MC", beats == plain_beats && ref_out == plain_ref, 1);
  endtask

  // both buffers and their banks
  task automatic test_dram();
    msa_model_dram_t dram;
    msa_cfg_t        cfg;
    logic [15:0]     codes[];
    logic [127:0]    beats[];
    int              lengths[];
    int              length;
    int              raw_start;
    logic [15:0]     row_codes[];

    msa_model_dram_reset(dram);
    check("buffer 0 blank", dram.buffer[0].state, MSA_MODEL_BUF_BLANK);
    cfg = mc_cfg(16, 3, 1, 0);
    codes = new[48];
    foreach (codes[i]) codes[i] = 16'(7 * i);
    msa_model_dram_store(dram, 1'b1, cfg, codes, 48);
    check("buffer 1 held", dram.buffer[1].state, MSA_MODEL_BUF_HELD);
    check("buffer 0 still blank", dram.buffer[0].state, MSA_MODEL_BUF_BLANK);
    check("buffer 1 code 47", dram.buffer[1].codes[47], 16'(7 * 47));
    msa_model_dram_lengths(dram, 1'b1, lengths);
    check("uncompressed buffer has no lengths", lengths.size(), 0);
    msa_model_dram_store(dram, 1'b0, cfg, codes, 20);
    check("partly written buffer", dram.buffer[0].state, MSA_MODEL_BUF_UNKNOWN);
    check("pixel 19 known", dram.buffer[0].known[19], 1);
    check("pixel 20 unknown", dram.buffer[0].known[20], 0);

    cfg.ref_comp = 1'b1;
    msa_model_dram_store(dram, 1'b0, cfg, codes, 48);
    check("compressed buffer held", dram.buffer[0].state, MSA_MODEL_BUF_HELD);
    msa_model_dram_lengths(dram, 1'b0, lengths);
    row_codes = new[16];
    for (int row = 0; row < 3; row++) begin
      for (int col = 0; col < 16; col++) row_codes[col] = codes[row*16+col];
      msa_model_ref_encode_row(row_codes, beats, length, raw_start);
      check($sformatf("bank 0 row %0d length", row), lengths[row], length);
      check($sformatf("bank 0 row %0d beat 0", row), dram.buffer[0].rows[row*2] == beats[0], 1);
    end
    msa_model_dram_lose(dram, 1'b0);
    check("buffer cut by a reset", dram.buffer[0].state, MSA_MODEL_BUF_UNKNOWN);
    check("bank kept through a reset", dram.buffer[0].lengths.size(), 3);
  endtask

  initial begin
    test_registers();
    test_clamp();
    test_buffers();
    test_window();
    test_traffic();
    test_filter();
    test_dram();
    $display("model motion compensation test: %0d checks, %0d errors", checks, errors);
    if (errors == 0 && checks != 0) $display("TEST PASSED");
    else $error("model motion compensation test failed");
    $finish;
  end
endmodule
