module tb_triple_example;
  import msa_pkg::*;
  import msa_model_pkg::*;
  import msa_tb_pkg::*;

  initial begin
    msa_cfg_t pending;
    msa_frame good;
    msa_frame fallback;
    msa_frame frames[$];
    msa_model_order_t order;
    logic [31:0] seen;

    pending = msa_model_default_cfg();
    pending.enable = 1;
    pending.motion_en = 1;
    pending.width = 12'd32;
    pending.height = 12'd12;
    pending.stagger = 6'd3;
    pending.triple = 1;
    pending.lfm = 1;
    pending.stagger_vs = 4'd2;
    pending.ratio_vs = 16'h4000;

    good = new("example_triple", pending);
    fill_natural(good, 1, 1, 0);
    build_lines(good, 200, 4, 0);
    order = good.follow_order();
    tb_check(order.mode == MSA_MODEL_TRIPLE && order.complete && !order.order_error, "legal triple order");
    good.predict(1);

    fallback = new("example_dual_fallback", pending);
    fill_natural(fallback, 1, 1, 0);
    build_lines(fallback, 200, 4, 0);
    for (int row = 0; row < fallback.height; row++) fallback.drop_line(2, row);
    order = fallback.follow_order();
    tb_check(order.mode == MSA_MODEL_DUAL && order.dual_event && order.complete, "fallback to dual");
    fallback.predict(1);

    frames.push_back(good);
    frames.push_back(fallback);
    foreach (frames[i])
      foreach (frames[i].beats[k]) out_beats.push_back('{frames[i].beats[k], k == 0, (k % frames[i].width) == frames[i].width - 1, 0});
    tb_check(check_output(frames, 1), "model output matches itself");

    seen = out_beats[5].data;
    out_beats[5].data = seen ^ 32'h1;
    out_consumed = 0;
    tb_check(!frame_fits(good, 0, good.width * good.height, 1, 0), "a changed beat is caught");

    $display("checks %0d, errors %0d", checks, errors);
    if (errors == 0 && checks == 5) $display("TEST PASSED");
    $finish;
  end
endmodule
