// commits with ENABLE 0 over clamped values: FRAME_START alone, no CFG_ERR, no clamped value counted

typedef struct {
  string    name;
  msa_cfg_t pending;
  int       clamps;
} disabled_case_t;

bit disabled_watching;
int disabled_irq_clocks;
longint disabled_irq_first;

always @(posedge aclk) begin
  if (disabled_watching && irq !== 1'b0) begin
    if (disabled_irq_clocks == 0) disabled_irq_first = longint'(cycle);
    disabled_irq_clocks++;
  end
end

// CTRL 0x18: STATS_EN and MOTION, ENABLE clear
function automatic msa_cfg_t disabled_cfg(int width, int height, int stagger, logic [15:0] ratio);
  msa_cfg_t cfg = base_cfg(width, height, stagger);
  cfg.enable = 0;
  cfg.stats_en = 1;
  cfg.ratio = ratio;
  return cfg;
endfunction

function automatic msa_cfg_t disabled_triple_cfg(int width, int height, int stagger, int stagger_vs,
                                                 logic [15:0] ratio, logic [15:0] ratio_vs);
  msa_cfg_t cfg = triple_base_cfg(width, height, stagger, stagger_vs);
  cfg.enable = 0;
  cfg.stats_en = 1;
  cfg.ratio = ratio;
  cfg.ratio_vs = ratio_vs;
  return cfg;
endfunction

function automatic msa_cfg_t disabled_mc_cfg(msa_cfg_t cfg, int dx, int dy);
  cfg.tnr_en = 1;
  cfg.mc = 1;
  cfg.mc_dx = MSA_MC_DX_W'(dx);
  cfg.mc_dy = MSA_MC_DY_W'(dy);
  return cfg;
endfunction

// the clamped values of every case, as the commit rules give them
function automatic void disabled_cases(ref disabled_case_t cases[$]);
  cases.push_back('{"ratio_low", disabled_cfg(64, 8, 2, 16'h007F), 1});
  cases.push_back('{"ratio_high", disabled_cfg(64, 8, 2, 16'h8001), 1});
  cases.push_back('{"width_odd", disabled_cfg(61, 8, 2, 16'h0800), 1});
  cases.push_back('{"width_low", disabled_cfg(4, 8, 2, 16'h0800), 1});
  cases.push_back('{"width_high", disabled_cfg(4000, 3, 2, 16'h0800), 1});
  cases.push_back('{"height_low", disabled_cfg(64, 2, 1, 16'h0800), 1});
  cases.push_back('{"stagger_low", disabled_cfg(64, 8, 0, 16'h0800), 1});
  cases.push_back('{"stagger_high", disabled_cfg(16, 40, 40, 16'h0800), 1});
  cases.push_back('{"stagger_height", disabled_cfg(64, 8, 10, 16'h0800), 1});
  cases.push_back('{"four_at_once", disabled_cfg(61, 2, 40, 16'h0000), 4});
  cases.push_back('{"ratio_vs_low", disabled_triple_cfg(64, 12, 2, 3, 16'h0800, 16'h0400), 1});
  cases.push_back('{"ratio_vs_high", disabled_triple_cfg(64, 12, 2, 3, 16'h0800, 16'h8001), 1});
  cases.push_back('{"stagger_vs_low", disabled_triple_cfg(64, 12, 2, 0, 16'h0800, 16'h8000), 1});
  cases.push_back('{"stagger_vs_high", disabled_triple_cfg(64, 12, 2, 12, 16'h0800, 16'h8000), 1});
  cases.push_back('{"stagger_vs_limit", disabled_triple_cfg(64, 8, 3, 6, 16'h0800, 16'h8000), 1});
  cases.push_back('{"no_fit_height", disabled_triple_cfg(64, 8, 7, 3, 16'h0800, 16'h8000), 1});
  cases.push_back('{"no_fit_stagger_32", disabled_triple_cfg(16, 40, 32, 2, 16'h0800, 16'h8000), 1});
  cases.push_back('{"no_fit_three", disabled_triple_cfg(64, 8, 20, 3, 16'h0800, 16'hFFFF), 3});
  cases.push_back('{"triple_six", disabled_triple_cfg(61, 2, 0, 9, 16'h0010, 16'h0001), 6});
  if (FRONT) begin
    cases.push_back('{"mc_dx", disabled_mc_cfg(disabled_cfg(64, 8, 2, 16'h0800), 200, 0), 1});
    cases.push_back('{"mc_dy", disabled_mc_cfg(disabled_cfg(64, 8, 2, 16'h0800), 0, -40), 1});
    cases.push_back('{"mc_both", disabled_mc_cfg(disabled_cfg(64, 8, 2, 16'h0800), -129, 33), 2});
    cases.push_back('{"mc_eight", disabled_mc_cfg(disabled_triple_cfg(61, 2, 0, 9, 16'h0010, 16'h0001), -256, 63),
                      8});
  end
