// The cover points read internal nets, which a netlist does not keep. The merge and the line
// order are read through the ports of their units, bound by module name.
`ifndef MSA_TB_NETLIST
msa_cover u_cover ();

bind msa_stagger_order msa_cover_order u_cover_order (
    .clk             (clk),
    .rst_n           (rst_n),
    .frame_start     (frame_start),
    .frame_enable    (frame_enable),
    .frame_triple    (frame_triple),
    .frame_height    (frame_height),
    .frame_stagger   (frame_stagger),
    .frame_stagger_vs(frame_stagger_vs),
    .line_start      (line_start),
    .line_exposure   (line_exposure),
    .linear          (linear),
    .early_sof       (early_sof),
    .extra_row       (extra_row),
    .order_err       (order_err),
    .gap_err         (gap_err),
    .dual_enter      (dual_enter)
);
bind msa_sat msa_cover_sat u_cover_sat (
    .clk      (clk),
    .rst_n    (rst_n),
    .cfg_pipe (cfg_pipe),
    .out_valid(out_valid),
    .sat      (sat)
);
bind msa_ctrl msa_cover_split u_cover_split (
    .clk       (clk),
    .core_rst_n(core_rst_n),
    .commit    (commit),
    .cfg_frame (cfg_frame),
    .events    (events),
    .status    (status)
);
bind msa_blend msa_cover_blend u_cover_blend (
    .clk      (clk),
    .rst_n    (rst_n),
    .cfg_pipe (cfg_pipe),
    .in_valid (in_valid),
    .sat      (sat),
    .motion   (motion),
    .out_valid(out_valid),
    .merged   (merged),
    .weight   (weight)
);
`endif

function automatic bit is_cover_test(string name);
  return name inside {"cover_pwl", "cover_ecc_short"};
endfunction

// sixteen equal segments over the whole range of each table
function automatic void cover_tables(ref msa_cfg_t cfg);
  cfg.dec_nseg = 5'd16;
  cfg.enc_nseg = 5'd16;
  cfg.ref_nseg = 5'd16;
  for (int i = 0; i < MSA_PWL_SEGS; i++) begin
    cfg.dec[i].start_code = 12'(256 * i);
    cfg.dec[i].start_value = 16'(4096 * i);
    cfg.dec[i].shift = 4'd4;
    cfg.enc[i].start_code = 12'(256 * i);
    cfg.enc[i].start_value = 24'(4096 * i);
    cfg.enc[i].shift = 5'd4;
    cfg.refc[i].start_code = 16'(4096 * i);
    cfg.refc[i].start_value = 28'(65536 * i);
    cfg.refc[i].shift = 5'd4;
  end
  cfg.black_level = '0;
endfunction

// Every long code from 0 to 4095 once, in raster order, with the short exposure equal to it. At
// ratio 1 the merge then returns the decoded long value, which walks all sixteen segments of
// each table. A later frame raises every odd pixel by one code, so that the filter has a
// difference to work on.
function automatic void cover_code_ramp(msa_frame f, int step);
  foreach (f.long_px[i]) begin
    int code = i % 4096 + step * (i % 2);
    f.long_px[i] = msa_code_t'(code > 4095 ? 4095 : code);
    f.short_px[i] = f.long_px[i];
  end
endfunction

task automatic test_cover_pwl();
  localparam int WIDTH = 256;
  localparam int HEIGHT = 16;
  localparam int STAGGER = 3;
  if (FRONT) begin
    msa_filter_e filter[2] = '{FILTER_NONE, FILTER_ALL};
    tnr_begin();
    for (int n = 0; n < 2; n++) begin
      msa_cfg_t cfg = tnr_cfg(WIDTH, HEIGHT, STAGGER);
      msa_tnr_frame f;
      cfg.ratio = 16'h0080;
      cover_tables(cfg);
      f = new($sformatf("pwl%0d", n), cfg);
      cover_code_ramp(f, n);
      build_lines(f, tnr_slot(WIDTH), 4, 0);
      f.vblank = tnr_slot(WIDTH);
      f.filter = filter[n];
      f.ref_valid_after = 1;
      tnr_run(f);
    end
    tnr_end();
  end else begin
    msa_frame frames[$];
    msa_cfg_t cfg = base_cfg(WIDTH, HEIGHT, STAGGER);
    msa_frame f;
    sink_ready_permille = 950;
    cfg.ratio = 16'h0080;
    cover_tables(cfg);
    f = new("pwl", cfg);
    cover_code_ramp(f, 0);
    build_lines(f, slot_for(WIDTH), 4, 0);
    f.vblank = 2 * slot_for(WIDTH);
    frames.push_back(f);
    run_and_check(frames);
    expect_counter(MSA_CNT_BAD_FRAME, 0, 0);
  end
endtask

// Both line buffer bits armed together: the long word takes the double error and the short word
// of the same write the single one.
task automatic test_cover_ecc_short();
  msa_frame frames[$];
  msa_frame f = make_frame("ecc_short", base_cfg(64, 12, 3), SCENE_NATURAL);
  sink_ready_permille = 950;
  write_cfg(f.pending);
  clear_counters();
  clear_events();
  u_apb.write(MSA_REG_ECC_INJECT, 32'hC);
  f.predict(FRONT);
  for (int row = 0; row <= 2; row += 2)
    for (int col = 0; col < 10; col++) f.error_mask[row*f.width+col] = 1;
  frames.push_back(f);
  send_frames(frames, 0);
  drain(f.width * f.height, 2000);
  void'(check_output(frames, FRONT));
  expect_counter(MSA_CNT_LBUF_SEC, 1);
  expect_counter(MSA_CNT_LBUF_DED, 1);
  expect_counter(MSA_CNT_STG_SEC, 0, 0);
  expect_counter(MSA_CNT_STG_DED, 0, 0);
  expect_events(event_bit(MSA_EV_ECC_SEC) | event_bit(MSA_EV_ECC_DED), 0);
endtask

task automatic run_cover_test(string name);
  case (name)
    "cover_pwl": fork test_cover_pwl(); join
    "cover_ecc_short": fork test_cover_ecc_short(); join
    default: tb_error($sformatf("unknown test %s", name));
  endcase
endtask
