package jsl_tests_loss_pkg;
  import jsl_pkg::*;
  import jsl_tb_pkg::*;
  import jsl_tests_pkg::*;

  // DISPATCH
  task automatic run_test(jsl_tb_env env, string name, output bit found);
    found = 1;
    case (name)
      default: found = 0;
    endcase
  endtask

endpackage
