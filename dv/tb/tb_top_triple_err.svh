// three-exposure error tests

task automatic run_triple_err_test(string name);
  case (name)
    default: tb_error($sformatf("no test named %s", name));
  endcase
endtask

function automatic bit is_triple_err_test(string name);
  return 0;
endfunction
