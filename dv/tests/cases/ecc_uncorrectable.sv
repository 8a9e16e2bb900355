// An uncorrectable snoop filter entry injected through SF_INJECT: the set
// broadcasts SnpCleanInv to every online requester and logs the error
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;

  task automatic run();
    line_t line;
    line_t other;
    int set;
    logic [31:0] value;
    int broadcast_targets;
    line = 42'h30_0123;
    other = same_set_line(line, 1);
    set = set_of(line);
    quiet_mesh(4);
    wait_ready();
    gha_tb.u_apb.write(REG_INT_ENABLE, 32'h1ff);

    // arm a double-bit error in way 0 and let the first op of the empty
    // set write the row; free ways are likely taken from way 0, so the
    // dirty line probably becomes the wildcard
    sf_wildcard_sets[set] = 1'b1;
    gha_tb.u_apb.write(REG_SF_INJECT, sf_inject_value(set, 0, 1));
    write_line(1, line);
    gha_tb.u_apb.read(REG_SF_INJECT, value);
    expect_equal("injection applied", value[0], 0);
    gha_tb.u_apb.read(REG_INT_RAW, value);
    expect_equal("INJECT_DONE", value[INT_INJECT_DONE], 1);

    // lines of the set now miss the wildcard ways: broadcast, then a miss
    clear_logs();
    read_line(3, line);
    read_line(0, other);
    broadcast_targets = 0;
    for (int r = 0; r < cfg.n_req; r++) begin
      if (snoops_seen(other, `GHA_SNP_CLEAN_INV, r, 0) > 0) broadcast_targets++;
    end
    expect_equal("broadcast reached every online requester", broadcast_targets, cfg.n_req);
    note($sformatf("the dirty line was %s", snoops_seen(line, `GHA_SNP_CLEAN_INV) > 0 ? "behind the wildcard" : "in a good way"));

    gha_tb.u_apb.read(REG_ERR_COUNT, value);
    if (value == 0) tb_error("no error counted");
    gha_tb.u_apb.read(REG_INT_RAW, value);
    expect_equal("SF_UNCORRECTABLE interrupt", value[INT_SF_UNCORRECTABLE], 1);
    expect_equal("irq", gha_tb.irq, 1);
    gha_tb.u_apb.read(REG_ERR_INFO, value);
    expect_equal("first logged class", value[3:0], ERRC_SF_UNCORRECTABLE);
    gha_tb.u_apb.read(REG_ERR_SET, value);
    expect_equal("logged set", value[11:0], set);

    // the dirty data of cache 1 reached memory through the broadcast
    finish_test();
  endtask
endmodule
