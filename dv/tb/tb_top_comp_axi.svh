// compressed reference at the corners of the memory interface

function automatic bit is_comp_axi_test(string name);
  return name inside {"compaxi_top_address", "compaxi_reorder", "compaxi_read_one_beat", "compaxi_read_full_last",
                      "compaxi_read_demand", "compaxi_write_short_last", "compaxi_write_after_output",
                      "compaxi_hold", "compaxi_top_rows"};
endfunction

typedef struct {
  longint unsigned addr;
  int beats;
} compaxi_burst_t;

// bursts and beats on the port, cleared before each frame
compaxi_burst_t compaxi_reads[$];
compaxi_burst_t compaxi_writes[$];
bit compaxi_w_lasts[$];
int compaxi_w_burst;
int compaxi_w_beat;
longint unsigned compaxi_read_beats;
longint unsigned compaxi_write_beats;
int compaxi_port_errors;

// reordering between IDs and gaps inside read bursts, over the whole test
longint unsigned compaxi_issued;
longint unsigned compaxi_id_order[16];
bit compaxi_id_busy[16];
int compaxi_overtaken_most;
int compaxi_overtaking_bursts;
longint unsigned compaxi_r_gaps;
bit compaxi_r_open;

// W held: clocks, and W beats taken while held
bit compaxi_w_held;
longint unsigned compaxi_held_clocks;
longint unsigned compaxi_held_w_beats;

function automatic void compaxi_port_error(string text);
  compaxi_port_errors++;
  tb_error(text);
endfunction

function automatic void compaxi_clear();
  compaxi_reads.delete();
  compaxi_writes.delete();
  compaxi_w_lasts.delete();
  compaxi_w_burst = 0;
  compaxi_w_beat = 0;
  compaxi_read_beats = 0;
  compaxi_write_beats = 0;
endfunction

// burst shape at the handshake: 16-byte beats, 1 to 16 of them, 256-byte aligned, inside a 4 KB page
function automatic void compaxi_take_burst(string channel, msa_axi_ax_t ax, ref compaxi_burst_t list[$]);
  compaxi_burst_t burst;
  burst.addr = longint'(ax.addr);
  burst.beats = int'(ax.len) + 1;
  if (burst.beats > 16 || ax.size != 3'd4 || ax.burst != MSA_AXI_BURST_INCR)
    compaxi_port_error($sformatf("%s at %08h: %0d beats, AxSIZE %0d, AxBURST %0d", channel, ax.addr, burst.beats,
                                 ax.size, ax.burst));
  if (burst.addr % 256 != 0)
    compaxi_port_error($sformatf("%s at %08h is not 256-byte aligned", channel, ax.addr));
  if (burst.addr % 4096 + 16 * burst.beats > 4096)
    compaxi_port_error($sformatf("%s at %08h of %0d beats crosses a 4 KB boundary", channel, ax.addr, burst.beats));
  list.push_back(burst);
endfunction

always @(posedge aclk) begin
  if (FRONT && aresetn) begin
    if (axi_req.ar_valid && axi_rsp.ar_ready) begin
      compaxi_take_burst("AR", axi_req.ar, compaxi_reads);
      compaxi_id_busy[axi_req.ar.id] = 1;
      compaxi_id_order[axi_req.ar.id] = compaxi_issued++;
    end
    if (axi_rsp.r_valid && axi_req.r_ready) begin
      compaxi_read_beats++;
      compaxi_r_open = !axi_rsp.r.last;
      if (axi_rsp.r.last) begin
        automatic int overtaken = 0;
        for (int id = 0; id < 16; id++)
          overtaken += (compaxi_id_busy[id] && compaxi_id_order[id] < compaxi_id_order[axi_rsp.r.id]);
        compaxi_id_busy[axi_rsp.r.id] = 0;
        compaxi_overtaking_bursts += (overtaken != 0);
        if (overtaken > compaxi_overtaken_most) compaxi_overtaken_most = overtaken;
      end
    end else if (compaxi_r_open && !axi_rsp.r_valid) begin
      compaxi_r_gaps++;
    end
    if (axi_req.aw_valid && axi_rsp.aw_ready) compaxi_take_burst("AW", axi_req.aw, compaxi_writes);
    if (axi_req.w_valid && axi_rsp.w_ready) begin
      compaxi_write_beats++;
      compaxi_w_lasts.push_back(axi_req.w.last);
      if (compaxi_w_held) compaxi_held_w_beats++;
    end
    if (compaxi_w_held) compaxi_held_clocks++;

    // W beats follow the order of the write addresses and may run ahead of them
    while (compaxi_w_lasts.size() != 0 && compaxi_w_burst < compaxi_writes.size()) begin
      automatic bit last = compaxi_w_lasts.pop_front();
      automatic int beats = compaxi_writes[compaxi_w_burst].beats;
      if (last != (compaxi_w_beat == beats - 1))
        compaxi_port_error($sformatf("WLAST %0d on beat %0d of the %0d-beat burst at %08h", last, compaxi_w_beat,
                                     beats, compaxi_writes[compaxi_w_burst].addr));
      if (compaxi_w_beat == beats - 1) begin
        compaxi_w_burst++;
        compaxi_w_beat = 0;
      end else compaxi_w_beat++;
    end
  end
  // a core reset abandons the bursts in flight, so their remaining beats are never sent
  if (!aresetn) begin
    compaxi_r_open = 0;
    foreach (compaxi_id_busy[id]) compaxi_id_busy[id] = 0;
    compaxi_w_lasts.delete();
    compaxi_w_burst = compaxi_writes.size();
    compaxi_w_beat = 0;
  end
end

// The read of a demand-error test that takes the last free tracker entry gets the error response.
// The memory model decides the response when it takes the request at the next rising edge, so the
// burst is named to it half a clock before.
msa_ref_frame compaxi_demand_frame;
bit compaxi_demand_armed;
int compaxi_demand_row = -1;
int compaxi_demand_burst = -1;

always @(negedge aclk) begin
  if (compaxi_demand_armed && compaxi_demand_frame != null && aresetn && axi_req.ar_valid && axi_rsp.ar_ready &&
      axi_outstanding == 15) begin
    automatic longint offset = longint'(axi_req.ar.addr) - longint'(compaxi_demand_frame.base);
    compaxi_demand_row = int'(offset / longint'(compaxi_demand_frame.stride));
    compaxi_demand_burst = int'((offset % longint'(compaxi_demand_frame.stride)) / 256);
    compaxi_demand_frame.read_error_row = compaxi_demand_row;
    compaxi_demand_frame.read_error_burst = compaxi_demand_burst;
    compaxi_demand_armed = 0;
    $display("cycle %0d: read of row %0d burst %0d requested with 15 bursts outstanding, answered with SLVERR", cycle,
             compaxi_demand_row, compaxi_demand_burst);
  end
