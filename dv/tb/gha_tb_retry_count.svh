// Counter 0 of the trigger engine counts the RETRY ops on the issue lane

task automatic count_retries();
  gha_tb.u_dbg.clear_program();
  gha_tb.u_dbg.set_lane(0, `GHA_PRB_PIPE_ISSUE);
  gha_tb.u_dbg.set_comparator(0, 42'h0, 42'h0, dbg_cmp_cfg_value(4'(`GHA_OP_RETRY), 4'hF, 4'h0, 4'h0, 0));
  gha_tb.u_dbg.set_counter(0, 1, 0, 32'hFFFF_FFFF);
  gha_tb.u_dbg.write(reg_dbg_branch(0, 0), dbg_branch_value(8'h00, 8'h00, 0, 2'b00, 2'b01, 0, 0));
  gha_tb.u_dbg.arm();
endtask