endfunction

task automatic disabled_watch_start(string name);
  repeat (3) @(posedge aclk);
  tb_check(irq === 1'b0, $sformatf("%s: irq is %b before the frame", name, irq));
  disabled_irq_clocks = 0;
  disabled_watching = 1;
endtask

task automatic disabled_watch_stop(string name, longint sof_clock);
  disabled_watching = 0;
  tb_check(disabled_irq_clocks == 0,
           $sformatf("%s: irq high with CFG_ERR enabled in %0d clocks, the first %0d clocks after the start of frame",
                     name, disabled_irq_clocks, disabled_irq_first - sof_clock));
endtask

task automatic disabled_expect_event(string name, logic [31:0] expected);
  logic [31:0] value;
  u_apb.read(MSA_REG_EVENT, value);
  tb_check(value == expected, $sformatf("%s: EVENT reads %05h, expected %05h", name, value, expected));
endtask

task automatic disabled_expect_clamps(string name, int unsigned expected);
  int unsigned count;
  read_counter(MSA_CNT_CFG, count);
  tb_check(count == expected, $sformatf("%s: counter 14 reads %0d, expected %0d", name, count, expected));
endtask

// One frame committed with ENABLE 0, after the pending set has been written. The frame is dropped,
// raises FRAME_START alone and leaves counter 14 at its count.
task automatic disabled_run(string name, msa_cfg_t pending, int clamps, int unsigned count);
  msa_frame one[$];
  msa_frame f;
  int model_clamps;
  int sofs;
  string detail = "";
  msa_cfg_t committed = msa_model_commit_count(pending, model_clamps, FRONT);
  tb_check(model_clamps == clamps, $sformatf("%s: the model clamps %0d values, the commit rules %0d", name,
                                             model_clamps, clamps));
  f = make_frame(name, pending, SCENE_NATURAL);
  tb_check(f.expect_kind == EXPECT_NONE && !f.cfg_err,
           $sformatf("%s: the testbench expects output or CFG_ERR from a frame committed with ENABLE 0", name));
  clear_events();
  disabled_watch_start(name);
  sofs = in_sof_cycles.size();
  u_sensor.send_frame_then_blank(f);
  drain(0, 200);
  disabled_watch_stop(name, longint'(in_sof_cycles[sofs]));
  one.push_back(f);
  void'(check_output(one, FRONT));
  tb_check(out_beats.size() == out_consumed, $sformatf("%s: output beats from a frame committed with ENABLE 0", name));
  disabled_expect_event(name, event_bit(MSA_EV_FRAME_START));
  disabled_expect_clamps(name, count);
  if (pending.triple)
    detail = $sformatf(" stagger_vs %0d ratio_vs %04h triple %0d", committed.stagger_vs, committed.ratio_vs,
                       committed.triple);
  if (pending.mc) detail = {detail, " ", mc_vector_text(committed)};
  $display("%s: %0dx%0d stagger %0d ratio %04h, committed %0dx%0d stagger %0d ratio %04h%s, %0d values clamped",
           name, pending.width, pending.height, pending.stagger, pending.ratio, committed.width, committed.height,
           committed.stagger, committed.ratio, detail, model_clamps);
endtask

// the case as reported: five writes over the reset values, a 16 x 4 dual frame
task automatic disabled_reported(int unsigned count);
  msa_cfg_t pending = msa_model_default_cfg();
  pending.stats_en = 1;
  pending.motion_en = 1;
  pending.width = 12'd16;
  pending.height = 12'd4;
  pending.stagger = 6'd10;
  pending.ratio = 16'h0010;
  u_apb.write(MSA_REG_CTRL, 32'h18);
  u_apb.write(MSA_REG_WIDTH, 32'd16);
  u_apb.write(MSA_REG_HEIGHT, 32'd4);
  u_apb.write(MSA_REG_STAGGER, 32'd10);
  u_apb.write(MSA_REG_RATIO, 32'h10);
  u_apb.read_expect(MSA_REG_CTRL, 32'h18);
  u_apb.read_expect(MSA_REG_WIDTH, 32'd16);
  u_apb.read_expect(MSA_REG_HEIGHT, 32'd4);
  u_apb.read_expect(MSA_REG_STAGGER, 32'd10);
  u_apb.read_expect(MSA_REG_RATIO, 32'h10);
  if (count == 0) u_apb.write(MSA_REG_CNT0 + 13'(4 * int'(MSA_CNT_CFG)), 32'h0);
  disabled_run("reported", pending, 2, count);
endtask

task automatic test_disabled_clamp();
  disabled_case_t cases[$];
  msa_cfg_t pending;
  msa_frame f;
  msa_frame after[$];
  int clamps;
  int sofs;
  longint irq_seen = -1;
  sink_ready_permille = 950;
  axi_forbidden = FRONT;
  clear_counters();
  u_apb.write(MSA_REG_IRQ_ENABLE, event_bit(MSA_EV_CFG_ERR));

  disabled_reported(0);

  disabled_cases(cases);
  foreach (cases[i]) begin
    write_cfg(cases[i].pending);
    u_apb.write(MSA_REG_CNT0 + 13'(4 * int'(MSA_CNT_CFG)), 32'h0);
    disabled_run(cases[i].name, cases[i].pending, cases[i].clamps, 0);
  end

  // an enabled commit over three clamped values raises CFG_ERR one clock after it, and irq one
  // clock later
  pending = base_cfg(61, 8, 40);
  pending.ratio = 16'h0010;
  void'(msa_model_commit_count(pending, clamps, FRONT));
  tb_check(clamps == 3, $sformatf("enabled: the model clamps %0d values, the commit rules 3", clamps));
  f = make_frame("enabled_clamped", pending, SCENE_NATURAL);
  f.predict(FRONT);
  tb_check(f.cfg_err, "enabled: the testbench expects no CFG_ERR from an enabled commit that clamps");
  write_cfg(pending);
  u_apb.write(MSA_REG_CNT0 + 13'(4 * int'(MSA_CNT_CFG)), 32'h0);
  clear_events();
  repeat (3) @(posedge aclk);
  tb_check(irq === 1'b0, "enabled: irq high before the frame");
  sofs = in_sof_cycles.size();
  fork
    u_sensor.send_frame_then_blank(f);
    begin
      while (in_sof_cycles.size() == sofs) @(posedge aclk);
      for (int n = 0; n < 40 && irq_seen < 0; n++) begin
        @(posedge aclk);
        if (irq === 1'b1) irq_seen = longint'(cycle);
      end
    end
  join
  tb_check(irq_seen - longint'(in_sof_cycles[sofs]) == 3,
           $sformatf("enabled: irq rose %0d clocks after the start-of-frame clock, expected 3",
                     irq_seen < 0 ? -1 : irq_seen - longint'(in_sof_cycles[sofs])));
  drain(f.width * f.height, 2 * f.width + 600);
  after.push_back(f);
  void'(check_output(after, FRONT));
  disabled_expect_event("enabled", event_bit(MSA_EV_FRAME_START) | event_bit(MSA_EV_FRAME_DONE) |
                        event_bit(MSA_EV_CFG_ERR));
  disabled_expect_clamps("enabled", 3);

  // a disabled commit adds nothing to the count of the enabled one
  disabled_reported(3);

  // frames after the disabled commits
  after.delete();
  after.push_back(make_frame("after_dual", base_cfg(64, 12, 3), SCENE_NATURAL));
  after.push_back(make_frame("after_triple", triple_base_cfg(64, 12, 2, 3), SCENE_NATURAL));
  foreach (after[i]) tb_check(!after[i].cfg_err, $sformatf("%s: the commit clamps a value", after[i].name));
  clear_events();
  disabled_watch_start("after");
  sofs = in_sof_cycles.size();
  run_and_check(after);
  disabled_watch_stop("after", longint'(in_sof_cycles[sofs]));
  disabled_expect_event("after", event_bit(MSA_EV_FRAME_START) | event_bit(MSA_EV_FRAME_DONE));
  disabled_expect_clamps("after", 3);
  expect_counter(MSA_CNT_FRAME, 3, 3);
  expect_counter(MSA_CNT_BAD_FRAME, 0, 0);
  u_apb.write(MSA_REG_IRQ_ENABLE, 32'h0);
endtask

function automatic bit is_disabled_test(string name);
  return name inside {"disabled_clamp"};
endfunction

task automatic run_disabled_test(string name);
  case (name)
    "disabled_clamp": test_disabled_clamp();
    default: tb_error($sformatf("no test named %s", name));
  endcase
endtask