end

// bursts of a compressed frame's rows: row r at REF_BASE + r x REF_STRIDE, burst j 256 j further on,
// 16 beats but the last
function automatic void compaxi_row_bursts(msa_ref_frame r, int lengths[], output compaxi_burst_t list[$]);
  list.delete();
  for (int row = 0; row < r.height; row++) begin
    for (int j = 0; 16 * j < lengths[row]; j++) begin
      compaxi_burst_t burst;
      burst.addr = r.base + longint'(row) * r.stride + 256 * j;
      burst.beats = (lengths[row] - 16 * j < 16) ? lengths[row] - 16 * j : 16;
      list.push_back(burst);
    end
  end
endfunction

function automatic longint compaxi_bytes(compaxi_burst_t list[$]);
  longint total = 0;
  foreach (list[i]) total += 16 * list[i].beats;
  return total;
endfunction

// the bursts seen against the expected ones, in order, where a frame that stopped filtering asks for
// a prefix of its reads
function automatic void compaxi_compare(string name, string channel, compaxi_burst_t seen[$],
                                        compaxi_burst_t expected[$], bit prefix);
  int wrong = 0;
  checks++;
  if (prefix ? seen.size() > expected.size() : seen.size() != expected.size())
    tb_error($sformatf("%s: %0d %s bursts, expected %s%0d", name, seen.size(), channel, prefix ? "at most " : "",
                       expected.size()));
  foreach (seen[i]) begin
    if (i >= expected.size()) break;
    if (seen[i].addr != expected[i].addr || seen[i].beats != expected[i].beats) begin
      wrong++;
      if (wrong <= 4)
        tb_error($sformatf("%s: %s burst %0d at %08h of %0d beats, expected %08h of %0d", name, channel, i,
                           seen[i].addr, seen[i].beats, expected[i].addr, expected[i].beats));
    end
  end
  if (wrong > 4) tb_error($sformatf("%s: %0d %s bursts differ", name, wrong, channel));
endfunction

