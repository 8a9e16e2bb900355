// Upgrade from S and from O, with and without other sharers
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;

  task automatic run();
    line_t line;
    done_record_t done;
    line = 42'h4_00c0;
    quiet_mesh(4);
    wait_ready();

    // R a sharer among others: SnpInv to P - R with acks to R, Comp grants M
    write_line(0, line);
    read_line(1, line);
    read_line(2, line);
    clear_logs();
    write_line(1, line);
    done = last_done(1, line);
    expect_equal("sharer: no data", done.had_data, 0);
    expect_equal("sharer: grant M", done.grant, `GHA_ST_M);
    expect_equal("sharer: ack_cnt", done.ack_cnt, 2);
    expect_equal("sharer: SnpInv to the owner in O", snoops_seen(line, `GHA_SNP_INV, 0, 1), 1);
    expect_equal("sharer: SnpInv to the other sharer", snoops_seen(line, `GHA_SNP_INV, 2, 1), 1);
    expect_equal("sharer: memory reads", reads_of(line), 0);
    expect_state(1, line, `GHA_ST_M);

    // R the owner in O with a sharer
    read_line(3, line);
    expect_state(1, line, `GHA_ST_O);
    clear_logs();
    write_line(1, line);
    done = last_done(1, line);
    expect_equal("owner O: no data", done.had_data, 0);
    expect_equal("owner O: ack_cnt", done.ack_cnt, 1);
    expect_equal("owner O: SnpInv", snoops_seen(line, `GHA_SNP_INV, 3, 1), 1);
    expect_state(3, line, `GHA_ST_I);

    // later readers see the new owner
    clear_logs();
    read_line(2, line);
    expect_equal("after upgrade: forward from 1", snoops_seen(line, `GHA_SNP_FWD_SHARED, 1), 1);
    finish_test();
  endtask
endmodule
