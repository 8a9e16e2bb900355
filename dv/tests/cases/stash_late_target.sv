// A target that answers 500 cycles late delays the later requests of the
// stash's line only: the writer's Comp and the requests of other lines go on
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;
  `include "gha_tb_stash_case.svh"

  localparam int WRITER = 0;
  localparam int TARGET = 1;
  localparam int READER = 2;
  localparam int OTHER = 3;
  localparam int LATE = 500;

  task automatic run();
    line_t line;
    line_t other;
    int waited;
    longint comp;
    longint other_done;
    port_stash_t st;
    string what;
    quiet_mesh(4);
    wait_ready();
    stash_counters_start();
    line = 42'h6_F000;
    other = 42'h6_F800;
    for (int kind = 0; kind < 4; kind++) begin
      for (int pull = 1; pull >= 0; pull--) begin
        what = $sformatf("%s, target %s %0d cycles late", stash_kind_name(kind), pull ? "pulls" : "declines", LATE);
        caches[TARGET].pull_pct = pull ? 100 : 0;
        caches[TARGET].stash_delay = LATE;
        wait_memory_quiet(20);
        clear_logs();
        mesh.clear_port_logs();
        send_stash(WRITER, line, kind, TARGET);
        waited = 0;
        while (stash_snoop_index(line) < 0 && waited < 1000) begin
          wait_cycles(1);
          waited++;
        end
        // a read of the stash's line waits, reads and writes of other lines do not
        do_load(READER, line);
        read_line(OTHER, other);
        write_line(OTHER, other + 1);
        do_write_unique(READER, other + 2, 1);
        wait_line(READER, other + 2);
        other_done = cycle;
        wait_line(WRITER, line);
        wait_line(READER, line);
        wait_stash_done(line);
        caches[TARGET].stash_delay = 0;

        expect_stash(what, line, TARGET, kind == STASH_ONCE_SHARED ? `GHA_SNP_STASH_SHARED : `GHA_SNP_STASH_UNIQUE, pull,
                     `GHA_ST_E, 0);
        if (last_stash(line, st)) begin
          comp = home_message_cycle(CLS_RSP, `GHA_RSP_COMP, WRITER);
          if (comp < 0 || comp >= st.answered) begin
            tb_error($sformatf("%s: writer's Comp in cycle %0d, the target answered in cycle %0d", what, comp, st.answered));
          end
          if (other_done >= st.answered) begin
            tb_error($sformatf("%s: requests of other lines done in cycle %0d, the target answered in cycle %0d", what,
                               other_done, st.answered));
          end
          if (last_done(READER, line).done <= st.answered) begin
            tb_error($sformatf("%s: the read of the stash's line ended in cycle %0d, before the target answered in cycle %0d",
                               what, last_done(READER, line).done, st.answered));
          end
        end
        evict_if_held(TARGET, line);
        evict_if_held(READER, line);
        evict_if_held(OTHER, other);
        evict_if_held(OTHER, other + 1);
        line++;
        other = other + 4;
      end
    end
    stash_counters_check("late target", 0, 8);
    finish_test();
  endtask
endmodule
