// motion compensation: frame modes, STATUS.BUF at the frame's entry, and the companion variant

function automatic bit is_mc_modes_test(string name);
  return name inside {"mc_modes", "mc_status", "mc_ignored"};
endfunction

// The scene of mc_fill in every exposure that the frame's mode sends, the short and very short
// exposures divided by RATIO and RATIO_VS. The captures of a split frame decode with their own
// black levels.
function automatic void mcmodes_fill(msa_frame f, int shift_x, int shift_y);
  msa_scene scenes[3];
  real gains[3];
  gains[0] = 1.0;
  gains[1] = ratio_real(f.cfg);
  gains[2] = real'(f.cfg.ratio_vs) / 128.0;
  for (int exposure = 0; exposure < 3; exposure++) scenes[exposure] = new(f.cfg, f.split ? exposure : 0);
  for (int row = 0; row < f.height; row++) begin
    for (int col = 0; col < f.width; col++) begin
      int ch = int'(msa_channel(f.cfg.cfa_phase, msa_row_idx_t'(row), msa_col_idx_t'(col)));
      int u = col + shift_x;
      int v = row + shift_y;
      real rad = 7000.0 + 3000.0 * $sin(0.21 * u + 0.13 * v) + 2000.0 * $cos(0.05 * u - 0.07 * v) +
          40.0 * real'(((7 * u + 3 * v) % 97 + 97) % 97);
      for (int exposure = 0; exposure < 3; exposure++) begin
        real level = rad / gains[exposure];
        real noisy = level + gauss() * $sqrt(4.0 + level / 16.0);
        msa_code_t code;
        if (noisy < 0) noisy = 0;
        code = scenes[exposure].code_for(ch, noisy);
        case (exposure)
          0: f.long_px[row*f.width+col] = code;
          1: f.short_px[row*f.width+col] = code;
          default: f.vshort_px[row*f.width+col] = code;
        endcase
      end
    end
  end
endfunction

function automatic msa_cfg_t mcmodes_mode(msa_cfg_t cfg, string mode);
  case (mode)
    "linear": cfg.linear_force = 1;
    "triple": cfg = full_triple_cfg(cfg);
    "split": cfg = full_split_cfg(cfg);
    "split_triple": cfg = full_split_cfg(full_triple_cfg(cfg));
    default: ;
  endcase
  return cfg;
endfunction

function automatic msa_tnr_frame mcmodes_frame(string name, msa_cfg_t pending, int shift_x, int shift_y,
                                               msa_filter_e filter, int valid_after);
  msa_tnr_frame f = new(name, pending);
  mcmodes_fill(f, shift_x, shift_y);
  build_lines(f, mc_slot(f.width), 4, f.linear);
  f.vblank = mc_slot(f.width);
  f.filter = filter;
  f.ref_valid_after = valid_after;
  return f;
endfunction

function automatic string mcmodes_mode_name(msa_frame f);
  if (f.linear) return "linear";
  if (f.split) return f.triple ? "split triple" : "split dual";
  return f.triple ? "triple" : "dual";
endfunction

// mc_run, with the pending set left as it is when write is clear
task automatic mcmodes_run(msa_tnr_frame f, bit write, bit buf_after);
  mc_prepare(f);
  mc_enter(f);
  tb_check(!FRONT || msa_model_ref_buffer(tnr_state) == buf_after,
           $sformatf("model: BUF %0d after %s enters, the test expects %0d", msa_model_ref_buffer(tnr_state), f.name,
                     buf_after));
  if (write) write_cfg(f.pending);
  axi_forbidden = FRONT && !(f.cfg.enable && f.cfg.tnr_en);
  u_sensor.send_frame_then_blank(f);
  tnr_wait(f);
  mc_finish(f);
  $display("%s: %s, ENABLE %0d TNR_EN %0d %s, %s", f.name, mcmodes_mode_name(f), f.cfg.enable, f.cfg.tnr_en,
           mc_vector_text(f.cfg), filter_name(f.filter));
endtask

