// SLVERR on the memory write of a write stash: the writer's Comp carries
// err DATA, AXI_WRITE is logged, and the target keeps the line it was sent
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;
  `include "gha_tb_stash_case.svh"

  localparam int WRITER = 2;
  localparam int TARGET = 0;

  task automatic one_write(string what, line_t line, int kind, bit data_first);
    stash_answer_t a;
    port_stash_t st;
    longint comp;
    mem_write_err[line] = `GHA_AXI_RESP_SLVERR;
    unchecked[line] = 1'b1;
    caches[TARGET].pull_pct = 100;
    // the CompData leaves before the B when the B is slow, after it when the target answers late
    gha_tb.u_axi.write_latency = data_first ? 200 : 4;
    caches[TARGET].stash_delay = data_first ? 0 : 200;
    wait_memory_quiet(20);
    clear_error_log();
    clear_logs();
    mesh.clear_port_logs();
    send_stash(WRITER, line, kind, TARGET);
    wait_stash_done(line);
    caches[TARGET].stash_delay = 0;
    gha_tb.u_axi.write_latency = 20;

    expect_equal({what, ": writer's err"}, last_done(WRITER, line).err, `GHA_ERR_DATA);
    expect_logged(what, ERRC_AXI_WRITE, WRITER);
    expect_stash(what, line, TARGET, `GHA_SNP_STASH_UNIQUE, 1);
    if (last_answer(line, a)) begin
      expect_equal({what, ": poisoned beats of the target's CompData"}, a.poison_beats, 2'b00);
      expect_equal({what, ": err of the target's CompData"}, a.err, `GHA_ERR_OK);
    end
    comp = home_message_cycle(CLS_RSP, `GHA_RSP_COMP, WRITER);
    if (last_stash(line, st) && comp >= 0) begin
      if (data_first && st.data_first > comp) tb_error($sformatf("%s: the CompData did not leave before the writer's Comp", what));
      if (!data_first && st.data_first < comp) tb_error($sformatf("%s: the CompData did not leave after the writer's Comp", what));
    end
    expect_entry(what, line, bit_of(TARGET), TARGET);
    mem_write_err.delete(line);

    // the target keeps its E copy, and its eviction ends the line's life here
    evict_if_held(TARGET, line);
  endtask

  task automatic run();
    line_t line;
    quiet_mesh(4);
    wait_ready();
    stash_counters_start();
    line = 42'h5_C000;
    for (int kind = STASH_WRITE_FULL; kind <= STASH_WRITE_PTL; kind++) begin
      for (int data_first = 1; data_first >= 0; data_first--) begin
        one_write($sformatf("%s, CompData %s the B", stash_kind_name(kind), data_first ? "before" : "after"), line, kind,
                  data_first);
        line++;
      end
    end
    stash_counters_check("write error", 0, 4);
    finish_test();
  endtask
endmodule
