// Write stash to a target that holds the line: the write's own snoop reaches
// the target first, and the stash snoop follows its answer
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;
  `include "gha_tb_stash_case.svh"

  localparam int WRITER = 0;
  localparam int OTHER = 1;
  localparam int TARGET = 2;
  localparam int READER = 3;

  task automatic run();
    line_t line;
    int snoops;
    string what;
    quiet_mesh(4);
    wait_ready();
    stash_counters_start();
    clear_error_log();
    line = 42'h5_2000;
    snoops = 0;
    for (int kind = STASH_WRITE_FULL; kind <= STASH_WRITE_PTL; kind++) begin
      for (int pull = 1; pull >= 0; pull--) begin
        for (int slow = 0; slow <= 60; slow += 60) begin
          // the target in E, the model's counterexample
          what = $sformatf("%s, target in E, %s, answer delay %0d", stash_kind_name(kind), pull ? "pulled" : "declined",
                           slow);
          read_line(TARGET, line);
          stash_after_own_snoop(what, line, WRITER, TARGET, kind, pull,
                                kind == STASH_WRITE_FULL ? `GHA_SNP_INV : `GHA_SNP_CLEAN_INV, slow);
          line++;
          snoops++;

          // the target in M: a partial write merges over its dirty line
          what = $sformatf("%s, target in M, %s, answer delay %0d", stash_kind_name(kind), pull ? "pulled" : "declined",
                           slow);
          write_line(TARGET, line);
          stash_after_own_snoop(what, line, WRITER, TARGET, kind, pull,
                                kind == STASH_WRITE_FULL ? `GHA_SNP_INV : `GHA_SNP_CLEAN_INV, slow);
          line++;
          snoops++;

          // the target a sharer beside another one
          what = $sformatf("%s, target a sharer, %s, answer delay %0d", stash_kind_name(kind),
                           pull ? "pulled" : "declined", slow);
          read_line(OTHER, line);
          read_line(TARGET, line);
          evict_line(OTHER, line);
          read_line(READER, line);
          stash_after_own_snoop(what, line, WRITER, TARGET, kind, pull, `GHA_SNP_INV, slow);
          expect_state(READER, line, `GHA_ST_I);
          line++;
          snoops++;
        end
      end
    end
    expect_nothing_logged("target present");
    stash_counters_check("target present", 0, snoops);
    finish_test();
  endtask
endmodule
