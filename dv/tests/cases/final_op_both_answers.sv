// A forwarded ReadShared whose CompAck reaches the home before the owner's
// SnpResp: the next transaction of the line waits for both
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;

  localparam int SLOW_ANSWER = 150;

  task automatic run();
    line_t line;
    longint comp_ack;
    longint owner_answer;
    longint next_snoop;
    line = 42'h1_6c00;
    quiet_mesh(4);
    wait_ready();
    read_line(1, line);

    // cache 1's answers to the home are slow, its FwdData is not
    mesh.home_extra_lat[CLS_RSP][1] = SLOW_ANSWER;
    mesh.clear_port_logs();
    clear_logs();
    read_line(2, line);
    do_store(0, line);
    wait_line(0, line, 2000);
    mesh.home_extra_lat[CLS_RSP][1] = 0;

    comp_ack = -1;
    owner_answer = -1;
    foreach (mesh.home_in_log[i]) begin
      if (mesh.home_in_log[i].flit.cls != CLS_RSP) continue;
      if (mesh.home_in_log[i].flit.opcode == `GHA_RSP_COMP_ACK && mesh.home_in_log[i].flit.src == 2 && comp_ack < 0) begin
        comp_ack = mesh.home_in_log[i].when;
      end
      if (mesh.home_in_log[i].flit.opcode == `GHA_RSP_SNP_RESP && mesh.home_in_log[i].flit.src == 1 && owner_answer < 0) begin
        owner_answer = mesh.home_in_log[i].when;
      end
    end
    next_snoop = -1;
    foreach (snoop_log[i]) if (snoop_log[i].fwd_id == 0 && next_snoop < 0) next_snoop = snoop_log[i].when;
    if (comp_ack < 0 || owner_answer < 0 || next_snoop < 0) tb_error("a message of the scenario is missing");
    if (comp_ack >= owner_answer) tb_error("the CompAck did not arrive ahead of the owner's SnpResp");
    if (next_snoop <= owner_answer) begin
      tb_error($sformatf("the next transaction snooped in cycle %0d, the owner's SnpResp arrived in cycle %0d",
                         next_snoop, owner_answer));
    end
    expect_state(0, line, `GHA_ST_M);
    finish_test();
  endtask
endmodule
