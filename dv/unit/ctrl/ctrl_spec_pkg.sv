package ctrl_spec_pkg;
  import msa_pkg::*;

  typedef enum int {
    KIND_UNMAPPED,
    KIND_ID,
    KIND_PENDING,
    KIND_SHADOW,
    KIND_STATUS,
    KIND_EVENT,
    KIND_IRQ_ENABLE,
    KIND_IRQ_STATUS,
    KIND_INJECT,
    KIND_COUNTER,
    KIND_WINDOW
  } reg_kind_e;

  typedef struct {
    reg_kind_e kind;
    bit [31:0] mask;
    bit [31:0] reset;
  } reg_info_t;

  localparam int unsigned WORDS = 1024;
  localparam int unsigned EVENT_BITS = 17;
  localparam int unsigned COUNTERS = 16;
  localparam bit [31:0] EVENT_MASK = 32'h0001_FFFF;

  // the register table of the interface specification
  function automatic reg_info_t reg_info(input bit [12:0] addr);
    reg_info_t info;
    info = '{KIND_UNMAPPED, 32'h0, 32'h0};
    if (addr[1:0] != 2'b00) return info;
    if (addr >= 13'h1000) return '{KIND_WINDOW, 32'h0, 32'h0};
    if (addr >= 13'h050 && addr <= 13'h05C) return '{KIND_PENDING, 32'h00FF_FFFF, 32'h0};
    if (addr >= 13'h060 && addr <= 13'h06C) return '{KIND_PENDING, 32'hFFFF_FFFF, 32'h0};
    if (addr >= 13'h0D0 && addr <= 13'h0DC) return '{KIND_PENDING, 32'h00FF_FFFF, 32'h0};
    if (addr >= 13'h0E0 && addr <= 13'h0EC) return '{KIND_PENDING, 32'hFFFF_FFFF, 32'h0};
    if (addr >= 13'h100 && addr <= 13'h17C) begin
      return addr[2] ?
      '{KIND_PENDING, 32'h0000_FFFF, 32'h0}
      :
      '{KIND_PENDING, 32'h000F_0FFF, 32'h0004_0000}
      ;
    end
    if (addr >= 13'h180 && addr <= 13'h1FC) begin
      return addr[2] ?
      '{KIND_PENDING, 32'h00FF_FFFF, 32'h0}
      :
      '{KIND_PENDING, 32'h001F_0FFF, 32'h000C_0000}
      ;
    end
    if (addr >= 13'h200 && addr <= 13'h27C) begin
      return addr[2] ?
      '{KIND_PENDING, 32'h0FFF_FFFF, 32'h0}
      :
      '{KIND_PENDING, 32'h001F_FFFF, 32'h000C_0000}
      ;
    end
    if (addr >= 13'h300 && addr <= 13'h33C) return '{KIND_COUNTER, 32'h0, 32'h0};
    case (addr)
      13'h000: info = '{KIND_ID, 32'h0, 32'h0};
      13'h004: info = '{KIND_PENDING, 32'h0000_03FF, 32'h0};
      13'h008: info = '{KIND_SHADOW, 32'h0000_0001, 32'h0};
      13'h00C: info = '{KIND_STATUS, 32'h0, 32'h0};
      13'h010: info = '{KIND_EVENT, EVENT_MASK, 32'h0};
      13'h014: info = '{KIND_IRQ_ENABLE, EVENT_MASK, 32'h0};
      13'h018: info = '{KIND_IRQ_STATUS, 32'h0, 32'h0};
      13'h01C: info = '{KIND_INJECT, 32'h0000_003F, 32'h0};
      13'h020: info = '{KIND_PENDING, 32'h0000_0FFF, 32'd3840};
      13'h024: info = '{KIND_PENDING, 32'h0000_0FFF, 32'd2160};
      13'h028: info = '{KIND_PENDING, 32'h0000_003F, 32'd32};
      13'h02C: info = '{KIND_PENDING, 32'h000F_FFFF, 32'h0};
      13'h030: info = '{KIND_PENDING, 32'h0000_0007, 32'h0};
      13'h034: info = '{KIND_PENDING, 32'h0000_FFFF, 32'h0000_0800};
      13'h038: info = '{KIND_PENDING, 32'hFFFF_FFFF, 32'h0};
      13'h03C: info = '{KIND_PENDING, 32'hFFFF_FFFF, 32'h0};
      13'h040: info = '{KIND_PENDING, 32'h0000_FFFF, 32'h0000_E000};
      13'h044: info = '{KIND_PENDING, 32'h0000_FFFF, 32'h0000_F000};
      13'h048: info = '{KIND_PENDING, 32'h001F_FFFF, 32'h0004_0001};
      13'h070: info = '{KIND_PENDING, 32'h0FFF_0FFF, 32'h0};
      13'h074: info = '{KIND_PENDING, 32'h0000_FFFF, 32'h0000_8000};
      13'h080: info = '{KIND_PENDING, 32'h00FF_FFFF, 32'h0};
      13'h084: info = '{KIND_PENDING, 32'hFFFF_FFFF, 32'h0};
      13'h088: info = '{KIND_PENDING, 32'h0FFF_0FFF, 32'h0};
      13'h08C: info = '{KIND_PENDING, 32'h01FF_01FF, 32'h0100_0040};
      13'h090: info = '{KIND_PENDING, 32'hFFFF_FF00, 32'h0};
      13'h094: info = '{KIND_PENDING, 32'h00FF_FF00, 32'h0000_1E00};
      13'h098: info = '{KIND_PENDING, 32'h0000_0F0F, 32'h0000_0808};
      13'h09C: info = '{KIND_PENDING, 32'hFFFF_FF00, 32'h0};
      13'h0A0: info = '{KIND_PENDING, 32'h0FFF_0FFF, 32'h010E_01E0};
      13'h0A4: info = '{KIND_PENDING, 32'h007F_01FF, 32'h0};
      13'h0B0: info = '{KIND_PENDING, 32'h001F_1F1F, 32'h0001_0101};
      13'h0B4: info = '{KIND_PENDING, 32'h0000_FFFF, 32'h0000_E000};
      13'h0B8: info = '{KIND_PENDING, 32'h0000_FFFF, 32'h0000_F000};
      13'h0BC: info = '{KIND_PENDING, 32'h001F_FFFF, 32'h0004_0001};
      13'h0C0: info = '{KIND_PENDING, 32'h0000_000F, 32'd8};
      13'h0C4: info = '{KIND_PENDING, 32'h0000_FFFF, 32'h0000_8000};
      13'h0C8: info = '{KIND_PENDING, 32'h00FF_FFFF, 32'h0080_0000};
      13'h0CC: info = '{KIND_PENDING, 32'h0000_003F, 32'd16};
      13'h0F0: info = '{KIND_PENDING, 32'hFFFF_FFFF, 32'h0};
      13'h0F4: info = '{KIND_PENDING, 32'hFFFF_FFFF, 32'h0};
      13'h0F8: info = '{KIND_PENDING, 32'hFFFF_FFFF, 32'h0};
      13'h0FC: info = '{KIND_PENDING, 32'hFFFF_FFFF, 32'h0};
      default: info = '{KIND_UNMAPPED, 32'h0, 32'h0};
    endcase
    return info;
  endfunction

  // configuration set from the pending register images, field by field as the table lays them out
  function automatic msa_cfg_t config_from_images(input bit [31:0] image[WORDS]);
    msa_cfg_t c;
    c                = '0;
    c.enable         = image['h004/4][0];
    c.linear_force   = image['h004/4][1];
    c.tnr_en         = image['h004/4][2];
    c.stats_en       = image['h004/4][3];
    c.motion_en      = image['h004/4][4];
    c.triple         = image['h004/4][5];
    c.lfm            = image['h004/4][6];
    c.split          = image['h004/4][7];
    c.ref_comp       = image['h004/4][8];
    c.mc             = image['h004/4][9];
    c.ref_base_b     = {image['h09C/4][31:8], 8'h00};
    c.mc_dx          = image['h0A4/4][8:0];
    c.mc_dy          = image['h0A4/4][22:16];
    c.clip2_lo       = image['h0B4/4][15:0];
    c.clip2_hi       = image['h0B8/4][15:0];
    c.clip2_gain     = image['h0BC/4][15:0];
    c.clip2_shift    = image['h0BC/4][20:16];
    for (int ch = 0; ch < 4; ch += 2) begin
      c.black_s[ch]    = image['h0F0/4+ch/2][15:0];
      c.black_s[ch+1]  = image['h0F0/4+ch/2][31:16];
      c.black_vs[ch]   = image['h0F8/4+ch/2][15:0];
      c.black_vs[ch+1] = image['h0F8/4+ch/2][31:16];
    end
    c.stagger_vs     = image['h0C0/4][3:0];
    c.ratio_vs       = image['h0C4/4][15:0];
    c.lean_level2    = image['h0C8/4][23:0];
    c.lfm_min        = image['h0CC/4][5:0];
    for (int ch = 0; ch < 4; ch++) begin
      c.mot2_a[ch] = image['h0D0/4+ch][23:0];
      c.mot2_b[ch] = image['h0E0/4+ch];
    end
    c.width          = image['h020/4][11:0];
    c.height         = image['h024/4][11:0];
    c.stagger        = image['h028/4][5:0];
    c.line_gap_max   = image['h02C/4][19:0];
    c.cfa_pattern    = msa_cfa_pattern_e'(image['h030/4][0]);
    c.cfa_phase      = image['h030/4][2:1];
    c.ratio          = image['h034/4][15:0];
    c.black_level[0] = image['h038/4][15:0];
    c.black_level[1] = image['h038/4][31:16];
    c.black_level[2] = image['h03C/4][15:0];
    c.black_level[3] = image['h03C/4][31:16];
    c.clip_lo        = image['h040/4][15:0];
    c.clip_hi        = image['h044/4][15:0];
    c.clip_gain      = image['h048/4][15:0];
    c.clip_shift     = image['h048/4][20:16];
    for (int ch = 0; ch < 4; ch++) begin
      c.mot_a[ch] = image['h050/4+ch][23:0];
      c.mot_b[ch] = image['h060/4+ch];
    end
    c.mot_gain.offset = image['h070/4][11:0];
    c.mot_gain.gain   = image['h070/4][23:16];
    c.mot_gain.shift  = image['h070/4][27:24];
    c.lean_level      = image['h074/4][15:0];
    c.tnr_a           = image['h080/4][23:0];
    c.tnr_b           = image['h084/4];
    c.tnr_gain.offset = image['h088/4][11:0];
    c.tnr_gain.gain   = image['h088/4][23:16];
    c.tnr_gain.shift  = image['h088/4][27:24];
    c.k_min           = image['h08C/4][8:0];
    c.k_max           = image['h08C/4][24:16];
    c.ref_base        = {image['h090/4][31:8], 8'h00};
    c.ref_stride      = {image['h094/4][23:8], 8'h00};
    c.la_max          = image['h098/4][3:0];
    c.wr_max          = image['h098/4][11:8];
    c.zone_width      = image['h0A0/4][11:0];
    c.zone_height     = image['h0A0/4][27:16];
    c.dec_nseg        = image['h0B0/4][4:0];
    c.enc_nseg        = image['h0B0/4][12:8];
    c.ref_nseg        = image['h0B0/4][20:16];
    for (int i = 0; i < 16; i++) begin
      c.dec[i].start_code   = image['h100/4+2*i][11:0];
      c.dec[i].shift        = image['h100/4+2*i][19:16];
      c.dec[i].start_value  = image['h104/4+2*i][15:0];
      c.enc[i].start_code   = image['h180/4+2*i][11:0];
      c.enc[i].shift        = image['h180/4+2*i][20:16];
      c.enc[i].start_value  = image['h184/4+2*i][23:0];
      c.refc[i].start_code  = image['h200/4+2*i][15:0];
      c.refc[i].shift       = image['h200/4+2*i][20:16];
      c.refc[i].start_value = image['h204/4+2*i][27:0];
    end
    return c;
  endfunction

  // commit clamps, counted once per clamped value
  function automatic msa_cfg_t clamp_config(input msa_cfg_t raw, input bit front,
                                            output int clamps);
    msa_cfg_t c;
    int unsigned width;
    int unsigned height;
    int unsigned stagger;
    c = raw;
    clamps = 0;
    // a front commit with MC and TNR_EN: DX to -128..128 and DY to -32..32, each on its own
    if (front && raw.mc && raw.tnr_en) begin
      int dx;
      int dy;
      dx = int'($signed(raw.mc_dx));
      dy = int'($signed(raw.mc_dy));
      if (dx < -128) dx = -128;
      if (dx > 128) dx = 128;
      if (dy < -32) dy = -32;
      if (dy > 32) dy = 32;
      c.mc_dx = 9'(dx);
      c.mc_dy = 7'(dy);
      if (c.mc_dx != raw.mc_dx) clamps++;
      if (c.mc_dy != raw.mc_dy) clamps++;
    end
    if (raw.ratio < 16'h0080) c.ratio = 16'h0080;
    if (raw.ratio > 16'h8000) c.ratio = 16'h8000;
    if (c.ratio != raw.ratio) clamps++;
    width = raw.width;
    if (width < 8) width = 8;
    if (width > 3840) width = 3840;
    width   = width & ~32'd7;
    c.width = 12'(width);
    if (c.width != raw.width) clamps++;
    height = raw.height;
    if (height < 3) height = 3;
    if (height > 4094) height = 4094;
    c.height = 12'(height);
    if (c.height != raw.height) clamps++;
    // a split commit uses neither STAGGER nor STAGGER_VS and clamps neither
    c.split = raw.split && !raw.linear_force;
    c.triple = raw.triple && !raw.linear_force;
    if (c.split) begin
      if (c.triple) begin
        if (raw.ratio_vs < c.ratio) c.ratio_vs = c.ratio;
        if (raw.ratio_vs > 16'h8000) c.ratio_vs = 16'h8000;
        if (c.ratio_vs != raw.ratio_vs) clamps++;
      end
      return c;
    end
    stagger = raw.stagger;
    if (stagger < 1) stagger = 1;
    if (stagger > 32) stagger = 32;
    if (stagger > height - 1) stagger = height - 1;
    c.stagger = 6'(stagger);
    if (c.stagger != raw.stagger) clamps++;
    // a triple commit: RATIO_VS from the clamped RATIO to 0x8000, STAGGER_VS from 1 to 8 and
    // then to min(32, HEIGHT - 1) - STAGGER, and a dual frame when that limit is below 1
    if (c.triple) begin
      int unsigned stagger_vs;
      int unsigned limit;
      if (raw.ratio_vs < c.ratio) c.ratio_vs = c.ratio;
      if (raw.ratio_vs > 16'h8000) c.ratio_vs = 16'h8000;
      if (c.ratio_vs != raw.ratio_vs) clamps++;
      stagger_vs = raw.stagger_vs;
      if (stagger_vs < 1) stagger_vs = 1;
      if (stagger_vs > 8) stagger_vs = 8;
      limit = ((height - 1) < 32 ? (height - 1) : 32) - stagger;
      if (limit < 1) begin
        c.triple = 1'b0;
        c.stagger_vs = 4'(stagger_vs);
        clamps++;
      end else begin
        if (stagger_vs > limit) stagger_vs = limit;
        c.stagger_vs = 4'(stagger_vs);
        if (c.stagger_vs != raw.stagger_vs) clamps++;
      end
    end
    return c;
  endfunction

  function automatic bit [31:0] strobe_mask(input bit [3:0] strobe);
    bit [31:0] mask;
    for (int lane = 0; lane < 4; lane++) mask[lane*8+:8] = {8{strobe[lane]}};
    return mask;
  endfunction

endpackage
