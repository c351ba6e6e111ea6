// compressed reference across configuration changes, fallbacks and bad frames

function automatic bit is_comp_config_test(string name);
  return name inside {"compcfg_geometry", "compcfg_tnr_toggle", "compcfg_fallback", "compcfg_bad_sof",
                      "compcfg_bad_lost", "compcfg_hold", "compcfg_tall", "compcfg_drain",
                      "compcfg_bad_stall"};
endfunction

// codes and rows of the last compressed reference written, for the traffic check
logic [15:0] compcfg_stored_codes[];
int compcfg_stored_width;
int compcfg_stored_rows;
int compcfg_frames_done;

function automatic refcomp_frame compcfg_frame(string name, msa_cfg_t cfg, msa_filter_e filter, int valid_after);
  refcomp_frame f = new(name, cfg);
  comprand_fill(f, 20, 10);
  build_lines(f, tnr_slot(f.width), 4, 0);
  f.vblank = tnr_slot(f.width);
  f.filter = filter;
  f.ref_valid_after = valid_after;
  return f;
endfunction

// the temporal filter and reference fields of one configuration over another
function automatic msa_cfg_t compcfg_overlay(msa_cfg_t to, msa_cfg_t from);
  to.enable = from.enable;
  to.tnr_en = from.tnr_en;
  to.ref_comp = from.ref_comp;
  to.tnr_a = from.tnr_a;
  to.tnr_b = from.tnr_b;
  to.tnr_gain = from.tnr_gain;
  to.k_min = from.k_min;
  to.k_max = from.k_max;
  to.ref_base = from.ref_base;
  to.ref_stride = from.ref_stride;
  to.la_max = from.la_max;
  to.wr_max = from.wr_max;
  to.ref_nseg = from.ref_nseg;
  to.refc = from.refc;
  return to;
endfunction

function automatic msa_cfg_t compcfg_mode(msa_cfg_t cfg, string mode);
  int width = int'(cfg.width);
  int height = int'(cfg.height);
  case (mode)
    "triple": return compcfg_overlay(triple_cfg(width, height, 3, 2, 16'h0800, 16'h4000), cfg);
    "split_dual": return compcfg_overlay(split_cfg(width, height, 0), cfg);
    "split_triple": return compcfg_overlay(split_cfg(width, height, 1), cfg);
    default: return cfg;
  endcase
endfunction

// Bytes of the rows a compressed frame wrote, from the testbench's own encoder of the row format,
// and of the rows it read, from the frame stored before it. The codes of every frame with a
// reference are kept for the next one.
function automatic void compcfg_traffic(msa_tnr_frame f);
  msa_ref_frame r = f.ref_frame;
  logic [15:0] codes[];
  longint written = 0;
  longint stored = 0;
  int rows_sent;
  // an uncompressed frame's bytes are checked with its written pixels
  if (r == null || !r.comp) return;
  rows_sent = (f.out_start >= 0) ? f.out_count / f.width : 0;
  refcomp_written_codes(f, codes);
  for (int row = 0; row < rows_sent; row++) written += 16 * refcomp_encode(codes, row * f.width, f.width).length;
  if (f.filter == FILTER_ALL) begin
    tb_check(compcfg_stored_width == f.width && compcfg_stored_rows >= f.height,
             $sformatf("%s: filters, but the last reference written is %0d wide with %0d rows", f.name,
                       compcfg_stored_width, compcfg_stored_rows));
    for (int row = 0; row < f.height && compcfg_stored_width == f.width; row++)
      stored += 16 * refcomp_encode(compcfg_stored_codes, row * f.width, f.width).length;
  end
  $display("%s: %0d rows written in %0d bytes (own encoder %0d), %0d bytes read (own encoder %0d)", f.name, rows_sent,
           r.write_bytes, written, r.read_bytes, stored);
  tb_check(r.write_bytes == written, $sformatf("%s: %0d bytes written, 16 x sum of L over the rows sent is %0d",
                                               f.name, r.write_bytes, written));
  if (f.filter == FILTER_ALL)
    tb_check(r.read_bytes == stored, $sformatf("%s: %0d bytes read, 16 x sum of L of the stored frame is %0d", f.name,
                                               r.read_bytes, stored));
  else if (f.filter == FILTER_NONE)
    tb_check(r.read_bytes == 0, $sformatf("%s: %0d bytes read by a frame that does not filter", f.name, r.read_bytes));
  compcfg_stored_codes = codes;
  compcfg_stored_width = f.width;
  compcfg_stored_rows = rows_sent;
endfunction

// FRAME_DONE of a good frame, and of a bad frame whose last row was completed with fill
function automatic bit compcfg_done(msa_tnr_frame f);
  if (f.expect_kind == EXPECT_GOOD) return 1;
  return f.out_start >= 0 && f.fill_from >= 0;
endfunction

task automatic compcfg_begin();
  refcomp_begin();
  u_mem.set_latency(50, 1000, 50, 1000);
  compcfg_stored_codes.delete();
  compcfg_stored_width = 0;
  compcfg_stored_rows = 0;
  compcfg_frames_done = 0;
endtask

// One frame on its own. A frame without TNR_EN must move no byte on the bus.
task automatic compcfg_run(refcomp_frame f, bit write = 1);
  longint unsigned read_before = axi_read_bytes;
  longint unsigned write_before = axi_write_bytes;
  refcomp_run(f, write);
  compcfg_traffic(f);
  compcfg_frames_done += compcfg_done(f);
  if (f.ref_frame == null)
    tb_check(axi_read_bytes == read_before && axi_write_bytes == write_before,
             $sformatf("%s: %0d bytes read and %0d written by a frame without TNR_EN", f.name,
                       axi_read_bytes - read_before, axi_write_bytes - write_before));
endtask

