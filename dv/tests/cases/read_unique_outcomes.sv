// ReadUnique in every directory state
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;

  task automatic run();
    line_t line;
    done_record_t done;
    line = 42'h3_0080;
    quiet_mesh(4);
    wait_ready();

    // no entry: memory read, E then the store, AckCnt 0
    clear_logs();
    write_line(0, line);
    done = last_done(0, line);
    expect_equal("no entry: ack_cnt", done.ack_cnt, 0);
    expect_equal("no entry: grant E", done.grant, `GHA_ST_E);
    expect_equal("no entry: snoops", snoops_seen(line), 0);
    expect_state(0, line, `GHA_ST_M);

    // owner X with sharers: SnpFwdUnique to X, SnpInv with acks to R to the others
    read_line(1, line);
    read_line(2, line);
    clear_logs();
    write_line(3, line);
    done = last_done(3, line);
    expect_equal("owner X: forwarded", done.fwd, 1);
    expect_equal("owner X: SnpFwdUnique to 0", snoops_seen(line, `GHA_SNP_FWD_UNIQUE, 0), 1);
    expect_equal("owner X: SnpInv with acks to R", snoops_seen(line, `GHA_SNP_INV, -1, 1), 2);
    expect_equal("owner X: ack_cnt", done.ack_cnt, 2);
    expect_equal("owner X: grant M", done.grant, `GHA_ST_M);
    for (int r = 0; r < 3; r++) expect_state(r, line, `GHA_ST_I);

    // sharers only: memory read, SnpInv to P - R, CompData E with AckCnt
    evict_line(3, line);
    read_line(1, line);
    read_line(2, line);
    evict_line(1, line);
    read_line(3, line);
    expect_state(2, line, `GHA_ST_S);
    expect_state(3, line, `GHA_ST_S);
    clear_logs();
    write_line(0, line);
    done = last_done(0, line);
    expect_equal("sharers: memory reads", reads_of(line), 1);
    expect_equal("sharers: SnpInv with acks to R", snoops_seen(line, `GHA_SNP_INV, -1, 1), 2);
    expect_equal("sharers: ack_cnt", done.ack_cnt, 2);
    expect_equal("sharers: CompData", done.had_data && !done.fwd, 1);

    // owner R: error completion
    clear_logs();
    while (!caches[0].raw_request(`GHA_REQ_READ_UNIQUE, line)) wait_cycles(1);
    wait_line(0, line);
    expect_equal("owner R: err", last_done(0, line).err, `GHA_ERR_PROTOCOL);
    expect_equal("owner R: snoops", snoops_seen(line), 0);
    expect_state(0, line, `GHA_ST_M);
    read_line(1, line);
    finish_test();
  endtask
endmodule
