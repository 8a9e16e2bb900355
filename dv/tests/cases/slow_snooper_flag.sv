// WriteUniqueFull to a line two caches share, one of them slow to answer
// its SnpInv; the writer then sets a flag and the slow cache reads flag
// and data
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;

  localparam int SLOW_SNOOP = 300;

  task automatic run();
    line_t data_line;
    line_t flag_line;
    longint comp_when;
    longint slow_answer;
    data_line = 42'h7_3000;
    flag_line = 42'h7_3100;
    quiet_mesh(4);
    wait_ready();
    read_line(2, data_line);
    read_line(3, data_line);
    read_line(3, flag_line);
    expect_state(3, data_line, `GHA_ST_S);

    // cache 3 sees its snoops SLOW_SNOOP cycles late
    mesh.cache_extra_lat[CLS_SNP][3] = SLOW_SNOOP;
    mesh.clear_port_logs();
    do_write_unique(0, data_line, 1);
    wait_line(0, data_line, 2000);
    mesh.cache_extra_lat[CLS_SNP][3] = 0;

    // the writer's Comp left only after cache 3 answered
    expect_state(3, data_line, `GHA_ST_I);
    comp_when = -1;
    slow_answer = -1;
    foreach (mesh.home_out_log[i]) begin
      if (mesh.home_out_log[i].flit.cls == CLS_RSP && mesh.home_out_log[i].flit.opcode == `GHA_RSP_COMP
          && mesh.home_out_log[i].flit.tgt == 0) comp_when = mesh.home_out_log[i].when;
    end
    foreach (mesh.home_in_log[i]) begin
      if (mesh.home_in_log[i].flit.cls == CLS_RSP && mesh.home_in_log[i].flit.opcode == `GHA_RSP_SNP_RESP
          && mesh.home_in_log[i].flit.src == 3) slow_answer = mesh.home_in_log[i].when;
    end
    if (slow_answer < 0) tb_error("cache 3 never answered the SnpInv");
    if (comp_when <= slow_answer) begin
      tb_error($sformatf("WriteUnique Comp in cycle %0d, cache 3's SnpResp only in cycle %0d", comp_when, slow_answer));
    end

    // flag, then data, as the slow cache sees them
    write_line(0, flag_line);
    read_line(3, flag_line);
    read_line(3, data_line);
    read_line(2, data_line);
    finish_test();
  endtask
endmodule
