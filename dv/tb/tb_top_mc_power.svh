// power of motion compensation: vector logic, second table bank, decoder and blanking

function automatic bit is_mc_power_test(string name);
  return name == "mc_power";
endfunction

// clocks of the watched frame in which the second bank of the length table is awake
int mc_power_bank_b = -1;
bit mc_power_watch;
longint unsigned mc_power_bank_b_awake;

always @(posedge aclk)
  if (mc_power_watch && mc_power_bank_b >= 0 && !power_asleep_now[mc_power_bank_b]) mc_power_bank_b_awake++;

// One frame of the sequence and what it may use. bank_b is 1 when the frame must access the second
// bank, 0 when it must leave it asleep and untouched, and -1 when the test does not decide.
typedef struct {
  bit comp;
  bit tnr_en;
  bit mc;
  int dx;
  int dy;
  msa_filter_e filter;
  int bank_b;
  bit vector_used;
} mc_power_step_t;

// output, written codes, traffic, BUF and both buffers of frames sent one at a time
task automatic mc_power_check_sequence(msa_tnr_frame frames[$]);
  int starts[$];
  int counts[$];
  int next = 0;
  msa_frame all[$];
  tnr_output_frames(out_consumed, out_beats.size(), starts, counts);
  foreach (frames[i]) begin
    mc_enter(frames[i]);
    if (next < starts.size()) mc_expect(frames[i], starts[next], counts[next]);
    else tb_error($sformatf("%s: no output frame", frames[i].name));
    next++;
    all.push_back(frames[i]);
    tnr_leave(frames[i], 1'b0, frames[i].ref_frame != null && frames[i].ref_frame.write_errors != 0);
  end
  void'(check_output(all, FRONT));
  foreach (frames[i]) begin
    mc_check_written(frames[i]);
    tnr_frames_checked++;
  end
  mc_check_buf(frames[frames.size()-1].name);
  mc_check_dram(frames[frames.size()-1].cfg);
endtask

// Frames of 256 x 12 with BUF followed by hand: in-place compressed frames on buffer 0, a frame with
// TNR_EN clear and MC set, uncompressed frames with and without MC, compressed frames with MC that
// write and read buffer 1, a compressed frame with MC clear on buffer 1, and a frame with DX 128,
// whose window is empty at this width.
task automatic test_mc_power();
  mc_power_step_t steps[$];
  msa_tnr_frame frames[$];
  msa_cfg_t cfg = tnr_cfg(256, 12, 3);
  int vector;
  int decoder;
  bit buffer = 0;
  steps.push_back('{1, 1, 0, 0, 0, FILTER_NONE, 0, 0});
  steps.push_back('{1, 1, 0, 0, 0, FILTER_ALL, 0, 0});
  steps.push_back('{0, 0, 1, 2, 1, FILTER_NONE, 0, 0});
  steps.push_back('{0, 1, 0, 0, 0, FILTER_NONE, 0, 0});
  steps.push_back('{0, 1, 1, 2, 1, FILTER_ALL, 0, 1});
  steps.push_back('{1, 1, 1, -3, 2, FILTER_NONE, 0, 0});
  steps.push_back('{1, 1, 1, 4, -2, FILTER_ALL, 1, 1});
  steps.push_back('{1, 1, 0, 0, 0, FILTER_ALL, 1, 0});
  steps.push_back('{1, 1, 1, 128, 0, FILTER_ALL, -1, 0});
  steps.push_back('{1, 0, 1, 2, 1, FILTER_NONE, 0, 0});
  mc_begin(950);
  vector = refcomp_power_index("u_mc.u_vector_mon");
  mc_power_bank_b = refcomp_power_index("u_length_table_b.");
  decoder = refcomp_power_index("u_refdma.u_rd.u_dec_gate.");
  if (vector < 0 || mc_power_bank_b < 0 || decoder < 0) begin
    mc_end();
    return;
  end
  $display("MC power: vector logic %s, second table bank %s, decoder gate %s", power_name[vector],
           power_name[mc_power_bank_b], power_name[decoder]);

  foreach (steps[i]) begin
    msa_cfg_t c = cfg;
    msa_tnr_frame f;
    c.ref_comp = steps[i].comp;
    c.tnr_en = steps[i].tnr_en;
    c.mc = steps[i].mc;
    c.mc_dx = MSA_MC_DX_W'(steps[i].dx);
    c.mc_dy = MSA_MC_DY_W'(steps[i].dy);
    c.ref_base_b = 32'h0300_0000;
    f = comp_frame($sformatf("power%0d", i), c, "natural", i, tnr_slot(256), steps[i].filter, -1);
    f.vblank = 3000;
    frames.push_back(f);
    power_sizes.push_back(f.width * f.height);
  end
  foreach (frames[i]) mc_prepare(frames[i]);
  write_cfg(frames[0].pending);

  foreach (frames[i]) begin
    longint unsigned sofs = in_sof_count;
    mc_power_step_t s = steps[i];
    fork
      u_sensor.send_frame_then_blank(frames[i]);
      begin
        while (in_sof_count == sofs) @(posedge aclk);
        power_clear_window();
        mc_power_bank_b_awake = 0;
        power_in_window = 1;
        mc_power_watch = 1;
        if (i + 1 < frames.size()) write_cfg(frames[i+1].pending);
        @(power_frame_end);
        power_in_window = 0;
        mc_power_watch = 0;
        $display("%s: REF_COMP %0d TNR_EN %0d MC %0d DX %0d DY %0d, BUF %0d before: vector logic enabled %0d clocks, second bank %0d accesses and awake %0d clocks, decoder gate %0d clocks",
                 frames[i].name, s.comp, s.tnr_en, s.mc, s.dx, s.dy, buffer, power_window[vector],
                 power_window[mc_power_bank_b], mc_power_bank_b_awake, power_window[decoder]);
        if (!(s.mc && s.tnr_en))
          tb_check(power_window[vector] == 0,
                   $sformatf("%s: vector logic enabled for %0d clocks in a frame without MC and TNR_EN", frames[i].name,
                             power_window[vector]));
        if (s.vector_used)
          tb_check(power_window[vector] != 0,
                   $sformatf("%s: the vector logic never loaded in a filtering frame with MC", frames[i].name));
        if (s.bank_b == 0) begin
          tb_check(power_window[mc_power_bank_b] == 0 && mc_power_bank_b_awake == 0,
                   $sformatf("%s: second table bank accessed %0d times and awake %0d clocks in a frame that does not use buffer 1",
                             frames[i].name, power_window[mc_power_bank_b], mc_power_bank_b_awake));
        end else if (s.bank_b == 1) begin
          tb_check(power_window[mc_power_bank_b] != 0,
                   $sformatf("%s: second table bank not accessed in a compressed frame on buffer 1", frames[i].name));
        end
        if (s.dx == 128)
          tb_check(power_window[decoder] == 0,
                   $sformatf("%s: decoder gate enabled for %0d clocks in a frame whose window is empty",
                             frames[i].name, power_window[decoder]));
        if (s.tnr_en && s.mc) buffer = !buffer;
      end
    join
  end
  drain(tnr_good_beats(frames), 500);
  tnr_settle();
  mc_power_check_sequence(frames);

  // blanking: every SRAM asleep and untouched, no clock gate or vector load of the filter and the DMA
  power_report("motion compensation power");
  foreach (power_name[i]) begin
    if (power_kind[i] != POWER_CLK_GATE) begin
      tb_check(power_blank[i] == 0, $sformatf("%s accessed %0d times in blanking", power_name[i], power_blank[i]));
      tb_check(power_blank_awake[i] == 0, $sformatf("%s awake for %0d clocks in blanking", power_name[i],
                                                    power_blank_awake[i]));
    end else if (contains(power_name[i], "u_tnr") || contains(power_name[i], "u_refdma")) begin
      tb_check(power_blank[i] == 0, $sformatf("%s enabled for %0d clocks in blanking", power_name[i],
                                              power_blank[i]));
    end
  end
  mc_end();
endtask

task automatic run_mc_power_test(string name);
`ifdef MSA_TB_NETLIST
  tb_error($sformatf("%s reads monitors bound inside the design, which a netlist does not keep", name));
`elsif MSA_TB_COMPANION
  tb_error($sformatf("%s runs on the front variant only", name));
`else
  case (name)
    "mc_power": fork test_mc_power(); join
    default: tb_error($sformatf("no test named %s", name));
  endcase
`endif
endtask
