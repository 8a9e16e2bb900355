// Other requests of a line whose way turned into a wildcard
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;

  localparam int LOST_WAY = 3;
  localparam int OTHER = 1;
  localparam int READER = 2;

  int ways;

  `include "gha_tb_wildcard_lost.svh"

  task automatic check_memory(string what, line_t line, line_data_t expected);
    if (mem_read_line(line) !== expected) begin
      tb_error($sformatf("%s: memory of line %h\n  expected %h\n  seen     %h", what, line, expected,
                         mem_read_line(line)));
    end
  endtask

  // Set up a lost line and send one request for it. Kinds: 0 WriteBack or
  // Evict from its holder, 1 CleanInvalid, 2 CleanShared, 3 ReadShared,
  // 4 ReadUnique, 5 AtomicLoad, the last five from OTHER.
  task automatic lost_line_request(string what, line_t base, int kind, bit clean);
    line_t lines[$];
    line_t line;
    line_data_t old_data;
    int holder;
    int requester;
    fill_set(base, clean, lines);
    lose_line(lines);
    line = lines[LOST_WAY];
    holder = LOST_WAY % cfg.n_req;
    requester = (kind == 0) ? holder : OTHER;
    old_data = image_get(line);

    clear_logs();
    gha_tb.u_apb.write(REG_ERR_STATUS, 32'h3);
    case (kind)
      0: do_evict(holder, line);
      1: do_clean(OTHER, line, 1);
      2: do_clean(OTHER, line, 0);
      3: do_load(OTHER, line);
      4: do_store(OTHER, line);
      default: do_atomic(OTHER, `GHA_REQ_ATOMIC_LOAD, line, 6'h18, `GHA_ATOP_ADD, `GHA_ATSIZE_8, {$urandom, $urandom});
    endcase
    if (kind == 5) wait_atomics(OTHER, 3000);
    else wait_line(requester, line, 3000);
    check_broadcast(what, line);
    expect_state(holder, line, `GHA_ST_I);
    check_logged(what, set_of(line));

    case (kind)
      0: begin
        if (clean) begin
          expect_equal({what, ": Evict answered with Comp"}, last_done(holder, line).stale, 0);
          expect_equal({what, ": memory writes"}, writes_of(line), 0);
        end else begin
          expect_equal({what, ": WriteBack answered with CompStale"}, last_done(holder, line).stale, 1);
          expect_equal({what, ": memory writes"}, writes_of(line), 1);
        end
        check_memory(what, line, old_data);
      end
      1, 2: begin
        expect_equal({what, ": err"}, last_done(OTHER, line).err, `GHA_ERR_OK);
        expect_equal({what, ": memory writes"}, writes_of(line), 1);
        check_memory(what, line, old_data);
      end
      3, 4: begin
        expect_equal({what, ": memory reads"}, reads_of(line), 1);
        expect_equal({what, ": memory writes"}, writes_of(line), 1);
        expect_equal({what, ": grant"}, last_done(OTHER, line).grant, `GHA_ST_E);
        expect_state(OTHER, line, kind == 3 ? `GHA_ST_E : `GHA_ST_M);
      end
      default: begin
        expect_equal({what, ": err"}, last_atomic(OTHER, line).err, `GHA_ERR_OK);
        expect_equal({what, ": old value"}, last_atomic(OTHER, line).old_value, old_data[8'h18*8+:64]);
      end
    endcase

    // a later read sees the last write
    wait_idle();
    wait_memory_quiet(40);
    if (caches[OTHER].get_state(line) != `GHA_ST_I) evict_line(OTHER, line);
    read_line(READER, line);
    evict_line(READER, line);
  endtask

  task automatic run();
    ways = (cfg.n_req > 4) ? 16 : 8;
    quiet_mesh(4);
    cfg.watchdog = 3000;
    cfg.capacity = 64;
    wait_ready();

    lost_line_request("WriteBack", 42'h4_2010, 0, 0);
    lost_line_request("Evict", 42'h4_2020, 0, 1);
    lost_line_request("CleanInvalid", 42'h4_2030, 1, 0);
    lost_line_request("CleanShared", 42'h4_2040, 2, 0);
    lost_line_request("ReadShared", 42'h4_2050, 3, 0);
    lost_line_request("ReadUnique", 42'h4_2060, 4, 0);
    lost_line_request("AtomicLoad", 42'h4_2070, 5, 0);
    finish_test();
  endtask
endmodule
