package msa_model_pkg;
  import msa_pkg::*;

  // intermediate values of one output pixel
  typedef struct packed {
    logic [15:0]        clip_max;
    logic [8:0]         clip_weight;
    logic [23:0]        short_norm;
    logic [15:0]        mean_long;
    logic [15:0]        mean_short;
    logic [23:0]        mean_short_norm;
    logic [23:0]        motion_diff;
    logic [47:0]        noise_var;
    logic signed [15:0] log_ratio;
    logic [5:0]         confidence;
    logic [8:0]         weight;
    logic [23:0]        value;
    logic [7:0]         side;
    // led flicker and stage 2
    logic               flicker;
    logic [23:0]        short_floor;
    logic [23:0]        value1;
    logic [15:0]        short_clip_max;
    logic [8:0]         short_clip_weight;
    logic [23:0]        vshort_norm;
    logic [15:0]        mean_vshort;
    logic [23:0]        mean_vshort_norm;
    logic [23:0]        motion_diff2;
    logic [47:0]        noise_var2;
    logic signed [15:0] log_ratio2;
    logic [5:0]         confidence2;
    logic               flicker2;
    logic [8:0]         weight2;
    logic [23:0]        vshort_floor;
    logic [8:0]         weight_combined;
  } msa_model_pixel_t;

  // run mode of a frame after any fallback
  typedef enum int {
    MSA_MODEL_LINEAR = 0,
    MSA_MODEL_DUAL   = 1,
    MSA_MODEL_TRIPLE = 2
  } msa_model_mode_e;

  // what the input side makes of a frame's line sequence
  typedef struct {
    msa_model_mode_e mode;
    bit              linear_event;
    bit              dual_event;
    bit              order_error;
    int              fault_line;
    bit              complete;
    int              complete_line;
    int              extra_rows;
    int              kept[3];
  } msa_model_order_t;

  // temporal filter result of one pixel
  typedef struct packed {
    logic [23:0] value;
    logic        bypass;
    logic [15:0] ref_code;
    logic [8:0]  gain;
    logic [27:0] value4;
  } msa_model_tnr_t;

  localparam int MSA_MODEL_HIST_BINS = 256;
  localparam int MSA_MODEL_ZONE_GRID = 8;
  localparam int MSA_MODEL_ZONES = MSA_MODEL_ZONE_GRID * MSA_MODEL_ZONE_GRID;
  localparam longint MSA_MODEL_COUNT_MAX = 64'hFF_FFFF;

  // register reset values
  function automatic msa_cfg_t msa_model_default_cfg();
    msa_cfg_t cfg;
    cfg = '0;
    cfg.width = 12'd3840;
    cfg.height = 12'd2160;
    cfg.stagger = 6'd32;
    cfg.cfa_pattern = MSA_CFA_RGGB;
    cfg.ratio = 16'h0800;
    cfg.clip_lo = 16'hE000;
    cfg.clip_hi = 16'hF000;
    cfg.clip_gain = 16'd1;
    cfg.clip_shift = 5'd4;
    cfg.lean_level = 16'h8000;
    cfg.k_min = 9'd64;
    cfg.k_max = 9'd256;
    cfg.ref_stride = 24'h00_1E00;
    cfg.la_max = 4'd8;
    cfg.wr_max = 4'd8;
    cfg.zone_width = 12'd480;
    cfg.zone_height = 12'd270;
    cfg.dec_nseg = 5'd1;
    cfg.enc_nseg = 5'd1;
    cfg.ref_nseg = 5'd1;
    cfg.stagger_vs = 4'd8;
    cfg.ratio_vs = 16'h8000;
    cfg.lean_level2 = 24'h80_0000;
    cfg.lfm_min = 6'd16;
    cfg.clip2_lo = 16'hE000;
    cfg.clip2_hi = 16'hF000;
    cfg.clip2_gain = 16'd1;
    cfg.clip2_shift = 5'd4;
    for (int i = 0; i < MSA_PWL_SEGS; i++) begin
      cfg.dec[i].shift = 4'd4;
      cfg.enc[i].shift = 5'd12;
      cfg.refc[i].shift = 5'd12;
    end
    return cfg;
  endfunction

  // a full-word register write into a pending set; offsets outside the pending set are ignored
  function automatic msa_cfg_t msa_model_reg_write(input msa_cfg_t cfg, input logic [MSA_APB_ADDR_W-1:0] offset,
                                                   input logic [31:0] data);
    msa_cfg_t next;
    int       segment;
    next = cfg;
    segment = int'(offset[6:3]);
    case (offset) inside
      MSA_REG_CTRL: begin
        next.enable = data[0];
        next.linear_force = data[1];
        next.tnr_en = data[2];
        next.stats_en = data[3];
        next.motion_en = data[4];
        next.triple = data[5];
        next.lfm = data[6];
        next.split = data[7];
        next.ref_comp = data[8];
        next.mc = data[9];
      end
      MSA_REG_WIDTH: next.width = data[11:0];
      MSA_REG_HEIGHT: next.height = data[11:0];
      MSA_REG_STAGGER: next.stagger = data[5:0];
      MSA_REG_LINE_GAP_MAX: next.line_gap_max = data[19:0];
      MSA_REG_CFA: begin
        next.cfa_pattern = msa_cfa_pattern_e'(data[0]);
        next.cfa_phase = data[2:1];
      end
      MSA_REG_RATIO: next.ratio = data[15:0];
      MSA_REG_BLACK_LEVEL01: begin
        next.black_level[0] = data[15:0];
        next.black_level[1] = data[31:16];
      end
      MSA_REG_BLACK_LEVEL23: begin
        next.black_level[2] = data[15:0];
        next.black_level[3] = data[31:16];
      end
      MSA_REG_CLIP_LO: next.clip_lo = data[15:0];
      MSA_REG_CLIP_HI: next.clip_hi = data[15:0];
      MSA_REG_CLIP_GAIN: begin
        next.clip_gain = data[15:0];
        next.clip_shift = data[20:16];
      end
      [13'h050 : 13'h05C]: if (offset[1:0] == 2'b00) next.mot_a[offset[3:2]] = data[23:0];
      [13'h060 : 13'h06C]: if (offset[1:0] == 2'b00) next.mot_b[offset[3:2]] = data;
      MSA_REG_MOT_PARAM: begin
        next.mot_gain.offset = data[11:0];
        next.mot_gain.gain = data[23:16];
        next.mot_gain.shift = data[27:24];
      end
      MSA_REG_LEAN_LEVEL: next.lean_level = data[15:0];
      MSA_REG_TNR_A: next.tnr_a = data[23:0];
      MSA_REG_TNR_B: next.tnr_b = data;
      MSA_REG_TNR_PARAM: begin
        next.tnr_gain.offset = data[11:0];
        next.tnr_gain.gain = data[23:16];
        next.tnr_gain.shift = data[27:24];
      end
      MSA_REG_TNR_K: begin
        next.k_min = data[8:0];
        next.k_max = data[24:16];
      end
      MSA_REG_REF_BASE: next.ref_base = {data[31:8], 8'h00};
      MSA_REG_REF_STRIDE: next.ref_stride = {data[23:8], 8'h00};
      MSA_REG_DMA_LIMIT: begin
        next.la_max = data[3:0];
        next.wr_max = data[11:8];
      end
      MSA_REG_REF_BASE_B: next.ref_base_b = {data[31:8], 8'h00};
      MSA_REG_MC_VEC: begin
        next.mc_dx = data[8:0];
        next.mc_dy = data[22:16];
      end
      MSA_REG_STATS_ZONE: begin
        next.zone_width = data[11:0];
        next.zone_height = data[27:16];
      end
      MSA_REG_STAGGER_VS: next.stagger_vs = data[3:0];
      MSA_REG_RATIO_VS: next.ratio_vs = data[15:0];
      MSA_REG_LEAN_LEVEL2: next.lean_level2 = data[23:0];
      MSA_REG_LFM: next.lfm_min = data[5:0];
      [13'h0D0 : 13'h0DC]: if (offset[1:0] == 2'b00) next.mot2_a[offset[3:2]] = data[23:0];
      [13'h0E0 : 13'h0EC]: if (offset[1:0] == 2'b00) next.mot2_b[offset[3:2]] = data;
      MSA_REG_CLIP2_LO: next.clip2_lo = data[15:0];
      MSA_REG_CLIP2_HI: next.clip2_hi = data[15:0];
      MSA_REG_CLIP2_GAIN: begin
        next.clip2_gain = data[15:0];
        next.clip2_shift = data[20:16];
      end
      MSA_REG_BLACK_S01: begin
        next.black_s[0] = data[15:0];
        next.black_s[1] = data[31:16];
      end
      MSA_REG_BLACK_S23: begin
        next.black_s[2] = data[15:0];
        next.black_s[3] = data[31:16];
      end
      MSA_REG_BLACK_VS01: begin
        next.black_vs[0] = data[15:0];
        next.black_vs[1] = data[31:16];
      end
      MSA_REG_BLACK_VS23: begin
        next.black_vs[2] = data[15:0];
        next.black_vs[3] = data[31:16];
      end
      MSA_REG_PWL_NSEG: begin
        next.dec_nseg = data[4:0];
        next.enc_nseg = data[12:8];
        next.ref_nseg = data[20:16];
      end
      [13'h100 : 13'h17C]: begin
        if (offset[2:0] == 3'b000) begin
          next.dec[segment].start_code = data[11:0];
          next.dec[segment].shift = data[19:16];
        end else if (offset[2:0] == 3'b100) begin
          next.dec[segment].start_value = data[15:0];
        end
      end
      [13'h180 : 13'h1FC]: begin
        if (offset[2:0] == 3'b000) begin
          next.enc[segment].start_code = data[11:0];
          next.enc[segment].shift = data[20:16];
        end else if (offset[2:0] == 3'b100) begin
          next.enc[segment].start_value = data[23:0];
        end
      end
      [13'h200 : 13'h27C]: begin
        if (offset[2:0] == 3'b000) begin
          next.refc[segment].start_code = data[15:0];
          next.refc[segment].shift = data[20:16];
        end else if (offset[2:0] == 3'b100) begin
          next.refc[segment].start_value = data[27:0];
        end
      end
      default: ;
    endcase
    return next;
  endfunction

  // a frame committed as split: LINEAR wins over SPLIT
  function automatic bit msa_model_is_split(input msa_cfg_t cfg);
    return cfg.split && !cfg.linear_force;
  endfunction

  // Commit clamps, counting the clamped values (up to six, eight with the vector). The vector is
  // clamped only in the front variant. A commit with ENABLE 0 is clamped and counted here too,
  // although it raises no CFG_ERR and adds nothing to counter 14.
  function automatic msa_cfg_t msa_model_commit_count(input msa_cfg_t pending, output int clamps,
                                                      input bit front = 1'b1);
    msa_cfg_t cfg;
    int       width;
    int       height;
    int       stagger;
    int       stagger_vs;
    int       limit;
    int       dx;
    int       dy;

    cfg = pending;
    clamps = 0;

    if (pending.ratio < 16'h0080) cfg.ratio = 16'h0080;
    else if (pending.ratio > 16'h8000) cfg.ratio = 16'h8000;
    if (cfg.ratio != pending.ratio) clamps++;

    width = int'(pending.width);
    if (width < int'(MSA_MIN_WIDTH)) width = int'(MSA_MIN_WIDTH);
    if (width > int'(MSA_MAX_WIDTH)) width = int'(MSA_MAX_WIDTH);
    width = width & ~7;
    cfg.width = MSA_COL_W'(width);
    if (cfg.width != pending.width) clamps++;

    height = int'(pending.height);
    if (height < int'(MSA_MIN_HEIGHT)) height = int'(MSA_MIN_HEIGHT);
    if (height > int'(MSA_MAX_HEIGHT)) height = int'(MSA_MAX_HEIGHT);
    cfg.height = MSA_ROW_W'(height);
    if (cfg.height != pending.height) clamps++;

    // motion vector
    if (front && pending.mc && pending.tnr_en) begin
      dx = int'($signed(pending.mc_dx));
      dy = int'($signed(pending.mc_dy));
      if (dx < -MSA_MC_DX_MAX) dx = -MSA_MC_DX_MAX;
      if (dx > MSA_MC_DX_MAX) dx = MSA_MC_DX_MAX;
      if (dy < -MSA_MC_DY_MAX) dy = -MSA_MC_DY_MAX;
      if (dy > MSA_MC_DY_MAX) dy = MSA_MC_DY_MAX;
      cfg.mc_dx = MSA_MC_DX_W'(dx);
      cfg.mc_dy = MSA_MC_DY_W'(dy);
      if (cfg.mc_dx != pending.mc_dx) clamps++;
      if (cfg.mc_dy != pending.mc_dy) clamps++;
    end

    // split frames have no stagger, so STAGGER and STAGGER_VS pass unclamped
    if (msa_model_is_split(pending)) begin
      if (pending.triple) begin
        if (pending.ratio_vs < cfg.ratio) cfg.ratio_vs = cfg.ratio;
        else if (pending.ratio_vs > 16'h8000) cfg.ratio_vs = 16'h8000;
        if (cfg.ratio_vs != pending.ratio_vs) clamps++;
      end
      return cfg;
    end

    stagger = int'(pending.stagger);
    if (stagger < 1) stagger = 1;
    if (stagger > int'(MSA_MAX_STAGGER)) stagger = int'(MSA_MAX_STAGGER);
    if (stagger > height - 1) stagger = height - 1;
    cfg.stagger = 6'(stagger);
    if (cfg.stagger != pending.stagger) clamps++;

    // triple frames
    if (pending.triple && !pending.linear_force) begin
      if (pending.ratio_vs < cfg.ratio) cfg.ratio_vs = cfg.ratio;
      else if (pending.ratio_vs > 16'h8000) cfg.ratio_vs = 16'h8000;
      if (cfg.ratio_vs != pending.ratio_vs) clamps++;

      stagger_vs = int'(pending.stagger_vs);
      if (stagger_vs < 1) stagger_vs = 1;
      if (stagger_vs > int'(MSA_MAX_STAGGER_VS)) stagger_vs = int'(MSA_MAX_STAGGER_VS);
      limit = ((height - 1 < int'(MSA_MAX_DELAY)) ? height - 1 : int'(MSA_MAX_DELAY)) - stagger;
      if (limit < 1) begin
        cfg.triple = 1'b0;
        cfg.stagger_vs = 4'(stagger_vs);
        clamps++;
      end else begin
        if (stagger_vs > limit) stagger_vs = limit;
        cfg.stagger_vs = 4'(stagger_vs);
        if (cfg.stagger_vs != pending.stagger_vs) clamps++;
      end
    end

    return cfg;
  endfunction

  // cfg_err: any value clamped, whatever ENABLE
  function automatic msa_cfg_t msa_model_commit(input msa_cfg_t pending, output bit cfg_err, input bit front = 1'b1);
    int clamps;
    msa_cfg_t cfg;
    cfg = msa_model_commit_count(pending, clamps, front);
    cfg_err = (clamps != 0);
    return cfg;
  endfunction

  // mode a committed frame starts in
  function automatic msa_model_mode_e msa_model_committed_mode(input msa_cfg_t cfg);
    if (cfg.linear_force) return MSA_MODEL_LINEAR;
    if (cfg.triple) return MSA_MODEL_TRIPLE;
    return MSA_MODEL_DUAL;
  endfunction

  // exposures a mode keeps
  function automatic bit msa_model_keeps(input msa_model_mode_e mode, input int exposure);
    case (mode)
      MSA_MODEL_LINEAR: return exposure == 0;
      MSA_MODEL_DUAL: return exposure == 0 || exposure == 1;
      default: return exposure >= 0 && exposure <= 2;
    endcase
  endfunction

  // the only legal line sequence of a mode, as exposure and row per line. Line time t of a staggered
  // frame carries VS(t - D), S(t - S) and L(t) in this order, and a split frame sends row by row.
  function automatic void msa_model_line_order(input msa_cfg_t cfg, input msa_model_mode_e mode,
                                               output int exposures[$], output int rows[$]);
    int height;
    int stagger;
    int delay;
    int times;
    height = int'(cfg.height);
    stagger = int'(cfg.stagger);
    delay = stagger + int'(cfg.stagger_vs);
    exposures.delete();
    rows.delete();
    if (msa_model_is_split(cfg) && mode != MSA_MODEL_LINEAR) begin
      for (int row = 0; row < height; row++) begin
        for (int exposure = 0; exposure < ((mode == MSA_MODEL_TRIPLE) ? 3 : 2); exposure++) begin
          exposures.push_back(exposure);
          rows.push_back(row);
        end
      end
      return;
    end
    case (mode)
      MSA_MODEL_LINEAR: times = height;
      MSA_MODEL_DUAL: times = height + stagger;
      default: times = height + delay;
    endcase
    for (int t = 0; t < times; t++) begin
      if (mode == MSA_MODEL_TRIPLE && t >= delay && t - delay < height) begin
        exposures.push_back(2);
        rows.push_back(t - delay);
      end
      if (mode != MSA_MODEL_LINEAR && t >= stagger && t - stagger < height) begin
        exposures.push_back(1);
        rows.push_back(t - stagger);
      end
      if (t < height) begin
        exposures.push_back(0);
        rows.push_back(t);
      end
    end
  endfunction

  // the place of very-short row 0 by the counts of kept lines ("Automatic fallback")
  function automatic bit msa_model_vshort0_place(input int kept[3], input int height, input int stagger,
                                                 input int stagger_vs, input bit split);
    return kept[2] == 0 && (kept[1] == stagger_vs || kept[1] >= height) &&
           (split || kept[0] == kept[1] + stagger || kept[0] >= height);
  endfunction

  // Line checks of one frame from the exposure ids of its line starts, the start-of-frame line
  // first. Length faults, gaps and timing are left to the caller.
  function automatic msa_model_order_t msa_model_order(input msa_cfg_t cfg, input int exposures[$]);
    msa_model_order_t result;
    msa_model_mode_e  committed;
    int               order[$];
    int               rows[$];
    int               accepted;
    int               exposure;
    int               stagger;
    int               stagger_vs;
    bit               split;

    committed = msa_model_committed_mode(cfg);
    split = msa_model_is_split(cfg);
    stagger = split ? 1 : int'(cfg.stagger);
    stagger_vs = int'(cfg.stagger_vs);
    result.mode = committed;
    result.linear_event = 0;
    result.dual_event = 0;
    result.order_error = 0;
    result.fault_line = -1;
    result.complete = 0;
    result.complete_line = -1;
    result.extra_rows = 0;
    result.kept = '{0, 0, 0};
    if (!cfg.enable) return result;

    msa_model_line_order(cfg, committed, order, rows);
    accepted = 0;
    foreach (exposures[i]) begin
      exposure = (i == 0) ? 0 : exposures[i];
      if (result.order_error) break;

      // id 3 is an order error in every mode, complete or not
      if (exposure == 3) begin
        result.order_error = 1;
        result.fault_line = i;
        continue;
      end

      // exposures the committed mode does not keep are discarded
      if (!msa_model_keeps(committed, exposure)) continue;

      if (result.complete) begin
        result.extra_rows++;
        continue;
      end

      if (msa_model_keeps(result.mode, exposure) && accepted < order.size() && order[accepted] == exposure) begin
        accepted++;
        result.kept[exposure]++;
      end else if (result.mode != MSA_MODEL_LINEAR && exposure == 0 && result.kept[1] == 0 &&
                   result.kept[0] == stagger) begin
        result.mode = MSA_MODEL_LINEAR;
        result.linear_event = 1;
        msa_model_line_order(cfg, result.mode, order, rows);
        accepted = result.kept[0] + 1;
        result.kept[0]++;
      end else if (result.mode == MSA_MODEL_TRIPLE && exposure == (split ? 0 : 1) &&
                   msa_model_vshort0_place(result.kept, int'(cfg.height), stagger, split ? 1 : stagger_vs, split)) begin
        // a long line of a split frame, or a short line, in the place of very-short row 0
        result.mode = MSA_MODEL_DUAL;
        result.dual_event = 1;
        msa_model_line_order(cfg, result.mode, order, rows);
        accepted = result.kept[0] + result.kept[1] + 1;
        result.kept[exposure]++;
      end else begin
        result.order_error = 1;
        result.fault_line = i;
        continue;
      end

      if (accepted == order.size()) begin
        result.complete = 1;
        result.complete_line = i;
      end
    end
    return result;
  endfunction

  // segment count of a pwl table
  function automatic int msa_model_nseg(input logic [MSA_SEG_W-1:0] field);
    int count;
    count = int'(field);
    if (count == 0) return 1;
    if (count > int'(MSA_PWL_SEGS)) return int'(MSA_PWL_SEGS);
    return count;
  endfunction

  function automatic logic [1:0] msa_model_channel(input msa_cfg_t cfg, input int row, input int col);
    logic row_odd;
    logic col_odd;
    row_odd = row[0] ^ cfg.cfa_phase[1];
    col_odd = col[0] ^ cfg.cfa_phase[0];
    return {row_odd, col_odd};
  endfunction

  // black level of a capture: split frames have one per exposure
  function automatic msa_lin_t msa_model_black(input msa_cfg_t cfg, input logic [1:0] channel, input int exposure);
    if (msa_model_is_split(cfg) && exposure == 1) return cfg.black_s[channel];
    if (msa_model_is_split(cfg) && exposure == 2) return cfg.black_vs[channel];
    return cfg.black_level[channel];
  endfunction

  // decode with the black level of the long exposure, or of the given capture
  function automatic msa_lin_t msa_model_decode(input msa_cfg_t cfg, input msa_code_t code,
                                                input logic [1:0] channel, input int exposure = 0);
    int     count;
    int     segment;
    longint diff;
    longint value;

    count = msa_model_nseg(cfg.dec_nseg);
    segment = 0;
    for (int i = 0; i < count; i++) begin
      if (cfg.dec[i].start_code <= code) segment = i;
    end

    diff = longint'(code) - longint'(cfg.dec[segment].start_code);
    if (diff < 0) diff = 0;
    value = longint'(cfg.dec[segment].start_value) + (diff << cfg.dec[segment].shift);
    if (value > 64'hFFFF) value = 64'hFFFF;

    value = value - longint'(msa_model_black(cfg, channel, exposure));
    if (value < 0) value = 0;
    return msa_lin_t'(value);
  endfunction

  // pwl encode: the last segment whose start value is at or below the input, rounded to nearest
  function automatic longint msa_model_pwl_encode(input longint start_code[MSA_PWL_SEGS],
                                                  input longint start_value[MSA_PWL_SEGS],
                                                  input int shift[MSA_PWL_SEGS], input int count,
                                                  input longint value, input longint code_max);
    int     segment;
    longint diff;
    longint half;
    longint code;

    segment = 0;
    for (int i = 0; i < count; i++) begin
      if (start_value[i] <= value) segment = i;
    end

    diff = value - start_value[segment];
    if (diff < 0) diff = 0;
    half = (shift[segment] == 0) ? 0 : (64'd1 << (shift[segment] - 1));
    code = start_code[segment] + ((diff + half) >> shift[segment]);
    if (code > code_max) code = code_max;
    return code;
  endfunction

  // companion output encode
  function automatic logic [11:0] msa_model_encode12(input msa_cfg_t cfg, input msa_out_t value);
    longint start_code [MSA_PWL_SEGS];
    longint start_value[MSA_PWL_SEGS];
    int     shift      [MSA_PWL_SEGS];

    for (int i = 0; i < MSA_PWL_SEGS; i++) begin
      start_code[i]  = longint'(cfg.enc[i].start_code);
      start_value[i] = longint'(cfg.enc[i].start_value);
      shift[i]       = int'(cfg.enc[i].shift);
    end
    return 12'(msa_model_pwl_encode(start_code, start_value, shift, msa_model_nseg(cfg.enc_nseg),
                                    longint'(value), 64'hFFF));
  endfunction

  // reference encode
  function automatic logic [15:0] msa_model_encode_ref(input msa_cfg_t cfg, input logic [27:0] value);
    longint start_code [MSA_PWL_SEGS];
    longint start_value[MSA_PWL_SEGS];
    int     shift      [MSA_PWL_SEGS];

    for (int i = 0; i < MSA_PWL_SEGS; i++) begin
      start_code[i]  = longint'(cfg.refc[i].start_code);
      start_value[i] = longint'(cfg.refc[i].start_value);
      shift[i]       = int'(cfg.refc[i].shift);
    end
    return 16'(msa_model_pwl_encode(start_code, start_value, shift, msa_model_nseg(cfg.ref_nseg),
                                    longint'(value), 64'hFFFF));
  endfunction

  // reference decode, no black level
  function automatic logic [27:0] msa_model_decode_ref(input msa_cfg_t cfg, input logic [15:0] code);
    int     count;
    int     segment;
    longint diff;
    longint value;

    count = msa_model_nseg(cfg.ref_nseg);
    segment = 0;
    for (int i = 0; i < count; i++) begin
      if (cfg.refc[i].start_code <= code) segment = i;
    end

    diff = longint'(code) - longint'(cfg.refc[segment].start_code);
    if (diff < 0) diff = 0;
    value = longint'(cfg.refc[segment].start_value) + (diff << cfg.refc[segment].shift);
    if (value > 64'hFFF_FFFF) value = 64'hFFF_FFFF;
    return 28'(value);
  endfunction

  function automatic logic [9:0] msa_model_log2q4(input logic [47:0] value);
    int         position;
    logic [3:0] fraction;

    position = -1;
    for (int i = 0; i < 48; i++) begin
      if (value[i]) position = i;
    end
    if (position < 0) return 10'd0;

    if (position >= 4) fraction = 4'((value >> (position - 4)) & 48'hF);
    else fraction = 4'((value << (4 - position)) & 48'hF);
    return 10'(16 * position + int'(fraction));
  endfunction

  // border mirroring without repeating the edge
  function automatic int msa_model_mirror(input int index, input int size);
    if (index < 0) return -index;
    if (index >= size) return 2 * (size - 1) - index;
    return index;
  endfunction

  function automatic msa_weight_t msa_model_ramp_weight(input msa_lin_t clip_max, input msa_lin_t low,
                                                        input msa_lin_t high, input logic [15:0] gain,
                                                        input logic [4:0] shift);
    longint ramp;
    if (clip_max >= high) return 9'd256;
    if (clip_max <= low) return 9'd0;
    ramp = ((longint'(clip_max) - longint'(low)) * longint'(gain)) >> shift;
    if (ramp > 256) ramp = 256;
    return 9'(ramp);
  endfunction

  function automatic msa_weight_t msa_model_clip_weight(input msa_cfg_t cfg, input msa_lin_t clip_max);
    return msa_model_ramp_weight(clip_max, cfg.clip_lo, cfg.clip_hi, cfg.clip_gain, cfg.clip_shift);
  endfunction

  // c2: CLIP2 in split frames, the shared thresholds otherwise
  function automatic msa_weight_t msa_model_clip_weight2(input msa_cfg_t cfg, input msa_lin_t clip_max);
    if (msa_model_is_split(cfg))
      return msa_model_ramp_weight(clip_max, cfg.clip2_lo, cfg.clip2_hi, cfg.clip2_gain, cfg.clip2_shift);
    return msa_model_clip_weight(cfg, clip_max);
  endfunction

  // short threshold of the zone counts
  function automatic msa_lin_t msa_model_short_clip_level(input msa_cfg_t cfg);
    return msa_model_is_split(cfg) ? cfg.clip2_hi : cfg.clip_hi;
  endfunction

  // a linear value times a 9.7 ratio, rounded
  function automatic msa_out_t msa_model_normalize(input msa_lin_t value, input logic [15:0] ratio);
    return 24'((longint'(value) * longint'(ratio) + 64) >> 7);
  endfunction

  function automatic msa_out_t msa_model_norm_short(input msa_cfg_t cfg, input msa_lin_t short_px);
    return msa_model_normalize(short_px, cfg.ratio);
  endfunction

  // binomial 3x3 mean of same-colour taps
  function automatic msa_lin_t msa_model_mean(input msa_tap3_t taps);
    longint sum;
    sum = 0;
    for (int i = 0; i < 3; i++) begin
      for (int j = 0; j < 3; j++) begin
        sum += longint'(taps[i][j]) * ((i == 1) ? 2 : 1) * ((j == 1) ? 2 : 1);
      end
    end
    return 16'((sum + 8) >> 4);
  endfunction

  function automatic msa_weight_t msa_model_lean(input msa_weight_t clip_weight, input msa_conf_t confidence,
                                                 input msa_lin_t mean_long, input msa_lin_t lean_level);
    int c;
    int m;
    c = int'(clip_weight);
    m = int'(confidence);
    if (c >= 256) return 9'd256;
    if (mean_long >= lean_level) return 9'(c + (((256 - c) * m) >> 6));
    return 9'(c - ((c * m) >> 6));
  endfunction

  function automatic msa_out_t msa_model_merge(input msa_lin_t long_px, input msa_out_t short_norm,
                                               input msa_weight_t weight);
    longint w;
    longint sum;
    w = longint'(weight);
    sum = (256 - w) * longint'(long_px) + w * longint'(short_norm) + 128;
    return 24'(sum >> 8);
  endfunction

  function automatic msa_out_t msa_model_merge24(input msa_out_t first, input msa_out_t second,
                                                 input msa_weight_t weight);
    longint w;
    longint sum;
    w = longint'(weight);
    sum = (256 - w) * longint'(first) + w * longint'(second) + 128;
    return 24'(sum >> 8);
  endfunction

  function automatic logic [7:0] msa_model_side(input msa_weight_t weight, input msa_weight_t clip_weight,
                                                input msa_conf_t confidence, input bit bypass,
                                                input bit error);
    logic [3:0] weight_field;
    weight_field = (weight >= 9'd240) ? 4'd15 : weight[7:4];
    return {error, bypass, confidence != 0, clip_weight == 9'd256, weight_field};
  endfunction

  // lean of either stage: the mean is the longer exposure's, a flagged pixel always leans long
  function automatic msa_weight_t msa_model_lean_stage(input msa_weight_t clip_weight, input msa_conf_t confidence,
                                                       input logic [23:0] mean, input logic [23:0] lean_level,
                                                       input bit flicker);
    int c;
    int m;
    c = int'(clip_weight);
    m = int'(confidence);
    if (c >= 256) return 9'd256;
    if (mean >= lean_level && !flicker) return 9'(c + (((256 - c) * m) >> 6));
    return 9'(c - ((c * m) >> 6));
  endfunction

  // confidence from a mean difference and its noise variance, shared by both stages
  function automatic msa_conf_t msa_model_confidence(input msa_cfg_t cfg, input longint diff, input longint variance,
                                                     output logic signed [15:0] log_ratio);
    int z;
    int t;
    int m;
    z = 2 * int'(msa_model_log2q4(48'(diff))) - int'(msa_model_log2q4(48'(variance)));
    log_ratio = 16'(z);
    t = (z - int'($signed(cfg.mot_gain.offset))) * int'(cfg.mot_gain.gain);
    m = t >>> cfg.mot_gain.shift;
    if (m < 0) m = 0;
    if (m > 63) m = 63;
    if (!cfg.motion_en || diff == 0) m = 0;
    return 6'(m);
  endfunction

  function automatic bit msa_model_flicker(input msa_cfg_t cfg, input longint darker, input longint brighter,
                                           input msa_conf_t confidence);
    int floor;
    floor = (cfg.lfm_min == 0) ? 1 : int'(cfg.lfm_min);
    return cfg.lfm && darker < brighter && int'(confidence) >= floor;
  endfunction

  function automatic msa_out_t msa_model_norm_vshort(input msa_cfg_t cfg, input msa_lin_t vshort_px);
    return msa_model_normalize(vshort_px, cfg.ratio_vs);
  endfunction

  // stage-2 floor F2: CLIP_HI in long units through RATIO
  function automatic msa_out_t msa_model_vshort_floor(input msa_cfg_t cfg);
    return msa_model_norm_short(cfg, cfg.clip_hi);
  endfunction

  // weight of the shorter exposures together, for the side byte
  function automatic msa_weight_t msa_model_combined_weight(input msa_weight_t weight1, input msa_weight_t weight2);
    int keep;
    keep = ((256 - int'(weight1)) * (256 - int'(weight2))) >> 8;
    return 9'(256 - keep);
  endfunction

  // merge of one pixel from its taps in any mode, with neither BYPASS nor ERROR in its side byte
  function automatic msa_model_pixel_t msa_model_pixel3(input msa_cfg_t cfg, input bit linear, input bit triple,
                                                        input logic [1:0] channel, input msa_tap3_t taps_long,
                                                        input msa_tap3_t taps_short, input msa_tap3_t taps_vshort);
    msa_model_pixel_t pixel;
    longint           diff;
    longint           variance;
    logic signed [15:0] log_ratio;
    msa_out_t         short_in;
    msa_out_t         vshort_in;
    bit               split;

    pixel = '0;
    split = msa_model_is_split(cfg);

    // clip weight
    pixel.clip_max = taps_long[0][0];
    for (int i = 0; i < 3; i++) begin
      for (int j = 0; j < 3; j++) begin
        if (taps_long[i][j] > pixel.clip_max) pixel.clip_max = taps_long[i][j];
      end
    end
    pixel.clip_weight = msa_model_clip_weight(cfg, pixel.clip_max);
    pixel.mean_long = msa_model_mean(taps_long);

    if (linear) begin
      pixel.weight = '0;
      pixel.value = 24'(taps_long[1][1]);
      pixel.value1 = pixel.value;
      pixel.side = msa_model_side(pixel.weight, pixel.clip_weight, '0, 1'b0, 1'b0);
      return pixel;
    end

    pixel.short_norm = msa_model_norm_short(cfg, taps_short[1][1]);

    // stage-1 confidence and flicker
    pixel.mean_short = msa_model_mean(taps_short);
    pixel.mean_short_norm = msa_model_norm_short(cfg, pixel.mean_short);
    diff = longint'(pixel.mean_short_norm) - longint'(pixel.mean_long);
    if (diff < 0) diff = -diff;
    pixel.motion_diff = 24'(diff);
    variance = ((longint'(cfg.mot_a[channel]) * longint'(pixel.mean_long)) >> 8) + longint'(cfg.mot_b[channel]);
    pixel.noise_var = 48'(variance);
    pixel.confidence = msa_model_confidence(cfg, diff, variance, log_ratio);
    pixel.log_ratio = log_ratio;
    pixel.flicker = msa_model_flicker(cfg, longint'(pixel.mean_short_norm), longint'(pixel.mean_long),
                                      pixel.confidence);

    // the captures of a split frame are simultaneous: no motion and no flicker
    if (split) begin
      pixel.confidence = '0;
      pixel.flicker = 1'b0;
    end

    // stage-1 weight and merge
    pixel.weight = msa_model_lean_stage(pixel.clip_weight, pixel.confidence, 24'(pixel.mean_long),
                                        24'(cfg.lean_level), pixel.flicker);
    short_in = pixel.short_norm;
    if (pixel.flicker && taps_long[1][1] >= cfg.clip_hi && short_in < 24'(cfg.clip_hi)) short_in = 24'(cfg.clip_hi);
    pixel.short_floor = short_in;
    pixel.value1 = msa_model_merge(taps_long[1][1], short_in, pixel.weight);
    pixel.value = pixel.value1;
    pixel.weight_combined = pixel.weight;

    if (triple) begin
      // short clip weight
      pixel.short_clip_max = taps_short[0][0];
      for (int i = 0; i < 3; i++) begin
        for (int j = 0; j < 3; j++) begin
          if (taps_short[i][j] > pixel.short_clip_max) pixel.short_clip_max = taps_short[i][j];
        end
      end
      pixel.short_clip_weight = msa_model_clip_weight2(cfg, pixel.short_clip_max);
      pixel.vshort_norm = msa_model_norm_vshort(cfg, taps_vshort[1][1]);

      // stage-2 confidence and flicker, in long units against the normalized short mean
      pixel.mean_vshort = msa_model_mean(taps_vshort);
      pixel.mean_vshort_norm = msa_model_norm_vshort(cfg, pixel.mean_vshort);
      diff = longint'(pixel.mean_vshort_norm) - longint'(pixel.mean_short_norm);
      if (diff < 0) diff = -diff;
      pixel.motion_diff2 = 24'(diff);
      variance = ((longint'(cfg.mot2_a[channel]) * longint'(pixel.mean_short_norm)) >> 8) +
                 longint'(cfg.mot2_b[channel]);
      pixel.noise_var2 = 48'(variance);
      pixel.confidence2 = msa_model_confidence(cfg, diff, variance, log_ratio);
      pixel.log_ratio2 = log_ratio;
      pixel.flicker2 = msa_model_flicker(cfg, longint'(pixel.mean_vshort_norm), longint'(pixel.mean_short_norm),
                                         pixel.confidence2);
      if (split) begin
        pixel.confidence2 = '0;
        pixel.flicker2 = 1'b0;
      end

      // stage-2 weight and merge
      if (pixel.weight == 0) pixel.weight2 = 9'd0;
      else pixel.weight2 = msa_model_lean_stage(pixel.short_clip_weight, pixel.confidence2, pixel.mean_short_norm,
                                                cfg.lean_level2, pixel.flicker2);
      vshort_in = pixel.vshort_norm;
      if (pixel.flicker2 && taps_short[1][1] >= cfg.clip_hi && vshort_in < msa_model_vshort_floor(cfg))
        vshort_in = msa_model_vshort_floor(cfg);
      pixel.vshort_floor = vshort_in;
      pixel.value = msa_model_merge24(pixel.value1, vshort_in, pixel.weight2);
      pixel.weight_combined = msa_model_combined_weight(pixel.weight, pixel.weight2);
    end

    pixel.side = msa_model_side(pixel.weight_combined, pixel.clip_weight,
                                pixel.confidence | (triple ? pixel.confidence2 : 6'd0), 1'b0, 1'b0);
    return pixel;
  endfunction

  // dual or linear merge, as release 1.0 with LFM added
  function automatic msa_model_pixel_t msa_model_pixel(input msa_cfg_t cfg, input bit linear,
                                                       input logic [1:0] channel, input msa_tap3_t taps_long,
                                                       input msa_tap3_t taps_short);
    return msa_model_pixel3(cfg, linear, 1'b0, channel, taps_long, taps_short, '0);
  endfunction

  // same-colour taps of (row, col) from a decoded frame
  function automatic msa_tap3_t msa_model_taps(input msa_lin_t lin[], input int width, input int height,
                                               input int row, input int col);
    msa_tap3_t taps;
    int        tap_row;
    int        tap_col;
    for (int i = 0; i < 3; i++) begin
      tap_row = msa_model_mirror(row + 2 * i - 2, height);
      for (int j = 0; j < 3; j++) begin
        tap_col = msa_model_mirror(col + 2 * j - 2, width);
        taps[i][j] = lin[tap_row*width+tap_col];
      end
    end
    return taps;
  endfunction

  function automatic void msa_model_decode_frame(input msa_cfg_t cfg, input msa_code_t codes[],
                                                 output msa_lin_t lin[], input int exposure = 0);
    int width;
    int height;
    width = int'(cfg.width);
    height = int'(cfg.height);
    lin = new[width * height];
    for (int row = 0; row < height; row++) begin
      for (int col = 0; col < width; col++) begin
        lin[row*width+col] = msa_model_decode(cfg, codes[row*width+col], msa_model_channel(cfg, row, col),
                                              exposure);
      end
    end
  endfunction

  // One frame in any mode. The taps are gathered inline because passing the decoded frame per pixel
  // copies it.
  function automatic void msa_model_frame3(input msa_cfg_t cfg, input bit front, input bit linear, input bit triple,
                                           input msa_code_t long_px[], input msa_code_t short_px[],
                                           input msa_code_t vshort_px[], output logic [31:0] beats[]);
    int               width;
    int               height;
    bit               use_vshort;
    msa_lin_t         long_lin[];
    msa_lin_t         short_lin[];
    msa_lin_t         vshort_lin[];
    msa_tap3_t        taps_long;
    msa_tap3_t        taps_short;
    msa_tap3_t        taps_vshort;
    msa_model_pixel_t pixel;
    int               tap_rows[3];
    int               tap_cols[3];
    int               index;

    width = int'(cfg.width);
    height = int'(cfg.height);
    use_vshort = triple && !linear;
    beats = new[width * height];
    if (long_px.size() != width * height || (!linear && short_px.size() != width * height) ||
        (use_vshort && vshort_px.size() != width * height)) begin
      $error("msa_model_frame3: %0d long, %0d short and %0d very-short codes for a %0dx%0d frame", long_px.size(),
             short_px.size(), vshort_px.size(), width, height);
      beats.delete();
      return;
    end

    msa_model_decode_frame(cfg, long_px, long_lin);
    if (!linear) msa_model_decode_frame(cfg, short_px, short_lin, 1);
    if (use_vshort) msa_model_decode_frame(cfg, vshort_px, vshort_lin, 2);

    taps_short = '0;
    taps_vshort = '0;
    for (int row = 0; row < height; row++) begin
      for (int i = 0; i < 3; i++) tap_rows[i] = msa_model_mirror(row + 2 * i - 2, height);
      for (int col = 0; col < width; col++) begin
        for (int j = 0; j < 3; j++) tap_cols[j] = msa_model_mirror(col + 2 * j - 2, width);
        for (int i = 0; i < 3; i++) begin
          for (int j = 0; j < 3; j++) begin
            index = tap_rows[i] * width + tap_cols[j];
            taps_long[i][j] = long_lin[index];
            if (!linear) taps_short[i][j] = short_lin[index];
            if (use_vshort) taps_vshort[i][j] = vshort_lin[index];
          end
        end

        pixel = msa_model_pixel3(cfg, linear, use_vshort, msa_model_channel(cfg, row, col), taps_long, taps_short,
                                 taps_vshort);
        if (front) begin
          beats[row*width+col] = {pixel.side | 8'(1 << MSA_SIDE_BYPASS), pixel.value};
        end else begin
          beats[row*width+col] = {16'h0000, pixel.side[7:4], msa_model_encode12(cfg, pixel.value)};
        end
      end
    end
  endfunction

  function automatic void msa_model_frame(input msa_cfg_t cfg, input bit front, input bit linear,
                                          input msa_code_t long_px[], input msa_code_t short_px[],
                                          output logic [31:0] beats[]);
    msa_code_t none[];
    msa_model_frame3(cfg, front, linear, 1'b0, long_px, short_px, none, beats);
  endfunction

  // temporal filter of one pixel
  function automatic msa_model_tnr_t msa_model_tnr_pixel(input msa_cfg_t cfg, input msa_out_t value,
                                                         input logic [15:0] prev_code, input bit filter);
    msa_model_tnr_t result;
    longint         current;
    longint         prev;
    longint         diff;
    longint         variance;
    longint         product;
    longint         quotient;
    longint         remainder;
    int             z;
    int             k;

    current = longint'(value) << 4;
    if (!filter) begin
      result.value = value;
      result.bypass = 1'b1;
      result.gain = 9'd256;
      result.value4 = 28'(current);
      result.ref_code = msa_model_encode_ref(cfg, 28'(current));
      return result;
    end

    prev = longint'(msa_model_decode_ref(cfg, prev_code));
    diff = (current > prev) ? current - prev : prev - current;
    diff = diff >> 4;
    variance = ((longint'(cfg.tnr_a) * (prev >> 4)) >> 8) + longint'(cfg.tnr_b);

    // gain, clamped with K_MAX applied last
    if (diff == 0) begin
      k = int'(cfg.k_min);
    end else begin
      z = 2 * int'(msa_model_log2q4(48'(diff))) - int'(msa_model_log2q4(48'(variance)));
      k = ((z - int'($signed(cfg.tnr_gain.offset))) * int'(cfg.tnr_gain.gain)) >>> cfg.tnr_gain.shift;
      if (k < int'(cfg.k_min)) k = int'(cfg.k_min);
    end
    if (k > int'(cfg.k_max)) k = int'(cfg.k_max);

    // a K_MAX above 256 is limited to 256
    if (k > 256) k = 256;

    product = (64'sd256 - longint'(k)) * prev + longint'(k) * current;
    result.value4 = 28'((product + 128) >> 8);
    quotient = product >> 12;
    remainder = product & 64'hFFF;
    if (remainder > 2048 || (remainder == 2048 && quotient[0])) quotient = quotient + 1;
    if (quotient > 64'hFF_FFFF) quotient = 64'hFF_FFFF;
    result.value = 24'(quotient);
    result.bypass = 1'b0;
    result.gain = 9'(k);
    result.ref_code = msa_model_encode_ref(cfg, result.value4);
    return result;
  endfunction

  // temporal filter of a frame, bypassed from pixel filtered_pixels on
  function automatic void msa_model_tnr_frame(input msa_cfg_t cfg, input logic [31:0] merged[],
                                              input logic [15:0] prev_ref[], input int filtered_pixels,
                                              output logic [31:0] beats[], output logic [15:0] ref_out[]);
    int             count;
    int             filtered;
    logic [7:0]     side;
    msa_model_tnr_t result;

    count = merged.size();
    filtered = filtered_pixels;
    if (filtered < 0) filtered = 0;
    if (filtered > count) filtered = count;
    beats = new[count];
    ref_out = new[count];
    if (prev_ref.size() < filtered) begin
      $error("msa_model_tnr_frame: %0d reference codes for %0d filtered pixels", prev_ref.size(), filtered);
      beats.delete();
      ref_out.delete();
      return;
    end

    for (int i = 0; i < count; i++) begin
      result = msa_model_tnr_pixel(cfg, merged[i][23:0], (i < filtered) ? prev_ref[i] : 16'h0000, i < filtered);
      side = merged[i][31:24];
      side[MSA_SIDE_BYPASS] = result.bypass;
      beats[i] = {side, result.value};
      ref_out[i] = result.ref_code;
    end
  endfunction

  // reference validity across frames
  typedef struct {
    bit       valid;
    bit       have_prev;
    msa_cfg_t prev;
    bit       bad_event;
    bit       disabled_commit;
    bit       write_error;
    bit       in_frame;
    msa_cfg_t current;
    // BUF, and the buffers that the frame in the pipeline fixed at its entry
    bit       buffer;
    bit       read_buffer;
    bit       write_buffer;
  } msa_model_ref_state_t;

  function automatic void msa_model_ref_reset(inout msa_model_ref_state_t state);
    state.valid = 1'b0;
    state.have_prev = 1'b0;
    state.prev = '0;
    state.bad_event = 1'b0;
    state.disabled_commit = 1'b0;
    state.write_error = 1'b0;
    state.in_frame = 1'b0;
    state.current = '0;
    state.buffer = 1'b0;
    state.read_buffer = 1'b0;
    state.write_buffer = 1'b0;
  endfunction

  // fields that must match the frame before for the reference to be reused
  function automatic bit msa_model_ref_key_same(input msa_cfg_t a, input msa_cfg_t b);
    return a.width == b.width && a.height == b.height && a.ref_base == b.ref_base &&
           a.ref_stride == b.ref_stride && a.ref_nseg == b.ref_nseg && a.refc == b.refc &&
           a.ref_comp == b.ref_comp && a.ref_base_b == b.ref_base_b;
  endfunction

  // entry of a frame into the pipeline, returns whether it filters
  function automatic bit msa_model_ref_start(inout msa_model_ref_state_t state, input msa_cfg_t cfg,
                                             input bit bad_at_start);
    bit filter;
    if (state.in_frame) $error("msa_model_ref_start: a frame entered before the previous one ended");
    filter = cfg.enable && cfg.tnr_en && state.valid && !bad_at_start && state.have_prev &&
             msa_model_ref_key_same(cfg, state.prev);
    state.read_buffer = state.buffer;
    if (cfg.enable && cfg.tnr_en && cfg.mc) state.buffer = !state.buffer;
    state.write_buffer = state.buffer;
    state.prev = cfg;
    state.have_prev = 1'b1;
    state.current = cfg;
    state.in_frame = 1'b1;
    state.bad_event = 1'b0;
    state.disabled_commit = 1'b0;
    state.write_error = 1'b0;
    return filter;
  endfunction

  // FRAME_BAD event, commit with ENABLE 0 or write error response, at any time
  function automatic void msa_model_ref_event(inout msa_model_ref_state_t state, input bit frame_bad_event,
                                              input bit disabled_commit, input bit write_error);
    if (!(frame_bad_event || disabled_commit || write_error)) return;
    state.valid = 1'b0;
    if (state.in_frame) begin
      state.bad_event |= frame_bad_event;
      state.disabled_commit |= disabled_commit;
      state.write_error |= write_error;
    end
  endfunction

  // end of a pipeline frame, with or without FRAME_DONE
  function automatic void msa_model_ref_end(inout msa_model_ref_state_t state, input bit frame_done);
    if (!state.in_frame) begin
      $error("msa_model_ref_end: no frame in the pipeline");
      state.valid = 1'b0;
      return;
    end
    state.valid = state.current.tnr_en && frame_done && !state.bad_event && !state.disabled_commit &&
                  !state.write_error;
    state.in_frame = 1'b0;
  endfunction

  function automatic bit msa_model_ref_valid(input msa_model_ref_state_t state);
    return state.valid;
  endfunction

  // STATUS.BUF
  function automatic bit msa_model_ref_buffer(input msa_model_ref_state_t state);
    return state.buffer;
  endfunction

  function automatic logic [MSA_AXI_ADDR_W-1:0] msa_model_buffer_base(input msa_cfg_t cfg, input bit buffer);
    return buffer ? cfg.ref_base_b : cfg.ref_base;
  endfunction

  // largest drop on a static ramp: ceil(E^2 / W_c + E / 256) for a short step of E long LSB
  function automatic int msa_model_ramp_bound(input msa_cfg_t cfg, input int short_step_long_lsb);
    longint step;
    longint ramp_width;
    longint numerator;
    longint denominator;
    step = longint'(short_step_long_lsb);
    ramp_width = longint'(cfg.clip_hi) - longint'(cfg.clip_lo);
    if (ramp_width <= 0) return short_step_long_lsb;
    numerator = 256 * step * step + step * ramp_width;
    denominator = 256 * ramp_width;
    return int'((numerator + denominator - 1) / denominator);
  endfunction

  // zone of a pixel; pixels beyond the grid count in the last zone
  function automatic int msa_model_zone(input msa_cfg_t cfg, input int row, input int col);
    int zone_row;
    int zone_col;
    zone_row = (cfg.zone_height == 0) ? MSA_MODEL_ZONE_GRID - 1 : row / int'(cfg.zone_height);
    zone_col = (cfg.zone_width == 0) ? MSA_MODEL_ZONE_GRID - 1 : col / int'(cfg.zone_width);
    if (zone_row > MSA_MODEL_ZONE_GRID - 1) zone_row = MSA_MODEL_ZONE_GRID - 1;
    if (zone_col > MSA_MODEL_ZONE_GRID - 1) zone_col = MSA_MODEL_ZONE_GRID - 1;
    return MSA_MODEL_ZONE_GRID * zone_row + zone_col;
  endfunction

  // histograms and zone counts of a good frame
  function automatic void msa_model_stats3(input msa_cfg_t cfg, input bit linear, input bit triple,
                                           input msa_code_t long_px[], input msa_code_t short_px[],
                                           input msa_code_t vshort_px[],
                                           output longint hist_long[MSA_MODEL_HIST_BINS],
                                           output longint hist_short[MSA_MODEL_HIST_BINS],
                                           output longint hist_vshort[MSA_MODEL_HIST_BINS],
                                           output longint zone_long[MSA_MODEL_ZONES],
                                           output longint zone_short[MSA_MODEL_ZONES]);
    int          width;
    int          height;
    msa_lin_t    long_lin[];
    msa_lin_t    short_lin[];
    msa_lin_t    vshort_lin[];
    bit          use_vshort;
    msa_lin_t    clip_max;
    msa_lin_t    tap;
    int          tap_rows[3];
    int          tap_cols[3];
    int          bin;
    int          zone;

    foreach (hist_long[i]) hist_long[i] = 0;
    foreach (hist_short[i]) hist_short[i] = 0;
    foreach (hist_vshort[i]) hist_vshort[i] = 0;
    foreach (zone_long[i]) zone_long[i] = 0;
    foreach (zone_short[i]) zone_short[i] = 0;

    width = int'(cfg.width);
    height = int'(cfg.height);
    use_vshort = triple && !linear;
    if (long_px.size() != width * height || (!linear && short_px.size() != width * height) ||
        (use_vshort && vshort_px.size() != width * height)) begin
      $error("msa_model_stats3: %0d long, %0d short and %0d very-short codes for a %0dx%0d frame", long_px.size(),
             short_px.size(), vshort_px.size(), width, height);
      return;
    end
    msa_model_decode_frame(cfg, long_px, long_lin);
    if (!linear) msa_model_decode_frame(cfg, short_px, short_lin, 1);
    if (use_vshort) msa_model_decode_frame(cfg, vshort_px, vshort_lin, 2);

    for (int row = 0; row < height; row++) begin
      for (int i = 0; i < 3; i++) tap_rows[i] = msa_model_mirror(row + 2 * i - 2, height);
      for (int col = 0; col < width; col++) begin
        zone = msa_model_zone(cfg, row, col);

        // long histogram and clipped count
        bin = int'(msa_model_log2q4(48'(long_lin[row*width+col])));
        if (hist_long[bin] < MSA_MODEL_COUNT_MAX) hist_long[bin]++;
        for (int j = 0; j < 3; j++) tap_cols[j] = msa_model_mirror(col + 2 * j - 2, width);
        clip_max = '0;
        for (int i = 0; i < 3; i++) begin
          for (int j = 0; j < 3; j++) begin
            tap = long_lin[tap_rows[i]*width+tap_cols[j]];
            if (tap > clip_max) clip_max = tap;
          end
        end
        if (msa_model_clip_weight(cfg, clip_max) == 9'd256 && zone_long[zone] < MSA_MODEL_COUNT_MAX) begin
          zone_long[zone]++;
        end

        // short histogram and count
        if (!linear) begin
          bin = int'(msa_model_log2q4(48'(short_lin[row*width+col])));
          if (hist_short[bin] < MSA_MODEL_COUNT_MAX) hist_short[bin]++;
          if (short_lin[row*width+col] >= msa_model_short_clip_level(cfg) && zone_short[zone] < MSA_MODEL_COUNT_MAX) begin
            zone_short[zone]++;
          end
        end

        // very-short histogram, triple and split triple frames only
        if (use_vshort) begin
          bin = int'(msa_model_log2q4(48'(vshort_lin[row*width+col])));
          if (hist_vshort[bin] < MSA_MODEL_COUNT_MAX) hist_vshort[bin]++;
        end
      end
    end
  endfunction

  function automatic void msa_model_stats(input msa_cfg_t cfg, input bit linear, input msa_code_t long_px[],
                                          input msa_code_t short_px[],
                                          output longint hist_long[MSA_MODEL_HIST_BINS],
                                          output longint hist_short[MSA_MODEL_HIST_BINS],
                                          output longint zone_long[MSA_MODEL_ZONES],
                                          output longint zone_short[MSA_MODEL_ZONES]);
    msa_code_t none[];
    longint    hist_vshort[MSA_MODEL_HIST_BINS];
    msa_model_stats3(cfg, linear, 1'b0, long_px, short_px, none, hist_long, hist_short, hist_vshort, zone_long,
                     zone_short);
  endfunction

  // VALID and VS_VALID of a finished statistics bank
  function automatic logic [1:0] msa_model_stats_valid(input bit good, input msa_model_mode_e mode);
    return {good && mode == MSA_MODEL_TRIPLE, good};
  endfunction

  // A very-short bin reads zero unless VS_VALID is set. The bins of a bank whose frame ran no triple
  // frame are never cleared, so the model holds no value for them.
  function automatic longint msa_model_vshort_bin(input logic [1:0] valid,
                                                  input longint hist_vshort[MSA_MODEL_HIST_BINS], input int bin);
    return valid[1] ? hist_vshort[bin] : 0;
  endfunction


  // compressed reference rows

  localparam int MSA_MODEL_BEAT_BITS = 128;
  localparam int MSA_MODEL_BLOCK = 8;
  localparam int MSA_MODEL_BURST_BEATS = 16;

  // reference format errors the decoder finds in a stored row
  typedef enum int {
    MSA_MODEL_FMT_NONE  = 0,
    MSA_MODEL_FMT_ENTRY = 1,
    MSA_MODEL_FMT_WIDTH = 2,
    MSA_MODEL_FMT_LONG  = 3,
    MSA_MODEL_FMT_SHORT = 4
  } msa_model_fmt_e;

  // kind of error and the first pixel that the decoder cannot rebuild
  typedef struct {
    msa_model_fmt_e kind;
    int             pixel;
  } msa_model_fmt_t;

  function automatic int msa_model_bitlen(input logic [15:0] value);
    for (int i = 15; i >= 0; i--) if (value[i]) return i + 1;
    return 0;
  endfunction

  // folded prediction error u of a code against the code two columns to its left
  function automatic logic [15:0] msa_model_ref_fold(input logic [15:0] code, input logic [15:0] prediction);
    logic signed [15:0] error;
    error = signed'(code - prediction);
    if (error >= 0) return 16'(2 * int'(error));
    return 16'(-2 * int'(error) - 1);
  endfunction

  function automatic logic [15:0] msa_model_ref_unfold(input logic [15:0] folded, input logic [15:0] prediction);
    int error;
    error = folded[0] ? -(int'(folded) + 1) / 2 : int'(folded) / 2;
    return 16'(int'(prediction) + error);
  endfunction

  function automatic void msa_model_ref_put(ref logic [127:0] beats[], inout int position, input int bits,
                                            input logic [15:0] value);
    int          beat;
    int          offset;
    logic [127:0] field;
    if (bits == 0) return;
    beat = position / MSA_MODEL_BEAT_BITS;
    offset = position % MSA_MODEL_BEAT_BITS;
    field = 128'(value & 16'((32'd1 << bits) - 1));
    beats[beat] |= field << offset;
    if (offset + bits > MSA_MODEL_BEAT_BITS) beats[beat+1] |= field >> (MSA_MODEL_BEAT_BITS - offset);
    position += bits;
  endfunction

  // a field read past the last beat reads as zero
  function automatic logic [15:0] msa_model_ref_get(ref logic [127:0] beats[], inout int position, input int bits);
    int          beat;
    int          offset;
    logic [127:0] word;
    if (bits == 0) return 16'd0;
    beat = position / MSA_MODEL_BEAT_BITS;
    offset = position % MSA_MODEL_BEAT_BITS;
    word = (beat < beats.size()) ? beats[beat] >> offset : '0;
    if (offset + bits > MSA_MODEL_BEAT_BITS && beat + 1 < beats.size())
      word |= beats[beat+1] << (MSA_MODEL_BEAT_BITS - offset);
    position += bits;
    return 16'(word) & 16'((32'd1 << bits) - 1);
  endfunction

  // bits of block k coded at width n
  function automatic int msa_model_ref_coded_bits(input int block, input int bits);
    return (block == 0) ? 5 + 32 + 6 * bits : 5 + 8 * bits;
  endfunction

  // Width of every block of a row and the row's bits P after it, as the encoder codes the row.
  // Returns the raw start R.
  function automatic int msa_model_ref_layout(input logic [15:0] codes[], output int widths[], output int ends[]);
    int blocks;
    int position;
    int raw_start;
    int needed;

    blocks = codes.size() / MSA_MODEL_BLOCK;
    widths = new[blocks];
    ends = new[blocks];
    position = 0;
    raw_start = blocks;
    for (int k = 0; k < blocks; k++) begin
      // width of the predicted pixels
      widths[k] = 0;
      for (int j = (k == 0) ? 2 : 0; j < MSA_MODEL_BLOCK; j++) begin
        needed = msa_model_bitlen(msa_model_ref_fold(codes[8*k+j], codes[8*k+j-2]));
        if (needed > widths[k]) widths[k] = needed;
      end
      if (raw_start == blocks && position + msa_model_ref_coded_bits(k, widths[k]) > MSA_MODEL_BEAT_BITS * (k + 1))
        raw_start = k;
      position += (k < raw_start) ? msa_model_ref_coded_bits(k, widths[k]) : 16 * MSA_MODEL_BLOCK;
      ends[k] = position;
    end
    return raw_start;
  endfunction

  // Packs the blocks below raw_start coded at the given widths and the rest plain, with the length in
  // beats. Any raw start gives a legal row if it ends within W/8 beats, but only the layout's is
  // what the encoder writes.
  function automatic void msa_model_ref_pack_row(input logic [15:0] codes[], input int raw_start,
                                                 input int widths[], output logic [127:0] beats[],
                                                 output int length);
    int blocks;
    int position;

    blocks = codes.size() / MSA_MODEL_BLOCK;
    beats = new[2 * blocks + 2];
    foreach (beats[i]) beats[i] = '0;
    position = 0;
    for (int k = 0; k < blocks; k++) begin
      if (k >= raw_start) begin
        for (int j = 0; j < MSA_MODEL_BLOCK; j++) msa_model_ref_put(beats, position, 16, codes[8*k+j]);
        continue;
      end
      msa_model_ref_put(beats, position, 5, 16'(widths[k]));
      if (k == 0) begin
        msa_model_ref_put(beats, position, 16, codes[0]);
        msa_model_ref_put(beats, position, 16, codes[1]);
      end
      for (int j = (k == 0) ? 2 : 0; j < MSA_MODEL_BLOCK; j++)
        msa_model_ref_put(beats, position, widths[k], msa_model_ref_fold(codes[8*k+j], codes[8*k+j-2]));
    end
    length = (position + MSA_MODEL_BEAT_BITS - 1) / MSA_MODEL_BEAT_BITS;
    beats = new[length] (beats);
  endfunction

  // One row of W codes into its beats, padding included, with its length L in beats and raw start R
  function automatic void msa_model_ref_encode_row(input logic [15:0] codes[], output logic [127:0] beats[],
                                                   output int length, output int raw_start);
    int widths[];
    int ends[];
    raw_start = msa_model_ref_layout(codes, widths, ends);
    msa_model_ref_pack_row(codes, raw_start, widths, beats, length);
  endfunction

  // Rebuilds a row from its first L beats and raw start R, checking its framing. Codes from the
  // reported pixel on are zero.
  function automatic msa_model_fmt_t msa_model_ref_decode_row(input logic [127:0] beats[], input int width,
                                                              input int length, input int raw_start,
                                                              output logic [15:0] codes[]);
    msa_model_fmt_t result;
    logic [127:0]   data[];
    int             blocks;
    int             limit;
    int             position;
    int             bits;
    int             first;

    blocks = width / MSA_MODEL_BLOCK;
    codes = new[width];
    foreach (codes[i]) codes[i] = '0;
    result.kind = MSA_MODEL_FMT_NONE;
    result.pixel = -1;
    if (length < 1 || length > blocks || raw_start < 0 || raw_start > blocks) begin
      result.kind = MSA_MODEL_FMT_ENTRY;
      result.pixel = 0;
      return result;
    end
    data = new[length];
    foreach (data[i]) data[i] = (i < beats.size()) ? beats[i] : '0;
    limit = MSA_MODEL_BEAT_BITS * length;
    position = 0;

    for (int k = 0; k < blocks; k++) begin
      if (k >= raw_start) begin
        if (position + 16 * MSA_MODEL_BLOCK > limit) begin
          result.kind = MSA_MODEL_FMT_LONG;
          result.pixel = 8 * k;
          return result;
        end
        for (int j = 0; j < MSA_MODEL_BLOCK; j++) codes[8*k+j] = msa_model_ref_get(data, position, 16);
        continue;
      end

      if (position + 5 > limit) begin
        result.kind = MSA_MODEL_FMT_LONG;
        result.pixel = 8 * k;
        return result;
      end
      bits = int'(msa_model_ref_get(data, position, 5));
      if (bits > 16) begin
        result.kind = MSA_MODEL_FMT_WIDTH;
        result.pixel = 8 * k;
        return result;
      end
      if (position + ((k == 0) ? 32 + 6 * bits : 8 * bits) > limit) begin
        result.kind = MSA_MODEL_FMT_LONG;
        result.pixel = 8 * k;
        return result;
      end
      first = (k == 0) ? 2 : 0;
      if (k == 0) begin
        codes[0] = msa_model_ref_get(data, position, 16);
        codes[1] = msa_model_ref_get(data, position, 16);
      end
      for (int j = first; j < MSA_MODEL_BLOCK; j++)
        codes[8*k+j] = msa_model_ref_unfold(msa_model_ref_get(data, position, bits), codes[8*k+j-2]);
    end

    if ((position + MSA_MODEL_BEAT_BITS - 1) / MSA_MODEL_BEAT_BITS < length) begin
      result.kind = MSA_MODEL_FMT_SHORT;
      result.pixel = width - 1;
    end
    return result;
  endfunction

  // Every row of a frame of codes: row r holds its L(r) beats from beat r x W/8 of rows, zero after them
  function automatic void msa_model_ref_encode_frame(input msa_cfg_t cfg, input logic [15:0] codes[],
                                                     output logic [127:0] rows[], output int lengths[],
                                                     output int raw_starts[]);
    int           width;
    int           height;
    int           blocks;
    logic [15:0]  row_codes[];
    logic [127:0] beats[];

    width = int'(cfg.width);
    height = int'(cfg.height);
    blocks = width / MSA_MODEL_BLOCK;
    rows = new[blocks * height];
    foreach (rows[i]) rows[i] = '0;
    lengths = new[height];
    raw_starts = new[height];
    if (codes.size() != width * height) begin
      $error("msa_model_ref_encode_frame: %0d codes for a %0dx%0d frame", codes.size(), width, height);
      return;
    end
    row_codes = new[width];
    for (int row = 0; row < height; row++) begin
      for (int col = 0; col < width; col++) row_codes[col] = codes[row*width+col];
      msa_model_ref_encode_row(row_codes, beats, lengths[row], raw_starts[row]);
      foreach (beats[j]) rows[row*blocks+j] = beats[j];
    end
  endfunction

  // the DRAM image of a compressed frame: the byte address and data of every stored beat
  function automatic void msa_model_ref_image(input msa_cfg_t cfg, input logic [15:0] codes[],
                                              output longint unsigned addrs[$], output logic [127:0] words[$]);
    logic [127:0] rows[];
    int           lengths[];
    int           raw_starts[];
    int           blocks;
    longint unsigned row_addr;
    addrs.delete();
    words.delete();
    msa_model_ref_encode_frame(cfg, codes, rows, lengths, raw_starts);
    blocks = int'(cfg.width) / MSA_MODEL_BLOCK;
    foreach (lengths[row]) begin
      row_addr = longint'(cfg.ref_base) + longint'(row) * longint'(cfg.ref_stride);
      for (int j = 0; j < lengths[row]; j++) begin
        addrs.push_back(row_addr + 16 * longint'(j));
        words.push_back(rows[row*blocks+j]);
      end
    end
  endfunction

  // bytes moved for rows of the given lengths, 16 x sum of L
  function automatic longint msa_model_ref_bytes(input int lengths[]);
    longint total;
    total = 0;
    foreach (lengths[i]) total += 16 * longint'(lengths[i]);
    return total;
  endfunction

  // bursts of a row of L beats, and the beats of burst j
  function automatic int msa_model_ref_bursts(input int length);
    return (length + MSA_MODEL_BURST_BEATS - 1) / MSA_MODEL_BURST_BEATS;
  endfunction

  function automatic int msa_model_ref_burst_beats(input int length, input int burst);
    int rest;
    rest = length - MSA_MODEL_BURST_BEATS * burst;
    return (rest > MSA_MODEL_BURST_BEATS) ? MSA_MODEL_BURST_BEATS : rest;
  endfunction

  // write room the encoder keeps after block k of a row, with P the row's bits so far
  function automatic int msa_model_ref_hold(input int blocks, input int block, input int position);
    int kept;
    kept = (position + 5 * (blocks - 1 - block) + MSA_MODEL_BEAT_BITS - 1) / MSA_MODEL_BEAT_BITS;
    return (block + 1 < kept) ? block + 1 : kept;
  endfunction


  // motion compensation

  // the vector in pixels, zero in a frame without MC
  function automatic int msa_model_mc_dx(input msa_cfg_t cfg);
    return cfg.mc ? 2 * int'($signed(cfg.mc_dx)) : 0;
  endfunction

  function automatic int msa_model_mc_dy(input msa_cfg_t cfg);
    return cfg.mc ? 2 * int'($signed(cfg.mc_dy)) : 0;
  endfunction

  // needed rows r0 to r1 and columns c0 to c1 of the reference
  function automatic void msa_model_mc_window(input msa_cfg_t cfg, output int r0, output int r1, output int c0,
                                              output int c1, output bit empty);
    int width;
    int height;
    int dx;
    int dy;
    width = int'(cfg.width);
    height = int'(cfg.height);
    dx = msa_model_mc_dx(cfg);
    dy = msa_model_mc_dy(cfg);
    r0 = (dy > 0) ? dy : 0;
    r1 = (dy < 0) ? height - 1 + dy : height - 1;
    c0 = (dx > 0) ? dx : 0;
    c1 = (dx < 0) ? width - 1 + dx : width - 1;
    empty = (dx >= width || -dx >= width || dy >= height || -dy >= height);
  endfunction

  function automatic bit msa_model_mc_has_ref(input msa_cfg_t cfg, input int x, input int y);
    int col;
    int row;
    col = x + msa_model_mc_dx(cfg);
    row = y + msa_model_mc_dy(cfg);
    return col >= 0 && col < int'(cfg.width) && row >= 0 && row < int'(cfg.height);
  endfunction

  // uncompressed bursts b0 to b1 of each needed row
  function automatic void msa_model_mc_bursts(input msa_cfg_t cfg, output int b0, output int b1);
    int r0;
    int r1;
    int c0;
    int c1;
    bit empty;
    msa_model_mc_window(cfg, r0, r1, c0, c1, empty);
    b0 = c0 / 128;
    b1 = c1 / 128;
  endfunction

  // Read bursts and bytes of reference row r of a frame that filters. lengths holds the read
  // bank's L(r) of a compressed frame and is empty for an uncompressed one.
  function automatic int msa_model_mc_row_bursts(input msa_cfg_t cfg, input int row, input int lengths[]);
    int r0;
    int r1;
    int c0;
    int c1;
    bit empty;
    msa_model_mc_window(cfg, r0, r1, c0, c1, empty);
    if (empty || row < r0 || row > r1) return 0;
    if (lengths.size() != 0) return msa_model_ref_bursts(lengths[row]);
    return c1 / 128 - c0 / 128 + 1;
  endfunction

  function automatic longint msa_model_mc_row_read_bytes(input msa_cfg_t cfg, input int row, input int lengths[]);
    int r0;
    int r1;
    int c0;
    int c1;
    int end_col;
    bit empty;
    msa_model_mc_window(cfg, r0, r1, c0, c1, empty);
    if (empty || row < r0 || row > r1) return 0;
    if (lengths.size() != 0) return 16 * longint'(lengths[row]);
    end_col = 128 * (c1 / 128 + 1);
    if (end_col > int'(cfg.width)) end_col = int'(cfg.width);
    return 2 * longint'(end_col - 128 * (c0 / 128));
  endfunction

  function automatic longint msa_model_mc_read_bytes(input msa_cfg_t cfg, input int lengths[]);
    longint total;
    total = 0;
    for (int row = 0; row < int'(cfg.height); row++) total += msa_model_mc_row_read_bytes(cfg, row, lengths);
    return total;
  endfunction

  // Temporal filter of a frame against the read buffer's W x H codes. Pixel i is filtered when the
  // frame filters, i is below filtered_pixels and the pixel has a reference position.
  function automatic void msa_model_mc_tnr_frame(input msa_cfg_t cfg, input logic [31:0] merged[],
                                                 input logic [15:0] prev_ref[], input bit filters,
                                                 input int filtered_pixels, output logic [31:0] beats[],
                                                 output logic [15:0] ref_out[]);
    int             count;
    int             width;
    int             dx;
    int             dy;
    bit             filter;
    logic [15:0]    prev;
    logic [7:0]     side;
    msa_model_tnr_t result;

    count = merged.size();
    width = int'(cfg.width);
    dx = msa_model_mc_dx(cfg);
    dy = msa_model_mc_dy(cfg);
    beats = new[count];
    ref_out = new[count];
    if (filters && filtered_pixels > 0 && prev_ref.size() != width * int'(cfg.height)) begin
      $error("msa_model_mc_tnr_frame: %0d reference codes for a %0dx%0d frame", prev_ref.size(), width, cfg.height);
      beats.delete();
      ref_out.delete();
      return;
    end

    for (int i = 0; i < count; i++) begin
      filter = filters && i < filtered_pixels && msa_model_mc_has_ref(cfg, i % width, i / width);
      prev = filter ? prev_ref[(i / width + dy) * width + i % width + dx] : 16'h0000;
      result = msa_model_tnr_pixel(cfg, merged[i][23:0], prev, filter);
      side = merged[i][31:24];
      side[MSA_SIDE_BYPASS] = result.bypass;
      beats[i] = {side, result.value};
      ref_out[i] = result.ref_code;
    end
  endfunction

  // the two reference buffers in DRAM and their banks of the length table

  typedef enum int {
    MSA_MODEL_BUF_BLANK   = 0,
    MSA_MODEL_BUF_HELD    = 1,
    MSA_MODEL_BUF_UNKNOWN = 2
  } msa_model_buf_e;

  // Where the buffer was last written, its codes, and for compressed contents the rows of W/8 beats
  // with zero beats after L(r). known marks the pixels (uncompressed) or rows (compressed) whose
  // contents are predicted.
  typedef struct {
    msa_model_buf_e state;
    longint         base;
    longint         stride;
    bit             comp;
    int             width;
    int             height;
    logic [15:0]    codes[];
    bit             known[];
    logic [127:0]   rows[];
    int             lengths[];
    int             raw_starts[];
  } msa_model_ref_buffer_t;

  typedef struct {msa_model_ref_buffer_t buffer[2];} msa_model_dram_t;

  function automatic void msa_model_dram_reset(inout msa_model_dram_t dram);
    foreach (dram.buffer[b]) begin
      dram.buffer[b].state = MSA_MODEL_BUF_BLANK;
      dram.buffer[b].base = 0;
      dram.buffer[b].stride = 0;
      dram.buffer[b].comp = 1'b0;
      dram.buffer[b].width = 0;
      dram.buffer[b].height = 0;
      dram.buffer[b].codes.delete();
      dram.buffer[b].known.delete();
      dram.buffer[b].rows.delete();
      dram.buffer[b].lengths.delete();
      dram.buffer[b].raw_starts.delete();
    end
  endfunction

  // A frame's writes to its write buffer: the codes of its first pixels, whole rows in a compressed
  // frame. A compressed frame rewrites the bank entries of the rows it writes.
  function automatic void msa_model_dram_store(inout msa_model_dram_t dram, input bit buffer, input msa_cfg_t cfg,
                                               input logic [15:0] codes[], input int pixels);
    int           width;
    int           height;
    int           blocks;
    int           rows_written;
    logic [15:0]  row_codes[];
    logic [127:0] beats[];
    msa_model_ref_buffer_t b;

    b = dram.buffer[buffer];
    width = int'(cfg.width);
    height = int'(cfg.height);
    blocks = width / MSA_MODEL_BLOCK;
    if (pixels > width * height) pixels = width * height;
    if (b.width != width || b.height != height || b.comp != cfg.ref_comp ||
        b.base != longint'(msa_model_buffer_base(cfg, buffer)) || b.stride != longint'(cfg.ref_stride)) begin
      b.codes = new[width * height];
      b.known = new[cfg.ref_comp ? height : width * height];
      b.rows = new[cfg.ref_comp ? blocks * height : 0];
      foreach (b.known[i]) b.known[i] = 1'b0;
    end
    if (b.lengths.size() != height) begin
      b.lengths = new[height] (b.lengths);
      b.raw_starts = new[height] (b.raw_starts);
    end
    b.base = longint'(msa_model_buffer_base(cfg, buffer));
    b.stride = longint'(cfg.ref_stride);
    b.width = width;
    b.height = height;
    b.comp = cfg.ref_comp;
    for (int i = 0; i < pixels; i++) begin
      b.codes[i] = codes[i];
      if (!cfg.ref_comp) b.known[i] = 1'b1;
    end
    if (cfg.ref_comp) begin
      rows_written = pixels / width;
      row_codes = new[width];
      for (int row = 0; row < rows_written; row++) begin
        for (int col = 0; col < width; col++) row_codes[col] = codes[row*width+col];
        msa_model_ref_encode_row(row_codes, beats, b.lengths[row], b.raw_starts[row]);
        for (int j = 0; j < blocks; j++) b.rows[row*blocks+j] = (j < beats.size()) ? beats[j] : '0;
        b.known[row] = 1'b1;
      end
    end
    b.state = MSA_MODEL_BUF_HELD;
    foreach (b.known[i]) if (!b.known[i]) b.state = MSA_MODEL_BUF_UNKNOWN;
    dram.buffer[buffer] = b;
  endfunction

  // a frame cut by a core reset leaves its write buffer unknown
  function automatic void msa_model_dram_lose(inout msa_model_dram_t dram, input bit buffer);
    dram.buffer[buffer].state = MSA_MODEL_BUF_UNKNOWN;
    foreach (dram.buffer[buffer].known[i]) dram.buffer[buffer].known[i] = 1'b0;
  endfunction

  // bank entries of a buffer, as msa_model_mc_read_bytes takes them; empty when not compressed
  function automatic void msa_model_dram_lengths(input msa_model_dram_t dram, input bit buffer, output int lengths[]);
    if (dram.buffer[buffer].comp) lengths = dram.buffer[buffer].lengths;
    else lengths.delete();
  endfunction

  // scene files: a 'WIDTH HEIGHT' line, then one hex value per line, row-major
  function automatic bit msa_model_read_hex(input string path, output int width, output int height,
                                            output logic [31:0] values[]);
    int fd;
    width = 0;
    height = 0;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $error("cannot open %s", path);
      return 1'b0;
    end
    if ($fscanf(fd, "%d %d", width, height) != 2 || width <= 0 || height <= 0) begin
      $error("%s: no 'WIDTH HEIGHT' line", path);
      $fclose(fd);
      return 1'b0;
    end
    values = new[width * height];
    foreach (values[i]) begin
      if ($fscanf(fd, "%h", values[i]) != 1) begin
        $error("%s: value %0d missing", path, i);
        $fclose(fd);
        return 1'b0;
      end
    end
    $fclose(fd);
    return 1'b1;
  endfunction

  // register file of '0xOFFSET 0xVALUE' lines applied over a pending set; returns the line count, -1 on error
  function automatic int msa_model_read_registers(input string path, input msa_cfg_t start,
                                                  output msa_cfg_t pending);
    int          fd;
    int          count;
    string       line;
    logic [31:0] offset;
    logic [31:0] data;
    pending = start;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $error("cannot open %s", path);
      return -1;
    end
    count = 0;
    while (!$feof(fd)) begin
      line = "";
      void'($fgets(line, fd));
      if (line.len() == 0 || line == "\n") continue;
      if ($sscanf(line, "0x%h 0x%h", offset, data) != 2) begin
        $error("%s: cannot parse '%s'", path, line);
        $fclose(fd);
        return -1;
      end
      pending = msa_model_reg_write(pending, offset[MSA_APB_ADDR_W-1:0], data);
      count++;
    end
    $fclose(fd);
    return count;
  endfunction

endpackage
