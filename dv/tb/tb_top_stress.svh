// randomized multi-frame stress

typedef enum int {
  STRESS_CLEAN,
  STRESS_TRUNC,
  STRESS_OVERLONG,
  STRESS_NO_TLAST,
  STRESS_DROP_LONG,
  STRESS_DROP_SHORT,
  STRESS_SWAP,
  STRESS_EXTRA_ROW,
  STRESS_EARLY_SOF,
  STRESS_SOF_MID_LINE,
  STRESS_SINGLE_EXPOSURE,
  STRESS_SOF_ON_SHORT
} stress_fault_e;

typedef enum int {
  STRESS_SINK_STEADY,
  STRESS_SINK_BURSTY,
  STRESS_SINK_SHORT_STALL,
  STRESS_SINK_MEDIUM_STALL,
  STRESS_SINK_OVERFLOW
} stress_sink_e;

class stress_plan;
  stress_fault_e fault = STRESS_CLEAN;
  stress_sink_e sink = STRESS_SINK_STEADY;
  int unsigned permille = 1000;
  int stall_line;
  int stall_clocks;
  bit q_before;
  bit q_during;
  int q_line;
  bit aimed;
  bit hold;
  logic [31:0] inject;
  int aimed_offset;
  logic [12:0] aimed_addr;
  logic [31:0] aimed_data;
  bit aimed_in_commit;
  msa_cfg_t without_aim;
  msa_cfg_t with_aim;
endclass

int stress_faults[stress_fault_e];
int stress_sinks[stress_sink_e];

