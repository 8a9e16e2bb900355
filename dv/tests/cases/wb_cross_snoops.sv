// A WriteBack, and an Evict, crossing each snoop type
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;

  typedef enum int {
    CROSS_FWD_SHARED,
    CROSS_FWD_UNIQUE,
    CROSS_INV,
    CROSS_CLEAN_INV,
    CROSS_CLEAN_SHARED
  } cross_t;

  // Cache 0 holds the line dirty (or clean for an Evict); cache 1 sends
  // the request that snoops it, and 0 evicts one cycle later, so the snoop
  // finds the eviction buffer.
  task automatic cross_case(cross_t kind, line_t line, bit dirty);
    done_record_t done;
    if (dirty) write_line(0, line);
    else read_line(0, line);
    clear_logs();
    case (kind)
      CROSS_FWD_SHARED: do_load(1, line);
      CROSS_FWD_UNIQUE: do_store(1, line);
      CROSS_INV: do_write_unique(1, line, 1);
      CROSS_CLEAN_INV: do_clean(1, line, 1);
      default: do_clean(1, line, 0);
    endcase
    wait_cycles(1);
    do_evict(0, line);
    wait_idle();
    wait_memory_quiet(50);
    done = last_done(0, line);
    if (caches[0].buffer_answers == 0) tb_error($sformatf("case %s: the snoop missed the eviction buffer", kind.name()));
    caches[0].buffer_answers = 0;
    if (dirty) begin
      expect_equal($sformatf("case %s: CompStale", kind.name()), done.stale, 1);
    end
    case (kind)
      CROSS_FWD_SHARED: begin
        expect_state(1, line, dirty ? `GHA_ST_O : `GHA_ST_S);
        expect_equal($sformatf("case %s: memory writes", kind.name()), writes_of(line), 0);
      end
      CROSS_FWD_UNIQUE: begin
        expect_state(1, line, `GHA_ST_M);
        expect_equal($sformatf("case %s: memory writes", kind.name()), writes_of(line), 0);
      end
      CROSS_CLEAN_INV, CROSS_CLEAN_SHARED: begin
        expect_equal($sformatf("case %s: memory writes", kind.name()), writes_of(line), dirty ? 1 : 0);
      end
      default: ;
    endcase

    // a third requester reads, then everyone lets go
    read_line(2, line);
    write_line(3, line);
    evict_line(3, line);
  endtask

  task automatic run();
    quiet_mesh(6);
    wait_ready();
    for (int kind = 0; kind < 5; kind++) begin
      cross_case(cross_t'(kind), 42'hb_0280 + kind, 1);
      cross_case(cross_t'(kind), 42'hb_0300 + kind, 0);
    end
    finish_test();
  endtask
endmodule
