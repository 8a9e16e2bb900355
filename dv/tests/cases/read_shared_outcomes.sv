// ReadShared in every directory state
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;

  task automatic run();
    line_t line;
    done_record_t done;
    line = 42'h2_0040;
    quiet_mesh(4);
    wait_ready();

    // no entry: memory read, E
    clear_logs();
    read_line(0, line);
    expect_state(0, line, `GHA_ST_E);
    expect_equal("no entry: snoops", snoops_seen(line), 0);
    expect_equal("no entry: memory reads", reads_of(line), 1);

    // owner X: forward from 0, which keeps O
    clear_logs();
    read_line(1, line);
    done = last_done(1, line);
    expect_equal("owner X: forwarded", done.fwd, 1);
    expect_equal("owner X: SnpFwdShared to 0", snoops_seen(line, `GHA_SNP_FWD_SHARED, 0), 1);
    expect_equal("owner X: memory reads", reads_of(line), 0);
    expect_state(0, line, `GHA_ST_O);
    expect_state(1, line, `GHA_ST_S);

    // sharers only, after the owner wrote back: memory read, S
    evict_line(0, line);
    clear_logs();
    read_line(2, line);
    expect_state(2, line, `GHA_ST_S);
    expect_equal("sharers: snoops", snoops_seen(line), 0);
    expect_equal("sharers: memory reads", reads_of(line), 1);
    expect_equal("sharers: CompData", last_done(2, line).had_data && !last_done(2, line).fwd, 1);

    // sharers with R already present (a silent drop): S again
    void'(caches[1].evict(line, 0));
    if (caches[1].get_state(line) == `GHA_ST_I && !caches[1].line_busy(line)) begin
      clear_logs();
      read_line(1, line);
      expect_state(1, line, `GHA_ST_S);
      expect_equal("sharer again: snoops", snoops_seen(line), 0);
    end
    wait_idle();

    // owner R: error completion, nothing changes
    write_line(3, line);
    clear_logs();
    while (!caches[3].raw_request(`GHA_REQ_READ_SHARED, line)) wait_cycles(1);
    wait_line(3, line);
    expect_equal("owner R: err", last_done(3, line).err, `GHA_ERR_PROTOCOL);
    expect_equal("owner R: snoops", snoops_seen(line), 0);
    expect_state(3, line, `GHA_ST_M);
    begin
      logic [31:0] info;
      gha_tb.u_apb.read(REG_ERR_INFO, info);
      expect_equal("owner R: logged class", info[3:0], ERRC_READ_FROM_OWNER);
      expect_equal("owner R: logged requester", info[7:4], 3);
    end
    read_line(0, line);
    finish_test();
  endtask
endmodule
