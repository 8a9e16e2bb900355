// An exit meets an uncorrectable snoop filter entry that holds the leaving
// requester's dirty line: rule 6 brings the data home while it is online,
// and later broadcasts of the set leave it alone
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;

  task automatic run();
    int leaving;
    int reader;
    int set;
    int way;
    int targets;
    line_t line;
    line_t other;
    logic [31:0] value;
    leaving = 1;
    reader = 2;
    line = 42'h31_0457;
    other = same_set_line(line, 1);
    set = set_of(line);
    quiet_mesh(4);
    wait_ready();

    // the leaving cache holds the line in M; its way is corrupted at the
    // next row write of the set
    write_line(leaving, line);
    way = gha_tb.u_inclusion.way_of(line);
    if (way < 0) tb_error($sformatf("line %h not found in set %0d", line, set));
    sf_wildcard_sets[set] = 1'b1;
    gha_tb.u_apb.write(REG_SF_INJECT, sf_inject_value(set, way, 1));
    read_line(reader, other);
    gha_tb.u_apb.read(REG_SF_INJECT, value);
    expect_equal("injection applied", value[0], 0);

    // the WriteBack of rule 6 meets the wildcard, then the walk meets it
    clear_logs();
    exit_domain(leaving, 0);
    expect_equal("SnpCleanInv of the dirty line to the leaving cache", snoops_seen(line, `GHA_SNP_CLEAN_INV, leaving) > 0, 1);
    gha_tb.u_apb.read(REG_ERR_COUNT, value);
    if (value == 0) tb_error("no error counted");
    gha_tb.u_apb.read(REG_ERR_INFO, value);
    expect_equal("first logged class", value[3:0], `GHA_ERRC_SF_UNCORRECTABLE);

    // a broadcast while it is offline reaches every online requester but it
    clear_logs();
    read_line(reader, line);
    targets = 0;
    for (int r = 0; r < cfg.n_req; r++) begin
      if (snoops_seen(line, `GHA_SNP_CLEAN_INV, r, 0) > 0) targets++;
    end
    expect_equal("broadcast to the online requesters", targets, cfg.n_req - 1);
    expect_equal("broadcast to the offline requester", snoops_seen(line, -1, leaving), 0);

    // back online, it reads the data it wrote and is in the broadcasts again
    enter_domain(leaving);
    clear_logs();
    read_line(leaving, same_set_line(line, 2));
    expect_equal("broadcast after re-entry", snoops_seen(same_set_line(line, 2), `GHA_SNP_CLEAN_INV, leaving), 1);
    read_line(leaving, line);
    finish_test();
  endtask
endmodule