// Pending registers of the reference key written to other values in mid-frame, and CTRL with
// REF_COMP and TNR_EN inverted. The full set written afterwards restores them before the next start
// of frame, so the frames must run as if these writes never happened.
task automatic compcfg_decoy(msa_cfg_t next);
  msa_cfg_t decoy = next;
  decoy.ref_comp = !next.ref_comp;
  decoy.tnr_en = !next.tnr_en;
  u_apb.write(MSA_REG_CTRL, refcomp_ctrl(decoy));
  u_apb.write(MSA_REG_WIDTH, {20'd0, next.width ^ 12'h018});
  u_apb.write(MSA_REG_HEIGHT, {20'd0, next.height + 12'd5});
  u_apb.write(MSA_REG_REF_BASE, next.ref_base + 32'h0040_0000);
  u_apb.write(MSA_REG_REF_STRIDE, {8'd0, next.ref_stride[23:8] + 16'd1, 8'd0});
  repeat (stim_range(20, 300)) @(posedge aclk);
endtask

// Frames back to back. The registers of each next frame are written after the start of frame
// before it, so that they land while that frame runs.
task automatic compcfg_send(msa_tnr_frame frames[$], bit decoys);
  foreach (frames[i]) tnr_prepare(frames[i]);
  write_cfg(frames[0].pending);
  for (int i = 0; i < frames.size(); i++) begin
    longint unsigned sofs = in_sof_count;
    bit running = 1;
    fork
      begin
        u_sensor.send_frame_then_blank(frames[i]);
        running = 0;
      end
      // a pending set equal to the one before is not written again
      if (i + 1 < frames.size() && (decoys || frames[i+1].pending != frames[i].pending)) begin
        while (in_sof_count == sofs && running) @(posedge aclk);
        if (decoys) compcfg_decoy(frames[i+1].pending);
        write_cfg(frames[i+1].pending);
        tb_check(running, $sformatf("%s: the registers of the next frame were still being written at its start of frame",
                                    frames[i].name));
      end
    join
  end
endtask

// Wait until the last frame has been sent whole and the memory is idle. Its output starts with the
// last start of frame beat accepted after its input start of frame.
task automatic compcfg_wait_last(msa_tnr_frame last);
  longint unsigned input_sof = in_sof_cycles[in_sof_cycles.size()-1];
  int waited = 0;
  bit seen = 0;
  while (!seen && waited < 2000000) begin
    repeat (16) @(posedge aclk);
    waited += 16;
    if (out_frame_beats == longint'(last.width * last.height) && out_beats.size() > out_consumed &&
        out_beats[out_beats.size()-1].last) begin
      int first = out_beats.size() - last.width * last.height;
      seen = first >= int'(out_consumed) && out_beats[first].sof && out_beats[first].cycle > input_sof;
    end
  end
  tb_check(seen, $sformatf("%s: the output never completed", last.name));
  tnr_settle();
  axi_quiet = 1;
endtask

// a group of frames sent back to back, checked as one sequence
task automatic compcfg_group(msa_tnr_frame frames[$], bit decoys);
  msa_tnr_frame last = frames[frames.size()-1];
  foreach (frames[i])
    $display("%s: %0dx%0d, REF_BASE %08h, REF_STRIDE %06h, TNR_EN %0d, REF_COMP %0d, %s, blanking %0d", frames[i].name,
             frames[i].width, frames[i].height, frames[i].cfg.ref_base, frames[i].cfg.ref_stride, frames[i].cfg.tnr_en,
             frames[i].cfg.ref_comp, filter_name(frames[i].filter), frames[i].vblank);
  compcfg_send(frames, decoys);
  compcfg_wait_last(last);
  tnr_check_sequence(frames);
  comp_check_row_starts(frames);
  foreach (frames[i]) begin
    compcfg_traffic(frames[i]);
    compcfg_frames_done += compcfg_done(frames[i]);
    if (frames[i].expect_kind == EXPECT_BAD) tnr_bad_frames++;
  end
  if (last.ref_frame != null && last.ref_frame.comp) refcomp_stored = last.ref_frame;
  tnr_check_status(last);
endtask

// WIDTH, HEIGHT, REF_BASE and REF_STRIDE changed between compressed frames sent back to back, and
// a return to the key of an earlier frame, which must not filter because the frame before it differs
task automatic test_compcfg_geometry();
  msa_cfg_t base = comp_cfg(256, 12, 3);
  int widths[8] = '{256, 256, 256, 256, 256, 256, 320, 320};
  int heights[8] = '{12, 12, 16, 16, 7, 7, 7, 7};
  bit size_filter[8] = '{0, 1, 0, 1, 0, 1, 0, 1};
  string places[8] = '{"a", "a", "b", "b", "c", "c", "a", "a"};
  bit place_filter[8] = '{0, 1, 0, 1, 0, 1, 0, 1};
  msa_tnr_frame sizes[$];
  msa_tnr_frame moves[$];
  compcfg_begin();
  u_apb.write(MSA_REG_IRQ_ENABLE, ERROR_EVENTS | REFCOMP_FMT_EVENT | event_bit(MSA_EV_FRAME_BAD));
  $display("geometry: frames back to back, next registers written in mid-frame over decoy values");

  // taller, shorter and wider, each filtering from its second frame
  foreach (widths[i]) begin
    msa_cfg_t cfg = base;
    refcomp_frame f;
    cfg.width = 12'(widths[i]);
    cfg.height = 12'(heights[i]);
    cfg.ref_stride = 24'h000400;
    f = compcfg_frame($sformatf("size%0d_%0dx%0d", i, widths[i], heights[i]), cfg,
                      size_filter[i] ? FILTER_ALL : FILTER_NONE, 1);
    // a short blanking, so that the next start of frame commits while this frame still drains
    f.vblank = 200;
    sizes.push_back(f);
  end
  compcfg_group(sizes, 1);
  expect_events(event_bit(MSA_EV_FRAME_DONE) | event_bit(MSA_EV_FRAME_START),
                ERROR_EVENTS | REFCOMP_FMT_EVENT | event_bit(MSA_EV_FRAME_BAD));
  clear_events();

  // REF_BASE and REF_STRIDE moved, and back to the key of the first two frames
  foreach (places[i]) begin
    msa_cfg_t cfg = base;
    refcomp_frame f;
    cfg.width = 12'd192;
    cfg.height = 12'd8;
    cfg.ref_stride = 24'h000400;
    if (places[i] != "a") cfg.ref_base = base.ref_base + 32'h0008_0000;
    if (places[i] == "c") cfg.ref_stride = 24'h000700;
    f = compcfg_frame($sformatf("place%0d_%s", i, places[i]), cfg, place_filter[i] ? FILTER_ALL : FILTER_NONE, 1);
    f.vblank = 200;
    moves.push_back(f);
  end
  compcfg_group(moves, 1);
  expect_events(event_bit(MSA_EV_FRAME_DONE) | event_bit(MSA_EV_FRAME_START),
                ERROR_EVENTS | REFCOMP_FMT_EVENT | event_bit(MSA_EV_FRAME_BAD));
  tb_check(irq === 1'b0, "irq high after frames without an error");
  u_apb.write(MSA_REG_IRQ_ENABLE, 32'h0);
  expect_counter(MSA_CNT_FRAME, compcfg_frames_done, compcfg_frames_done);
  expect_counter(MSA_CNT_CFG, 0, 0);
  refcomp_end(0);
endtask

// TNR_EN cleared and set again between compressed frames, one frame at a time
task automatic test_compcfg_tnr_toggle();
  bit tnr_on[8] = '{1, 1, 0, 1, 1, 0, 1, 1};
  bit comp[8] = '{1, 1, 1, 1, 1, 0, 1, 1};
  bit filter[8] = '{0, 1, 0, 0, 1, 0, 0, 1};
  compcfg_begin();
  for (int i = 0; i < 8; i++) begin
    msa_cfg_t cfg = comp_cfg(256, 10, 3);
    refcomp_frame f;
    cfg.tnr_en = tnr_on[i];
    cfg.ref_comp = comp[i];
    f = compcfg_frame($sformatf("toggle%0d_tnr%0d_comp%0d", i, tnr_on[i], comp[i]), cfg,
                      filter[i] ? FILTER_ALL : FILTER_NONE, tnr_on[i]);
    compcfg_run(f);
    if (!tnr_on[i]) begin
      int bypassed = 0;
      for (int k = 0; k < f.out_count; k++) bypassed += out_beats[f.out_start+k].data[24+MSA_SIDE_BYPASS];
      tb_check(f.out_start >= 0 && bypassed == f.out_count,
               $sformatf("%s: %0d of %0d pixels carry BYPASS in a frame without TNR_EN", f.name, bypassed, f.out_count));
    end
  end
  expect_events(event_bit(MSA_EV_FRAME_DONE), ERROR_EVENTS | REFCOMP_FMT_EVENT | event_bit(MSA_EV_FRAME_BAD));
  expect_counter(MSA_CNT_FRAME, compcfg_frames_done, compcfg_frames_done);
  refcomp_end(0);
endtask

// Compressed frames in triple and split modes, and frames that fall back while they filter:
// the mode is not part of the reference key, so every frame after the first filters.
task automatic test_compcfg_fallback();
  string modes[8] = '{"dual", "dual", "triple", "triple", "split_triple", "split_dual", "split_triple", "dual"};
  // lines the sensor leaves out: the short lines, or the very-short lines
  string lost[8] = '{"", "short", "vshort", "", "vshort", "short", "", ""};
  // the fallback event of each frame, FRAME_DONE where it has none
  msa_event_e events[8] = '{MSA_EV_FRAME_DONE, MSA_EV_LINEAR, MSA_EV_DUAL, MSA_EV_FRAME_DONE, MSA_EV_DUAL,
                            MSA_EV_LINEAR, MSA_EV_FRAME_DONE, MSA_EV_FRAME_DONE};
  logic [31:0] fallbacks = event_bit(MSA_EV_LINEAR) | event_bit(MSA_EV_DUAL);
  compcfg_begin();
  clear_events();
  for (int i = 0; i < 8; i++) begin
    msa_cfg_t cfg = compcfg_mode(comp_cfg(256, 10, 3), modes[i]);
    refcomp_frame f = new($sformatf("mode%0d_%s%s%s", i, modes[i], lost[i] == "" ? "" : "_no_", lost[i]), cfg);
    msa_model_order_t order;
    logic [31:0] expected;
    comprand_fill(f, 20, 10);
    if (lost[i] == "vshort") f.send_vshort = 0;
    build_lines(f, tnr_slot(f.width), 4, lost[i] == "short");
    f.vblank = tnr_slot(f.width);
    f.filter = (i == 0) ? FILTER_NONE : FILTER_ALL;
    f.ref_valid_after = 1;
    order = f.follow_order();
    tb_check(order.complete && !order.order_error && f.expect_kind == EXPECT_GOOD &&
             order.linear_event == (events[i] == MSA_EV_LINEAR) && order.dual_event == (events[i] == MSA_EV_DUAL),
             $sformatf("%s: the model's line checks give mode %s, complete %0d, order error %0d, LINEAR %0d, DUAL %0d",
                       f.name, order.mode.name(), order.complete, order.order_error, order.linear_event,
                       order.dual_event));
    $display("%s: committed %s, runs %s", f.name, modes[i], f.linear ? "linear" : f.triple ? "triple" : "dual");
    compcfg_run(f);
    expected = event_bit(MSA_EV_FRAME_DONE) | event_bit(events[i]);
    expect_events(expected, (fallbacks & ~expected) | ERROR_EVENTS | REFCOMP_FMT_EVENT | event_bit(MSA_EV_FRAME_BAD));
    clear_events();
  end
  expect_counter(MSA_CNT_FRAME, 8, 8);
  expect_counter(MSA_CNT_ORDER, 0, 0);
  expect_counter(MSA_CNT_SOF_ERR, 0, 0);
  refcomp_end(0);
endtask

// time of a line start, and the frame's state then
task automatic compcfg_at_line(int base, int index, output longint unsigned beats_out, output int outstanding,
                               output longint unsigned since_response);
  while (int'(u_sensor.lines_sent) - base < index + 1) @(posedge aclk);
  beats_out = out_frame_beats;
  outstanding = axi_outstanding;
  since_response = cycle - power_last_response;
endtask

// An extra row after the frame's last output beat while its last write responses are outstanding.
// The row starts before the frame has ended, so it makes the frame bad: its
// reference is not valid and the next frame does not filter. Its end-of-frame marker was sent, so it
// still raises FRAME_DONE when it ends and is counted as done.
task automatic compcfg_extra_drained(msa_cfg_t cfg);
  refcomp_frame late;
  msa_line_t extra;
  int outstanding;
  logic [31:0] events;
  clear_events();
  u_mem.set_latency(50, 1000, 5000, 6000);
  late = compcfg_frame("sof_extra_drained", cfg, FILTER_ALL, 0);
  late.expect_kind = EXPECT_GOOD_OR_BAD;
  late.vblank = 0;
  extra.short_exp = 0;
  extra.vshort_exp = 0;
  extra.row = 0;
  extra.beats = late.width / 4;
  extra.tlast = 1;
  extra.sof = 0;
  extra.gap = 0;
  refcomp_prepare(late);
  u_sensor.send_frame_then_blank(late);
  while (out_beats.size() - out_consumed < late.width * late.height) @(posedge aclk);
  repeat (50) @(posedge aclk);
  outstanding = axi_writes_outstanding;
  u_sensor.send_line(late, extra);
  u_sensor.idle(8);
  $display("%s: extra row %0d clocks after the last output beat, %0d writes outstanding", late.name,
           u_sensor.line_start_cycle - out_beats[out_beats.size()-1].cycle, outstanding);
  tb_check(outstanding != 0, $sformatf("%s: no write outstanding at the extra row, so the frame had ended", late.name));
  tnr_wait(late);
  read_reg(MSA_REG_EVENT, events);
  $display("%s: EVENT %05h, FRAME_DONE %0d", late.name, events, events[MSA_EV_FRAME_DONE]);
  tb_check(events[MSA_EV_FRAME_DONE] === 1'b1,
           $sformatf("%s: no FRAME_DONE for a frame that sent every row before it turned bad", late.name));
  compcfg_frames_done++;
  // the FRAME_BAD event came while the frame was in the pipeline
  msa_model_ref_event(tnr_state, 1'b1, 1'b0, 1'b0);
  refcomp_finish(late);
  tnr_bad_frames++;
  compcfg_traffic(late);
  tb_check(late.out_count == late.width * late.height && late.fill_from < 0,
           $sformatf("%s: %0d pixels sent, fill from %0d, although every row was out before the extra row", late.name,
                     late.out_count, late.fill_from));
  expect_events(event_bit(MSA_EV_SOF_ERR) | event_bit(MSA_EV_FRAME_BAD),
                event_bit(MSA_EV_ORDER_ERR) | event_bit(MSA_EV_AXI_ERR) | REFCOMP_FMT_EVENT);
  u_mem.set_latency(50, 1000, 50, 1000);
  compcfg_run(compcfg_frame("sof_after_drained0", cfg, FILTER_NONE, 1));
  compcfg_run(compcfg_frame("sof_after_drained1", cfg, FILTER_ALL, 1));
endtask

// A frame cut by an early start of frame while it filters, and extra rows after the last line
// of a filtering frame: one in blanking after the frame has ended, which leaves it good, one right
// after the last line, and one after the last output beat with write responses outstanding, both
// while the frame is still in the pipeline, which makes it bad.
task automatic test_compcfg_bad_sof();
  msa_cfg_t cfg = comp_cfg(192, 10, 3);
  int slot = tnr_slot(192);
  refcomp_frame cut;
  refcomp_frame after_cut;
  refcomp_frame late;
  refcomp_frame early;
  msa_tnr_frame pair[$];
  int lines;
  int keep;
  int base;
  int done_before;
  longint unsigned beats_out;
  int outstanding;
  longint unsigned since_response;
  compcfg_begin();
  compcfg_run(compcfg_frame("sof_first", cfg, FILTER_NONE, 1));
  compcfg_run(compcfg_frame("sof_filter", cfg, FILTER_ALL, 1));

  // early start of frame: the next frame starts while this one still lacks its last lines
  clear_events();
  clear_counters();
  done_before = compcfg_frames_done;
  cut = compcfg_frame("sof_cut", cfg, FILTER_UNTIL_BYPASS, 0);
  cut.expect_kind = EXPECT_BAD;
  lines = cut.lines.size();
  keep = (lines * 3) / 5;
  while (cut.lines.size() > keep) void'(cut.lines.pop_back());
  cut.vblank = 64;
  after_cut = compcfg_frame("sof_after_cut", cfg, FILTER_NONE, 1);
  pair = '{cut, after_cut};
  $display("%s: %0d of %0d lines sent, then the start of frame of %s", cut.name, keep, lines, after_cut.name);
  compcfg_group(pair, 0);
  $display("%s: %0d pixels sent, fill from %0d", cut.name, cut.out_count, cut.fill_from);
  tb_check(cut.out_start >= 0 && cut.out_count >= cut.width,
           $sformatf("%s: %0d pixels sent, so no compressed row was written before the cut", cut.name, cut.out_count));
  expect_events(event_bit(MSA_EV_SOF_ERR) | event_bit(MSA_EV_FRAME_BAD) | event_bit(MSA_EV_FRAME_DONE),
                event_bit(MSA_EV_ORDER_ERR) | event_bit(MSA_EV_GAP_ERR) | event_bit(MSA_EV_AXI_ERR) |
                REFCOMP_FMT_EVENT);
  expect_counter(MSA_CNT_SOF_ERR, 1, 1);
  expect_counter(MSA_CNT_BAD_FRAME, 1, 1);
  expect_counter(MSA_CNT_FRAME, compcfg_frames_done - done_before, compcfg_frames_done - done_before);

  // an extra long row in blanking, once the frame has ended
  clear_events();
  late = compcfg_frame("sof_extra_late", cfg, FILTER_ALL, 1);
  append_line(late, 0, 0, 6 * slot);
  late.vblank = slot;
  refcomp_prepare(late);
  base = u_sensor.lines_sent;
  fork
    u_sensor.send_frame_then_blank(late);
    compcfg_at_line(base, late.lines.size() - 1, beats_out, outstanding, since_response);
  join
  $display("%s: extra row at cycle %0d, %0d pixels out, %0d bursts outstanding, last write response %0d clocks before",
           late.name, u_sensor.line_start_cycle, beats_out, outstanding, since_response);
  tb_check(beats_out == longint'(late.width * late.height) && outstanding == 0 && since_response > 4,
           $sformatf("%s: the frame had not ended at the extra row, so the case was not exercised", late.name));
  tnr_wait(late);
  refcomp_finish(late);
  compcfg_traffic(late);
  compcfg_frames_done++;
  expect_events(event_bit(MSA_EV_SOF_ERR) | event_bit(MSA_EV_FRAME_DONE),
                event_bit(MSA_EV_FRAME_BAD) | event_bit(MSA_EV_ORDER_ERR) | REFCOMP_FMT_EVENT);
  expect_counter(MSA_CNT_SOF_ERR, 2, 2);
  expect_counter(MSA_CNT_BAD_FRAME, 1, 1);
  compcfg_run(compcfg_frame("sof_after_late", cfg, FILTER_ALL, 1));

  // an extra long row right after the last line
  clear_events();
  early = compcfg_frame("sof_extra_early", cfg, FILTER_UNTIL_BYPASS, 0);
  early.expect_kind = EXPECT_BAD;
  append_line(early, 0, 0, 4);
  refcomp_prepare(early);
  base = u_sensor.lines_sent;
  fork
    u_sensor.send_frame_then_blank(early);
    compcfg_at_line(base, early.lines.size() - 1, beats_out, outstanding, since_response);
  join
  $display("%s: extra row at cycle %0d, %0d pixels out", early.name, u_sensor.line_start_cycle, beats_out);
  tb_check(beats_out < longint'(early.width * (early.height - 1)),
           $sformatf("%s: %0d pixels out at the extra row, so the frame was not in mid-output", early.name, beats_out));
  tnr_wait(early);
  refcomp_finish(early);
  compcfg_traffic(early);
  compcfg_frames_done += compcfg_done(early);
  tb_check(early.out_count < early.width * early.height,
           $sformatf("%s: sent whole although it turned bad in the pipeline", early.name));
  expect_events(event_bit(MSA_EV_SOF_ERR) | event_bit(MSA_EV_FRAME_BAD),
                event_bit(MSA_EV_ORDER_ERR) | event_bit(MSA_EV_AXI_ERR) | REFCOMP_FMT_EVENT);
  expect_counter(MSA_CNT_SOF_ERR, 3, 3);
  compcfg_run(compcfg_frame("sof_after_early0", cfg, FILTER_NONE, 1));
  compcfg_run(compcfg_frame("sof_after_early1", cfg, FILTER_ALL, 1));

  compcfg_extra_drained(cfg);
  expect_counter(MSA_CNT_SOF_ERR, 4, 4);
  expect_counter(MSA_CNT_FRAME, compcfg_frames_done - done_before, compcfg_frames_done - done_before);
  expect_counter(MSA_CNT_ORDER, 0, 0);
  refcomp_end(0);
endtask

// Lost lines: the last short line, caught by the line-gap watchdog after the frame's rows were
// written, and an illegal line before the first output row, with the frame's first reads still
// outstanding, so the frame writes nothing and its read data is dropped.
task automatic test_compcfg_bad_lost();
  msa_cfg_t cfg = comp_cfg(192, 10, 3);
  int slot = tnr_slot(192);
  refcomp_frame gap;
  refcomp_frame early;
  int base;
  int done_before;
  longint unsigned beats_out;
  int outstanding;
  longint unsigned since_response;
  // twice the longest start-to-start time of two kept lines, one slot in the single-exposure parts
  cfg.line_gap_max = 20'(2 * slot);
  compcfg_begin();
  compcfg_run(compcfg_frame("lost_first", cfg, FILTER_NONE, 1));
  compcfg_run(compcfg_frame("lost_filter", cfg, FILTER_ALL, 1));

  clear_events();
  clear_counters();
  done_before = compcfg_frames_done;
  gap = compcfg_frame("lost_last_short", cfg, FILTER_UNTIL_BYPASS, 0);
  gap.drop_line(1, gap.height - 1);
  gap.expect_kind = EXPECT_BAD;
  gap.vblank = 4 * slot;
  compcfg_run(gap);
  expect_events(event_bit(MSA_EV_GAP_ERR) | event_bit(MSA_EV_FRAME_BAD),
                event_bit(MSA_EV_ORDER_ERR) | event_bit(MSA_EV_SOF_ERR) | event_bit(MSA_EV_AXI_ERR) |
                REFCOMP_FMT_EVENT);
  expect_counter(MSA_CNT_GAP, 1, 1);
  $display("%s: %0d pixels sent, fill from %0d", gap.name, gap.out_count, gap.fill_from);
  tb_check(gap.out_count >= gap.width * (gap.height / 2),
           $sformatf("%s: only %0d pixels sent before the gap error, so few rows were written", gap.name,
                     gap.out_count));
  compcfg_run(compcfg_frame("lost_after_gap0", cfg, FILTER_NONE, 1));
  compcfg_run(compcfg_frame("lost_after_gap1", cfg, FILTER_ALL, 1));

  // reads take 3,000 to 4,000 clocks, so those of the first rows are still out at the illegal line
  clear_events();
  u_mem.set_latency(3000, 4000, 50, 1000);
  early = compcfg_frame("lost_before_output", cfg, FILTER_UNTIL_BYPASS, 0);
  insert_id3_line(early, 1);
  early.expect_kind = EXPECT_BAD;
  refcomp_prepare(early);
  base = u_sensor.lines_sent;
  fork
    u_sensor.send_frame_then_blank(early);
    begin
      compcfg_at_line(base, 1, beats_out, outstanding, since_response);
      repeat (8) @(posedge aclk);
      $display("%s: illegal line at cycle %0d, %0d reads outstanding", early.name, u_sensor.line_start_cycle,
               axi_reads_outstanding);
      tb_check(axi_reads_outstanding != 0,
               $sformatf("%s: no read outstanding at the illegal line, so the case was not exercised", early.name));
    end
  join
  tnr_wait(early);
  // the frame wrote nothing, so the next frame's first write opens a frame of the memory model
  refcomp_finish(early);
  u_mem.current_closed = 1;
  compcfg_traffic(early);
  tb_check(early.out_start < 0 && early.ref_frame.write_bytes == 0,
           $sformatf("%s: %0d pixels sent and %0d bytes written by a frame bad before its first row", early.name,
                     early.out_count, early.ref_frame.write_bytes));
  tb_check(early.ref_frame.read_bytes != 0, $sformatf("%s: read nothing before the illegal line", early.name));
  expect_events(event_bit(MSA_EV_ORDER_ERR) | event_bit(MSA_EV_FRAME_BAD),
                event_bit(MSA_EV_FRAME_DONE) | event_bit(MSA_EV_SOF_ERR) | event_bit(MSA_EV_AXI_ERR) |
                REFCOMP_FMT_EVENT);
  u_mem.set_latency(50, 1000, 50, 1000);
  compcfg_run(compcfg_frame("lost_after_order0", cfg, FILTER_NONE, 1));
  compcfg_run(compcfg_frame("lost_after_order1", cfg, FILTER_ALL, 1));
  expect_counter(MSA_CNT_ORDER, 1, 1);
  expect_counter(MSA_CNT_GAP, 1, 1);
  expect_counter(MSA_CNT_FRAME, compcfg_frames_done - done_before, compcfg_frames_done - done_before);
  refcomp_end(0);
endtask

// SHADOW.HOLD set between compressed frames, with a pending set of another geometry, REF_COMP clear
// and TNR_EN clear: the held frames reuse the frame set and filter in the compressed format
task automatic test_compcfg_hold();
  msa_cfg_t cfg = comp_cfg(192, 8, 3);
  msa_cfg_t next = cfg;
  msa_cfg_t pending;
  logic [31:0] ctrl;
  compcfg_begin();
  next.width = 12'd128;
  next.height = 12'd10;
  next.ref_base = cfg.ref_base + 32'h0008_0000;
  pending = next;
  pending.ref_comp = 0;
  pending.tnr_en = 0;
  compcfg_run(compcfg_frame("hold_first", cfg, FILTER_NONE, 1));
  compcfg_run(compcfg_frame("hold_filter", cfg, FILTER_ALL, 1));
  u_apb.write(MSA_REG_SHADOW, 32'h1);
  write_cfg(pending);
  for (int i = 0; i < 2; i++) begin
    clear_events();
    compcfg_run(compcfg_frame($sformatf("held%0d", i), cfg, FILTER_ALL, 1), 0);
    expect_events(event_bit(MSA_EV_FRAME_START) | event_bit(MSA_EV_FRAME_DONE),
                  ERROR_EVENTS | REFCOMP_FMT_EVENT | event_bit(MSA_EV_FRAME_BAD));
  end
  read_reg(MSA_REG_CTRL, ctrl);
  tb_check(ctrl === refcomp_ctrl(pending), $sformatf("CTRL reads %08h under HOLD, written %08h", ctrl,
                                                     refcomp_ctrl(pending)));
  write_cfg(next);
  u_apb.write(MSA_REG_SHADOW, 32'h0);
  compcfg_run(compcfg_frame("released0", next, FILTER_NONE, 1), 0);
  compcfg_run(compcfg_frame("released1", next, FILTER_ALL, 1), 0);
  expect_counter(MSA_CNT_FRAME, compcfg_frames_done, compcfg_frames_done);
  expect_counter(MSA_CNT_CFG, 0, 0);
  refcomp_end(0);
endtask

// Every entry of the length table: frames of 4,094 rows, the largest HEIGHT, after a frame of 100
// rows and before one, 16 pixels wide in forced linear mode, with fast memory so that a row fits a
// line of 40 clocks
task automatic test_compcfg_tall();
  int heights[5] = '{100, 4094, 4094, 100, 100};
  bit filter[5] = '{0, 0, 1, 0, 1};
  compcfg_begin();
  u_mem.set_latency(1, 4, 1, 4);
  u_mem.ready_permille = 1000;
  u_mem.beat_permille = 1000;
  sink_ready_permille = 1000;
  foreach (heights[i]) begin
    msa_cfg_t cfg = comp_cfg(16, heights[i], 1);
    refcomp_frame f;
    int varied = 0;
    cfg.linear_force = 1;
    f = new($sformatf("tall%0d_16x%0d", i, heights[i]), cfg);
    comprand_fill(f, 30, 30);
    build_lines(f, 40, 4, 1);
    f.vblank = 400;
    f.filter = filter[i] ? FILTER_ALL : FILTER_NONE;
    f.ref_valid_after = 1;
    compcfg_run(f);
    foreach (f.ref_frame.lengths[row]) varied += (f.ref_frame.lengths[row] != f.ref_frame.lengths[0]);
    $display("%s: %0d of %0d rows stored with another length than row 0", f.name, varied, f.height);
    tb_check(varied != 0, $sformatf("%s: every row stored with one length, so a lost table entry would not show",
                                    f.name));
  end
  expect_counter(MSA_CNT_FRAME, compcfg_frames_done, compcfg_frames_done);
  expect_counter(MSA_CNT_CFG, 0, 0);
  refcomp_end(0);
endtask

// A filtering frame followed back to back by a frame that never enters the pipeline, while the
// first still sends its last rows: a frame dropped whole by the start of frame after it, or a frame
// committed with ENABLE 0. Either counts against the draining frame, whose end then leaves
// REF_VALID clear, so the frame after it does not filter although its key is the same.
task automatic compcfg_drain(msa_cfg_t cfg, bit disabled, int index);
  msa_cfg_t off = cfg;
  refcomp_frame draining;
  refcomp_frame dropped;
  refcomp_frame next;
  msa_tnr_frame frames[$];
  msa_frame all[$];
  int starts[$];
  int counts[$];
  int base;
  longint unsigned beats_out;
  int outstanding;
  longint unsigned since_response;
  off.enable = 0;
  draining = compcfg_frame($sformatf("drain%0d_filter", index), cfg, FILTER_ALL, -1);
  draining.vblank = 64;
  dropped = compcfg_frame($sformatf("drain%0d_%s", index, disabled ? "disabled" : "dropped"), disabled ? off : cfg,
                          FILTER_NONE, -1);
  dropped.expect_kind = EXPECT_NONE;
  // the dropped frame makes no access, and one of a single line never completes
  dropped.ref_frame = null;
  if (!disabled) while (dropped.lines.size() > 1) void'(dropped.lines.pop_back());
  dropped.vblank = 64;
  next = compcfg_frame($sformatf("drain%0d_next", index), cfg, FILTER_NONE, 1);
  frames = '{draining, dropped, next};
  base = u_sensor.lines_sent;
  fork
    compcfg_send(frames, 0);
    compcfg_at_line(base, draining.lines.size(), beats_out, outstanding, since_response);
  join
  $display("%s: start of frame of %s with %0d of %0d pixels out", draining.name, dropped.name, beats_out,
           draining.width * draining.height);
  tb_check(beats_out < longint'(draining.width * (draining.height - 1)),
           $sformatf("%s: the frame was not draining at the next start of frame, so the case was not exercised",
                     draining.name));
  compcfg_wait_last(next);

  // the event lands while the draining frame is in the pipeline
  for (int i = out_consumed; i < out_beats.size(); i++) begin
    if (out_beats[i].sof) begin
      starts.push_back(i);
      counts.push_back(0);
    end
    if (starts.size() != 0) counts[counts.size()-1]++;
  end
  tb_check(starts.size() == 2, $sformatf("%0d output frames, expected %s and %s", starts.size(), draining.name,
                                         next.name));
  tnr_enter(draining);
  if (starts.size() > 0) tnr_expect(draining, starts[0], counts[0]);
  msa_model_ref_event(tnr_state, !disabled, disabled, 1'b0);
  tnr_leave(draining, 0, 0);
  tnr_enter(next);
  if (starts.size() > 1) tnr_expect(next, starts[1], counts[1]);
  tnr_leave(next, 0, 0);
  all = '{draining, dropped, next};
  void'(check_output(all, FRONT));
  tnr_check_written(draining);
  tnr_check_written(next);
  compcfg_traffic(draining);
  compcfg_traffic(next);
  comp_check_row_starts('{draining});
  tnr_frames_checked += 2;
  compcfg_frames_done += 2;
  refcomp_stored = next.ref_frame;
  tnr_check_status(next);
endtask

task automatic test_compcfg_drain();
  msa_cfg_t cfg = comp_cfg(192, 10, 3);
  compcfg_begin();
  compcfg_run(compcfg_frame("drain_first", cfg, FILTER_NONE, 1));
  compcfg_run(compcfg_frame("drain_filter", cfg, FILTER_ALL, 1));

  clear_events();
  clear_counters();
  compcfg_drain(cfg, 0, 0);
  expect_events(event_bit(MSA_EV_OVERFLOW) | event_bit(MSA_EV_FRAME_BAD) | event_bit(MSA_EV_SOF_ERR) |
                event_bit(MSA_EV_FRAME_DONE),
                event_bit(MSA_EV_ORDER_ERR) | event_bit(MSA_EV_GAP_ERR) | event_bit(MSA_EV_AXI_ERR) |
                REFCOMP_FMT_EVENT);
  expect_counter(MSA_CNT_OVERFLOW, 1, 1);
  expect_counter(MSA_CNT_BAD_FRAME, 1, 1);
  expect_counter(MSA_CNT_SOF_ERR, 1, 1);
  expect_counter(MSA_CNT_FRAME, 2, 2);
  compcfg_run(compcfg_frame("drain0_after", cfg, FILTER_ALL, 1));

  clear_events();
  clear_counters();
  compcfg_drain(cfg, 1, 1);
  expect_events(event_bit(MSA_EV_FRAME_DONE) | event_bit(MSA_EV_FRAME_START),
                ERROR_EVENTS | event_bit(MSA_EV_FRAME_BAD) | REFCOMP_FMT_EVENT);
  expect_counter(MSA_CNT_FRAME, 2, 2);
  compcfg_run(compcfg_frame("drain1_after", cfg, FILTER_ALL, 1));
  expect_counter(MSA_CNT_FRAME, 3, 3);
  refcomp_end(0);
endtask

// Noisy rows take W/8 beats, so the encoder gives back no charge and the 64 beats of write room
// last 512 pixels. With AWREADY and WREADY held low, the head of a 640-wide frame stops inside a row.
// An early start of frame then makes the frame bad there, and its fill pixels wait for write room
// until the write channel is released.
task automatic test_compcfg_bad_stall();
  msa_cfg_t cfg = comp_cfg(640, 10, 3);
  refcomp_frame frames[4];
  refcomp_frame cut;
  refcomp_frame after_cut;
  msa_tnr_frame pair[$];
  int done_before;
  longint sent_at_cut = -1;
  longint unsigned held = 0;
  compcfg_begin();
  foreach (frames[i]) begin
    frames[i] = compcfg_frame($sformatf("stall%0d", i), cfg, FILTER_NONE, 1);
    comprand_fill(frames[i], 0, 100);
  end
  frames[1].filter = FILTER_ALL;
  compcfg_run(frames[0]);
  compcfg_run(frames[1]);

  clear_events();
  clear_counters();
  done_before = compcfg_frames_done;
  cut = frames[2];
  cut.filter = FILTER_UNTIL_BYPASS;
  cut.expect_kind = EXPECT_BAD;
  cut.ref_valid_after = 0;
  while (cut.lines.size() > (cut.height * 2 * 3) / 5) void'(cut.lines.pop_back());
  cut.vblank = 64;
  after_cut = compcfg_frame("stall_after_cut", cfg, FILTER_NONE, 1);
  comprand_fill(after_cut, 0, 100);
  pair = '{cut, after_cut};
  fork
    compcfg_send(pair, 0);
    begin
      longint unsigned sofs = in_sof_count;
      while (in_sof_count == sofs) @(posedge aclk);
      while (out_beats.size() - out_consumed < cut.width + cut.width / 2) @(posedge aclk);
      u_mem.hold_writes = 1;
      $display("%s: write channel held at cycle %0d, %0d pixels out", cut.name, cycle, out_beats.size() - out_consumed);
      while (in_sof_count == sofs + 1) begin
        @(posedge aclk);
        held += (axi_req.aw_valid || axi_req.w_valid);
      end
      sent_at_cut = out_beats.size() - out_consumed;
      repeat (3000) @(posedge aclk);
      u_mem.hold_writes = 0;
      $display("%s: start of frame of %s with %0d pixels out, write channel released at cycle %0d", cut.name,
               after_cut.name, sent_at_cut, cycle);
    end
  join
  compcfg_wait_last(after_cut);
  tnr_check_sequence(pair);
  comp_check_row_starts(pair);
  compcfg_traffic(cut);
  compcfg_traffic(after_cut);
  tnr_bad_frames++;
  compcfg_frames_done += 1 + compcfg_done(cut);
  refcomp_stored = after_cut.ref_frame;
  tnr_check_status(after_cut);
  $display("%s: %0d pixels sent, fill from %0d, %0d held clocks with a write waiting", cut.name, cut.out_count,
           cut.fill_from, held);
  // the head runs ahead of the output, so the fill starts at or after the pixels out at the cut
  tb_check(sent_at_cut >= 0 && cut.fill_from % cut.width != 0 && cut.fill_from >= sent_at_cut,
           $sformatf("%s: %0d pixels out at the cut, fill from %0d, so the frame did not turn bad inside a held row",
                     cut.name, sent_at_cut, cut.fill_from));
  tb_check(held > 1000, $sformatf("%s: a write waited in only %0d held clocks", cut.name, held));
  expect_events(event_bit(MSA_EV_SOF_ERR) | event_bit(MSA_EV_FRAME_BAD) | event_bit(MSA_EV_FRAME_DONE),
                event_bit(MSA_EV_ORDER_ERR) | event_bit(MSA_EV_AXI_ERR) | REFCOMP_FMT_EVENT);
  expect_counter(MSA_CNT_SOF_ERR, 1, 1);
  expect_counter(MSA_CNT_BAD_FRAME, 1, 1);
  frames[3].filter = FILTER_ALL;
  compcfg_run(frames[3]);
  expect_counter(MSA_CNT_FRAME, compcfg_frames_done - done_before, compcfg_frames_done - done_before);
  refcomp_end(0);
endtask

task automatic run_comp_config_test(string name);
  if (!FRONT) begin
    tb_error($sformatf("%s runs on the front variant only", name));
    return;
  end
  case (name)
    "compcfg_geometry": fork test_compcfg_geometry(); join
    "compcfg_tnr_toggle": fork test_compcfg_tnr_toggle(); join
    "compcfg_fallback": fork test_compcfg_fallback(); join
    "compcfg_bad_sof": fork test_compcfg_bad_sof(); join
    "compcfg_bad_lost": fork test_compcfg_bad_lost(); join
    "compcfg_hold": fork test_compcfg_hold(); join
    "compcfg_tall": fork test_compcfg_tall(); join
    "compcfg_drain": fork test_compcfg_drain(); join
    "compcfg_bad_stall": fork test_compcfg_bad_stall(); join
    default: tb_error($sformatf("no test named %s", name));
  endcase
endtask
