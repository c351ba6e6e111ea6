  int errors = 0;
  int checks = 0;
  int sections = 0;

  function automatic void check(input string what, input longint got, input longint expected);
    checks++;
    if (got !== expected) begin
      errors++;
      $error("%s: got %0d (0x%0h), expected %0d (0x%0h)", what, got, got, expected, expected);
    end
  endfunction

  function automatic msa_tap3_t flat(input msa_lin_t value);
    msa_tap3_t taps;
    for (int i = 0; i < 3; i++) begin
      for (int j = 0; j < 3; j++) taps[i][j] = value;
    end
    return taps;
  endfunction

  task automatic check_order(input string what, input msa_model_order_t got, input msa_model_mode_e mode,
                             input bit linear_event, input bit dual_event, input int fault_line, input bit complete,
                             input int extra_rows);
    check({what, " mode"}, got.mode, mode);
    check({what, " LINEAR"}, got.linear_event, linear_event);
    check({what, " DUAL"}, got.dual_event, dual_event);
    check({what, " order error"}, got.order_error, fault_line >= 0);
    check({what, " fault line"}, got.fault_line, fault_line);
    check({what, " complete"}, got.complete, complete);
    check({what, " extra rows"}, got.extra_rows, extra_rows);
  endtask
