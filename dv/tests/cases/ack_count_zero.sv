// The only sharer upgrades: no snoop, AckCnt 0, and the home must then
// record it as owner
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;

  task automatic run();
    line_t line;
    done_record_t done;
    line = 42'ha_0240;
    quiet_mesh(4);
    wait_ready();

    // make 1 the only sharer: 0 reads (E), 1 reads (0 goes O), 0 writes back
    read_line(0, line);
    read_line(1, line);
    evict_line(0, line);
    expect_state(1, line, `GHA_ST_S);

    clear_logs();
    write_line(1, line);
    done = last_done(1, line);
    expect_equal("ack_cnt", done.ack_cnt, 0);
    expect_equal("no data", done.had_data, 0);
    expect_equal("snoops", snoops_seen(line), 0);
    expect_state(1, line, `GHA_ST_M);

    // a reader must get the new data from 1, not stale data from memory
    clear_logs();
    read_line(2, line);
    expect_equal("reader forwarded from 1", snoops_seen(line, `GHA_SNP_FWD_SHARED, 1), 1);
    clear_logs();
    write_line(3, line);
    expect_equal("ReadUnique forwarded from 1", snoops_seen(line, `GHA_SNP_FWD_UNIQUE, 1), 1);

    finish_test();
  endtask
endmodule