// Room of the write buffer. When the first pixel of block k of row q enters, rows 0 to q - 1 hold
// at least their lengths (a row keeps exactly L once packed, and H(k) plus one beat per block not
// yet packed before), row q holds at least the beat just charged, and at most the W beats accepted
// by then have been given back. Each first pixel of a block is checked at its output acceptance,
// which comes after its entry. Returns the largest room taken.
function automatic int compaxi_check_room(msa_tnr_frame f);
  msa_ref_frame r = f.ref_frame;
  int sent = 0;
  int most = 0;
  int over = 0;
  int before_row[];
  if (r == null || !r.table_set || f.out_start < 0) return -1;
  before_row = new[f.height + 1];
  before_row[0] = 0;
  for (int row = 0; row < f.height; row++) before_row[row+1] = before_row[row] + r.lengths[row];
  for (int i = 0; i < f.out_count; i += 8) begin
    longint accepted = longint'(out_beats[f.out_start+i].cycle);
    int held;
    while (sent < r.w_cycles.size() && r.w_cycles[sent] <= accepted) sent++;
    held = before_row[i/f.width] + 1 - sent;
    if (held > most) most = held;
    if (held > 64) begin
      over++;
      if (over <= 4)
        tb_error($sformatf("%s: pixel %0d (row %0d) sent with %0d beats of earlier rows and %0d W beats accepted, so more than 64 beats of room taken",
                           f.name, i, i / f.width, before_row[i/f.width], sent));
    end
  end
  checks++;
  return most;
endfunction

// Row content: flat at a level of its own in every frame, random codes, or a slope of one code
// every few pixels. The short line of a flat or sloped row is the long one over RATIO 16, exact on a
// flat row, and that of a random row is random too. The merge reads rows two apart, so rows of one
// kind on every other row stay clear of the others.
function automatic void compaxi_fill(msa_frame f, string kinds[$], int frame_index);
  for (int row = 0; row < f.height; row++) begin
    msa_draw draw = new(32'h00A1_0000 + 32'(4096 * frame_index + row));
    string kind = kinds[row%kinds.size()];
    int level = 16 * (40 + 25 * ((frame_index + row) % 5));
    int run = 6 + (row % 5) * 8;
    for (int col = 0; col < f.width; col++) begin
      int code;
      int short_code;
      case (kind)
        "flat": code = level;
        "slope": code = level + 900 - col / run;
        default: code = draw.range(0, 4095);
      endcase
      short_code = (kind == "random") ? draw.range(0, 4095) : code / 16;
      f.long_px[row*f.width+col] = msa_code_t'(code);
      f.short_px[row*f.width+col] = msa_code_t'(short_code);
    end
  end
endfunction

// Random codes fill W/8 beats in the decode of comp_cfg (16 bits of residual), and k fixed at 0
// keeps them so in every frame. The output is then the decoded reference itself.
function automatic msa_cfg_t compaxi_held_cfg(int width, int height, int stagger);
  msa_cfg_t cfg = comp_cfg(width, height, stagger);
  comp_fixed_k(cfg, 0);
  return cfg;
endfunction

function automatic refcomp_frame compaxi_frame(string name, msa_cfg_t cfg, string kinds[$], int frame_index, int slot,
                                               msa_filter_e filter, int valid_after);
  refcomp_frame f = new(name, cfg);
  compaxi_fill(f, kinds, frame_index);
  build_lines(f, slot, 4, 0);
  f.vblank = slot;
  f.filter = filter;
  f.ref_valid_after = valid_after;
  return f;
endfunction

function automatic string compaxi_lengths_text(int lengths[]);
  string text = "";
  foreach (lengths[row]) begin
    if (row == 32) return {text, " ..."};
    text = {text, $sformatf(" %0d", lengths[row])};
  end
  return text;
endfunction

function automatic int compaxi_count_length(int lengths[], int length);
  int count = 0;
  foreach (lengths[row]) count += (lengths[row] == length);
  return count;
endfunction