// write only the registers that differ between two pending sets
task automatic stress_write_changes(msa_cfg_t from, msa_cfg_t to);
  int unsigned old_addr[$];
  int unsigned old_data[$];
  int unsigned new_addr[$];
  int unsigned new_data[$];
  cfg_regs(from, old_addr, old_data);
  cfg_regs(to, new_addr, new_data);
  foreach (new_addr[i]) if (new_data[i] != old_data[i]) u_apb.write(13'(new_addr[i]), new_data[i]);
endtask

function automatic int stress_slot(int width, stress_plan plan);
  if (plan.sink == STRESS_SINK_BURSTY) return 2 * width + 96;
  return (width * 1250) / int'(plan.permille) + 96;
endfunction

// configuration with the edges of the register ranges drawn more often
function automatic msa_cfg_t stress_cfg();
  msa_cfg_t cfg;
  int width;
  int height;
  int top;
  case (stim_range(0, 11))
    0, 1: width = 8;
    2: width = 3840;
    3: width = 16;
    default: width = 8 * stim_range(3, 32);
  endcase
  if (width == 3840) height = stim_range(3, 6);
  else if (width <= 16) height = stim_range(3, 60);
  else height = stim_range(3, 36);
  cfg = random_cfg(FRONT, width, width, height, height);
  top = (height - 1 < 32) ? height - 1 : 32;
  case (stim_range(0, 5))
    0: cfg.stagger = 6'(top);
    1: cfg.stagger = 6'd1;
    default: ;
  endcase
  if (stim_range(0, 7) == 0) cfg.stagger = 6'(stim_range(33, 63));
  return cfg;
endfunction

function automatic stress_plan stress_draw_plan(int index, bit allow_q);
  stress_plan plan = new();
  int pick = stim_range(0, 99);
  if (pick < 45) plan.fault = STRESS_CLEAN;
  else plan.fault = stress_fault_e'(stim_range(1, 11));
  pick = stim_range(0, 99);
  if (pick < 55) plan.sink = STRESS_SINK_STEADY;
  else if (pick < 72) plan.sink = STRESS_SINK_BURSTY;
  else if (pick < 84) plan.sink = STRESS_SINK_SHORT_STALL;
  else if (pick < 93) plan.sink = STRESS_SINK_MEDIUM_STALL;
  else plan.sink = STRESS_SINK_OVERFLOW;
  case (stim_range(0, 3))
    0: plan.permille = 1000;
    1: plan.permille = 900;
    2: plan.permille = 600;
    default: plan.permille = 350;
  endcase
  if (plan.sink != STRESS_SINK_STEADY) plan.permille = 1000;
  plan.q_before = allow_q && index != 0 && stim_range(0, 5) == 0;
  plan.q_during = allow_q && stim_range(0, 5) == 0;
  plan.aimed = index != 0 && stim_range(0, 4) == 0;
  plan.aimed_offset = stim_range(0, 2) - 1;
  plan.hold = index != 0 && !plan.aimed && stim_range(0, 7) == 0;
  // single-bit errors are corrected, so the frames still match the model
  if (stim_range(0, 4) == 0) plan.inject = (stim_range(0, 1) == 0) ? 32'h1 : 32'h4;
  case (stim_range(0, 4))
    4: plan.aimed_addr = MSA_REG_CTRL;
    0: begin
      plan.aimed_addr = MSA_REG_RATIO;
      plan.aimed_data = 32'(random_ratio());
    end
    1: begin
      plan.aimed_addr = MSA_REG_BLACK_LEVEL01;
      plan.aimed_data = 32'(stim_range(0, 2000)) << 16;
      plan.aimed_data |= 32'(stim_range(0, 2000));
    end
    2: begin
      plan.aimed_addr = MSA_REG_CLIP_LO;
      plan.aimed_data = 32'(stim_range(0, 65535));
    end
    default: begin
      plan.aimed_addr = MSA_REG_DEC_SEG0 + 13'h4;
      plan.aimed_data = 32'(stim_range(0, 4000));
    end
  endcase
  return plan;
endfunction

// a line for a length fault, long in forced linear mode where short lines are not checked
function automatic int stress_fault_line(msa_frame f);
  int index;
  do index = stim_range(0, f.lines.size() - 1);
  while (f.cfg.linear_force && f.lines[index].short_exp && index != 0);
  return index;
endfunction

// where an early start of frame cuts the lines, so that a legal line is still missing
function automatic int stress_cut_line(msa_frame f);
  int last = f.lines.size() - 1;
  if (f.cfg.linear_force) while (last > 1 && f.lines[last].short_exp) last--;
  return stim_range(1, last);
endfunction

// the frame of a plan, its lines changed by the fault, with the outcome the specification gives
function automatic msa_frame stress_frame(string name, msa_cfg_t pending, stress_plan plan);
  msa_frame f;
  int slot;
  int index;
  int beats;
  msa_line_t line;
  f = new(name, pending);
  fill_scene(f, msa_scene_e'(stim_range(0, 4)));
  slot = stress_slot(f.width, plan);
  beats = f.width / 4;
  build_lines(f, slot, 4, plan.fault == STRESS_SINGLE_EXPOSURE);
  f.vblank = (stim_range(0, 1) == 0) ? stim_range(8, 64) : stim_range(slot, 3 * slot);
  f.expect_kind = f.cfg.enable ? EXPECT_GOOD : EXPECT_NONE;
  case (plan.fault)
    STRESS_TRUNC: begin
      index = stress_fault_line(f);
      f.lines[index].beats = stim_range(1, beats - 1);
      f.expect_kind = EXPECT_BAD;
    end
    STRESS_OVERLONG: begin
      index = stress_fault_line(f);
      f.lines[index].beats += stim_range(1, 4);
      f.expect_kind = EXPECT_BAD;
    end
    STRESS_NO_TLAST: begin
      index = stress_fault_line(f);
      f.lines[index].tlast = 0;
      f.expect_kind = EXPECT_BAD;
    end
    STRESS_DROP_LONG: begin
      index = stim_range(1, f.height - 1);
      f.drop_line(0, index);
      // With short lines ignored nothing shows the gap before the frame ends, so the long lines
      // after it stand one row higher.
      if (f.cfg.linear_force)
        foreach (f.lines[k]) if (!f.lines[k].short_exp && f.lines[k].row > index) f.lines[k].row--;
      f.expect_kind = EXPECT_BAD;
    end
    STRESS_DROP_SHORT: begin
      // Forced linear mode discards short lines without error. A line lost in the short-only
      // tail leaves a legal prefix, so the short lines after it stand one row higher.
      index = stim_range(0, f.height - 1);
      f.drop_line(1, index);
      if (index == 0) f.linear = 1;
      if (!f.cfg.linear_force && index >= f.height - int'(f.cfg.stagger))
        foreach (f.lines[k]) if (f.lines[k].short_exp && f.lines[k].row > index) f.lines[k].row--;
      if (!f.cfg.linear_force) f.expect_kind = EXPECT_BAD;
    end
    STRESS_SWAP: begin
      // every exchange of a long and a short neighbour breaks the order
      do index = stim_range(1, f.lines.size() - 2);
      while (f.lines[index].short_exp == f.lines[index+1].short_exp);
      line = f.lines[index];
      // long row S ahead of short row 0 enters linear mode until the short line breaks it
      if (line.short_exp && line.row == 0 && !f.cfg.linear_force) f.linear = 1;
      f.lines[index].short_exp = f.lines[index+1].short_exp;
      f.lines[index].row = f.lines[index+1].row;
      f.lines[index+1].short_exp = line.short_exp;
      f.lines[index+1].row = line.row;
      if (!f.cfg.linear_force) f.expect_kind = EXPECT_BAD;
    end
    STRESS_EXTRA_ROW: begin
      line = f.lines[f.lines.size()-1];
      line.short_exp = stim_range(0, 1);
      line.gap = stim_range(4, slot);
      f.lines.push_back(line);
      f.expect_kind = EXPECT_GOOD_OR_BAD;
    end
    STRESS_EARLY_SOF: begin
      index = stress_cut_line(f);
      while (f.lines.size() > index) void'(f.lines.pop_back());
      f.vblank = stim_range(0, 30);
      f.expect_kind = EXPECT_BAD;
    end
    STRESS_SOF_MID_LINE: begin
      index = stress_cut_line(f);
      while (f.lines.size() > index) void'(f.lines.pop_back());
      f.lines[index-1].beats = (beats > 2) ? stim_range(1, beats - 1) : 1;
      f.lines[index-1].tlast = 0;
      f.vblank = 0;
      f.expect_kind = EXPECT_BAD;
    end
    STRESS_SINGLE_EXPOSURE: f.linear = 1;
    STRESS_SOF_ON_SHORT: begin
      // the start-of-frame line is long row 0 whatever TUSER[1] says, so it carries long row 0
      for (int col = 0; col < f.width; col++) f.short_px[col] = f.long_px[col];
      f.lines[0].short_exp = 1;
    end
    default: ;
  endcase
  if (!f.cfg.enable) f.expect_kind = EXPECT_NONE;
  else if (f.expect_kind == EXPECT_GOOD && plan.sink == STRESS_SINK_MEDIUM_STALL) f.expect_kind = EXPECT_GOOD_OR_BAD;
  else if (plan.sink == STRESS_SINK_OVERFLOW) f.expect_kind = EXPECT_BAD;
  return f;
endfunction

// reads of registers that change nothing, between the writes of a frame
task automatic stress_apb_reads(int count);
  for (int n = 0; n < count; n++) begin
    logic [31:0] data;
    case (stim_range(0, 4))
      0: u_apb.read_expect(MSA_REG_ID, FRONT ? MSA_ID_FRONT : MSA_ID_COMPANION);
      1: u_apb.read(MSA_REG_STATUS, data);
      2: u_apb.read(MSA_REG_EVENT, data);
      3: u_apb.read(MSA_REG_IRQ_STATUS, data);
      default: u_apb.read(MSA_REG_CNT0 + 13'(4 * stim_range(0, MSA_NUM_COUNTERS - 1)), data);
    endcase
  end
endtask

// backpressure of one frame, from its start of frame until the sensor has sent it
task automatic stress_sink(stress_plan plan, int unsigned first_line, int slot, ref bit sending_frame);
  sink_ready_permille = plan.permille;
  case (plan.sink)
    STRESS_SINK_BURSTY: begin
      while (sending_frame) begin
        repeat (stream("sink stalls").urange(20, 200)) if (sending_frame) @(posedge aclk);
        sink_stall = 1;
        repeat (stream("sink stalls").urange(1, 40)) @(posedge aclk);
        sink_stall = 0;
      end
    end
    STRESS_SINK_SHORT_STALL, STRESS_SINK_MEDIUM_STALL: begin
      while (sending_frame && u_sensor.lines_sent < first_line + plan.stall_line) @(posedge aclk);
      if (sending_frame) begin
        sink_stall = 1;
        repeat (plan.stall_clocks) @(posedge aclk);
        sink_stall = 0;
      end
    end
    STRESS_SINK_OVERFLOW: begin
      sink_stall = 1;
      while (sending_frame) @(posedge aclk);
    end
    default: ;
  endcase
endtask

task automatic stress_q_during(stress_plan plan, int unsigned first_line, ref bit sending_frame);
  bit accepted;
  while (sending_frame && u_sensor.lines_sent < first_line + plan.q_line) @(posedge aclk);
  if (!sending_frame) return;
  q_request(accepted);
  tb_check(!accepted, $sformatf("quiescence request at line %0d of a frame was accepted", plan.q_line));
  q_exit();
endtask

// the sensor sends frames back to back; the pending set of each next frame is written after the
// start of frame of the one before it
task automatic test_stress_stream();
  int count;
  msa_frame frames[$];
  stress_plan plans[$];
  msa_cfg_t pendings[$];
  msa_cfg_t written;
  int bad = 0;
  int maybe = 0;
  int good = 0;
  int overflow_stalls = 0;
  int truncs = 0;
  int longs = 0;
  int faults = 0;
  int stalls = 0;
  int widest = 8;
  longint expected_beats = 0;
  if (!$value$plusargs("frames=%d", count)) count = 12;
  sensor_gap_permille = 20;

  // plans and configurations
  for (int i = 0; i < count; i++) begin
    stress_plan plan = stress_draw_plan(i, 1);
    msa_cfg_t cfg = stress_cfg();
    int top;
    if (stim_range(0, 9) == 0) cfg.enable = 0;
    if (plan.sink == STRESS_SINK_OVERFLOW) begin
      // Far more long lines arrive while the sink is stalled than the stagger buffer, the line
      // buffers and the output FIFO hold together.
      cfg.width = 12'(8 * stim_range(8, 16));
      cfg.height = 12'(stim_range(64, 80));
      cfg.enable = 1;
      plan.fault = STRESS_CLEAN;
    end
    if (plan.sink == STRESS_SINK_SHORT_STALL && cfg.stagger > 24) cfg.stagger = 6'(stim_range(1, 24));
    if (plan.fault == STRESS_SWAP && cfg.height < 3) plan.fault = STRESS_CLEAN;
    top = (int'(cfg.height) - 1 < 32) ? int'(cfg.height) - 1 : 32;
    if (plan.fault == STRESS_SINGLE_EXPOSURE && cfg.stagger > top) cfg.stagger = 6'(top);
    if (plan.fault == STRESS_DROP_SHORT && stim_range(0, 1) == 0) begin
      // a lost line of the short-only tail leaves a legal prefix that only the watchdog sees
      bit clamped;
      msa_cfg_t probe = msa_model_commit(cfg, clamped);
      cfg.line_gap_max = 20'(3 * stress_slot(int'(probe.width), plan) / 2);
    end
    // the last frame has no start of frame behind it to end an unfinished input frame
    if (i == count - 1) begin
      plan.fault = STRESS_CLEAN;
      plan.sink = STRESS_SINK_STEADY;
      cfg.enable = 1;
    end
    // requests during a frame committed with ENABLE 0 are left to stress_q_disabled
    if (!cfg.enable) plan.q_during = 0;
    if (i != 0 && plans[i-1].aimed) plan.hold = 0;
    if (plan.hold) plan.sink = STRESS_SINK_STEADY;
    if (i != 0 && plan.aimed && plan.aimed_addr == MSA_REG_CTRL) begin
      // ENABLE cleared, or LINEAR or MOTION changed, in the clock of the commit
      bit [4:0] ctrl = {cfg.motion_en, cfg.stats_en, cfg.tnr_en, cfg.linear_force, 1'b1};
      int flip;
      cfg.enable = 1;
      plan.fault = STRESS_CLEAN;
      plan.sink = STRESS_SINK_STEADY;
      plan.q_during = 0;
      flip = stim_range(0, 2) == 0 ? 0 : stim_range(0, 1) == 0 ? 1 : 4;
      ctrl[flip] = ~ctrl[flip];
      plan.aimed_data = 32'(ctrl);
    end
    if (i != 0 && plan.aimed) begin
      plan.without_aim = cfg;
      plan.with_aim = msa_model_reg_write(cfg, plan.aimed_addr, plan.aimed_data);
    end
    plan.stall_clocks = (plan.sink == STRESS_SINK_SHORT_STALL) ? stim_range(1, 2 * stress_slot(int'(cfg.width), plan))
                        : stim_range(3 * stress_slot(int'(cfg.width), plan), 12 * stress_slot(int'(cfg.width), plan));
    plans.push_back(plan);
    pendings.push_back(cfg);
  end
  foreach (plans[i]) begin
    // under SHADOW.HOLD the frame reuses the frame set of the one before
    msa_frame f = stress_frame($sformatf("stress%0d", i), plans[i].hold ? frames[i-1].pending : pendings[i], plans[i]);
    plans[i].stall_line = stim_range(0, f.lines.size() - 1);
    plans[i].q_line = stim_range(1, f.lines.size());
    if (plans[i].q_line >= f.lines.size() || !f.cfg.enable) plans[i].q_during = 0;
    if (i > 0 && plans[i-1].fault == STRESS_SOF_MID_LINE) f.lines[0].gap = 0;
    if (plans[i].aimed) f.lines[0].gap = 0;
    if (f.width > widest) widest = f.width;
    frames.push_back(f);
    stress_faults[plans[i].fault]++;
    stress_sinks[plans[i].sink]++;
    $display("%s: %0dx%0d stagger %0d ratio %04h enable %0d linear %0d, fault %s, sink %s at %0d per mille%s%s%s%s%s",
             f.name, f.width, f.height, f.cfg.stagger, f.cfg.ratio, f.cfg.enable, f.cfg.linear_force,
             plans[i].fault.name(), plans[i].sink.name(), plans[i].permille, plans[i].q_before ? ", Q before" : "",
             plans[i].q_during ? ", Q during" : "", plans[i].aimed ? ", write aimed at the commit" : "",
             plans[i].hold ? ", SHADOW.HOLD" : "", plans[i].inject != 0 ? ", ECC single error armed" : "");
  end

  // The next frame may start early only where it leaves the stagger buffer room: the frame
  // before must have entered the pipeline, and the specification drops it whole otherwise.
  for (int i = 0; i + 1 < count; i++) begin
    msa_frame f = frames[i];
    msa_frame next = frames[i+1];
    int row_time = (plans[i].sink == STRESS_SINK_BURSTY ? 2 * f.width : (f.width * 1000) / int'(plans[i].permille)) + 40;
    int tail = (int'(f.cfg.stagger) + 3) * row_time + 600;
    bit cut = plans[i].fault == STRESS_EARLY_SOF || plans[i].fault == STRESS_SOF_MID_LINE;
    bit next_cut = plans[i+1].fault == STRESS_EARLY_SOF || plans[i+1].fault == STRESS_SOF_MID_LINE;
    bit short_ok;
    if (plans[i].sink == STRESS_SINK_SHORT_STALL || plans[i].sink == STRESS_SINK_MEDIUM_STALL)
      tail += plans[i].stall_clocks;
    short_ok = f.cfg.enable && next.cfg.enable && !next_cut && plans[i].sink != STRESS_SINK_OVERFLOW &&
               int'(f.cfg.stagger) + int'(next.cfg.stagger) <= 24 && stress_slot(next.width, plans[i+1]) >= row_time &&
               next.height + int'(next.cfg.stagger) >= int'(f.cfg.stagger) + 4;
    plans[i+1].q_before &= f.expect_kind == EXPECT_GOOD && (plans[i].fault == STRESS_CLEAN ||
                           plans[i].fault == STRESS_SINGLE_EXPOSURE || plans[i].fault == STRESS_SOF_ON_SHORT);
    if (cut) continue;
    if (!short_ok && f.vblank < tail) f.vblank = tail;
    if (plans[i].sink == STRESS_SINK_OVERFLOW) f.vblank = tail + 2000;
  end
  plans[0].q_before = 0;

  written = msa_model_default_cfg();
  stress_write_changes(written, pendings[0]);
  written = pendings[0];
  for (int i = 0; i < count; i++) begin
    msa_frame f = frames[i];
    stress_plan plan = plans[i];
    int unsigned first_line;
    bit sending_frame;
    int sofs;
    longint landed = -1;

    // quiescence between frames: the output has ended, so the request is accepted
    if (plan.q_before) begin
      bit accepted;
      drain(expected_beats, 8 * widest + 2000);
      q_request(accepted);
      tb_check(accepted, $sformatf("quiescence request before %s, with the output drained, was denied", f.name));
      if (accepted) begin
        repeat (stim_range(10, 400)) @(posedge aclk);
        tb_check(s_tready === 1'b0, "TREADY high while stopped");
      end
      q_exit();
    end

    first_line = u_sensor.lines_sent;
    sofs = in_sof_cycles.size();
    sending_frame = 1;
    if (plan.aimed) begin
      logic [31:0] rdata;
      bit slverr;
      int unsigned old_addr[$];
      int unsigned old_data[$];
      int lead;
      cfg_regs(written, old_addr, old_data);
      // a write of the value already held measures the wait states
      foreach (old_addr[k])
        if (old_addr[k] == plan.aimed_addr) u_apb.transfer(1, plan.aimed_addr, old_data[k], 4'hF, rdata, slverr);
      lead = plan.aimed_offset - int'(u_apb.last_wait_states);
      @(posedge aclk);
      fork
        begin
          repeat ((lead < 0) ? -lead : 0) @(posedge aclk);
          u_sensor.send_frame(f);
          sending_frame = 0;
          u_sensor.idle(f.vblank);
        end
        begin
          repeat ((lead > 0) ? lead : 0) @(posedge aclk);
          u_apb.transfer(1, plan.aimed_addr, plan.aimed_data, 4'hF, rdata, slverr, 1);
          landed = longint'(cycle);
          tb_check(!slverr, "aimed write ended with PSLVERR");
        end
        stress_sink(plan, first_line, stress_slot(f.width, plan), sending_frame);
        if (plan.q_during) stress_q_during(plan, first_line, sending_frame);
      join
      plan.aimed_in_commit = landed < longint'(in_sof_cycles[sofs]);
      f.pending = plan.aimed_in_commit ? plan.with_aim : plan.without_aim;
      f.cfg = msa_model_commit(f.pending, f.cfg_err);
      f.cfg_err &= f.pending.enable;
      if (plan.fault != STRESS_SINGLE_EXPOSURE) f.linear = f.cfg.linear_force;
      if (!f.cfg.enable) f.expect_kind = EXPECT_NONE;
      $display("%s: aimed write of %03h landed %0d clocks from the start-of-frame clock, %s the commit", f.name,
               plan.aimed_addr, landed - longint'(in_sof_cycles[sofs]), plan.aimed_in_commit ? "in" : "not in");
      written = plan.with_aim;
      if (plan.inject != 0) u_apb.write(MSA_REG_ECC_INJECT, plan.inject);
      if (i + 1 < count) begin
        stress_write_changes(written, pendings[i+1]);
        written = pendings[i+1];
      end
    end else begin
      fork
        begin
          u_sensor.send_frame(f);
          sending_frame = 0;
          u_sensor.idle(f.vblank);
        end
        begin
          while (in_sof_cycles.size() == sofs && sending_frame) @(posedge aclk);
          if (plan.hold) u_apb.write(MSA_REG_SHADOW, 32'h0);
          if (plan.inject != 0) u_apb.write(MSA_REG_ECC_INJECT, plan.inject);
          if (i + 1 < count) begin
            stress_write_changes(written, plans[i+1].aimed ? plans[i+1].without_aim : pendings[i+1]);
            written = plans[i+1].aimed ? plans[i+1].without_aim : pendings[i+1];
            if (plans[i+1].hold) u_apb.write(MSA_REG_SHADOW, 32'h1);
          end
          stress_apb_reads(stim_range(0, 3));
        end
        stress_sink(plan, first_line, stress_slot(f.width, plan), sending_frame);
        if (plan.q_during) stress_q_during(plan, first_line, sending_frame);
      join
    end
    sink_stall = 0;
    if (plan.sink == STRESS_SINK_OVERFLOW) sink_ready_permille = 1000;
    if (f.expect_kind == EXPECT_GOOD) expected_beats += f.width * f.height;
  end
  sink_ready_permille = 1000;

  foreach (frames[i]) begin
    frames[i].predict(FRONT);
    case (frames[i].expect_kind)
      EXPECT_GOOD: good++;
      EXPECT_BAD: bad++;
      EXPECT_GOOD_OR_BAD: maybe++;
      default: ;
    endcase
    if (plans[i].sink == STRESS_SINK_OVERFLOW) overflow_stalls++;
    if (plans[i].sink != STRESS_SINK_STEADY) stalls++;
    if (frames[i].cfg.enable && plans[i].fault != STRESS_CLEAN && plans[i].fault != STRESS_SINGLE_EXPOSURE &&
        plans[i].fault != STRESS_SOF_ON_SHORT)
      faults++;
    if (frames[i].cfg.enable && plans[i].fault == STRESS_TRUNC) truncs++;
    if (frames[i].cfg.enable && (plans[i].fault == STRESS_OVERLONG || plans[i].fault == STRESS_NO_TLAST)) longs++;
  end
  drain(good_beats(frames), 8 * widest + 4000);
  void'(check_output(frames, FRONT));
  $display("stress: %0d frames, %0d good, %0d bad, %0d good or bad, %0d with a fault, %0d with stalls", count, good,
           bad, maybe, faults, stalls);
  foreach (stress_faults[kind]) $display("stress: %0d frames with %s", stress_faults[kind], kind.name());
  foreach (stress_sinks[kind]) $display("stress: %0d frames with %s", stress_sinks[kind], kind.name());
  expect_counter(MSA_CNT_BAD_FRAME, bad, bad + maybe);
  expect_counter(MSA_CNT_FRAME, good, count);
  expect_counter(MSA_CNT_OVERFLOW, overflow_stalls);
  if (faults == 0 && stalls == 0) expect_counter(MSA_CNT_OVERFLOW, 0, 0);
  expect_counter(MSA_CNT_TRUNC, truncs);
  expect_counter(MSA_CNT_STG_DED, 0, 0);
  expect_counter(MSA_CNT_LBUF_DED, 0, 0);
  expect_counter(MSA_CNT_LONG, longs);
  tb_check(in_lost == 0, $sformatf("%0d input beats lost", in_lost));
endtask

// each reset alone at a random point of a frame, then clean frames
task automatic test_stress_reset();
  int rounds;
  msa_frame frames[$];
  msa_cfg_t written = msa_model_default_cfg();
  if (!$value$plusargs("rounds=%d", rounds)) rounds = 6;
  sensor_gap_permille = 20;
  for (int n = 0; n < rounds; n++) begin
    bit core = stim_range(0, 1);
    stress_plan plan = new();
    msa_cfg_t cfg = stress_cfg();
    msa_frame earlier;
    msa_frame hit;
    msa_frame after;
    int trigger_line;
    int trigger_delay;
    int hold = stim_range(4, 20);
    int unsigned first_line;
    if (cfg.width > 512) cfg.width = 12'(8 * stim_range(1, 64));
    cfg.enable = 1;
    plan.permille = (stim_range(0, 1) == 0) ? 1000 : 700;
    earlier = stress_frame($sformatf("reset%0d_before", n), cfg, plan);
    // the frame before is out before the reset can reach it
    earlier.vblank = (int'(earlier.cfg.stagger) + 3) * ((earlier.width * 1000) / int'(plan.permille) + 40) + 600;
    hit = stress_frame($sformatf("reset%0d_%s", n, core ? "core" : "apb"), cfg, plan);
    after = stress_frame($sformatf("reset%0d_after", n), stress_cfg(), plan);
    trigger_line = stim_range(0, hit.lines.size() - 1);
    trigger_delay = stim_range(0, stress_slot(hit.width, plan));
    hit.expect_kind = core ? EXPECT_CUT : EXPECT_GOOD;
    sink_ready_permille = plan.permille;

    stress_write_changes(written, cfg);
    written = cfg;
    u_sensor.send_frame_then_blank(earlier);
    frames.push_back(earlier);

    first_line = u_sensor.lines_sent;
    fork
      u_sensor.send_frame_then_blank(hit);
      begin
        logic [31:0] data;
        bit slverr;
        while (u_sensor.lines_sent < first_line + trigger_line + 1) @(posedge aclk);
        repeat (trigger_delay) @(posedge aclk);
        $display("%s: %s reset for %0d clocks at line %0d, %0d clocks in, cycle %0d", hit.name, core ? "core" : "APB",
                 hold, trigger_line, trigger_delay, cycle);
        if (core) begin
          aresetn <= 1'b0;
          repeat (hold) @(posedge aclk);
          if (hold >= 6) begin
            u_apb.transfer(0, MSA_REG_STATUS, 0, 0, data, slverr);
            tb_check(slverr && data === 32'h0, "STATUS read during the core reset did not end with PSLVERR");
          end
          aresetn <= 1'b1;
          repeat (2) @(posedge aclk);
          u_apb.transfer(0, MSA_REG_STATUS, 0, 0, data, slverr, 1);
          tb_check(!slverr, "STATUS read in the first clock after the core reset ended with PSLVERR");
        end else begin
          presetn <= 1'b0;
          repeat (hold) @(posedge aclk);
          presetn <= 1'b1;
          repeat (2) @(posedge aclk);
          u_apb.transfer(0, MSA_REG_CTRL, 0, 0, data, slverr, 1);
          tb_check(!slverr && data === 32'h0,
                   $sformatf("CTRL read in the first clock after the APB reset: %08h, PSLVERR %0d", data, slverr));
          written = msa_model_default_cfg();
        end
      end
    join
    frames.push_back(hit);

    // the register reset leaves ENABLE 0, so a frame sent before the rewrite is dropped
    if (!core) begin
      msa_frame dropped = stress_frame($sformatf("reset%0d_dropped", n), cfg, plan);
      dropped.expect_kind = EXPECT_NONE;
      u_sensor.send_frame_then_blank(dropped);
      frames.push_back(dropped);
    end

    // quiescence after a core reset, then the next frame on a fresh configuration
    if (core && stim_range(0, 1) == 0) begin
      bit accepted;
      drain(0, 8 * 512 + 3000);
      q_request(accepted);
      tb_check(accepted, $sformatf("quiescence request after %s was denied", hit.name));
      repeat (stim_range(10, 200)) @(posedge aclk);
      q_exit();
    end
    stress_write_changes(written, after.pending);
    written = after.pending;
    u_sensor.send_frame_then_blank(after);
    frames.push_back(after);
    drain(0, 8 * 512 + 3000);
  end
  foreach (frames[i]) frames[i].predict(FRONT);
  drain(0, 3000);
  void'(check_output(frames, FRONT));
endtask

// temporal filter over changing configurations, memory timing, AXI errors, bad frames and the Q-channel

typedef enum int {
  STRESS_MEM_FAST,
  STRESS_MEM_TYPICAL,
  STRESS_MEM_CONSTANT,
  STRESS_MEM_SLOW_READS,
  STRESS_MEM_SLOW_WRITES,
  STRESS_MEM_SPREAD
} stress_mem_e;

function automatic void stress_mem_latency(stress_mem_e mode, output int read_min, output int read_max,
                                           output int write_min, output int write_max);
  case (mode)
    STRESS_MEM_FAST: {read_min, read_max, write_min, write_max} = {32'd1, 32'd4, 32'd1, 32'd4};
    STRESS_MEM_CONSTANT: {read_min, read_max, write_min, write_max} = {32'd1000, 32'd1000, 32'd1000, 32'd1000};
    STRESS_MEM_SLOW_READS: {read_min, read_max, write_min, write_max} = {32'd2000, 32'd5000, 32'd50, 32'd300};
    STRESS_MEM_SLOW_WRITES: {read_min, read_max, write_min, write_max} = {32'd50, 32'd300, 32'd3000, 32'd6000};
    STRESS_MEM_SPREAD: {read_min, read_max, write_min, write_max} = {32'd1, 32'd2000, 32'd1, 32'd2000};
    default: {read_min, read_max, write_min, write_max} = {32'd50, 32'd1000, 32'd50, 32'd1000};
  endcase
endfunction

// line slot that the head can keep up with: reads run at most LA_MAX + 1 bursts and two rows
// ahead, and writes WR_MAX bursts, each over its longest latency
function automatic int stress_tnr_slot(msa_cfg_t cfg, stress_mem_e mode, int unsigned permille, bit filters);
  int read_min;
  int read_max;
  int write_min;
  int write_max;
  int burst_pixels = (int'(cfg.width) < 128) ? int'(cfg.width) : 128;
  int row_bursts = (int'(cfg.width) + 127) / 128;
  int reads = (cfg.la_max == 0 ? 1 : int'(cfg.la_max)) + 1;
  int writes = (cfg.wr_max == 0 ? 1 : int'(cfg.wr_max));
  real rate = 1.0;
  stress_mem_latency(mode, read_min, read_max, write_min, write_max);
  if (reads > 2 * row_bursts) reads = 2 * row_bursts;
  if (writes > 4) writes = 4;
  if (filters && real'(reads * burst_pixels) / real'(read_max + 64) < rate)
    rate = real'(reads * burst_pixels) / real'(read_max + 64);
  if (cfg.tnr_en && real'(writes * burst_pixels) / real'(write_max + 64) < rate)
    rate = real'(writes * burst_pixels) / real'(write_max + 64);
  rate = rate * real'(permille) / 1000.0 / 2.0;
  return int'(real'(cfg.width) / rate) + 800;
endfunction

function automatic msa_cfg_t stress_tnr_geometry(msa_cfg_t cfg);
  int width;
  int height;
  int top;
  case (stim_range(0, 11))
    0: width = 8;
    1: width = 120;
    2: width = 128;
    3: width = 136;
    4: width = 3840;
    5: width = 16;
    default: width = 8 * stim_range(3, 48);
  endcase
  height = (width == 3840) ? 3 : stim_range(3, 20);
  top = (height - 1 < 32) ? height - 1 : 32;
  cfg.width = 12'(width);
  cfg.height = 12'(height);
  cfg.stagger = 6'(stim_range(1, top));
  cfg.ref_stride = 24'(((2 * width + 255) / 256) * 256 + 256 * stim_range(0, 3));
  return cfg;
endfunction

task automatic test_stress_tnr();
  int count;
  msa_cfg_t cfg;
  msa_cfg_t written = msa_model_default_cfg();
  int read_errors = 0;
  int write_errors = 0;
  int filtering = 0;
  int seen_read_errors = 0;
  int seen_write_errors = 0;
  int resets = 0;
  if (!FRONT) begin
    tb_error("the temporal filter stress runs on the front variant only");
    return;
  end
  if (!$value$plusargs("frames=%d", count)) count = 12;
  sensor_gap_permille = 20;
  tnr_begin();
  cfg = stress_tnr_geometry(tnr_cfg(64, 8, 2));
  if (cfg.width == 3840) cfg = stress_tnr_geometry(cfg);
  for (int i = 0; i < count; i++) begin
    msa_cfg_t frame_cfg;
    msa_tnr_frame f;
    msa_model_ref_state_t probe = tnr_state;
    stress_mem_e mode = stress_mem_e'(stim_range(0, 5));
    int unsigned permille = (stim_range(0, 2) == 0) ? 1000 : (stim_range(0, 1) == 0) ? 950 : 700;
    int read_min;
    int read_max;
    int write_min;
    int write_max;
    bit filters;
    bit bad = 0;
    bit core_reset;
    int slot;
    string scenes[3] = '{"natural", "ramp", "moving"};
    int unsigned first_line;

    // changes of the reference key, and of fields outside it
    case (stim_range(0, 11))
      0, 1: cfg = stress_tnr_geometry(cfg);
      2: cfg.ref_stride = cfg.ref_stride + 24'h100;
      3: cfg.ref_base = 32'h0200_0000 + 32'(256 * stim_range(0, 4095));
      4: begin
        int entry = stim_range(0, 14);
        cfg.refc[entry].shift = 5'(stim_range(2, 14));
      end
      default: ;
    endcase
    if (cfg.width == 3840 && i > 0 && stim_range(0, 1) == 0) cfg = stress_tnr_geometry(cfg);
    cfg.la_max = 4'(stim_range(0, 15));
    cfg.wr_max = 4'(stim_range(0, 15));
    cfg.k_min = 9'(stim_range(0, 192));
    // a K_MAX below 256 keeps every filtered pixel away from the bypass value
    cfg.k_max = (stim_range(0, 2) == 0) ? 9'd256 : 9'(stim_range(1, 255));
    if (cfg.k_max == 9'd256) cfg.k_min = 9'(stim_range(0, 64));
    cfg.tnr_gain.gain = 8'(stim_range(8, 32));
    cfg.ratio = random_ratio();
    cfg.stagger = 6'(stim_range(1, (int'(cfg.height) - 1 < 32) ? int'(cfg.height) - 1 : 32));
    frame_cfg = cfg;
    frame_cfg.tnr_en = (stim_range(0, 7) != 0);
    frame_cfg.enable = (stim_range(0, 11) != 0);
    frame_cfg.linear_force = (stim_range(0, 9) == 0);

    // what the frame should do, from the model's state
    f = new($sformatf("stress_tnr%0d", i), frame_cfg);
    filters = f.cfg.enable ? msa_model_ref_start(probe, f.cfg, 1'b0) : 1'b0;
    slot = stress_tnr_slot(f.cfg, mode, permille, filters);
    // keep the run time of a frame in bounds
    if (longint'(slot) * (f.height + int'(f.cfg.stagger)) > 300000) begin
      mode = STRESS_MEM_FAST;
      slot = stress_tnr_slot(f.cfg, mode, permille, filters);
    end
    tnr_fill(f, scenes[stim_range(0, 2)], i);
    build_lines(f, slot, 4, 0);
    f.vblank = slot;
    f.filter = filters ? FILTER_ALL : FILTER_NONE;
    if (!f.cfg.enable) f.expect_kind = EXPECT_NONE;
    if (f.cfg.enable && stim_range(0, 6) == 0) begin
      int index;
      do index = stress_fault_line(f);
      while (index == 0);
      f.lines[index].beats = stim_range(1, f.width / 4 - 1 > 1 ? f.width / 4 - 1 : 1);
      f.expect_kind = EXPECT_BAD;
      bad = 1;
      if (filters) f.filter = FILTER_UNTIL_BYPASS;
    end else if (f.ref_frame != null) begin
      if (filters && stim_range(0, 3) == 0) begin
        f.ref_frame.read_error_row = stim_range(0, f.height - 1);
        f.ref_frame.read_error_burst = stim_range(0, f.ref_frame.bursts - 1);
        f.filter = FILTER_UNTIL_BYPASS;
        read_errors++;
      end else if (stim_range(0, 4) == 0) begin
        f.ref_frame.write_error_row = stim_range(0, f.height - 1);
        f.ref_frame.write_error_burst = stim_range(0, f.ref_frame.bursts - 1);
        if (filters) f.filter = FILTER_UNTIL_BYPASS;
        write_errors++;
      end
      f.ref_frame.error_resp = (stim_range(0, 1) == 0) ? 2'b10 : 2'b11;
    end
    filtering += filters;
    core_reset = i > 0 && f.cfg.enable && f.expect_kind == EXPECT_GOOD && f.filter != FILTER_UNTIL_BYPASS &&
                 f.ref_frame != null && f.ref_frame.write_error_row < 0 && stim_range(0, 7) == 0;
    if (core_reset) begin
      f.expect_kind = EXPECT_CUT;
      f.cut = 1;
      resets++;
    end

    stress_mem_latency(mode, read_min, read_max, write_min, write_max);
    u_mem.set_latency(read_min, read_max, write_min, write_max);
    u_mem.ready_permille = (stim_range(0, 2) == 0) ? 300 : 900;
    u_mem.beat_permille = (stim_range(0, 2) == 0) ? 400 : 950;
    sink_ready_permille = permille;
    $display("%s: %0dx%0d stagger %0d, TNR_EN %0d ENABLE %0d linear %0d, stride %0h base %0h, LA_MAX %0d WR_MAX %0d, K %0d to %0d, memory %s, sink %0d, %s%s%s%s",
             f.name, f.width, f.height, f.cfg.stagger, f.cfg.tnr_en, f.cfg.enable, f.cfg.linear_force,
             f.cfg.ref_stride, f.cfg.ref_base, f.cfg.la_max, f.cfg.wr_max, f.cfg.k_min, f.cfg.k_max, mode.name(),
             permille, filter_name(f.filter), bad ? ", truncated line" : "",
             (f.ref_frame != null && f.ref_frame.read_error_row >= 0) ? ", read error" : "",
             (f.ref_frame != null && f.ref_frame.write_error_row >= 0) ? ", write error" : "");

    // one frame at a time, with a quiescence request during it now and then
    tnr_prepare(f);
    tnr_enter(f);
    stress_write_changes(written, f.pending);
    written = f.pending;
    axi_forbidden = !(f.cfg.enable && f.cfg.tnr_en);
    first_line = u_sensor.lines_sent;
    if (core_reset) begin
      int trigger_line = stim_range(0, f.lines.size() - 1);
      int trigger_delay = stim_range(0, slot);
      fork
        u_sensor.send_frame_then_blank(f);
        begin
          while (u_sensor.lines_sent < first_line + trigger_line + 1) @(posedge aclk);
          repeat (trigger_delay) @(posedge aclk);
          $display("%s: core reset at line %0d, cycle %0d, %0d pixels out, %0d bursts outstanding", f.name,
                   trigger_line, cycle, out_frame_beats, axi_outstanding);
          aresetn <= 1'b0;
          repeat (stim_range(4, 12)) @(posedge aclk);
          aresetn <= 1'b1;
        end
      join
    end else if (f.cfg.enable && stim_range(0, 4) == 0) begin
      stress_plan plan = new();
      bit sending_frame = 1;
      plan.q_line = stim_range(1, f.lines.size() - 1);
      fork
        begin
          u_sensor.send_frame_then_blank(f);
          sending_frame = 0;
        end
        stress_q_during(plan, first_line, sending_frame);
      join
    end else begin
      u_sensor.send_frame_then_blank(f);
    end
    tnr_wait(f);
    // The memory model opens a frame at the first request to burst 0 that the frame before has
    // already made, which a bad frame that sent nothing never does; every burst has returned here.
    u_mem.current_closed = 1;
    // a bad frame that sent no pixel and did not filter makes no access at all
    if (f.ref_frame != null && !f.ref_frame.started && axi_frames.size() != 0 && axi_frames[0] == f.ref_frame) begin
      tb_check(f.expect_kind != EXPECT_GOOD, $sformatf("%s: no reference access by a good frame", f.name));
      void'(axi_frames.pop_front());
    end

    // An error that returns before the frame's first output beat finds the count of the frame
    // before, so its count of sent pixels is 0.
    if (f.ref_frame != null && out_beats.size() > out_consumed) begin
      if (f.ref_frame.read_error_cycle >= 0 && longint'(out_beats[out_consumed].cycle) >= f.ref_frame.read_error_cycle)
        f.ref_frame.out_at_read_error = 0;
      if (f.ref_frame.write_error_cycle >= 0 && longint'(out_beats[out_consumed].cycle) >= f.ref_frame.write_error_cycle)
        f.ref_frame.out_at_write_error = 0;
    end

    // A write error response stops filtering from the next pixel issued. It may come after the
    // last pixel was issued, which the head can run ahead of the output by at most one row.
    if (f.ref_frame != null && f.ref_frame.write_error_cycle >= 0) begin
      int total = f.width * f.height;
      bit bypass_seen = 0;
      for (int k = out_consumed; k < out_beats.size(); k++)
        if (out_beats[k].data[24+MSA_SIDE_BYPASS]) bypass_seen = 1;
      if (f.filter != FILTER_NONE && !bypass_seen) begin
        tb_check(f.ref_frame.out_at_write_error >= total - f.width,
                 $sformatf("%s: no BYPASS pixel although the write error arrived after %0d of %0d pixels", f.name,
                           f.ref_frame.out_at_write_error, total));
        f.filter = FILTER_ALL;
      end
      // in a frame that does not filter every pixel carries BYPASS, so the timing is not checked
      if (f.filter == FILTER_NONE) begin
        f.ref_frame.write_error_cycle = -1;
        f.ref_frame.write_error_row = -1;
      end
    end

    // REF_VALID after the frame, from the model
    probe = tnr_state;
    if (f.cfg.enable) begin
      msa_model_ref_event(probe, bad, 1'b0, f.ref_frame != null && f.ref_frame.write_errors != 0);
      msa_model_ref_end(probe, !bad);
    end
    f.ref_valid_after = core_reset ? 0 : msa_model_ref_valid(probe);
    if (f.ref_frame != null) begin
      seen_read_errors += f.ref_frame.read_errors;
      seen_write_errors += f.ref_frame.write_errors;
    end
    tnr_finish(f);

    // quiescence between frames, with the tracker empty
    if (stim_range(0, 4) == 0) begin
      bit accepted;
      q_request(accepted);
      tb_check(accepted, $sformatf("quiescence request after %s, with the tracker empty, was denied", f.name));
      if (accepted) tnr_stopped_window();
      q_exit();
    end
  end
  $display("stress: %0d frames, %0d filtering, %0d with a read error, %0d with a write error, %0d cut by a core reset",
           count, filtering, read_errors, write_errors, resets);
  tb_check(seen_read_errors == read_errors, $sformatf("%0d read errors injected, %0d returned", read_errors,
                                                      seen_read_errors));
  expect_counter(MSA_CNT_AXI_RD, seen_read_errors, seen_read_errors);
  expect_counter(MSA_CNT_AXI_WR, seen_write_errors, seen_write_errors);
  // the beats of a frame cut by a core reset are lost or discarded, which the bad-frame count may include
  tnr_end(resets != 0);
endtask

// A frame committed with ENABLE 0 never counts as started, so a request between two of its lines
// is accepted, and its beats lost while stopped raise nothing.
task automatic test_stress_q_disabled();
  msa_frame frames[$];
  msa_cfg_t cfg = base_cfg(64, 16, 4);
  msa_cfg_t off;
  int unsigned base;
  int width = 64;
  int height = 16;
  int stagger = 4;
  int line = 10;
  longint unsigned lost;
  void'($value$plusargs("width=%d", width));
  void'($value$plusargs("height=%d", height));
  void'($value$plusargs("stagger=%d", stagger));
  void'($value$plusargs("line=%d", line));
  off = base_cfg(width, height, stagger);
  off.enable = 0;
  frames.push_back(make_frame("q_enabled", cfg, SCENE_NATURAL));
  frames.push_back(make_frame("q_disabled", off, SCENE_NATURAL));
  frames.push_back(make_frame("q_after_disabled", cfg, SCENE_NATURAL));
  sink_ready_permille = 950;
  send_frames(frames[0:0]);
  drain(frames[0].width * frames[0].height, 2000);
  write_cfg(off);
  clear_events();
  clear_counters();
  base = u_sensor.lines_sent;
  lost = in_lost;
  fork
    u_sensor.send_frame_then_blank(frames[1]);
    begin
      bit accepted;
      // request in the gap after the line's TLAST beat, so that the intake is empty when the
      // synchronized request is decided
      while (u_sensor.lines_sent < base + line) @(posedge aclk);
      do @(posedge aclk); while (!(s_tvalid && s_tlast));
      q_request(accepted);
      tb_check(accepted, "quiescence request between two lines of a frame committed with ENABLE 0 was denied");
      // stay stopped over the next line, so that its beats are lost
      if (accepted) repeat (2 * slot_for(width)) @(posedge aclk);
      q_exit();
    end
  join
  $display("%0d beats of the disabled frame lost while stopped", in_lost - lost);
  tb_check(in_lost != lost, "no beat of the disabled frame was lost, so the case was not exercised");
  write_cfg(cfg);
  send_frames(frames[2:2], 0);
  drain(frames[2].width * frames[2].height, 2000);
  void'(check_output(frames, FRONT));
  expect_events(0, event_bit(MSA_EV_Q_DENY) | event_bit(MSA_EV_FRAME_BAD) | event_bit(MSA_EV_SOF_ERR));
  expect_counter(MSA_CNT_BAD_FRAME, 0, 0);
  expect_counter(MSA_CNT_SOF_ERR, 0, 0);
endtask

// each reset alone while the block is stopped by the Q-channel, then the exit and a clean frame
task automatic test_stress_q_reset();
  msa_frame frames[$];
  msa_cfg_t cfg = base_cfg(64, 16, 4);
  sink_ready_permille = 950;
  for (int n = 0; n < 4; n++) frames.push_back(make_frame($sformatf("q_reset%0d", n), cfg, SCENE_NATURAL));
  send_frames(frames[0:0]);
  drain(frames[0].width * frames[0].height, 2000);
  for (int n = 1; n < 4; n++) begin
    bit core = (n != 2);
    bit accepted;
    q_request(accepted);
    tb_check(accepted, $sformatf("quiescence request before %s was denied", frames[n].name));
    // QACCEPTn and TREADY stay low for as long as QREQn stays low, through the reset
    fork
      begin
        repeat (stim_range(5, 50)) @(posedge aclk);
        if (core) aresetn <= 1'b0;
        else presetn <= 1'b0;
        repeat (stim_range(4, 12)) @(posedge aclk);
        if (core) aresetn <= 1'b1;
        else presetn <= 1'b1;
        repeat (40) @(posedge aclk);
      end
      begin
        int raised = 0;
        int ready = 0;
        longint unsigned first = 0;
        repeat (100) begin
          @(posedge aclk);
          if (qacceptn !== 1'b0 || s_tready !== 1'b0) begin
            if (first == 0) first = cycle;
            raised += (qacceptn !== 1'b0);
            ready += (s_tready !== 1'b0);
          end
          if (aresetn === 1'b1 && presetn === 1'b1 && cycle > first + 60 && first != 0) break;
        end
        tb_check(raised == 0 && ready == 0,
                 $sformatf("%s: with QREQn held low through a %s reset, QACCEPTn high for %0d and TREADY high for %0d clocks from cycle %0d",
                           frames[n].name, core ? "core" : "APB", raised, ready, first));
      end
    join
    $display("%s: %s reset while stopped, qacceptn %b qdeny %b tready %b", frames[n].name, core ? "core" : "APB",
             qacceptn, qdeny, s_tready);
    q_exit();
    // the register reset leaves ENABLE 0
    if (!core) write_cfg(cfg);
    send_frames(frames[n:n], 0);
    drain(frames[n].width * frames[n].height, 2000);
  end
  void'(check_output(frames, FRONT));
  tb_check(in_lost == 0, $sformatf("%0d input beats lost", in_lost));
endtask

// One edge of QREQn and the block's answer, against the decision clock of the Q-channel section:
// the second clock after the edge that samples QREQn. QACCEPTn or QDENY changes at the end of it,
// at the second edge after the sampling edge, and is first sampled at the third. On a rise from the
// stopped state, TREADY follows at that point and QACCEPTn one clock later.
task automatic stress_q_decide(bit rise, output bit accepted, output int decision, output bit beat_in_decision);
  bit tvalid_seen[$];
  int waited = 0;
  @(posedge aclk);
  qreqn <= rise;
  @(posedge aclk);
  // the sampling edge; s_tvalid read here is the value the block samples at this edge
  tvalid_seen.push_back(s_tvalid);
  decision = -1;
  while (decision < 0 && waited < 50) begin
    @(posedge aclk);
    waited++;
    if (!rise && (qacceptn === 1'b0 || qdeny === 1'b1)) decision = waited - 1;
    if (rise && s_tready === 1'b1) decision = waited - 1;
    tvalid_seen.push_back(s_tvalid);
  end
  tb_check(decision >= 0, $sformatf("no answer to a %s QREQn", rise ? "rising" : "falling"));
  if (decision < 0) return;
  beat_in_decision = tvalid_seen[decision];
  accepted = rise || qacceptn === 1'b0;
  tb_check(decision == 2, $sformatf("%s QREQn answered at the %0d-th edge after the sampling edge, expected the second",
                                    rise ? "rising" : "falling", decision));
  if (rise) begin
    @(posedge aclk);
    @(posedge aclk);
    tb_check(qacceptn === 1'b1, "QACCEPTn did not rise one clock after TREADY");
    while (qdeny !== 1'b0 && waited < 100) begin
      @(posedge aclk);
      waited++;
    end
  end else begin
    tb_check(accepted == !beat_in_decision,
             $sformatf("request %s with TVALID %0d in the decision clock", accepted ? "accepted" : "denied",
                       beat_in_decision));
  end
endtask

// Q-channel requests on the edges of a frame: in the clock of the start-of-frame beat, right after
// the last output beat, repeated requests during a frame, and a frame that starts in the clock after
// the exit completes
task automatic test_stress_q_edges();
  msa_frame frames[$];
  msa_cfg_t cfg = base_cfg(64, 16, 4);
  bit accepted;
  int unsigned base;
  sink_ready_permille = 950;
  for (int n = 0; n < 5; n++) begin
    frames.push_back(make_frame($sformatf("q_edge%0d", n), cfg, SCENE_NATURAL));
    frames[n].lines[0].gap = 0;
  end
  write_cfg(cfg);
  foreach (frames[n]) frames[n].predict(FRONT);
  clear_events();

  // the request falls in the clock in which the start-of-frame beat is offered
  fork
    u_sensor.send_frame_then_blank(frames[0]);
    begin
      q_request(accepted);
      tb_check(!accepted, "quiescence request in the clock of the start-of-frame beat was accepted");
      q_exit();
    end
  join
  expect_events(event_bit(MSA_EV_Q_DENY), 0);

  // the clock after the last output beat and the last write response: accepted
  clear_events();
  drain(frames[0].width * frames[0].height, 0);
  while (FRONT && axi_outstanding != 0) @(posedge aclk);
  q_request(accepted);
  tb_check(accepted, "quiescence request right after the last output beat was denied");
  repeat (20) @(posedge aclk);
  q_exit();

  // the next frame starts in the clock after QACCEPTn rises
  u_sensor.send_frame_then_blank(frames[1]);

  // repeated requests during a frame, each denied
  base = u_sensor.lines_sent;
  fork
    u_sensor.send_frame_then_blank(frames[2]);
    begin
      while (u_sensor.lines_sent < base + 3) @(posedge aclk);
      for (int k = 0; k < 6; k++) begin
        q_request(accepted);
        tb_check(!accepted, $sformatf("quiescence request %0d during a frame was accepted", k));
        q_exit();
        repeat (stim_range(0, 40)) @(posedge aclk);
      end
    end
  join
  drain(frames[2].width * frames[2].height, 2000);

  // A request with the output drained, then a start of frame one to four clocks after QREQn
  // falls. The block decides in the second clock after the edge that samples QREQn, and a beat in
  // that clock denies the request; an accepted request stops the block in the frame, which loses
  // beats and is bad.
  for (int lag = 1; lag <= 4; lag++) begin
    msa_frame late = make_frame($sformatf("q_lag%0d", lag), cfg, SCENE_NATURAL);
    longint unsigned lost = in_lost;
    int decision;
    bit beat_in_decision;
    late.lines[0].gap = 0;
    late.predict(FRONT);
    fork
      begin
        repeat (lag) @(posedge aclk);
        u_sensor.send_frame_then_blank(late);
      end
      begin
        stress_q_decide(0, accepted, decision, beat_in_decision);
        if (accepted) begin
          repeat (200) @(posedge aclk);
          stress_q_decide(1, accepted, decision, beat_in_decision);
        end else begin
          q_exit();
        end
      end
    join
    accepted = (in_lost != lost);
    $display("%s: start of frame %0d clocks after QREQn fell, %0d beats lost", late.name, lag, in_lost - lost);
    late.expect_kind = accepted ? EXPECT_BAD : EXPECT_GOOD;
    frames.insert(frames.size() - 2, late);
    drain(accepted ? 0 : late.width * late.height, 3000);
  end
  u_sensor.send_frame_then_blank(frames[frames.size()-2]);
  u_sensor.send_frame_then_blank(frames[frames.size()-1]);
  drain(1024, 2000);
  void'(check_output(frames, FRONT));
endtask

// The line-gap watchdog at its limit: one gap between two line starts of G - 1 to G + 3 clocks
// against LINE_GAP_MAX G. The count reaches G + 1 only when no line starts in that clock, so a gap
// of G + 1 passes and G + 2 is an error.
task automatic test_stress_gap_edge();
  int limit = 40;
  int normal = 30;
  sink_ready_permille = 1000;
  sensor_gap_permille = 0;
  for (int extra = -1; extra <= 3; extra++) begin
    msa_cfg_t cfg = base_cfg(8, 12, 3);
    msa_frame frames[$];
    msa_frame f;
    int index;
    int unsigned gaps;
    bit late = (extra >= 2);
    cfg.line_gap_max = 20'(limit);
    f = make_frame($sformatf("gap_%0d", limit + extra), cfg, SCENE_NATURAL);
    build_lines(f, 0, normal - 2, 0);
    index = stim_range(4, f.lines.size() - 2);
    // a line of two beats, so the start-to-start time is the idle gap plus two
    f.lines[index].gap = limit + extra - 2;
    f.vblank = 400;
    if (late) f.expect_kind = EXPECT_BAD;
    frames.push_back(f);
    write_cfg(cfg);
    clear_counters();
    send_frames(frames, 0);
    drain(late ? 0 : f.width * f.height, 1000);
    void'(check_output(frames, FRONT));
    read_counter(MSA_CNT_GAP, gaps);
    $display("%s: start-to-start time %0d clocks against LINE_GAP_MAX %0d, %0d gap errors", f.name, limit + extra,
             limit, gaps);
    tb_check(gaps == late, $sformatf("%s: %0d gap errors for a time of %0d clocks against LINE_GAP_MAX %0d",
                                     f.name, gaps, limit + extra, limit));
  end
endtask

task automatic run_stress_test(string name);
  case (name)
    "stress_stream": fork test_stress_stream(); join
    "stress_reset": fork test_stress_reset(); join
    "stress_tnr": fork test_stress_tnr(); join
    "stress_q_disabled": fork test_stress_q_disabled(); join
    "stress_q_reset": fork test_stress_q_reset(); join
    "stress_q_edges": fork test_stress_q_edges(); join
    "stress_gap_edge": fork test_stress_gap_edge(); join
    default: tb_error($sformatf("no test named %s", name));
  endcase
endtask

function automatic bit is_stress_test(string name);
  return name.len() > 7 && name.substr(0, 6) == "stress_";
endfunction
