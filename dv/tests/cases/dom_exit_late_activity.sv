// An exit sent with reads still in flight, whose data, CompAcks and snoop answers reach the home late in the walk
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;

  localparam int LEAVING = 1;

  task automatic check_bit(string what, logic [11:0] offset, int expected);
    logic [31:0] value;
    gha_tb.u_apb.read(offset, value);
    expect_equal($sformatf("%s bit of requester %0d", what, LEAVING), value[LEAVING], expected);
  endtask

  // Reads of fresh lines go out, then DomainExit follows at once. Memory
  // answers them `delay` cycles later and the requester's answers take as
  // long again, while the others write lines under a forced broadcast so
  // that the leaving requester keeps getting snoops.
  task automatic exit_round(int round, int delay);
    line_t base;
    base = 42'h30_0000 + line_t'(round) * 42'h1000;
    gha_tb.u_axi.read_latency = delay;
    mesh.home_extra_lat[CLS_RSP][LEAVING] = delay;
    mesh.home_extra_lat[CLS_DAT][LEAVING] = delay;
    for (int i = 0; i < 3; i++) do_load(LEAVING, base + line_t'(i));
    start_exit(LEAVING, 0, 1);

    fork
      begin
        for (int i = 0; i < 12; i++) begin
          int writer;
          writer = (LEAVING + 1 + i) % cfg.n_req;
          if (writer == LEAVING) writer = 0;
          do_write_unique(writer, base + line_t'(16 + i % 4), i % 2);
          wait_cycles(delay / 8 + 20);
        end
      end
      begin
        while (mesh.exit_on_port[LEAVING] < 0 && caches[LEAVING].phase != PHASE_OFFLINE) wait_cycles(1);
        if (caches[LEAVING].phase != PHASE_OFFLINE && dom_ack_pins[LEAVING] === 1'b1) begin
          wait_cycles(2);
          check_bit("DOM_EXIT during the walk", REG_DOM_EXIT, 1);
        end
      end
    join
    wait_exit(LEAVING);
    note($sformatf("round %0d: exit with answers %0d cycles late took %0d cycles", round, delay,
                   exit_walk_cycles[LEAVING]));
    check_bit("DOM_EXIT after the exit", REG_DOM_EXIT, 0);
    check_bit("DOM_ONLINE after the exit", REG_DOM_ONLINE, 0);
    mesh.home_extra_lat[CLS_RSP][LEAVING] = 0;
    mesh.home_extra_lat[CLS_DAT][LEAVING] = 0;
    gha_tb.u_axi.read_latency = 20;
    wait_idle();

    enter_domain(LEAVING);
    check_bit("DOM_ONLINE after entering again", REG_DOM_ONLINE, 1);
    read_line(LEAVING, base);
  endtask

  task automatic run();
    int delays[4];
    quiet_mesh(4);
    cfg.capacity = 1000;
    wait_ready();
    gha_tb.u_apb.write(REG_WI_SNOOP, 32'h1);
    // the small build walks a pass in about 1,300 cycles and the large one in 5,200
    delays = '{60, cfg.sweep_cycles * 2, cfg.sweep_cycles * 5, cfg.sweep_cycles * 6};
    foreach (delays[i]) exit_round(i, delays[i]);
    gha_tb.u_apb.write(REG_WI_SNOOP, 32'h0);
    finish_test();
  endtask
endmodule
