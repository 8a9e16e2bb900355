// A victim recall of a stash's line is ordered behind the stash: after a
// pull it recalls the target's copy, after a decline it finds the line gone.
// Every way of the set but the stash's is disabled, so a miss in the set must
// take that way.
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;
  `include "gha_tb_stash_case.svh"

  localparam int WRITER = 0;
  localparam int TARGET = 1;
  localparam int READER = 2;

  task automatic run();
    line_t line;
    line_t miss;
    int way;
    int waited;
    int ways;
    port_stash_t st;
    quiet_mesh(4);
    wait_ready();
    stash_counters_start();
    ways = (cfg.n_req > 4) ? 16 : 8;
    line = 42'h6_A000;
    for (int pull = 1; pull >= 0; pull--) begin
      string what;
      what = pull ? "recall behind a pulled stash" : "recall behind a declined stash";
      miss = same_set_line(line, 1);
      caches[TARGET].pull_pct = pull ? 100 : 0;
      caches[TARGET].stash_delay = 150;
      wait_memory_quiet(20);
      clear_logs();
      send_stash(WRITER, line, STASH_WRITE_FULL, TARGET);
      way = -1;
      waited = 0;
      while (way < 0 && waited < 1000) begin
        wait_cycles(1);
        waited++;
        if (stash_open(line)) way = gha_tb.u_inclusion.way_of(line);
      end
      if (way < 0) begin
        tb_error($sformatf("%s: no live stash with an entry for line %h", what, line));
      end else begin
        gha_tb.u_apb.write(REG_WI_WAY_DISABLE, 32'(((1 << ways) - 1) & ~(1 << way)));
        do_load(READER, miss);
      end
      wait_line(READER, miss);
      wait_stash_done(line);
      caches[TARGET].stash_delay = 0;
      gha_tb.u_apb.write(REG_WI_WAY_DISABLE, 32'h0);

      expect_state(READER, miss, `GHA_ST_E);
      expect_state(TARGET, line, `GHA_ST_I);
      expect_entry(what, line, '0, -1);
      if (last_stash(line, st)) begin
        foreach (snoop_log[i]) begin
          if (snoop_log[i].line == line && !is_stash_snoop(5'(snoop_log[i].opcode)) && snoop_log[i].when <= st.answered) begin
            tb_error($sformatf("%s: snoop opcode %0d of the line in cycle %0d, before the target's answer in cycle %0d", what,
                               snoop_log[i].opcode, snoop_log[i].when, st.answered));
          end
          if (pull && snoop_log[i].line == line && snoop_log[i].opcode == `GHA_SNP_CLEAN_INV && snoop_log[i].when <= st.acked) begin
            tb_error($sformatf("%s: recall of the target's copy in cycle %0d, before its CompAck in cycle %0d", what,
                               snoop_log[i].when, st.acked));
          end
        end
      end
      expect_equal({what, ": recall snoops of the line"}, snoops_seen(line, `GHA_SNP_CLEAN_INV, TARGET), pull ? 1 : 0);
      expect_stash(what, line, TARGET, `GHA_SNP_STASH_UNIQUE, pull, `GHA_ST_E, 0);
      line = line + 16;
    end
    stash_counters_check("recall behind a stash", 0, 2);
    finish_test();
  endtask
endmodule
