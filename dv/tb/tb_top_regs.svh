// register map model

typedef enum int {
  KIND_RO,
  KIND_LIVE,
  KIND_RW,
  KIND_PENDING,
  KIND_W1C,
  KIND_W1S,
  KIND_IRQ_STATUS,
  KIND_COUNTER
} regs_kind_e;

typedef struct {
  string       name;
  int          addr;
  regs_kind_e  kind;
  logic [31:0] mask;
  logic [31:0] reset;
} regs_entry_t;

localparam int REGS_CTRL = 'h004;
localparam int REGS_SHADOW = 'h008;
localparam int REGS_STATUS = 'h00C;
localparam int REGS_EVENT = 'h010;
localparam int REGS_IRQ_ENABLE = 'h014;
localparam int REGS_IRQ_STATUS = 'h018;
localparam int REGS_ECC_INJECT = 'h01C;
localparam int REGS_WIDTH = 'h020;
localparam int REGS_HEIGHT = 'h024;
localparam int REGS_STAGGER = 'h028;
localparam int REGS_RATIO = 'h034;
localparam int REGS_COUNTER0 = 'h300;
localparam int REGS_COUNTERS = 16;
localparam int REGS_CNT_FRAMES = 0;
localparam int REGS_CNT_BAD = 1;
localparam int REGS_CNT_CLAMPS = 14;
localparam int REGS_WINDOW = 'h1000;
localparam int REGS_WINDOW_WORDS = 2 * 256 + 2 * 64 + 1 + 256;

localparam logic [31:0] REGS_EV_FRAME_START = 32'h0001;
localparam logic [31:0] REGS_EV_FRAME_DONE = 32'h0002;
localparam logic [31:0] REGS_EV_FRAME_BAD = 32'h0004;
localparam logic [31:0] REGS_EV_ECC_SEC = 32'h0200;
localparam logic [31:0] REGS_EV_ECC_DED = 32'h0400;
localparam logic [31:0] REGS_EV_CFG_ERR = 32'h1000;
localparam logic [31:0] REGS_EV_Q_DENY = 32'h2000;
localparam logic [31:0] REGS_EV_ALL = 32'h1_FFFF;

// STATUS bits that may read 1 in these tests: INPUT_ACTIVE, HEAD_ACTIVE, BLANKING, LINEAR and TRIPLE
localparam logic [31:0] REGS_STATUS_LIVE = 32'h0000_0067;
localparam logic [31:0] REGS_STATUS_BLANKING = 32'h0000_0004;

regs_entry_t regs_map[$];
int regs_index[int];
logic [31:0] regs_value[int];

function automatic void regs_add(string name, int addr, regs_kind_e kind, logic [31:0] mask, logic [31:0] reset);
  regs_entry_t entry;
  entry.name = name;
  entry.addr = addr;
  entry.kind = kind;
  entry.mask = mask;
  entry.reset = reset;
  regs_index[addr] = regs_map.size();
  regs_map.push_back(entry);
  regs_value[addr] = reset;
endfunction

