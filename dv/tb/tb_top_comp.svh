// compressed reference

function automatic bit is_comp_test(string name);
  return name.len() > 5 && name.substr(0, 4) == "comp_";
endfunction

task automatic run_comp_test(string name);
  case (name)
    default: tb_error($sformatf("no test named %s", name));
  endcase
endtask