// One frame on its own, with the bursts and bytes on the port checked against the lengths of the
// model's encoding: the frame's own rows for the writes, the stored frame's rows for the reads.
task automatic compaxi_run(refcomp_frame f);
  msa_ref_frame stored = refcomp_stored;
  msa_ref_frame r = f.ref_frame;
  compaxi_burst_t want_reads[$];
  compaxi_burst_t want_writes[$];
  int room;
  compaxi_clear();
  refcomp_run(f);
  if (r == null || !r.table_set) begin
    tb_error($sformatf("%s: no stored lengths to check its bursts against", f.name));
    return;
  end
  compaxi_row_bursts(r, r.lengths, want_writes);
  compaxi_compare(f.name, "write", compaxi_writes, want_writes, 0);
  tb_check(16 * compaxi_write_beats == compaxi_bytes(want_writes) && r.write_bytes == compaxi_bytes(want_writes),
           $sformatf("%s: %0d bytes written (memory model %0d), expected 16 x sum of L = %0d", f.name,
                     16 * compaxi_write_beats, r.write_bytes, compaxi_bytes(want_writes)));
  tb_check(compaxi_w_lasts.size() == 0 && compaxi_w_burst == compaxi_writes.size() && compaxi_w_beat == 0,
           $sformatf("%s: %0d W beats left over after %0d of %0d write bursts", f.name, compaxi_w_lasts.size(),
                     compaxi_w_burst, compaxi_writes.size()));
  if (f.filter == FILTER_NONE) begin
    tb_check(compaxi_reads.size() == 0 && compaxi_read_beats == 0,
             $sformatf("%s: %0d read bursts in a frame that does not filter", f.name, compaxi_reads.size()));
  end else if (stored == null || !stored.table_set) begin
    tb_error($sformatf("%s: filters with no stored compressed frame before it", f.name));
  end else begin
    compaxi_row_bursts(r, stored.lengths, want_reads);
    compaxi_compare(f.name, "read", compaxi_reads, want_reads, f.filter != FILTER_ALL);
    // every burst requested returns in full, also after an error
    tb_check(16 * compaxi_read_beats == compaxi_bytes(compaxi_reads) && r.read_bytes == 16 * compaxi_read_beats,
             $sformatf("%s: %0d bytes read (memory model %0d) of %0d requested", f.name, 16 * compaxi_read_beats,
                       r.read_bytes, compaxi_bytes(compaxi_reads)));
    if (f.filter == FILTER_ALL)
      tb_check(16 * compaxi_read_beats == compaxi_bytes(want_reads),
               $sformatf("%s: %0d bytes read, expected 16 x sum of L of %s = %0d", f.name, 16 * compaxi_read_beats,
                         stored.name, compaxi_bytes(want_reads)));
  end
  room = compaxi_check_room(f);
  $display("%s: rows of%s beats; %0d read and %0d write bursts, %0d and %0d bytes, at most %0d beats of write room taken",
           f.name, compaxi_lengths_text(r.lengths), compaxi_reads.size(), compaxi_writes.size(),
           16 * compaxi_read_beats, 16 * compaxi_write_beats, room);
endtask

task automatic compaxi_begin();
  refcomp_begin();
  compaxi_port_errors = 0;
  compaxi_overtaken_most = 0;
  compaxi_overtaking_bursts = 0;
  compaxi_r_gaps = 0;
endtask

task automatic compaxi_end();
  tb_check(compaxi_port_errors == 0, $sformatf("%0d burst shape errors on the port", compaxi_port_errors));
  tb_check(u_mem.violations == 0, $sformatf("%0d AXI violations in the memory model", u_mem.violations));
  refcomp_end(0);
endtask

