// Same-line requests that wait behind a memory write whose B comes late
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;

  localparam int B_LATENCY = 600;

  typedef enum int {
    OP_LOAD,
    OP_STORE,
    OP_EVICT,
    OP_CLEAN_SHARED,
    OP_CLEAN_INVALID,
    OP_WRITE_FULL,
    OP_WRITE_PTL
  } op_t;

  task automatic start_op(op_t op, int cache, line_t line);
    case (op)
      OP_LOAD: do_load(cache, line);
      OP_STORE: do_store(cache, line);
      OP_EVICT: do_evict(cache, line);
      OP_CLEAN_SHARED: do_clean(cache, line, 0);
      OP_CLEAN_INVALID: do_clean(cache, line, 1);
      OP_WRITE_FULL: do_write_unique(cache, line, 1);
      OP_WRITE_PTL: do_write_unique(cache, line, 0);
      default: ;
    endcase
  endtask

  // The first request writes memory. Once its AW is in, a second requester
  // sends a request for the line, which reaches the home while the B is
  // still out. The memory model reports any access of the line that starts
  // before that B.
  task automatic behind_write(string what, line_t line, op_t first_op, int first, op_t second_op, int second,
                              int reads, int writes);
    int waited;
    longint arrival;
    clear_logs();
    gha_tb.u_axi.b_seen.delete();
    start_op(first_op, first, line);
    waited = 0;
    while (writes_of(line) == 0 && waited < 5000) begin
      wait_cycles(1);
      waited++;
    end
    if (writes_of(line) == 0) begin
      tb_error($sformatf("%s: the first request wrote no memory", what));
      return;
    end

    start_op(second_op, second, line);
    arrival = -1;
    waited = 0;
    while (arrival < 0 && caches[second].line_busy(line) && waited < 1000) begin
      wait_cycles(1);
      waited++;
      arrival = arrival_of(second, line);
    end
    expect_equal({what, ": second request at the home before the first B"},
                 arrival >= 0 && !gha_tb.u_axi.b_seen.exists(line), 1);

    wait_line(first, line, 5 * B_LATENCY);
    wait_line(second, line, 5 * B_LATENCY);
    expect_equal({what, ": memory reads"}, reads_of(line), reads);
    expect_equal({what, ": memory writes"}, writes_of(line), writes);
  endtask

  task automatic run();
    line_t line;
    line = 42'h5_0200;
    quiet_mesh(4);
    wait_ready();
    gha_tb.u_axi.write_latency = B_LATENCY;
    gha_tb.u_axi.latency_jitter = 0;

    // CleanShared brings the dirty line home, then a read of the sharers
    write_line(1, line);
    behind_write("CleanShared then ReadShared", line, OP_CLEAN_SHARED, 0, OP_LOAD, 2, 1, 1);
    expect_state(1, line, `GHA_ST_S);
    expect_state(2, line, `GHA_ST_S);

    // CleanInvalid, then a read that misses
    line++;
    write_line(1, line);
    behind_write("CleanInvalid then ReadShared", line, OP_CLEAN_INVALID, 0, OP_LOAD, 2, 1, 1);
    expect_state(2, line, `GHA_ST_E);

    // WriteBack, then a read that misses
    line++;
    write_line(1, line);
    behind_write("WriteBack then ReadShared", line, OP_EVICT, 1, OP_LOAD, 2, 1, 1);

    // WriteBack, then a WriteUniqueFull
    line++;
    write_line(1, line);
    behind_write("WriteBack then WriteUniqueFull", line, OP_EVICT, 1, OP_WRITE_FULL, 3, 0, 2);

    // WriteUniqueFull, then a read and a store that miss
    line++;
    behind_write("WriteUniqueFull then ReadShared", line, OP_WRITE_FULL, 0, OP_LOAD, 2, 1, 1);
    line++;
    behind_write("WriteUniqueFull then ReadUnique", line, OP_WRITE_FULL, 0, OP_STORE, 2, 1, 1);

    // WriteUniquePtl over a dirty owner, then a read that misses
    line++;
    write_line(1, line);
    behind_write("WriteUniquePtl then ReadShared", line, OP_WRITE_PTL, 0, OP_LOAD, 3, 1, 1);

    // WriteUniquePtl with no entry, then a WriteUniqueFull
    line++;
    behind_write("WriteUniquePtl then WriteUniqueFull", line, OP_WRITE_PTL, 0, OP_WRITE_FULL, 3, 0, 2);

    // CleanInvalid over sharers and a dirty owner, then a WriteUniquePtl
    line++;
    read_line(2, line);
    read_line(3, line);
    write_line(1, line);
    behind_write("CleanInvalid then WriteUniquePtl", line, OP_CLEAN_INVALID, 0, OP_WRITE_PTL, 3, 0, 2);

    // the later lines are read back against the image
    for (int k = 0; k < 9; k++) read_line(0, 42'h5_0200 + k);
    finish_test();
  endtask
endmodule
