// STASH_CTRL: reset value, read and write with byte strobes, and EN 0
// dropping every kind of stash without a log entry
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;
  `include "gha_tb_stash_case.svh"

  task automatic run();
    int drops;
    line_t base;
    quiet_mesh(4);
    wait_ready();
    stash_counters_start();
    clear_error_log();
    drops = 0;
    base = 42'h3_3300;

    // reset value, the one RW bit and strobes
    expect_reg(REG_STASH_CTRL, 32'h1, "reset value");
    gha_tb.u_apb.write(REG_STASH_CTRL, 32'h0);
    expect_reg(REG_STASH_CTRL, 32'h0, "EN written 0");
    gha_tb.u_apb.write(REG_STASH_CTRL, 32'hFFFF_FFFF);
    expect_reg(REG_STASH_CTRL, 32'h1, "every bit written 1");
    gha_tb.u_apb.write_strobe = 4'hE;
    gha_tb.u_apb.write(REG_STASH_CTRL, 32'h0);
    expect_reg(REG_STASH_CTRL, 32'h1, "EN kept with strobe 0 on its byte");
    gha_tb.u_apb.write_strobe = 4'h1;
    gha_tb.u_apb.write(REG_STASH_CTRL, 32'hFFFF_FF00);
    expect_reg(REG_STASH_CTRL, 32'h0, "EN written 0 with strobe 1 on its byte");
    gha_tb.u_apb.write_strobe = 4'hF;

    // EN 0 drops each kind naming an online target, which then misses
    for (int kind = 0; kind < 4; kind++) begin
      expect_dropped("EN 0", 1, base + kind, kind, 2, 2);
      drops++;
    end
    for (int kind = 0; kind < 4; kind++) begin
      expect_dropped("EN 0", 3, base + 4 + kind, kind, 0, 0);
      drops++;
    end
    expect_reg(REG_ERR_COUNT, 32'h0, "EN 0 drops are not logged");
    gha_tb.u_apb.write(REG_STASH_CTRL, 32'h1);
    expect_reg(REG_STASH_CTRL, 32'h1, "EN written 1");

    stash_counters_check("STASH_CTRL", drops, 0);
    finish_test();
  endtask
endmodule