function automatic void regs_build();
  regs_map.delete();
  regs_index.delete();
  regs_value.delete();
  regs_add("ID", 'h000, KIND_RO, 32'hFFFF_FFFF, FRONT ? 32'h4D53_4101 : 32'h4D53_4102);
  regs_add("CTRL", REGS_CTRL, KIND_PENDING, 32'h0000_03FF, 32'h0);
  regs_add("SHADOW", REGS_SHADOW, KIND_RW, 32'h0000_0001, 32'h0);
  regs_add("STATUS", REGS_STATUS, KIND_LIVE, 32'h0000_01FF, 32'h0);
  regs_add("EVENT", REGS_EVENT, KIND_W1C, REGS_EV_ALL, 32'h0);
  regs_add("IRQ_ENABLE", REGS_IRQ_ENABLE, KIND_RW, REGS_EV_ALL, 32'h0);
  regs_add("IRQ_STATUS", REGS_IRQ_STATUS, KIND_IRQ_STATUS, REGS_EV_ALL, 32'h0);
  regs_add("ECC_INJECT", REGS_ECC_INJECT, KIND_W1S, 32'h0000_003F, 32'h0);
  regs_add("WIDTH", REGS_WIDTH, KIND_PENDING, 32'h0000_0FFF, 32'd3840);
  regs_add("HEIGHT", REGS_HEIGHT, KIND_PENDING, 32'h0000_0FFF, 32'd2160);
  regs_add("STAGGER", REGS_STAGGER, KIND_PENDING, 32'h0000_003F, 32'd32);
  regs_add("LINE_GAP_MAX", 'h02C, KIND_PENDING, 32'h000F_FFFF, 32'h0);
  regs_add("CFA", 'h030, KIND_PENDING, 32'h0000_0007, 32'h0);
  regs_add("RATIO", REGS_RATIO, KIND_PENDING, 32'h0000_FFFF, 32'h0800);
  regs_add("BLACK_LEVEL01", 'h038, KIND_PENDING, 32'hFFFF_FFFF, 32'h0);
  regs_add("BLACK_LEVEL23", 'h03C, KIND_PENDING, 32'hFFFF_FFFF, 32'h0);
  regs_add("CLIP_LO", 'h040, KIND_PENDING, 32'h0000_FFFF, 32'hE000);
  regs_add("CLIP_HI", 'h044, KIND_PENDING, 32'h0000_FFFF, 32'hF000);
  regs_add("CLIP_GAIN", 'h048, KIND_PENDING, 32'h001F_FFFF, 32'h0004_0001);
  for (int ch = 0; ch < 4; ch++) begin
    regs_add($sformatf("MOT_A%0d", ch), 'h050 + 4 * ch, KIND_PENDING, 32'h00FF_FFFF, 32'h0);
    regs_add($sformatf("MOT_B%0d", ch), 'h060 + 4 * ch, KIND_PENDING, 32'hFFFF_FFFF, 32'h0);
  end
  regs_add("MOT_PARAM", 'h070, KIND_PENDING, 32'h0FFF_0FFF, 32'h0);
  regs_add("LEAN_LEVEL", 'h074, KIND_PENDING, 32'h0000_FFFF, 32'h8000);
  regs_add("TNR_A", 'h080, KIND_PENDING, 32'h00FF_FFFF, 32'h0);
  regs_add("TNR_B", 'h084, KIND_PENDING, 32'hFFFF_FFFF, 32'h0);
  regs_add("TNR_PARAM", 'h088, KIND_PENDING, 32'h0FFF_0FFF, 32'h0);
  regs_add("TNR_K", 'h08C, KIND_PENDING, 32'h01FF_01FF, 32'h0100_0040);
  regs_add("REF_BASE", 'h090, KIND_PENDING, 32'hFFFF_FF00, 32'h0);
  regs_add("REF_STRIDE", 'h094, KIND_PENDING, 32'h00FF_FF00, 32'h0000_1E00);
  regs_add("DMA_LIMIT", 'h098, KIND_PENDING, 32'h0000_0F0F, 32'h0000_0808);
  regs_add("REF_BASE_B", 'h09C, KIND_PENDING, 32'hFFFF_FF00, 32'h0);
  regs_add("STATS_ZONE", 'h0A0, KIND_PENDING, 32'h0FFF_0FFF, 32'h010E_01E0);
  regs_add("MC_VEC", 'h0A4, KIND_PENDING, 32'h007F_01FF, 32'h0);
  regs_add("PWL_NSEG", 'h0B0, KIND_PENDING, 32'h001F_1F1F, 32'h0001_0101);
  regs_add("CLIP2_LO", 'h0B4, KIND_PENDING, 32'h0000_FFFF, 32'hE000);
  regs_add("CLIP2_HI", 'h0B8, KIND_PENDING, 32'h0000_FFFF, 32'hF000);
  regs_add("CLIP2_GAIN", 'h0BC, KIND_PENDING, 32'h001F_FFFF, 32'h0004_0001);
  regs_add("STAGGER_VS", 'h0C0, KIND_PENDING, 32'h0000_000F, 32'd8);
  regs_add("RATIO_VS", 'h0C4, KIND_PENDING, 32'h0000_FFFF, 32'h8000);
  regs_add("LEAN_LEVEL2", 'h0C8, KIND_PENDING, 32'h00FF_FFFF, 32'h0080_0000);
  regs_add("LFM", 'h0CC, KIND_PENDING, 32'h0000_003F, 32'd16);
  for (int ch = 0; ch < 4; ch++) begin
    regs_add($sformatf("MOT2_A%0d", ch), 'h0D0 + 4 * ch, KIND_PENDING, 32'h00FF_FFFF, 32'h0);
    regs_add($sformatf("MOT2_B%0d", ch), 'h0E0 + 4 * ch, KIND_PENDING, 32'hFFFF_FFFF, 32'h0);
  end
  regs_add("BLACK_S01", 'h0F0, KIND_PENDING, 32'hFFFF_FFFF, 32'h0);
  regs_add("BLACK_S23", 'h0F4, KIND_PENDING, 32'hFFFF_FFFF, 32'h0);
  regs_add("BLACK_VS01", 'h0F8, KIND_PENDING, 32'hFFFF_FFFF, 32'h0);
  regs_add("BLACK_VS23", 'h0FC, KIND_PENDING, 32'hFFFF_FFFF, 32'h0);
  for (int i = 0; i < 16; i++) begin
    regs_add($sformatf("DEC_SEG_%0d_A", i), 'h100 + 8 * i, KIND_PENDING, 32'h000F_0FFF, 32'h0004_0000);
    regs_add($sformatf("DEC_SEG_%0d_B", i), 'h104 + 8 * i, KIND_PENDING, 32'h0000_FFFF, 32'h0);
  end
  for (int i = 0; i < 16; i++) begin
    regs_add($sformatf("ENC_SEG_%0d_A", i), 'h180 + 8 * i, KIND_PENDING, 32'h001F_0FFF, 32'h000C_0000);
    regs_add($sformatf("ENC_SEG_%0d_B", i), 'h184 + 8 * i, KIND_PENDING, 32'h00FF_FFFF, 32'h0);
  end
  for (int i = 0; i < 16; i++) begin
    regs_add($sformatf("REF_SEG_%0d_A", i), 'h200 + 8 * i, KIND_PENDING, 32'h001F_FFFF, 32'h000C_0000);
    regs_add($sformatf("REF_SEG_%0d_B", i), 'h204 + 8 * i, KIND_PENDING, 32'h0FFF_FFFF, 32'h0);
  end
  for (int n = 0; n < REGS_COUNTERS; n++)
    regs_add($sformatf("COUNTER%0d", n), REGS_COUNTER0 + 4 * n, KIND_COUNTER, 32'h0000_FFFF, 32'h0);
endfunction

function automatic string regs_name(int addr);
  if (regs_index.exists(addr)) return regs_map[regs_index[addr]].name;
  return $sformatf("offset %04h", addr);
endfunction

function automatic bit regs_writable(regs_kind_e kind);
  return kind == KIND_RW || kind == KIND_PENDING;
endfunction

function automatic logic [31:0] regs_expected(int addr);
  regs_entry_t entry = regs_map[regs_index[addr]];
  case (entry.kind)
    KIND_RO: return entry.reset;
    KIND_IRQ_STATUS: return regs_value[REGS_EVENT] & regs_value[REGS_IRQ_ENABLE];
    default: return regs_value[addr];
  endcase
endfunction

function automatic void regs_apply_write(int addr, logic [31:0] data, logic [3:0] strb);
  regs_entry_t entry = regs_map[regs_index[addr]];
  logic [31:0] bytes = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  case (entry.kind)
    KIND_RW, KIND_PENDING: regs_value[addr] = ((regs_value[addr] & ~bytes) | (data & bytes)) & entry.mask;
    KIND_W1C: regs_value[addr] = regs_value[addr] & ~(data & bytes);
    KIND_W1S: regs_value[addr] = regs_value[addr] | (data & bytes & entry.mask);
    KIND_COUNTER: regs_value[addr] = 32'h0;
    default: ;
  endcase
endfunction

// bus access with checks

task automatic regs_write(int addr, logic [31:0] data, logic [3:0] strb = 4'hF);
  logic [31:0] rdata;
  bit slverr;
  u_apb.transfer(1, 13'(addr), data, strb, rdata, slverr);
  tb_check(!slverr, $sformatf("write of %s with PSTRB %b ended with PSLVERR", regs_name(addr), strb));
  tb_check(u_apb.last_wait_states == 1,
           $sformatf("write of %s took %0d wait states, expected 1", regs_name(addr), u_apb.last_wait_states));
  regs_apply_write(addr, data, strb);
endtask

task automatic regs_check(int addr, string step);
  logic [31:0] data;
  logic [31:0] expected;
  bit slverr;
  u_apb.transfer(0, 13'(addr), 32'h0, 4'h0, data, slverr);
  tb_check(!slverr, $sformatf("%s: read of %s ended with PSLVERR", step, regs_name(addr)));
  tb_check(u_apb.last_wait_states == 1,
           $sformatf("%s: read of %s took %0d wait states, expected 1", step, regs_name(addr), u_apb.last_wait_states));
  if (regs_map[regs_index[addr]].kind == KIND_LIVE) begin
    tb_check(!$isunknown(data) && (data & ~REGS_STATUS_LIVE) == 0,
             $sformatf("%s: STATUS reads %08h, only INPUT_ACTIVE, HEAD_ACTIVE, BLANKING, LINEAR and TRIPLE may be set",
                       step, data));
    return;
  end
  expected = regs_expected(addr);
  tb_check(data === expected, $sformatf("%s: %s reads %08h, expected %08h", step, regs_name(addr), data, expected));
endtask

task automatic regs_check_all(string step);
  foreach (regs_map[i]) regs_check(regs_map[i].addr, step);
endtask

task automatic regs_expect_error(bit write, int addr, string step);
  logic [31:0] data;
  bit slverr;
  u_apb.transfer(write, 13'(addr), stim_word(), 4'hF, data, slverr);
  tb_check(slverr, $sformatf("%s: %s of %04h ended without PSLVERR", step, write ? "write" : "read", addr));
  if (!write)
    tb_check(data === 32'h0, $sformatf("%s: read of %04h with PSLVERR returned %08h", step, addr, data));
endtask

task automatic regs_read(int addr, output logic [31:0] data);
  bit slverr;
  u_apb.transfer(0, 13'(addr), 32'h0, 4'h0, data, slverr);
  tb_check(!slverr, $sformatf("read of %s ended with PSLVERR", regs_name(addr)));
endtask

task automatic regs_write_cfg(msa_cfg_t cfg);
  int unsigned addr[$];
  int unsigned data[$];
  cfg_regs(cfg, addr, data);
  foreach (addr[i]) regs_write(int'(addr[i]), data[i]);
endtask

task automatic regs_clear_counters();
  for (int n = 0; n < REGS_COUNTERS; n++) regs_write(REGS_COUNTER0 + 4 * n, 32'h0);
endtask

task automatic regs_expect_counter(int n, int unsigned expected, string step);
  logic [31:0] data;
  regs_read(REGS_COUNTER0 + 4 * n, data);
  tb_check(data == expected, $sformatf("%s: counter %0d reads %0d, expected %0d", step, n, data, expected));
endtask

task automatic regs_expect_event(logic [31:0] set_mask, logic [31:0] clear_mask, string step);
  logic [31:0] data;
  regs_read(REGS_EVENT, data);
  tb_check((data & set_mask) == set_mask && (data & clear_mask) == 0,
           $sformatf("%s: EVENT reads %04h, expected bits %04h set and %04h clear", step, data, set_mask, clear_mask));
endtask

// commit model: the clamps applied when the pending set becomes the frame set, and the clamped
// values counted, none for a commit with ENABLE 0

function automatic msa_cfg_t regs_commit(msa_cfg_t pending, output int clamps);
  msa_cfg_t committed = msa_model_commit_count(pending, clamps);
  if (!pending.enable) clamps = 0;
  return committed;
endfunction

// frames

function automatic msa_frame regs_frame(string name, msa_cfg_t cfg, msa_scene_e scene);
  msa_frame f = make_frame(name, cfg, scene);
  f.predict(FRONT);
  return f;
endfunction

// wait for the frame's beats, then match that one frame
task automatic regs_check_frame(msa_frame f);
  msa_frame one[$];
  one.push_back(f);
  drain(f.expect_kind == EXPECT_GOOD ? f.width * f.height : 0, 2 * f.width + 600);
  void'(check_output(one, FRONT));
endtask

// the start-of-frame beat is driven at the edge that pushes in_sof_cycles and taken at the next
task automatic regs_wait_sof(int sofs_before);
  while (in_sof_cycles.size() == sofs_before) @(posedge aclk);
  repeat (2) @(posedge aclk);
endtask

// Start a frame and, when asked, one APB write that completes the given number of clocks after the
// clock that takes the start-of-frame beat. The clock it really landed in is returned, together
// with the first clock that sees irq high.
task automatic regs_aimed_frame(msa_frame f, bit with_write, int offset, int addr, logic [31:0] data,
                                output longint landed, output longint sof_edge, output longint irq_seen);
  int sofs = in_sof_cycles.size();
  int lead = offset;
  landed = -1;
  irq_seen = -1;
  if (with_write) begin
    logic [31:0] rdata;
    bit slverr;
    // a write of no effect to the same register measures its wait states
    u_apb.transfer(1, 13'(addr), (regs_map[regs_index[addr]].kind == KIND_W1C) ? 32'h0 : regs_value[addr], 4'hF,
                   rdata, slverr);
    lead = offset - int'(u_apb.last_wait_states);
  end
  @(posedge aclk);
  fork
    begin
      repeat ((lead < 0) ? -lead : 0) @(posedge aclk);
      u_sensor.send_frame_then_blank(f);
    end
    if (with_write) begin
      logic [31:0] rdata;
      bit slverr;
      repeat ((lead > 0) ? lead : 0) @(posedge aclk);
      u_apb.transfer(1, 13'(addr), data, 4'hF, rdata, slverr, 1);
      landed = longint'(cycle);
      tb_check(!slverr, $sformatf("aimed write of %s ended with PSLVERR", regs_name(addr)));
      regs_apply_write(addr, data, 4'hF);
    end
    begin
      for (int n = 0; n < 80 && irq_seen < 0; n++) begin
        @(posedge aclk);
        if (irq === 1'b1) irq_seen = longint'(cycle);
      end
    end
  join
  sof_edge = longint'(in_sof_cycles[sofs]);
endtask

// Start a frame and one APB read that completes the given number of clocks after the clock that
// takes the start-of-frame beat. The read returns the register as held in its first access clock,
// the clock before the one it completes in.
task automatic regs_aimed_read(msa_frame f, int offset, int addr, output logic [31:0] data, output longint landed,
                               output longint sof_edge, output longint irq_seen);
  int sofs = in_sof_cycles.size();
  int lead;
  logic [31:0] rdata;
  bit slverr;
  u_apb.transfer(0, 13'(addr), 32'h0, 4'h0, rdata, slverr);
  lead = offset - int'(u_apb.last_wait_states);
  landed = -1;
  irq_seen = -1;
  @(posedge aclk);
  fork
    begin
      repeat ((lead < 0) ? -lead : 0) @(posedge aclk);
      u_sensor.send_frame_then_blank(f);
    end
    begin
      repeat ((lead > 0) ? lead : 0) @(posedge aclk);
      u_apb.transfer(0, 13'(addr), 32'h0, 4'h0, data, slverr, 1);
      landed = longint'(cycle);
      tb_check(!slverr, $sformatf("aimed read of %s ended with PSLVERR", regs_name(addr)));
      tb_check(u_apb.last_wait_states == 1,
               $sformatf("aimed read of %s took %0d wait states", regs_name(addr), u_apb.last_wait_states));
    end
    begin
      for (int n = 0; n < 80 && irq_seen < 0; n++) begin
        @(posedge aclk);
        if (irq === 1'b1) irq_seen = longint'(cycle);
      end
    end
  join
  sof_edge = longint'(in_sof_cycles[sofs]);
endtask

// irq follows a change of IRQ_STATUS one clock later; called in the clock the write completed
task automatic regs_expect_irq_step(bit old_level, bit new_level, string step);
  @(posedge aclk);
  tb_check(irq === old_level, $sformatf("%s: irq is %b in the clock after the write, expected %b", step, irq,
                                        old_level));
  @(posedge aclk);
  tb_check(irq === new_level, $sformatf("%s: irq is %b two clocks after the write, expected %b", step, irq,
                                        new_level));
endtask

task automatic regs_irq_write(int addr, logic [31:0] data, logic [3:0] strb, string step);
  bit old_level = |(regs_value[REGS_EVENT] & regs_value[REGS_IRQ_ENABLE]);
  bit new_level;
  regs_write(addr, data, strb);
  new_level = |(regs_value[REGS_EVENT] & regs_value[REGS_IRQ_ENABLE]);
  regs_expect_irq_step(old_level, new_level, step);
  regs_check(REGS_EVENT, step);
  regs_check(REGS_IRQ_STATUS, step);
endtask

// statistics model for a flat frame

function automatic int regs_log2q4(int unsigned x);
  int p = 0;
  if (x == 0) return 0;
  for (int b = 0; b < 32; b++) if (x[b]) p = b;
  if (p >= 4) return 16 * p + int'((x >> (p - 4)) & 15);
  return 16 * p + int'((x << (4 - p)) & 15);
endfunction

function automatic int regs_decode(msa_cfg_t cfg, int code, int ch);
  int segments = (cfg.dec_nseg == 0) ? 1 : (cfg.dec_nseg > 16) ? 16 : int'(cfg.dec_nseg);
  int segment = 0;
  int diff;
  longint value;
  for (int i = 0; i < segments; i++) if (int'(cfg.dec[i].start_code) <= code) segment = i;
  diff = code - int'(cfg.dec[segment].start_code);
  if (diff < 0) diff = 0;
  value = longint'(cfg.dec[segment].start_value) + (longint'(diff) << cfg.dec[segment].shift);
  if (value > 65535) value = 65535;
  value -= longint'(cfg.black_level[ch]);
  return (value < 0) ? 0 : int'(value);
endfunction

function automatic int regs_zone(int position, int size);
  if (size == 0) return 7;
  return (position / size > 7) ? 7 : position / size;
endfunction

typedef struct {
  int unsigned long_hist[256];
  int unsigned short_hist[256];
  int unsigned zone_clip[64];
  int unsigned zone_short[64];
  int unsigned vshort_hist[256];
  bit          valid;
  bit          vs_valid;
} regs_stats_t;

function automatic regs_stats_t regs_flat_stats(msa_cfg_t cfg, int long_code, int short_code);
  regs_stats_t stats;
  foreach (stats.long_hist[b]) begin
    stats.long_hist[b] = 0;
    stats.short_hist[b] = 0;
    stats.vshort_hist[b] = 0;
  end
  foreach (stats.zone_clip[z]) begin
    stats.zone_clip[z] = 0;
    stats.zone_short[z] = 0;
  end
  stats.valid = 1;
  stats.vs_valid = 0;
  for (int row = 0; row < int'(cfg.height); row++)
    for (int col = 0; col < int'(cfg.width); col++) begin
      int ch = 2 * (row % 2 ^ int'(cfg.cfa_phase[1])) + (col % 2 ^ int'(cfg.cfa_phase[0]));
      int long_lin = regs_decode(cfg, long_code, ch);
      int short_lin = regs_decode(cfg, short_code, ch);
      int zone = 8 * regs_zone(row, int'(cfg.zone_height)) + regs_zone(col, int'(cfg.zone_width));
      longint clip;
      // every tap of a flat frame equals the centre, so the largest long tap is the pixel itself
      if (long_lin >= int'(cfg.clip_hi)) clip = 256;
      else if (long_lin <= int'(cfg.clip_lo)) clip = 0;
      else begin
        clip = (longint'(long_lin - int'(cfg.clip_lo)) * longint'(cfg.clip_gain)) >> cfg.clip_shift;
        if (clip > 256) clip = 256;
      end
      stats.long_hist[regs_log2q4(long_lin)]++;
      stats.short_hist[regs_log2q4(short_lin)]++;
      if (clip == 256) stats.zone_clip[zone]++;
      if (short_lin >= int'(cfg.clip_hi)) stats.zone_short[zone]++;
    end
  return stats;
endfunction

function automatic void regs_fill_flat(msa_frame f, int long_code, int short_code);
  foreach (f.long_px[i]) begin
    f.long_px[i] = msa_code_t'(long_code);
    f.short_px[i] = msa_code_t'(short_code);
  end
endfunction

task automatic regs_check_window(regs_stats_t expected, string step);
  int mismatches = 0;
  for (int index = 0; index < REGS_WINDOW_WORDS; index++) begin
    int addr;
    logic [31:0] want;
    logic [31:0] data;
    bit slverr;
    if (index < 256) begin
      addr = 'h1000 + 4 * index;
      want = expected.long_hist[index];
    end else if (index < 512) begin
      addr = 'h1400 + 4 * (index - 256);
      want = expected.short_hist[index-256];
    end else if (index < 576) begin
      addr = 'h1800 + 4 * (index - 512);
      want = expected.zone_clip[index-512];
    end else if (index < 640) begin
      addr = 'h1900 + 4 * (index - 576);
      want = expected.zone_short[index-576];
    end else if (index < 641) begin
      addr = 'h1A00;
      want = {30'd0, expected.vs_valid, expected.valid};
    end else begin
      addr = 'h1C00 + 4 * (index - 641);
      want = expected.vs_valid ? expected.vshort_hist[index-641] : 32'h0;
    end
    u_apb.transfer(0, 13'(addr), 32'h0, 4'h0, data, slverr);
    tb_check(!slverr && data === want, $sformatf("%s: window %04h reads %08h (PSLVERR %0d), expected %08h", step,
                                                 addr, data, slverr, want));
    if (slverr || data !== want) mismatches++;
  end
  $display("%s: %0d window words read, %0d differ", step, REGS_WINDOW_WORDS, mismatches);
endtask

// tests

task automatic test_regs_reset();
  regs_build();
  tb_check(irq === 1'b0, "irq high after reset");
  regs_check_all("reset value");
endtask

task automatic test_regs_access();
  logic [3:0] strobes[10] = '{4'h1, 4'h2, 4'h4, 4'h8, 4'h3, 4'hC, 4'h5, 4'hA, 4'h0, 4'hF};
  msa_cfg_t cfg = base_cfg(64, 12, 2);
  msa_frame f;
  regs_build();

  // random, all ones and all zeros through every register but ECC_INJECT
  for (int pass = 0; pass < 4; pass++) begin
    foreach (regs_map[i]) begin
      logic [31:0] value = (pass == 1) ? 32'hFFFF_FFFF : (pass == 2) ? 32'h0 : stim_word();
      if (regs_map[i].kind == KIND_W1S) continue;
      regs_write(regs_map[i].addr, value);
    end
    regs_check_all($sformatf("full-word pass %0d", pass));
    tb_check(irq === 1'b0, "irq high with EVENT clear");
  end

  // pending registers keep values that the commit would clamp
  regs_write(REGS_RATIO, 32'h0000_0001);
  regs_write(REGS_WIDTH, 32'h0000_0FFF);
  regs_write(REGS_HEIGHT, 32'h0000_0000);
  regs_write(REGS_STAGGER, 32'h0000_003F);
  regs_check(REGS_RATIO, "unclamped read-back");
  regs_check(REGS_WIDTH, "unclamped read-back");
  regs_check(REGS_HEIGHT, "unclamped read-back");
  regs_check(REGS_STAGGER, "unclamped read-back");

  // byte strobes on every writable register
  foreach (regs_map[i]) begin
    if (!regs_writable(regs_map[i].kind)) continue;
    foreach (strobes[s]) begin
      regs_write(regs_map[i].addr, stim_word(), strobes[s]);
      regs_check(regs_map[i].addr, $sformatf("PSTRB %b", strobes[s]));
    end
  end

  // ECC_INJECT arms on ones and ignores zeros and unstrobed bytes
  regs_write(REGS_ECC_INJECT, 32'hFFFF_FFF0);
  regs_check(REGS_ECC_INJECT, "ECC_INJECT, ones outside the field");
  regs_write(REGS_ECC_INJECT, 32'hFFFF_FFFF, 4'b1110);
  regs_check(REGS_ECC_INJECT, "ECC_INJECT, byte 0 not strobed");
  regs_write(REGS_ECC_INJECT, 32'h0000_0005, 4'b0001);
  regs_check(REGS_ECC_INJECT, "ECC_INJECT, arm 0101");
  regs_write(REGS_ECC_INJECT, 32'h0000_0000);
  regs_check(REGS_ECC_INJECT, "ECC_INJECT, write of zero");
  regs_write(REGS_ECC_INJECT, 32'h0000_000A);
  regs_check(REGS_ECC_INJECT, "ECC_INJECT, arm 1010");

  // one frame fires every armed injection, after which the bits have cleared
  regs_write(REGS_SHADOW, 32'h0);
  regs_write(REGS_IRQ_ENABLE, 32'h0);
  regs_write_cfg(cfg);
  regs_write(REGS_EVENT, REGS_EV_ALL);
  f = regs_frame("regs_ecc_arm", cfg, SCENE_NATURAL);
  u_sensor.send_frame_then_blank(f);
  drain(f.width * f.height, 2 * f.width + 600);
  out_consumed = out_beats.size();
  // the very-short bits wait for a very-short line, which a dual frame never writes
  regs_value[REGS_ECC_INJECT] = 32'h30;
  regs_check(REGS_ECC_INJECT, "ECC_INJECT after a frame");
  regs_expect_event(REGS_EV_ECC_SEC | REGS_EV_ECC_DED | REGS_EV_FRAME_START, 0, "after the injected frame");
endtask

task automatic test_regs_decode();
  int window_words[8] = '{'h1000, 'h13FC, 'h1400, 'h17FC, 'h1800, 'h1900, 'h1A00, 'h1FFC};
  int unmapped = 0;
  regs_build();

  // every word offset below the statistics window
  for (int addr = 0; addr < REGS_WINDOW; addr += 4) begin
    if (regs_index.exists(addr)) regs_check(addr, "address sweep");
    else begin
      regs_expect_error(0, addr, "unmapped read");
      regs_expect_error(1, addr, "unmapped write");
      unmapped++;
    end
  end
  $display("%0d mapped and %0d unmapped word offsets below %04h", regs_map.size(), unmapped, REGS_WINDOW);
  regs_check_all("after writes to unmapped offsets");

  // every register at the three misaligned byte offsets
  foreach (regs_map[i])
    for (int low = 1; low < 4; low++) begin
      regs_expect_error(0, regs_map[i].addr + low, "misaligned read");
      regs_expect_error(1, regs_map[i].addr + low, "misaligned write");
    end
  regs_check_all("after misaligned writes");

  // the statistics window takes no writes
  foreach (regs_map[i]) if (regs_writable(regs_map[i].kind)) regs_write(regs_map[i].addr, stim_word());
  foreach (window_words[n]) regs_expect_error(1, window_words[n], "statistics window write");
  for (int n = 0; n < 16; n++)
    regs_expect_error(1, REGS_WINDOW + 4 * stim_range(0, 'h3FF), "statistics window write");
  regs_check_all("after statistics window writes");
endtask

// histograms and zone counts of flat frames, read during the next frame
task automatic test_regs_stats();
  msa_cfg_t first = base_cfg(64, 12, 2);
  msa_cfg_t second = base_cfg(64, 80, 4);
  msa_cfg_t third = base_cfg(64, 80, 4);
  msa_frame frames[3];
  regs_stats_t expected[2];
  logic [31:0] data;
  regs_build();
  sink_ready_permille = 950;

  // long 16000 clipped, short 8000 at CLIP_HI
  first.stats_en = 1;
  first.dec_nseg = 5'd1;
  first.dec[0].start_code = 12'd0;
  first.dec[0].start_value = 16'd0;
  first.dec[0].shift = 4'd4;
  first.clip_lo = 16'd4000;
  first.clip_hi = 16'd8000;
  first.clip_gain = 16'd1;
  first.clip_shift = 5'd4;
  first.zone_width = 12'd7;
  first.zone_height = 12'd1;

  // long 32000 clipped, short 4800 below CLIP_HI, one zone column
  second.stats_en = 1;
  second.dec_nseg = 5'd1;
  second.dec[0] = first.dec[0];
  second.clip_lo = 16'd20000;
  second.clip_hi = 16'd30000;
  second.clip_gain = 16'd1;
  second.clip_shift = 5'd8;
  second.zone_width = 12'd0;
  second.zone_height = 12'd10;
  second.cfa_phase = 2'd3;
  third.stats_en = 1;

  frames[0] = make_frame("regs_stats_flat0", first, SCENE_FLAT);
  regs_fill_flat(frames[0], 1000, 500);
  frames[1] = make_frame("regs_stats_flat1", second, SCENE_FLAT);
  regs_fill_flat(frames[1], 2000, 300);
  frames[2] = make_frame("regs_stats_next", third, SCENE_NATURAL);
  foreach (frames[i]) frames[i].predict(FRONT);
  expected[0] = regs_flat_stats(first, 1000, 500);
  expected[1] = regs_flat_stats(second, 2000, 300);

  regs_write_cfg(first);
  for (int n = 0; n < 3; n++) begin
    int sofs = in_sof_cycles.size();
    regs_write(REGS_EVENT, REGS_EV_ALL);
    fork
      u_sensor.send_frame_then_blank(frames[n]);
      begin
        regs_wait_sof(sofs);
        regs_read(REGS_STATUS, data);
        tb_check((data & REGS_STATUS_BLANKING) == 0, $sformatf("STATUS reads %08h during a frame", data));
        if (n + 1 < 3) regs_write_cfg((n == 0) ? second : third);
        if (n > 0) begin
          // misaligned, past the last word, and writes, while the window is readable
          regs_expect_error(0, 'h1001, "misaligned window read");
          regs_expect_error(0, 'h1A04, "window read past VALID");
          regs_expect_error(0, 'h1BFC, "window read past VALID");
          regs_expect_error(1, 'h1000 + 4 * regs_log2q4(16000), "window write");
          regs_check_window(expected[n-1], $sformatf("window during %s", frames[n].name));
          regs_read(REGS_EVENT, data);
          tb_check((data & REGS_EV_FRAME_DONE) == 0,
                   $sformatf("%s ended before the window reads did, so they are not all from its frame time",
                             frames[n].name));
        end
      end
    join
    regs_check_frame(frames[n]);
    regs_expect_event(REGS_EV_FRAME_DONE, REGS_EV_FRAME_BAD, frames[n].name);

    // blanking
    regs_read(REGS_STATUS, data);
    tb_check((data & REGS_STATUS_BLANKING) != 0, $sformatf("STATUS reads %08h in blanking", data));
    regs_expect_error(0, 'h1000 + 4 * regs_log2q4(16000), "window read in blanking");
    regs_expect_error(0, 'h1A00, "window read in blanking");
    regs_expect_error(1, 'h1800, "window write in blanking");
  end
endtask

// A flat triple frame counts its very-short histogram and sets VS_VALID. The dual frame after it
// carries very-short lines, counts none of them and reads zero bins.
function automatic regs_stats_t regs_flat_stats_triple(msa_cfg_t cfg, int long_code, int short_code, int vshort_code);
  regs_stats_t stats = regs_flat_stats(cfg, long_code, short_code);
  stats.vs_valid = 1;
  for (int row = 0; row < int'(cfg.height); row++)
    for (int col = 0; col < int'(cfg.width); col++) begin
      int ch = 2 * (row % 2 ^ int'(cfg.cfa_phase[1])) + (col % 2 ^ int'(cfg.cfa_phase[0]));
      stats.vshort_hist[regs_log2q4(regs_decode(cfg, vshort_code, ch))]++;
    end
  return stats;
endfunction

task automatic test_regs_stats_triple();
  msa_cfg_t first = base_cfg(64, 12, 2);
  msa_cfg_t second;
  msa_cfg_t third = base_cfg(64, 48, 4);
  msa_frame frames[3];
  regs_stats_t expected[2];
  regs_build();
  sink_ready_permille = 950;

  first.stats_en = 1;
  first.triple = 1;
  first.stagger_vs = 4'd2;
  first.dec_nseg = 5'd1;
  first.dec[0].start_code = 12'd0;
  first.dec[0].start_value = 16'd0;
  first.dec[0].shift = 4'd4;
  first.zone_width = 12'd16;
  first.zone_height = 12'd3;
  // the later frames are tall enough to outlast the window reads
  second = first;
  second.triple = 0;
  second.height = 12'd48;
  third.stats_en = 1;

  frames[0] = make_frame("regs_stats_triple", first, SCENE_FLAT);
  regs_fill_flat(frames[0], 1000, 500);
  foreach (frames[0].vshort_px[i]) frames[0].vshort_px[i] = 12'd200;
  frames[1] = make_frame("regs_stats_dual_vs", second, SCENE_FLAT);
  regs_fill_flat(frames[1], 2000, 300);
  foreach (frames[1].vshort_px[i]) frames[1].vshort_px[i] = 12'd3000;
  frames[1].send_vshort = 1;
  build_lines(frames[1], slot_for(frames[1].width), 4, 0);
  frames[2] = make_frame("regs_stats_triple_next", third, SCENE_NATURAL);
  foreach (frames[i]) frames[i].predict(FRONT);
  expected[0] = regs_flat_stats_triple(first, 1000, 500, 200);
  expected[1] = regs_flat_stats(second, 2000, 300);

  regs_write_cfg(first);
  for (int n = 0; n < 3; n++) begin
    int sofs = in_sof_cycles.size();
    logic [31:0] data;
    regs_write(REGS_EVENT, REGS_EV_ALL);
    fork
      u_sensor.send_frame_then_blank(frames[n]);
      begin
        regs_wait_sof(sofs);
        if (n + 1 < 3) regs_write_cfg((n == 0) ? second : third);
        if (n > 0) begin
          regs_check_window(expected[n-1], $sformatf("window during %s", frames[n].name));
          regs_read(REGS_EVENT, data);
          tb_check((data & REGS_EV_FRAME_DONE) == 0,
                   $sformatf("%s ended before the window reads did, so they are not all from its frame time",
                             frames[n].name));
        end
      end
    join
    regs_check_frame(frames[n]);
    regs_expect_event(REGS_EV_FRAME_DONE, REGS_EV_FRAME_BAD, frames[n].name);
  end
endtask

// the frame set takes the pending set at start of frame, except under SHADOW.HOLD
task automatic test_regs_commit();
  msa_cfg_t first = base_cfg(64, 12, 2);
  msa_cfg_t second = base_cfg(48, 10, 3);
  msa_cfg_t third = base_cfg(80, 9, 5);
  msa_cfg_t third_committed;
  msa_frame frames[4];
  int clamps;
  logic [31:0] data;
  regs_build();
  sink_ready_permille = 950;
  first.ratio = 16'h0200;
  second.ratio = 16'h0600;
  second.cfa_phase = 2'd1;
  third.ratio = 16'h8001;
  third.clip_lo = 16'd30000;
  third_committed = regs_commit(third, clamps);
  frames[0] = regs_frame("regs_commit_first", first, SCENE_NATURAL);
  frames[1] = regs_frame("regs_commit_second", second, SCENE_NATURAL);
  frames[2] = regs_frame("regs_commit_held", second, SCENE_NATURAL);
  frames[3] = regs_frame("regs_commit_third", third_committed, SCENE_NATURAL);

  regs_write_cfg(first);
  regs_clear_counters();
  for (int n = 0; n < 4; n++) begin
    int sofs = in_sof_cycles.size();
    regs_write(REGS_EVENT, REGS_EV_ALL);
    fork
      u_sensor.send_frame_then_blank(frames[n]);
      begin
        regs_wait_sof(sofs);
        case (n)
          0: regs_write_cfg(second);
          1: begin
            regs_write(REGS_SHADOW, 32'h1);
            regs_check(REGS_SHADOW, "HOLD set");
            regs_write_cfg(third);
          end
          2: begin
            regs_expect_event(REGS_EV_FRAME_START, REGS_EV_CFG_ERR, "held commit");
            regs_write(REGS_SHADOW, 32'h0);
            regs_check(REGS_SHADOW, "HOLD clear");
          end
          default: regs_expect_event(REGS_EV_FRAME_START | REGS_EV_CFG_ERR, 0, "commit after HOLD");
        endcase
      end
    join
    regs_check_frame(frames[n]);
    regs_expect_event(REGS_EV_FRAME_DONE, REGS_EV_FRAME_BAD, frames[n].name);
  end
  regs_expect_counter(REGS_CNT_FRAMES, 4, "after four frames");
  regs_expect_counter(REGS_CNT_BAD, 0, "after four frames");
  regs_expect_counter(REGS_CNT_CLAMPS, clamps, "after four frames");

  // the held pending set still reads back what was written
  regs_read(REGS_RATIO, data);
  tb_check(data == 32'h8001, $sformatf("RATIO reads %08h after its commit, expected the written 8001", data));
endtask

// writes aimed at the clock of a commit, and W1C writes meeting an event
task automatic test_regs_commit_edge();
  msa_cfg_t cfg = base_cfg(64, 12, 2);
  msa_cfg_t clamped;
  longint landed;
  longint sof_edge;
  longint irq_seen;
  int clamps;
  int hits[3] = '{0, 0, 0};
  regs_build();
  sink_ready_permille = 950;
  cfg.ratio = 16'h0400;
  clamped = cfg;
  clamped.ratio = 16'h0001;
  clamped = regs_commit(clamped, clamps);
  regs_write_cfg(cfg);

  for (int offset = -1; offset <= 1; offset++) begin
    msa_frame aimed = regs_frame($sformatf("regs_aimed%0d", offset + 1), cfg, SCENE_NATURAL);
    msa_frame next = regs_frame($sformatf("regs_after_aimed%0d", offset + 1), clamped, SCENE_NATURAL);
    bit in_commit;
    bit differs = 0;
    logic [31:0] data;

    // the write that lands before the commit clock is committed, one in it or after is not
    regs_write(REGS_EVENT, REGS_EV_ALL);
    regs_write(REGS_COUNTER0 + 4 * REGS_CNT_CLAMPS, 32'h0);
    regs_write(REGS_IRQ_ENABLE, REGS_EV_FRAME_START);
    tb_check(irq === 1'b0, "irq high before the aimed frame");
    regs_aimed_frame(aimed, 1, offset, REGS_RATIO, 32'h0000_0001, landed, sof_edge, irq_seen);
    in_commit = landed < sof_edge;
    $display("aimed write %0d: landed %0d clocks from the start-of-frame clock, %s the commit", offset,
             landed - sof_edge, in_commit ? "in" : "not in");
    $display("aimed write %0d: FRAME_START seen on irq %0d clocks after the start-of-frame clock", offset,
             irq_seen - sof_edge);
    if (landed - sof_edge >= -1 && landed - sof_edge <= 1) hits[int'(landed-sof_edge)+1]++;
    tb_check(irq_seen > sof_edge, "irq did not rise for FRAME_START");
    if (FRONT) begin
      logic [31:0] unclamped[] = aimed.beats;
      aimed.cfg = clamped;
      aimed.predict(FRONT);
      foreach (unclamped[i]) if (aimed.beats[i] !== unclamped[i]) differs = 1;
      tb_check(differs, "the scene does not tell ratio 0400 from 0080 apart");
    end
    aimed.cfg = in_commit ? clamped : cfg;
    aimed.predict(FRONT);
    regs_read(REGS_EVENT, data);
    tb_check(data[12] == in_commit, $sformatf("aimed write %0d clocks from the commit: CFG_ERR is %0d",
                                               landed - sof_edge, data[12]));
    regs_expect_counter(REGS_CNT_CLAMPS, in_commit, "aimed commit");
    regs_check_frame(aimed);

    // the next commit takes it in every case; CFG_ERR is raised one clock after the commit
    regs_write(REGS_EVENT, REGS_EV_ALL);
    regs_write(REGS_COUNTER0 + 4 * REGS_CNT_CLAMPS, 32'h0);
    regs_write(REGS_IRQ_ENABLE, REGS_EV_CFG_ERR);
    tb_check(irq === 1'b0, "irq high before the following frame");
    regs_aimed_frame(next, 0, 0, 0, 0, landed, sof_edge, irq_seen);
    // event one clock after the commit, irq one clock later, seen at the edge after that
    tb_check(irq_seen - sof_edge == 3,
             $sformatf("CFG_ERR seen on irq %0d clocks after the start-of-frame clock, expected 3",
                       irq_seen - sof_edge));
    regs_expect_event(REGS_EV_CFG_ERR, 0, "commit after the aimed write");
    regs_expect_counter(REGS_CNT_CLAMPS, 1, "commit after the aimed write");
    regs_check_frame(next);
    regs_write(REGS_RATIO, 32'h0400);
  end
  tb_check(hits[0] != 0 && hits[1] != 0 && hits[2] != 0,
           $sformatf("aimed writes landed %0d, %0d and %0d times one clock before, in and after the commit clock",
                     hits[0], hits[1], hits[2]));

  // W1C of FRAME_START, then of CFG_ERR, in the clock the event is raised and in the three after
  for (int kind = 0; kind < 2; kind++) begin
    logic [31:0] bit_mask = (kind == 0) ? REGS_EV_FRAME_START : REGS_EV_CFG_ERR;
    string event_name = (kind == 0) ? "FRAME_START" : "CFG_ERR";
    msa_cfg_t frame_cfg = (kind == 0) ? cfg : clamped;
    msa_frame f = regs_frame($sformatf("regs_w1c_%s", event_name), frame_cfg, SCENE_NATURAL);
    int event_delay;
    if (kind == 1) regs_write(REGS_RATIO, 32'h0001);
    regs_write(REGS_EVENT, REGS_EV_ALL);
    regs_write(REGS_IRQ_ENABLE, bit_mask);
    tb_check(irq === 1'b0, "irq high before the W1C frames");
    // the event is set two clocks before irq is seen
    regs_aimed_frame(f, 0, 0, 0, 0, landed, sof_edge, irq_seen);
    tb_check(irq_seen > sof_edge, $sformatf("irq did not rise for %s", event_name));
    event_delay = int'(irq_seen - sof_edge) - 2;
    regs_check_frame(f);
    for (int late = 0; late < 4; late++) begin
      longint raised;
      logic [31:0] data;
      f = regs_frame($sformatf("regs_w1c_%s%0d", event_name, late), frame_cfg, SCENE_NATURAL);
      regs_write(REGS_EVENT, REGS_EV_ALL);
      regs_aimed_frame(f, 1, event_delay + late, REGS_EVENT, bit_mask, landed, sof_edge, irq_seen);
      raised = irq_seen - 2;
      regs_read(REGS_EVENT, data);
      $display("W1C of %s landed %0d clocks after the event clock, the bit reads %0d", event_name, landed - raised,
               (data & bit_mask) != 0);
      tb_check(((data & bit_mask) != 0) == (landed <= raised),
               $sformatf("W1C of %s %0d clocks after the event clock: the bit reads %0d", event_name,
                         landed - raised, (data & bit_mask) != 0));
      regs_check_frame(f);
    end

    // reads whose first access clock is the event clock, and the clocks around it
    if (kind == 0) begin
      int read_hits[3] = '{0, 0, 0};
      for (int late = 0; late < 3; late++) begin
        longint raised;
        longint sampled;
        logic [31:0] data;
        f = regs_frame($sformatf("regs_read_%s%0d", event_name, late), frame_cfg, SCENE_NATURAL);
        regs_write(REGS_EVENT, REGS_EV_ALL);
        regs_aimed_read(f, event_delay + late, REGS_EVENT, data, landed, sof_edge, irq_seen);
        raised = irq_seen - 2;
        sampled = landed - 1;
        $display("read of EVENT sampled %0d clocks after the %s clock, the bit reads %0d", sampled - raised,
                 event_name, (data & bit_mask) != 0);
        tb_check(((data & bit_mask) != 0) == (sampled > raised),
                 $sformatf("read of EVENT sampled %0d clocks after the %s clock: the bit reads %0d",
                           sampled - raised, event_name, (data & bit_mask) != 0));
        if (sampled - raised >= -1 && sampled - raised <= 1) read_hits[int'(sampled-raised)+1]++;
        regs_check_frame(f);
      end
      tb_check(read_hits[0] != 0 && read_hits[1] != 0 && read_hits[2] != 0,
               $sformatf("reads sampled %0d, %0d and %0d times one clock before, in and after the event clock",
                         read_hits[0], read_hits[1], read_hits[2]));
    end
  end
  regs_write(REGS_IRQ_ENABLE, 32'h0);
endtask

// commit clamps, with CFG_ERR and the clamp counter
typedef struct {
  logic [15:0] ratio;
  int width;
  int height;
  int stagger;
} clamp_case_t;

task automatic test_regs_clamp();
  clamp_case_t cases[$];
  cases.push_back('{16'h007F, 64, 8, 2});
  cases.push_back('{16'h0080, 64, 8, 2});
  cases.push_back('{16'h8000, 64, 8, 2});
  cases.push_back('{16'h8001, 64, 8, 2});
  cases.push_back('{16'h0800, 61, 2, 0});
  cases.push_back('{16'h0000, 0, 0, 40});
  cases.push_back('{16'hFFFF, 5, 6, 63});
  cases.push_back('{16'h0800, 4095, 5, 9});
  cases.push_back('{16'h0800, 3848, 3, 2});
  cases.push_back('{16'h0100, 24, 33, 33});
  regs_build();
  sink_ready_permille = 950;
  foreach (cases[i]) begin
    msa_cfg_t pending = base_cfg(64, 8, 2);
    msa_cfg_t committed;
    msa_frame f;
    int clamps;
    pending.ratio = cases[i].ratio;
    pending.width = 12'(cases[i].width);
    pending.height = 12'(cases[i].height);
    pending.stagger = 6'(cases[i].stagger);
    committed = regs_commit(pending, clamps);
    f = regs_frame($sformatf("regs_clamp%0d", i), committed, SCENE_NATURAL);
    if (FRONT && pending.ratio != committed.ratio && pending.width == committed.width &&
        pending.height == committed.height && pending.stagger == committed.stagger) begin
      logic [31:0] clamped_beats[] = f.beats;
      bit differs = 0;
      f.cfg = pending;
      f.predict(FRONT);
      foreach (clamped_beats[k]) if (clamped_beats[k] !== f.beats[k]) differs = 1;
      tb_check(differs, $sformatf("%s: the scene does not tell the clamped ratio apart", f.name));
      f.cfg = committed;
      f.predict(FRONT);
    end
    $display("%s: RATIO %04h WIDTH %0d HEIGHT %0d STAGGER %0d commit as %04h %0d %0d %0d, %0d clamps", f.name,
             pending.ratio, pending.width, pending.height, pending.stagger, committed.ratio, committed.width,
             committed.height, committed.stagger, clamps);
    regs_write_cfg(pending);
    regs_write(REGS_EVENT, REGS_EV_ALL);
    regs_write(REGS_COUNTER0 + 4 * REGS_CNT_CLAMPS, 32'h0);
    u_sensor.send_frame_then_blank(f);
    regs_check_frame(f);
    regs_expect_event(REGS_EV_FRAME_START | REGS_EV_FRAME_DONE | (clamps != 0 ? REGS_EV_CFG_ERR : 0),
                      REGS_EV_FRAME_BAD | (clamps == 0 ? REGS_EV_CFG_ERR : 0), f.name);
    regs_expect_counter(REGS_CNT_CLAMPS, clamps, f.name);
  end
endtask

// HEIGHT above 4094: the frame is 4094 rows, so one row more or less makes it bad
task automatic test_regs_clamp_height();
  msa_cfg_t pending = base_cfg(8, 8, 1);
  msa_cfg_t committed;
  msa_frame f;
  int clamps;
  regs_build();
  sink_ready_permille = 1000;
  pending.height = 12'd4095;
  pending.stagger = 6'd1;
  committed = regs_commit(pending, clamps);
  f = make_frame("regs_clamp_height", committed, SCENE_RANDOM);
  build_lines(f, 40, 4, 0);
  f.vblank = 200;
  f.predict(FRONT);
  regs_write_cfg(pending);
  regs_write(REGS_EVENT, REGS_EV_ALL);
  regs_write(REGS_COUNTER0 + 4 * REGS_CNT_CLAMPS, 32'h0);
  u_sensor.send_frame_then_blank(f);
  regs_check_frame(f);
  regs_expect_event(REGS_EV_FRAME_DONE | REGS_EV_CFG_ERR, REGS_EV_FRAME_BAD | 32'h0020, f.name);
  regs_expect_counter(REGS_CNT_CLAMPS, clamps, f.name);
  regs_expect_counter(REGS_CNT_FRAMES, 1, f.name);
endtask

// EVENT W1C with byte strobes, IRQ_STATUS, the registered irq, and counter clears
task automatic test_regs_irq();
  msa_cfg_t cfg = base_cfg(64, 24, 3);
  msa_frame first;
  msa_frame second;
  int clamps;
  int sofs;
  logic [31:0] expected_events;
  regs_build();
  sink_ready_permille = 950;
  cfg.ratio = 16'h8001;
  first = regs_frame("regs_irq_first", regs_commit(cfg, clamps), SCENE_NATURAL);

  // events from one frame: start, done, a clamp and a denied quiescence request
  regs_write_cfg(cfg);
  sofs = in_sof_cycles.size();
  fork
    u_sensor.send_frame_then_blank(first);
    begin
      bit accepted;
      int unsigned lines = u_sensor.lines_sent;
      regs_wait_sof(sofs);
      while (u_sensor.lines_sent < lines + 10) @(posedge aclk);
      q_request(accepted);
      tb_check(!accepted, "quiescence request in the middle of a frame was accepted");
      q_exit();
    end
  join
  regs_check_frame(first);
  expected_events = REGS_EV_FRAME_START | REGS_EV_FRAME_DONE | REGS_EV_CFG_ERR | REGS_EV_Q_DENY;
  regs_value[REGS_EVENT] = expected_events;
  regs_check(REGS_EVENT, "events of one frame");
  regs_check(REGS_IRQ_STATUS, "no interrupt enabled");
  tb_check(irq === 1'b0, "irq high with IRQ_ENABLE clear");

  // counters of that frame, then cleared by writes of any value and any PSTRB
  regs_value[REGS_COUNTER0+4*REGS_CNT_FRAMES] = 1;
  regs_value[REGS_COUNTER0+4*REGS_CNT_CLAMPS] = clamps;
  for (int n = 0; n < REGS_COUNTERS; n++) regs_check(REGS_COUNTER0 + 4 * n, "counters of one frame");
  regs_write(REGS_COUNTER0 + 4 * REGS_CNT_FRAMES, 32'hFFFF_FFFF, 4'h0);
  regs_write(REGS_COUNTER0 + 4 * REGS_CNT_CLAMPS, 32'h0000_1234, 4'h8);
  regs_write(REGS_COUNTER0 + 4 * REGS_CNT_BAD, 32'h0000_0055);
  for (int n = 0; n < REGS_COUNTERS; n++) regs_check(REGS_COUNTER0 + 4 * n, "counters after clearing writes");

  // irq against IRQ_ENABLE
  regs_irq_write(REGS_IRQ_ENABLE, REGS_EV_CFG_ERR, 4'hF, "enable CFG_ERR");
  regs_irq_write(REGS_IRQ_ENABLE, REGS_EV_ECC_DED | REGS_EV_FRAME_BAD, 4'hF, "enable two clear events");
  regs_irq_write(REGS_IRQ_ENABLE, REGS_EV_Q_DENY | REGS_EV_FRAME_DONE, 4'h1, "enable FRAME_DONE by byte 0");
  regs_irq_write(REGS_IRQ_ENABLE, 32'h0, 4'h1, "disable byte 0");
  regs_irq_write(REGS_IRQ_ENABLE, REGS_EV_ALL, 4'hF, "enable all");

  // EVENT W1C by byte
  regs_irq_write(REGS_EVENT, 32'hFFFF_FFFF, 4'h2, "clear byte 1");
  regs_irq_write(REGS_EVENT, 32'hFFFF_FFFC, 4'hF, "ones beside FRAME_START and FRAME_DONE");
  regs_irq_write(REGS_EVENT, REGS_EV_FRAME_START, 4'hE, "FRAME_START without byte 0");
  regs_irq_write(REGS_EVENT, REGS_EV_FRAME_START, 4'h1, "clear FRAME_START");
  regs_irq_write(REGS_EVENT, REGS_EV_FRAME_DONE, 4'hF, "clear FRAME_DONE");
  regs_irq_write(REGS_IRQ_ENABLE, 32'h0, 4'hF, "disable all");

  // a second frame counts from zero again
  second = regs_frame("regs_irq_second", regs_commit(cfg, clamps), SCENE_NATURAL);
  u_sensor.send_frame_then_blank(second);
  regs_check_frame(second);
  regs_value[REGS_EVENT] = REGS_EV_FRAME_START | REGS_EV_FRAME_DONE | REGS_EV_CFG_ERR;
  regs_check(REGS_EVENT, "events of the second frame");
  regs_value[REGS_COUNTER0+4*REGS_CNT_FRAMES] = 1;
  regs_value[REGS_COUNTER0+4*REGS_CNT_CLAMPS] = clamps;
  for (int n = 0; n < REGS_COUNTERS; n++) regs_check(REGS_COUNTER0 + 4 * n, "counters of the second frame");
  regs_irq_write(REGS_IRQ_ENABLE, REGS_EV_FRAME_DONE, 4'hF, "enable FRAME_DONE");
  regs_irq_write(REGS_EVENT, REGS_EV_ALL, 4'hF, "clear all");
endtask

task automatic run_regs_test(string name);
  case (name)
    "regs_reset": fork test_regs_reset(); join
    "regs_access": fork test_regs_access(); join
    "regs_decode": fork test_regs_decode(); join
    "regs_stats": fork test_regs_stats(); join
    "regs_commit": fork test_regs_commit(); join
    "regs_stats_triple": fork test_regs_stats_triple(); join
    "regs_commit_edge": fork test_regs_commit_edge(); join
    "regs_clamp": fork test_regs_clamp(); join
    "regs_clamp_height": fork test_regs_clamp_height(); join
    "regs_irq": fork test_regs_irq(); join
    default: tb_error($sformatf("no register test named %s", name));
  endcase
endtask