// top of the address space at the smallest legal stride
task automatic test_compaxi_top_address();
  string kinds[$] = '{"flat", "random"};
  msa_cfg_t cfg = compaxi_held_cfg(1000, 10, 3);
  msa_cfg_t exact = compaxi_held_cfg(1024, 6, 3);
  msa_cfg_t wide = compaxi_held_cfg(3840, 4, 2);
  refcomp_frame frames[$];
  longint unsigned top = longint'(1) << 32;
  longint unsigned highest_read = 0;
  longint unsigned highest_write = 0;
  int lengths_seen[$];
  compaxi_begin();

  // rows of 2,000 bytes at a stride of 2,048, and W/8 = 125 beats end in a burst of 13
  cfg.ref_stride = 24'h00_0800;
  cfg.ref_base = 32'(top - 10 * 32'h800);
  $display("top address: %0dx%0d at REF_BASE %08h, REF_STRIDE %0h", cfg.width, cfg.height, cfg.ref_base,
           cfg.ref_stride);
  for (int i = 0; i < 3; i++) begin
    refcomp_frame f = compaxi_frame($sformatf("top%0d", i), cfg, kinds, i, tnr_slot(1000),
                                    i == 0 ? FILTER_NONE : FILTER_ALL, 1);
    compaxi_run(f);
    frames.push_back(f);
  end

  // stride equal to 2 x WIDTH, so that a full last row ends on the last byte of the address space
  exact.ref_stride = 24'h00_0800;
  exact.ref_base = 32'(top - 6 * 32'h800);
  $display("top address: %0dx%0d at REF_BASE %08h, REF_STRIDE %0h", exact.width, exact.height, exact.ref_base,
           exact.ref_stride);
  for (int i = 0; i < 2; i++) begin
    refcomp_frame f = compaxi_frame($sformatf("top_exact%0d", i), exact, kinds, 3 + i, tnr_slot(1024),
                                    i == 0 ? FILTER_NONE : FILTER_ALL, 1);
    compaxi_run(f);
    foreach (compaxi_reads[k])
      if (compaxi_reads[k].addr + 16 * compaxi_reads[k].beats > highest_read)
        highest_read = compaxi_reads[k].addr + 16 * compaxi_reads[k].beats;
    foreach (compaxi_writes[k])
      if (compaxi_writes[k].addr + 16 * compaxi_writes[k].beats > highest_write)
        highest_write = compaxi_writes[k].addr + 16 * compaxi_writes[k].beats;
    frames.push_back(f);
  end

  // 7,680 bytes a row, so that rows start at four offsets of their 4 KB pages and bursts end on a
  // page boundary in mid-row
  wide.ref_stride = 24'h00_1E00;
  wide.ref_base = 32'(top - 4 * 32'h1E00);
  $display("top address: %0dx%0d at REF_BASE %08h, REF_STRIDE %0h", wide.width, wide.height, wide.ref_base,
           wide.ref_stride);
  for (int i = 0; i < 2; i++) begin
    refcomp_frame f = compaxi_frame($sformatf("top_wide%0d", i), wide, kinds, 5 + i, tnr_slot(3840),
                                    i == 0 ? FILTER_NONE : FILTER_ALL, 1);
    compaxi_run(f);
    frames.push_back(f);
  end

  // what the rows reached
  foreach (frames[i]) begin
    msa_ref_frame r = frames[i].ref_frame;
    int full = r.width / 8;
    tb_check(compaxi_count_length(r.lengths, full) != 0,
             $sformatf("%s: no row at its full %0d beats", frames[i].name, full));
    foreach (r.lengths[row]) lengths_seen.push_back(r.lengths[row]);
  end
  tb_check(compaxi_count_length(frames[0].ref_frame.lengths, 125) != 0,
           "no row of 125 beats, whose last burst holds 13, at WIDTH 1000");
  begin
    int short_after_full = 0;
    int single_short = 0;
    foreach (lengths_seen[i]) begin
      short_after_full += (lengths_seen[i] > 16 && lengths_seen[i] % 16 != 0);
      single_short += (lengths_seen[i] < 16);
    end
    $display("rows with a short last burst after full ones %0d, rows of one short burst %0d", short_after_full,
             single_short);
    tb_check(short_after_full != 0 && single_short != 0, "rows did not end in short bursts of both kinds");
  end
  $display("highest byte read %0h, written %0h", highest_read - 1, highest_write - 1);
  tb_check(highest_read == top && highest_write == top,
           $sformatf("the last byte of the address space was not read (%0h) and written (%0h)", highest_read - 1,
                     highest_write - 1));
  expect_events(event_bit(MSA_EV_FRAME_DONE), ERROR_EVENTS | REFCOMP_FMT_EVENT | event_bit(MSA_EV_FRAME_BAD));
  expect_counter(MSA_CNT_AXI_RD, 0, 0);
  expect_counter(MSA_CNT_AXI_WR, 0, 0);
  expect_counter(MSA_CNT_FRAME, 7, 7);
  compaxi_end();
endtask

// Every row of the length table, 4,094 rows of WIDTH 8 at the smallest stride there is (256), with
// the last row in the top page of the address space. Fast memory keeps the run short.
task automatic test_compaxi_top_rows();
  string kinds[$] = '{"flat", "random"};
  msa_cfg_t cfg = compaxi_held_cfg(8, 4094, 3);
  longint unsigned top = longint'(1) << 32;
  refcomp_frame frames[$];
  compaxi_begin();
  u_mem.set_latency(1, 20, 1, 20);
  cfg.ref_stride = 24'h00_0100;
  cfg.ref_base = 32'(top - 4094 * 32'h100);
  $display("top rows: %0dx%0d at REF_BASE %08h, REF_STRIDE %0h, latency 1 to 20", cfg.width, cfg.height, cfg.ref_base,
           cfg.ref_stride);
  for (int i = 0; i < 2; i++) begin
    refcomp_frame f = compaxi_frame($sformatf("rows%0d", i), cfg, kinds, i, 80, i == 0 ? FILTER_NONE : FILTER_ALL, 1);
    compaxi_run(f);
    frames.push_back(f);
  end
  tb_check(compaxi_reads.size() == 4094 && compaxi_reads[4093].addr == top - 256,
           $sformatf("%0d reads in the filtering frame, the last at %0h", compaxi_reads.size(),
                     compaxi_reads.size() == 0 ? 0 : compaxi_reads[compaxi_reads.size()-1].addr));
  expect_events(event_bit(MSA_EV_FRAME_DONE), ERROR_EVENTS | REFCOMP_FMT_EVENT | event_bit(MSA_EV_FRAME_BAD));
  expect_counter(MSA_CNT_FRAME, 2, 2);
  compaxi_end();
endtask