// TNR_EN cleared for one frame, a frame committed with ENABLE 0, SHADOW.HOLD over frames with MC,
// linear, triple and split frames with MC, and a change of REF_BASE_B, one frame at a time
task automatic test_mc_modes();
  bit comp = $test$plusargs("comp");
  int width = 256;
  int height = 16;
  string names[16] = '{"first", "mc", "tnr_off", "after_tnr_off", "mc_again", "disabled", "after_disabled",
                       "before_hold", "held0", "held1", "linear", "triple", "split", "split_triple", "base_b",
                       "base_b_same"};
  string modes[16] = '{"dual", "dual", "dual", "dual", "dual", "dual", "dual", "dual", "dual", "dual", "linear",
                       "triple", "split", "split_triple", "dual", "dual"};
  int dx[16] = '{1, 2, 3, 1, -2, 2, 1, 2, 2, 2, -1, 3, -2, 1, 0, -1};
  int dy[16] = '{-1, 1, -2, 1, 1, 2, -1, -1, -1, -1, 2, -1, -2, 1, 1, -1};
  bit filters[16] = '{0, 1, 0, 0, 1, 0, 0, 1, 1, 1, 1, 1, 1, 1, 0, 1};
  bit valid_after[16] = '{1, 1, 0, 1, 1, 0, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1};
  bit buf_after[16] = '{1, 0, 0, 1, 0, 0, 1, 0, 1, 0, 1, 0, 1, 0, 1, 0};
  int shift_x = 0;
  int shift_y = 0;
  msa_cfg_t held;
  msa_cfg_t decoy;
  logic [31:0] value;
  mc_begin();
  $display("MC modes: %0d x %0d, %s", width, height, comp ? "compressed" : "uncompressed");
  for (int i = 0; i < 16; i++) begin
    msa_cfg_t cfg = mcmodes_mode(mc_cfg(width, height, dx[i], dy[i], comp), modes[i]);
    msa_tnr_frame f;
    bit write = 1;
    if (names[i] == "tnr_off") cfg.tnr_en = 0;
    if (names[i] == "disabled") cfg.enable = 0;
    if (i >= 14) cfg.ref_base_b += 32'h0010_0000;

    // SHADOW.HOLD: the held frames reuse the set of before_hold, vector included, while the
    // pending set holds another vector with MC clear in linear mode
    if (names[i] == "held0") begin
      decoy = mcmodes_mode(mc_cfg(width, height, -5, 3, comp), "linear");
      decoy.mc = 0;
      u_apb.write(MSA_REG_SHADOW, 32'h1);
      write_cfg(decoy);
    end
    if (names[i] == "held0" || names[i] == "held1") begin
      cfg = held;
      write = 0;
    end
    if (names[i] == "linear") begin
      write_cfg(cfg);
      u_apb.write(MSA_REG_SHADOW, 32'h0);
      write = 0;
    end

    if (cfg.enable && cfg.tnr_en && cfg.mc) begin
      shift_x += msa_model_mc_dx(cfg);
      shift_y += msa_model_mc_dy(cfg);
    end
    f = mcmodes_frame(names[i], cfg, shift_x, shift_y, filters[i] ? FILTER_ALL : FILTER_NONE, valid_after[i]);
    tb_check(f.cfg_err == 0, $sformatf("%s: the commit clamps a value, which this test does not expect", f.name));
    mcmodes_run(f, write, buf_after[i]);
    if (names[i] == "before_hold") held = cfg;
    if (names[i] == "held0" || names[i] == "held1") begin
      u_apb.read_expect(MSA_REG_MC_VEC, {9'd0, decoy.mc_dy, 7'd0, decoy.mc_dx});
      read_reg(MSA_REG_CTRL, value);
      tb_check(value[9] == 1'b0 && value[1] == 1'b1,
               $sformatf("%s: CTRL reads %08h under HOLD, written with MC clear and LINEAR set", f.name, value));
    end
  end
  expect_counter(MSA_CNT_CFG, 0, 0);
  expect_events(0, event_bit(MSA_EV_CFG_ERR));
  mc_end();
endtask

// STATUS.BUF against the rise of HEAD_ACTIVE

status_sample_t mcstatus_samples[$];
longint mcstatus_aims[$];
longint mcstatus_aimed[$];
bit mcstatus_polling;
bit mcstatus_pause;
bit mcstatus_idle;

task automatic mcstatus_read(bit aimed, longint target);
  logic [31:0] data;
  bit slverr;
  u_apb.transfer(0, MSA_REG_STATUS, 0, 0, data, slverr, 1);
  tb_check(!slverr && !$isunknown(data), $sformatf("STATUS read gave %08h, PSLVERR %0d", data, slverr));
  tb_check(longint'(timing_access_clock) == target,
           $sformatf("STATUS read sampled in clock %0d, expected in clock %0d", timing_access_clock, target));
  mcstatus_samples.push_back('{longint'(timing_access_clock), data});
  if (aimed) mcstatus_aimed.push_back(longint'(timing_access_clock));
endtask

// Back-to-back STATUS reads, with a read placed exactly in each clock of mcstatus_aims. A read
// started after an edge has its access phase two clocks later. Free reads stop a few clocks before
// an aimed one, and stop altogether while the test writes registers.
task automatic mcstatus_poll();
  while (mcstatus_polling) begin
    longint next = longint'(cycle) + 2;
    if (mcstatus_aims.size() != 0 && mcstatus_aims[0] < next) begin
      tb_error($sformatf("STATUS read aimed at clock %0d, which has passed (clock %0d)", mcstatus_aims[0], cycle));
      void'(mcstatus_aims.pop_front());
    end else if (mcstatus_aims.size() != 0 && mcstatus_aims[0] == next) begin
      mcstatus_idle = 0;
      mcstatus_read(1, next);
      void'(mcstatus_aims.pop_front());
    end else if (mcstatus_pause || (mcstatus_aims.size() != 0 && mcstatus_aims[0] < next + 8)) begin
      mcstatus_idle = mcstatus_pause && mcstatus_aims.size() == 0;
      @(posedge aclk);
    end else begin
      mcstatus_idle = 0;
      mcstatus_read(0, next);
    end
  end
  mcstatus_idle = 1;
endtask

task automatic mcstatus_write_cfg(msa_cfg_t cfg);
  mcstatus_pause = 1;
  while (!mcstatus_idle) @(posedge aclk);
  write_cfg(cfg);
  mcstatus_pause = 0;
  @(posedge aclk);
endtask

// wait for the edge in which the given clock is current, then for its negative edge
task automatic mcstatus_negedge_of(longint clock);
  do @(negedge aclk); while (longint'(cycle) < clock);
endtask

// Frames back to back, uncompressed, sink always ready. The last output beat of every frame but the
// last is held until the next start of frame has been taken and the frame's write responses have
// returned, and is then released to leave in a chosen clock e, which is the frame's end. The next
// frame enters the pipeline in clock e + 2, where HEAD_ACTIVE rises, and STATUS is read exactly
// there and in clock e - 1. The first frame starts from blanking and enters in clock s + 4.
task automatic test_mc_status();
  int width = 256;
  int height = 12;
  int pixels = width * height;
  string names[8] = '{"first", "mc1", "in_place", "mc3", "tnr_off", "mc5", "mc6", "in_place1"};
  bit mc_on[8] = '{1, 1, 0, 1, 1, 1, 1, 0};
  bit tnr_on[8] = '{1, 1, 1, 1, 0, 1, 1, 1};
  int dx[8] = '{1, 2, 0, -1, 3, 1, -2, 0};
  int dy[8] = '{-1, 1, 0, 1, 2, 1, -1, 0};
  bit filters[8] = '{0, 1, 1, 1, 0, 0, 1, 1};
  bit valid_after[8] = '{1, 1, 1, 1, 0, 1, 1, 1};
  bit buf_after[8] = '{1, 0, 0, 1, 1, 0, 1, 1};
  msa_tnr_frame frames[$];
  msa_frame list[$];
  longint sof[8];
  longint rise[8];
  longint ends[8];
  int start_index = out_consumed;
  int sofs_before;
  int starts[$];
  int counts[$];
  int next = 0;
  int shift_x = 0;
  int shift_y = 0;
  int wrong = 0;
  int changes = 0;
  if (!FRONT) begin
    tb_error("mc_status runs on the front variant only");
    return;
  end
  mc_begin(1000);
  for (int i = 0; i < 8; i++) begin
    msa_cfg_t cfg = mc_cfg(width, height, dx[i], dy[i], 0);
    msa_tnr_frame f;
    cfg.mc = mc_on[i];
    cfg.tnr_en = tnr_on[i];
    if (cfg.tnr_en && cfg.mc) begin
      shift_x += msa_model_mc_dx(cfg);
      shift_y += msa_model_mc_dy(cfg);
    end
    f = mcmodes_frame(names[i], cfg, shift_x, shift_y, filters[i] ? FILTER_ALL : FILTER_NONE, valid_after[i]);
    f.vblank = 64;
    frames.push_back(f);
    list.push_back(f);
    mc_prepare(f);
    sof[i] = -1;
    rise[i] = -1;
    ends[i] = -1;
  end
  write_cfg(frames[0].pending);
  sofs_before = in_sof_cycles.size();
  mcstatus_samples.delete();
  mcstatus_aims.delete();
  mcstatus_aimed.delete();
  mcstatus_polling = 1;
  mcstatus_pause = 1;
  mcstatus_idle = 0;
  sink_stall = 0;
  repeat (8) @(posedge aclk);

  fork
    mcstatus_poll();
    foreach (frames[i]) u_sensor.send_frame_then_blank(frames[i]);
    begin
      for (int k = 0; k < 8; k++) begin
        int first_beat;
        while (in_sof_cycles.size() <= sofs_before + k) @(posedge aclk);
        sof[k] = longint'(in_sof_cycles[sofs_before+k]);
        if (k == 0) begin
          rise[0] = sof[0] + 4;
          mcstatus_aims.push_back(rise[0]);
          mcstatus_pause = 0;
        end else begin
          msa_ref_frame earlier = frames[k-1].ref_frame;
          longint release_at;
          longint waited = 0;
          // the frame before is held at its last beat; wait for its write responses
          while ((earlier != null && earlier.write_bytes < 2 * longint'(pixels)) || axi_writes_outstanding != 0) begin
            @(posedge aclk);
            if (++waited == 50000) begin
              tb_error($sformatf("%s: writes still outstanding %0d clocks after its last beat was held",
                                 frames[k-1].name, waited));
              break;
            end
          end
          release_at = longint'(cycle) + 16;
          if (release_at < sof[k] + 8) release_at = sof[k] + 8;
          tb_check(status_response_clock + 2 < release_at,
                   $sformatf("%s: last write response in clock %0d, too late for an end in clock %0d",
                             frames[k-1].name, status_response_clock, release_at));
          ends[k-1] = release_at;
          rise[k] = release_at + 2;
          mcstatus_aims.push_back(release_at - 1);
          mcstatus_aims.push_back(rise[k]);
          mcstatus_negedge_of(release_at - 1);
          sink_stall = 0;
        end
        while (mcstatus_aims.size() != 0) @(posedge aclk);
        if (k + 1 < 8) mcstatus_write_cfg(frames[k+1].pending);
        if (k + 1 == 8) break;

        // hold the frame's last beat: at the negative edge of clock c, beats up to c are known
        first_beat = start_index + k * pixels;
        forever begin
          int taken;
          @(negedge aclk);
          taken = out_beats.size() - first_beat + ((m_tvalid && m_tready) ? 1 : 0);
          if (taken == pixels - 1) begin
            sink_stall = 1;
            break;
          end
          if (taken >= pixels) begin
            tb_error($sformatf("%s: the last beat left before it could be held", frames[k].name));
            break;
          end
        end
      end
      drain(tnr_good_beats(frames), 64);
      tnr_settle();
      repeat (16) @(posedge aclk);
      mcstatus_polling = 0;
    end
  join

  // output, buffers and traffic against the model
  tnr_output_frames(out_consumed, out_beats.size(), starts, counts);
  foreach (frames[i]) begin
    mc_enter(frames[i]);
    tb_check(msa_model_ref_buffer(tnr_state) == buf_after[i],
             $sformatf("model: BUF %0d after %s enters, the test expects %0d", msa_model_ref_buffer(tnr_state),
                       frames[i].name, buf_after[i]));
    if (next < starts.size()) mc_expect(frames[i], starts[next], counts[next]);
    else tb_error($sformatf("%s: no output frame", frames[i].name));
    next++;
    tnr_leave(frames[i], 1'b0, frames[i].ref_frame != null && frames[i].ref_frame.write_errors != 0);
  end
  void'(check_output(list, FRONT));
  foreach (frames[i]) begin
    mc_check_written(frames[i]);
    tnr_frames_checked++;
  end
  tnr_check_status(frames[7]);
  mc_check_buf(frames[7].name);
  mc_check_dram(frames[7].cfg);

  // the clocks that the test aimed at
  for (int k = 0; k < 7; k++) begin
    int last = start_index + (k + 1) * pixels - 1;
    tb_check(sof[k+1] < ends[k], $sformatf("%s: start of frame in clock %0d, not before the end of %s in clock %0d",
                                           frames[k+1].name, sof[k+1], frames[k].name, ends[k]));
    if (last < out_beats.size())
      tb_check(longint'(out_beats[last].cycle) == ends[k],
               $sformatf("%s: last beat in clock %0d, released for clock %0d", frames[k].name, out_beats[last].cycle,
                         ends[k]));
  end

  // every read: BUF of the last frame whose HEAD_ACTIVE rose at or before it
  foreach (mcstatus_samples[n]) begin
    longint c = mcstatus_samples[n].clock;
    logic [31:0] value = mcstatus_samples[n].value;
    bit expected = 0;
    for (int k = 0; k < 8; k++) if (rise[k] >= 0 && c >= rise[k]) expected = buf_after[k];
    if (value[8] != expected) begin
      wrong++;
      if (wrong <= 6)
        tb_error($sformatf("STATUS %03h in clock %0d: BUF %0d, expected %0d", value, c, value[8], expected));
    end
    if (n != 0 && value[8] != mcstatus_samples[n-1].value[8]) changes++;
    foreach (rise[k]) begin
      if (c == rise[k])
        tb_check(value[1] == 1'b1 && value[8] == buf_after[k],
                 $sformatf("%s: STATUS %03h in clock %0d, where HEAD_ACTIVE rises, expected HEAD_ACTIVE 1 and BUF %0d",
                           frames[k].name, value, c, buf_after[k]));
      if (k != 0 && c == rise[k] - 3)
        tb_check(value[1] == 1'b1 && value[8] == buf_after[k-1],
                 $sformatf("%s: STATUS %03h in clock %0d, the clock before its end, expected HEAD_ACTIVE 1 and BUF %0d",
                           frames[k-1].name, value, c, buf_after[k-1]));
    end
  end
  foreach (rise[k]) begin
    int found = 0;
    foreach (mcstatus_aimed[n]) found += (mcstatus_aimed[n] == rise[k]);
    tb_check(found == 1, $sformatf("%s: no STATUS read in clock %0d, where HEAD_ACTIVE rises", frames[k].name,
                                   rise[k]));
    $display("%s: start of frame in clock %0d, HEAD_ACTIVE rises in clock %0d, BUF %0d, end in clock %0d",
             frames[k].name, sof[k], rise[k], buf_after[k], ends[k]);
    foreach (mcstatus_samples[n])
      if (mcstatus_samples[n].clock >= rise[k] - 12 && mcstatus_samples[n].clock <= rise[k] + 12)
        $display("  STATUS %03h in clock %0d", mcstatus_samples[n].value, mcstatus_samples[n].clock);
  end
  tb_check(wrong == 0, $sformatf("%0d of %0d STATUS reads with the wrong BUF", wrong, mcstatus_samples.size()));
  tb_check(mcstatus_samples.size() > 1000, $sformatf("only %0d STATUS reads", mcstatus_samples.size()));
  $display("%0d STATUS reads, %0d aimed, BUF changed %0d times between reads", mcstatus_samples.size(),
           mcstatus_aimed.size(), changes);
  mc_end();
endtask

// Companion: CTRL.MC and an MC_VEC beyond its range have no effect. The same frames run with MC clear
// and then with MC set, TNR_EN set in both.
task automatic test_mc_ignored();
  int width = 256;
  int height = 12;
  msa_cfg_t plain = base_cfg(width, height, 3);
  msa_cfg_t moved;
  msa_frame runs[2][3];
  logic [31:0] value;
  int unsigned clamps;
  if (FRONT) begin
    tb_error("mc_ignored runs on the companion variant only");
    return;
  end
  plain.tnr_en = 1;
  moved = plain;
  moved.mc = 1;
  moved.mc_dx = MSA_MC_DX_W'(200);
  moved.mc_dy = MSA_MC_DY_W'(-40);
  moved.ref_base_b = 32'h0280_0000;
  sink_ready_permille = 950;
  clear_counters();
  clear_events();
  for (int run = 0; run < 2; run++) begin
    msa_cfg_t cfg = run ? moved : plain;
    for (int i = 0; i < 3; i++) begin
      msa_frame f = new($sformatf("%s%0d", run ? "mc" : "plain", i), cfg);
      msa_frame one[$];
      int polled = 0;
      if (run) begin
        f.long_px = runs[0][i].long_px;
        f.short_px = runs[0][i].short_px;
        f.lines = runs[0][i].lines;
        f.vblank = runs[0][i].vblank;
      end else begin
        fill_scene(f, SCENE_NATURAL);
        build_lines(f, slot_for(width), 4, 0);
        f.vblank = 2 * slot_for(width);
      end
      f.predict(FRONT);
      runs[run][i] = f;
      tb_check(f.cfg_err == 0, $sformatf("%s: the model clamps a value in the companion", f.name));
      if (i == 0) write_cfg(cfg);
      one.push_back(f);

      // STATUS through the frame, BUF always 0
      fork
        u_sensor.send_frame_then_blank(f);
        while (longint'(out_beats.size() - out_consumed) < longint'(width) * height) begin
          read_reg(MSA_REG_STATUS, value);
          tb_check(value[8] == 1'b0, $sformatf("%s: STATUS %03h, BUF set in the companion", f.name, value));
          polled += value[1];
        end
      join
      drain(longint'(width) * height, 64);
      void'(check_output(one, FRONT));
      tb_check(polled > 10, $sformatf("%s: only %0d STATUS reads with HEAD_ACTIVE", f.name, polled));
      read_reg(MSA_REG_STATUS, value);
      tb_check(value[8] == 1'b0, $sformatf("%s: STATUS %03h after the frame, BUF set", f.name, value));
      u_apb.read_expect(MSA_REG_MC_VEC, {9'd0, cfg.mc_dy, 7'd0, cfg.mc_dx});
      read_reg(MSA_REG_CTRL, value);
      tb_check(value[9] == cfg.mc, $sformatf("%s: CTRL reads %08h, MC written %0d", f.name, value, cfg.mc));
      expect_events(event_bit(MSA_EV_FRAME_DONE), event_bit(MSA_EV_CFG_ERR));
      read_counter(MSA_CNT_CFG, clamps);
      tb_check(clamps == 0, $sformatf("%s: counter 14 at %0d", f.name, clamps));
    end
  end

  // the frames with MC set against those with MC clear, in the model and at the port
  for (int i = 0; i < 3; i++) begin
    int differ = 0;
    if (runs[0][i].out_start < 0 || runs[1][i].out_start < 0) begin
      tb_error($sformatf("%s or %s has no output frame", runs[0][i].name, runs[1][i].name));
      continue;
    end
    for (int k = 0; k < width * height; k++) begin
      if (runs[1][i].beats[k] !== runs[0][i].beats[k]) differ++;
      if (out_beats[runs[1][i].out_start+k].data !== out_beats[runs[0][i].out_start+k].data) differ++;
    end
    tb_check(differ == 0, $sformatf("%s: %0d pixels differ from %s", runs[1][i].name, differ, runs[0][i].name));
  end
endtask

task automatic run_mc_modes_test(string name);
  case (name)
    "mc_modes": begin
      if (!FRONT) tb_error("mc_modes runs on the front variant only");
      else test_mc_modes();
    end
    "mc_status": test_mc_status();
    "mc_ignored": test_mc_ignored();
    default: tb_error($sformatf("no test named %s", name));
  endcase
endtask
