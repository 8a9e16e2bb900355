// Exit walk time with no other traffic, reported as a figure
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;

  task automatic run();
    int leaving;
    line_t line;
    leaving = 1;
    quiet_mesh(4);
    wait_ready();

    // nothing to recall
    exit_domain(leaving, 0);
    figure_info("exit_walk_empty", real'(exit_walk_cycles[leaving]), "cycles");
    enter_domain(leaving);

    // sixteen S lines in sixteen sets, kept for the walk to recall
    for (int i = 0; i < 16; i++) begin
      line = 42'h40_0000 + i * 263;
      read_line(0, line);
      read_line(leaving, line);
      expect_state(leaving, line, `GHA_ST_S);
    end
    clear_logs();
    exit_domain(leaving, 100);
    for (int i = 0; i < 16; i++) begin
      line = 42'h40_0000 + i * 263;
      expect_equal($sformatf("walk snoops of line %h", line), snoops_seen(line, `GHA_SNP_CLEAN_INV, leaving, 0), 1);
      expect_equal($sformatf("other snoops of line %h", line), snoops_seen(line), 1);
    end
    figure_info("exit_walk_16_lines", real'(exit_walk_cycles[leaving]), "cycles");
    enter_domain(leaving);

    // three S lines in the last set, which a pass reads last: each must still be recalled
    for (int i = 0; i < 3; i++) begin
      line = same_set_line((line_t'(1) << cfg.set_w) - 1, 16'h300 + i);
      read_line(0, line);
      read_line(leaving, line);
      expect_state(leaving, line, `GHA_ST_S);
    end
    clear_logs();
    exit_domain(leaving, 100);
    for (int i = 0; i < 3; i++) begin
      line = same_set_line((line_t'(1) << cfg.set_w) - 1, 16'h300 + i);
      expect_equal($sformatf("walk snoops of line %h", line), snoops_seen(line, `GHA_SNP_CLEAN_INV, leaving, 0), 1);
    end
    enter_domain(leaving);
    read_line(leaving, 42'h40_0000);
    finish_test();
  endtask
endmodule