// read data out of order between IDs and with gaps inside bursts, rows of one beat and of W/8 beats
task automatic test_compaxi_reorder();
  string kinds[$] = '{"flat", "random"};
  msa_cfg_t narrow = compaxi_held_cfg(152, 24, 3);
  msa_cfg_t wide = compaxi_held_cfg(3840, 6, 3);
  refcomp_frame frames[$];
  int narrow_most;
  compaxi_begin();
  narrow.la_max = 4'd15;
  narrow.wr_max = 4'd4;
  wide.la_max = 4'd15;
  wide.wr_max = 4'd4;
  u_mem.set_latency(1, 3000, 1, 1000);
  u_mem.beat_permille = 300;
  $display("reordering: read latency 1 to 3,000 clocks a burst, read beats offered in 30%% of clocks, LA_MAX 15");

  for (int i = 0; i < 3; i++) begin
    refcomp_frame f = compaxi_frame($sformatf("narrow%0d", i), narrow, kinds, i, 3000,
                                    i == 0 ? FILTER_NONE : FILTER_ALL, 1);
    compaxi_run(f);
    frames.push_back(f);
  end
  narrow_most = compaxi_overtaken_most;
  for (int i = 0; i < 3; i++) begin
    refcomp_frame f = compaxi_frame($sformatf("wide%0d", i), wide, kinds, 3 + i, 12000,
                                    i == 0 ? FILTER_NONE : FILTER_ALL, 1);
    compaxi_run(f);
    frames.push_back(f);
  end

  $display("%0d read bursts returned ahead of an earlier one, at most %0d earlier ones overtaken (%0d at WIDTH 152), %0d clocks without a beat inside read bursts",
           compaxi_overtaking_bursts, compaxi_overtaken_most, narrow_most, compaxi_r_gaps);
  foreach (frames[i]) begin
    msa_ref_frame r = frames[i].ref_frame;
    if (frames[i].filter != FILTER_ALL) continue;
    tb_check(compaxi_count_length(frames[i-1].ref_frame.lengths, 1) != 0 || r.width != 152,
             $sformatf("%s read no row of one beat", frames[i].name));
    tb_check(compaxi_count_length(frames[i-1].ref_frame.lengths, r.width / 8) != 0,
             $sformatf("%s read no row of W/8 beats", frames[i].name));
  end
  tb_check(narrow_most >= 2 && compaxi_overtaken_most >= 10,
           "read data was not reordered across several outstanding bursts");
  tb_check(compaxi_r_gaps > 1000, "too few clocks without a beat inside read bursts");
  expect_events(event_bit(MSA_EV_FRAME_DONE), ERROR_EVENTS | REFCOMP_FMT_EVENT | event_bit(MSA_EV_FRAME_BAD));
  expect_counter(MSA_CNT_AXI_RD, 0, 0);
  expect_counter(MSA_CNT_AXI_WR, 0, 0);
  expect_counter(MSA_CNT_FRAME, 6, 6);
  compaxi_end();
endtask

