// Tests placeholder

function automatic bit is_swrepair_test(string name);
  /*verilator no_inline_task*/
  return 1'b0;
endfunction

task automatic run_swrepair_test(string name);
  tb_fail($sformatf("no test named %s", name));
endtask
