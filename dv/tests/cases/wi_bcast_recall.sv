// A victim recall under WI_SNOOP.FORCE_BCAST: SnpCleanInv to the owner, SnpInv to every other online requester
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;

  task automatic run();
    line_t base;
    line_t victim;
    int owner;
    int ways;
    int recalls;
    ways = reg_ways();
    quiet_mesh(4);
    cfg.capacity = 1000;
    wait_ready();

    // every way of one set holds a line owned by one requester
    base = 42'h6_8000;
    for (int i = 0; i < ways; i++) read_line(i % cfg.n_req, same_set_line(base, i));

    // one more miss recalls a victim with the broadcast on
    gha_tb.u_apb.write(REG_WI_SNOOP, 32'h1);
    clear_logs();
    read_line(0, same_set_line(base, ways));
    gha_tb.u_apb.write(REG_WI_SNOOP, 32'h0);

    recalls = 0;
    for (int i = 0; i < ways; i++) begin
      line_t line;
      line = same_set_line(base, i);
      if (snoops_seen(line) == 0) continue;
      recalls++;
      victim = line;
      owner = i % cfg.n_req;
      expect_equal($sformatf("victim %h: SnpCleanInv to its owner %0d", line, owner),
                   snoops_seen(line, `GHA_SNP_CLEAN_INV, owner, 0), 1);
      expect_equal($sformatf("victim %h: SnpCleanInv to others", line), snoops_seen(line, `GHA_SNP_CLEAN_INV), 1);
      for (int r = 0; r < cfg.n_req; r++) begin
        if (r == owner) continue;
        expect_equal($sformatf("victim %h: SnpInv with acks to home to requester %0d", line, r),
                     snoops_seen(line, `GHA_SNP_INV, r, 0), 1);
      end
      expect_equal($sformatf("victim %h: snoops in all", line), snoops_seen(line), cfg.n_req);
      expect_state(owner, line, `GHA_ST_I);
    end
    expect_equal("victims recalled", recalls, 1);
    expect_state(0, same_set_line(base, ways), `GHA_ST_E);
    finish_test();
  endtask
endmodule