// AXI error responses: a read of a one-beat row, the last burst of a full-length row, a demand read,
// the short last write burst of a full-length row, and that of the last row answered after the
// frame's last output beat
task automatic test_compaxi_error(string kind);
  bit after_output = (kind == "write_after_output");
  bit write = (kind == "write_short_last") || after_output;
  bit demand = (kind == "read_demand");
  string kinds[$];
  msa_cfg_t cfg;
  refcomp_frame stored;
  refcomp_frame faulty;
  int error_row = -1;
  int error_burst = -1;
  int slot;
  longint stored_bytes;
  logic [31:0] status;
  compaxi_begin();
  case (kind)
    "read_one_beat": begin
      cfg = comp_step_cfg(152, 12, 3);
      kinds = '{"random", "flat"};
      slot = tnr_slot(152);
    end
    "read_demand": begin
      // rows of one burst, one look-ahead read and writes that hold fifteen entries
      cfg = comp_step_cfg(128, 24, 3);
      kinds = '{"flat", "slope"};
      cfg.la_max = 4'd1;
      cfg.wr_max = 4'd15;
      slot = 2000;
    end
    default: begin
      cfg = compaxi_held_cfg(1000, 10, 3);
      kinds = '{"flat", "random"};
      slot = tnr_slot(1000);
    end
  endcase
  u_apb.write(MSA_REG_IRQ_ENABLE, event_bit(MSA_EV_AXI_ERR));
  stored = compaxi_frame("stored", cfg, kinds, 0, slot, FILTER_NONE, 1);
  compaxi_run(stored);
  stored_bytes = msa_model_ref_bytes(stored.ref_frame.lengths);

  // no pixel enters after a response that follows the last output beat, so that frame filters throughout
  faulty = compaxi_frame({kind, "_error"}, cfg, kinds, 1, slot, after_output ? FILTER_ALL : FILTER_UNTIL_BYPASS,
                         write ? 0 : 1);
  case (kind)
    "read_one_beat": begin
      error_row = 5;
      error_burst = 0;
      tb_check(stored.ref_frame.lengths[error_row] == 1,
               $sformatf("row %0d stored in %0d beats, not one", error_row, stored.ref_frame.lengths[error_row]));
    end
    "read_full_last": begin
      error_row = 5;
      error_burst = 7;
      faulty.ref_frame.error_resp = 2'b11;
      tb_check(stored.ref_frame.lengths[error_row] == 125,
               $sformatf("row %0d stored in %0d beats, not 125", error_row, stored.ref_frame.lengths[error_row]));
    end
    "write_short_last": begin
      // a random row of the faulty frame codes to W/8 = 125 beats, checked after the frame
      error_row = 5;
      error_burst = 7;
    end
    "write_after_output": begin
      error_row = cfg.height - 1;
      error_burst = 7;
      u_mem.set_latency(50, 1000, 3000, 3000);
    end
    default: ;
  endcase
  if (demand) $display("%s: read error on the first read that takes the last free tracker entry", faulty.name);
  else $display("%s: %s error on row %0d burst %0d", faulty.name, write ? "write" : "read", error_row, error_burst);
  u_apb.write(MSA_REG_EVENT, REFCOMP_ALL_EVENTS);
  clear_counters();
  tb_check(irq === 1'b0, "irq high before the error");
  if (write) begin
    faulty.ref_frame.write_error_row = error_row;
    faulty.ref_frame.write_error_burst = error_burst;
  end else if (!demand) begin
    faulty.ref_frame.read_error_row = error_row;
    faulty.ref_frame.read_error_burst = error_burst;
  end else begin
    u_mem.set_latency(1000, 1000, 60000, 60000);
    compaxi_demand_frame = faulty.ref_frame;
    compaxi_demand_row = -1;
    compaxi_demand_armed = 1;
  end
  compaxi_run(faulty);
  compaxi_demand_armed = 0;
  compaxi_demand_frame = null;
  if (demand) begin
    tb_check(compaxi_demand_row >= 0 && faulty.ref_frame.full_tracker_reads != 0,
             "no read took the last tracker entry, so no demand read was answered with an error");
    u_mem.set_latency(50, 1000, 50, 1000);
  end
  if (after_output) begin
    longint unsigned last_beat = out_beats[faulty.out_start+faulty.out_count-1].cycle;
    $display("write error response at cycle %0d, last output beat at cycle %0d", faulty.ref_frame.write_error_cycle,
             last_beat);
    tb_check(faulty.ref_frame.write_error_cycle > longint'(last_beat),
             "the write error response came before the last output beat, so the case was not exercised");
    u_mem.set_latency(50, 1000, 50, 1000);
  end
  if (write)
    tb_check(faulty.ref_frame.lengths[error_row] == 125,
             $sformatf("row %0d written in %0d beats, not 125, so its last burst was not the short one", error_row,
                       faulty.ref_frame.lengths[error_row]));

  // events, counters, interrupt and validity of the faulty frame
  expect_events(event_bit(MSA_EV_AXI_ERR) | event_bit(MSA_EV_FRAME_DONE),
                event_bit(MSA_EV_FRAME_BAD) | REFCOMP_FMT_EVENT | event_bit(MSA_EV_OVERFLOW));
  expect_counter(MSA_CNT_AXI_RD, write ? 0 : 1, write ? 0 : 1);
  expect_counter(MSA_CNT_AXI_WR, write ? 1 : 0, write ? 1 : 0);
  expect_counter(MSA_CNT_REF_FMT, 0, 0);
  expect_counter(MSA_CNT_FRAME, 1, 1);
  tb_check(irq === 1'b1, "irq low after an AXI error with its enable set");
  read_reg(MSA_REG_STATUS, status);
  tb_check(status[4] == !write, $sformatf("STATUS.REF_VALID %0d after a %s error", status[4], write ? "write" : "read"));
  tb_check(faulty.ref_frame.late_reads == 0, "reads requested after the error response");
  if (!after_output)
    tb_check(faulty.ref_frame.read_bytes < stored_bytes,
           $sformatf("%0d bytes read of %0d stored, so reads did not stop at the error", faulty.ref_frame.read_bytes,
                     stored_bytes));
  u_apb.write(MSA_REG_EVENT, REFCOMP_ALL_EVENTS);
  repeat (3) @(posedge aclk);
  tb_check(irq === 1'b0, "irq still high after EVENT was cleared");

  // The frame after a read error filters against the faulty frame's rows. After a write error it
  // does not filter, and the one after it does.
  compaxi_run(compaxi_frame("next0", cfg, kinds, 2, slot, write ? FILTER_NONE : FILTER_ALL, 1));
  if (write) compaxi_run(compaxi_frame("next1", cfg, kinds, 3, slot, FILTER_ALL, 1));
  expect_events(event_bit(MSA_EV_FRAME_DONE), ERROR_EVENTS | REFCOMP_FMT_EVENT | event_bit(MSA_EV_FRAME_BAD));
  expect_counter(MSA_CNT_AXI_RD, write ? 0 : 1, write ? 0 : 1);
  expect_counter(MSA_CNT_AXI_WR, write ? 1 : 0, write ? 1 : 0);
  tb_check(irq === 1'b0, "irq high after the frames that follow the error");
  u_apb.write(MSA_REG_IRQ_ENABLE, 32'h0);
  compaxi_end();
endtask

// Rows of a few beats with the write channel held for long stretches, all AXI ready signals low for
// shorter ones, and the sink back-pressured. While W is held the output can only go on because
// the encoder gives back the charge of the blocks it packs.
task automatic test_compaxi_hold();
  string kinds[$] = '{"flat", "slope", "flat", "flat"};
  msa_cfg_t cfg = comp_step_cfg(2048, 12, 3);
  refcomp_frame frames[$];
  bit holding = 1;
  longint unsigned best_advance = 0;
  int holds = 0;
  int most_room = 0;
  compaxi_begin();
  u_mem.set_latency(50, 1000, 50, 1000);
  sink_ready_permille = 700;
  compaxi_held_clocks = 0;
  compaxi_held_w_beats = 0;
  $display("held channels: %0dx%0d, STAGGER 3, AWREADY and WREADY low for 30,000 clocks and every ready low for 2,000 in every 40,000, sink ready 70%%",
           cfg.width, cfg.height);
  for (int i = 0; i < 3; i++)
    frames.push_back(compaxi_frame($sformatf("hold%0d", i), cfg, kinds, i, tnr_slot(2048),
                                   i == 0 ? FILTER_NONE : FILTER_ALL, 1));
  fork
    begin
      foreach (frames[i]) compaxi_run(frames[i]);
      holding = 0;
    end
    while (holding) begin
      longint unsigned start;
      for (int c = 0; c < 6000 && holding; c++) @(posedge aclk);
      start = out_beats.size();
      u_mem.hold_writes = holding;
      compaxi_w_held = holding;
      for (int c = 0; c < 30000 && holding; c++) @(posedge aclk);
      u_mem.hold_writes = 0;
      compaxi_w_held = 0;
      if (out_beats.size() - start > best_advance) best_advance = out_beats.size() - start;
      holds++;
      for (int c = 0; c < 2000 && holding; c++) @(posedge aclk);
      u_mem.ready_permille = holding ? 0 : 900;
      sink_stall = holding;
      for (int c = 0; c < 2000 && holding; c++) @(posedge aclk);
      u_mem.ready_permille = 900;
      sink_stall = 0;
    end
  join
  u_mem.hold_writes = 0;
  u_mem.ready_permille = 900;
  sink_stall = 0;
  foreach (frames[i]) begin
    int room = compaxi_check_room(frames[i]);
    if (room > most_room) most_room = room;
  end
  $display("%0d holds of W, %0d held clocks, %0d W beats taken while held (the first clock of a hold may take one), at most %0d output beats in one hold, at most %0d beats of write room taken",
           holds, compaxi_held_clocks, compaxi_held_w_beats, best_advance, most_room);
  tb_check(compaxi_held_w_beats <= holds, $sformatf("%0d W beats taken in %0d holds", compaxi_held_w_beats, holds));
  // a head that gave nothing back would stop 64 blocks (512 pixels) into a hold
  tb_check(best_advance > 1024, $sformatf("at most %0d output beats in one hold of W", best_advance));
  tb_check(most_room >= 48, $sformatf("at most %0d beats of write room taken, so the room never ran near full",
                                      most_room));
  foreach (frames[i])
    tb_check(compaxi_count_length(frames[i].ref_frame.lengths, 2048 / 8) == 0,
             $sformatf("%s holds a row at full length", frames[i].name));
  expect_events(event_bit(MSA_EV_FRAME_DONE), ERROR_EVENTS | REFCOMP_FMT_EVENT | event_bit(MSA_EV_FRAME_BAD));
  expect_counter(MSA_CNT_FRAME, 3, 3);
  compaxi_end();
endtask

task automatic run_comp_axi_test(string name);
  if (!FRONT) begin
    tb_error($sformatf("%s runs on the front variant only", name));
    return;
  end
  case (name)
    "compaxi_top_address": fork test_compaxi_top_address(); join
    "compaxi_reorder": fork test_compaxi_reorder(); join
    "compaxi_hold": fork test_compaxi_hold(); join
    "compaxi_top_rows": fork test_compaxi_top_rows(); join
    default: fork test_compaxi_error(name.substr(8, name.len() - 1)); join
  endcase
endtask
