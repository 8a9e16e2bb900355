// The target sends a request of its own for the line behind a write stash
// naming it: it declines, and its request, of every opcode, is served after
// the stash has ended and sees the written line
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;
  `include "gha_tb_stash_case.svh"

  localparam int WRITER = 0;
  localparam int TARGET = 1;
  localparam int OTHER = 2;

  task automatic run();
    line_t line;
    int waited;
    string what;
    port_stash_t st;
    quiet_mesh(4);
    wait_ready();
    stash_counters_start();
    line = 42'h5_B000;
    for (int kind = STASH_WRITE_FULL; kind <= STASH_WRITE_PTL; kind++) begin
      for (int own = 0; own < OWN_KINDS; own++) begin
        what = $sformatf("%s to the target, its own %s behind", stash_kind_name(kind), own_name(own));
        caches[TARGET].pull_pct = 100;
        wait_memory_quiet(20);
        clear_logs();
        mesh.clear_port_logs();
        send_stash(WRITER, line, kind, TARGET);
        waited = 0;
        while (arrival_of(WRITER, line) < 0 && waited < 1000) begin
          wait_cycles(1);
          waited++;
        end
        own_request(TARGET, line, own, OTHER);
        wait_own(TARGET, line);
        wait_stash_done(line);

        // the target declined, whatever its buffers, because its own request was outstanding
        if (!first_stash(line, st)) tb_error($sformatf("%s: no stash of the line ended at the port", what));
        expect_equal({what, ": stash target"}, st.tgt, TARGET);
        expect_equal({what, ": target pulled"}, st.pulled, 0);
        if (st.answered >= 0) begin
          foreach (mesh.home_out_log[i]) begin
            if (mesh.home_out_log[i].flit.tgt == TARGET && mesh.home_out_log[i].flit.cls != CLS_SNP
                && mesh.home_out_log[i].flit.opcode != `GHA_RSP_DBID && mesh.home_out_log[i].when < st.answered) begin
              tb_error($sformatf("%s: the home answered the target's own request in cycle %0d, before its decline in cycle %0d",
                                 what, mesh.home_out_log[i].when, st.answered));
            end
          end
        end
        line++;
      end
    end

    // every line read back against the image
    for (int k = 0; k < 2 * OWN_KINDS; k++) read_line(OTHER + 1, 42'h5_B000 + k);
    stash_counters_check("target's own request behind the stash");
    finish_test();
  endtask
endmodule
