// Atomics on an owner's dirty line whose memory read fails
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;

  localparam int OWNER = 2;
  localparam int ATOMIC_FROM = 3;
  localparam int READER = 0;

  typedef struct {
    logic [3:0] op;
    logic [2:0] atop;
  } kind_t;

  task automatic check_logged(string what, logic [3:0] expected);
    logic [31:0] value;
    gha_tb.u_apb.read(REG_ERR_INFO, value);
    expect_equal({what, ": logged class"}, value[3:0], expected);
  endtask

  task automatic clear_log();
    gha_tb.u_apb.write(REG_ERR_STATUS, 32'h3);
  endtask

  // random well-formed field of an atomic kind
  function automatic void pick_field(logic [3:0] op, output logic [2:0] size, output logic [5:0] offset);
    int limit;
    limit = (op == `GHA_REQ_ATOMIC_COMPARE) ? 4 : 3;
    size = 3'(rand_range(0, limit));
    offset = 6'(rand_range(0, 63) & ~((1 << size) - 1));
  endfunction

  // One atomic on an M line of the owner while both R beats fail. The
  // owner's SnpRespData is the whole old line, so the atomic must apply
  // with err OK, and memory must take the new line.
  task automatic dirty_owner(string what, line_t line, kind_t kind, logic [1:0] resp, bit slow_owner);
    logic [2:0] size;
    logic [5:0] offset;
    atomic_value_t operand;
    atomic_value_t swap_value;
    line_data_t dirty;
    atomic_value_t old_value;
    atomic_value_t new_value;
    atomic_t done;
    logic [`GHA_BE_W-1:0] be;
    int bytes;

    write_line(OWNER, line);
    expect_state(OWNER, line, `GHA_ST_M);
    dirty = image_get(line);
    pick_field(kind.op, size, offset);
    bytes = atomic_bytes(size);
    old_value = line_field(dirty, int'(offset), bytes);
    operand = {$urandom, $urandom, $urandom, $urandom} & atomic_mask(size);
    swap_value = {$urandom, $urandom, $urandom, $urandom} & atomic_mask(size);

    // a compare that matches half of the time
    if (kind.op == `GHA_REQ_ATOMIC_COMPARE && chance(50)) operand = old_value;

    mem_read_err[line] = resp;
    atomic_owner_data_lines[line] = 1'b1;
    clear_logs();
    clear_log();
    if (slow_owner) mesh.cache_extra_lat[CLS_SNP][OWNER] = 60;
    atomic_line(ATOMIC_FROM, kind.op, line, offset, kind.atop, size, operand, swap_value);
    mesh.cache_extra_lat[CLS_SNP][OWNER] = 0;
    done = last_atomic(ATOMIC_FROM, line);
    expect_equal({what, ": err"}, done.err, `GHA_ERR_OK);
    if (atomic_returns_data(kind.op)) expect_equal({what, ": old value"}, done.old_value == old_value, 1);
    expect_equal({what, ": SnpCleanInv to the owner"}, snoops_seen(line, `GHA_SNP_CLEAN_INV, OWNER, 0), 1);
    expect_equal({what, ": memory reads"}, reads_of(line), 1);
    expect_state(OWNER, line, `GHA_ST_I);

    // memory holds the new line after the one write
    wait_memory_quiet(50);
    expect_equal({what, ": memory writes"}, writes_of(line), 1);
    new_value = atomic_result(kind.op, kind.atop, size, offset, old_value,
                              atomic_operand_beat(kind.op, size, offset, operand, swap_value, be));
    if (mem_read_line(line) !== line_insert(dirty, int'(offset), bytes, new_value)) begin
      tb_error($sformatf("%s: memory of line %h does not hold the owner's line with the new field\n  expected %h\n  seen     %h",
                         what, line, line_insert(dirty, int'(offset), bytes, new_value), mem_read_line(line)));
    end
    check_logged(what, ERRC_AXI_READ);

    // a later read sees the result
    mem_read_err.delete(line);
    atomic_owner_data_lines.delete(line);
    read_line(READER, line);
    evict_line(READER, line);
  endtask

  task automatic run();
    kind_t kinds[$];
    line_t line;
    line_data_t dirty;
    line_data_t original;
    atomic_t first;
    atomic_t second;
    int index;
    quiet_mesh(4);
    wait_ready();

    // every kind that returns a value, and AtomicStore
    for (int atop = 0; atop < 8; atop++) kinds.push_back('{op: `GHA_REQ_ATOMIC_LOAD, atop: 3'(atop)});
    kinds.push_back('{op: `GHA_REQ_ATOMIC_SWAP, atop: 0});
    kinds.push_back('{op: `GHA_REQ_ATOMIC_COMPARE, atop: 0});
    kinds.push_back('{op: `GHA_REQ_ATOMIC_COMPARE, atop: 0});
    kinds.push_back('{op: `GHA_REQ_ATOMIC_STORE, atop: `GHA_ATOP_ADD});
    kinds.push_back('{op: `GHA_REQ_ATOMIC_STORE, atop: `GHA_ATOP_SET});

    // The owner answers before the R beats, or well after them, so that the
    // failed read is in first.
    index = 0;
    foreach (kinds[k]) begin
      for (int slow = 0; slow < 2; slow++) begin
        line = 42'hb_2000 + index;
        dirty_owner($sformatf("%s, SLVERR%s", atomic_name(kinds[k].op, kinds[k].atop), slow ? ", slow owner" : ""), line,
                    kinds[k], `GHA_AXI_RESP_SLVERR, slow);
        index++;
        line = 42'hb_2000 + index;
        dirty_owner($sformatf("%s, DECERR%s", atomic_name(kinds[k].op, kinds[k].atop), slow ? ", slow owner" : ""), line,
                    kinds[k], `GHA_AXI_RESP_DECERR, slow);
        index++;
      end
    end

    // In a run of two behind the dirty owner, the second arrives long before
    // the first can execute, so it takes the passed line and must not read
    // memory again.
    line = 42'hb_2100;
    write_line(OWNER, line);
    dirty = image_get(line);
    mem_read_err[line] = `GHA_AXI_RESP_SLVERR;
    atomic_owner_data_lines[line] = 1'b1;
    clear_logs();
    clear_log();
    do_atomic_arrived(ATOMIC_FROM, `GHA_REQ_ATOMIC_LOAD, line, 6'h10, `GHA_ATOP_ADD, `GHA_ATSIZE_8, 64'h1);
    do_atomic(1, `GHA_REQ_ATOMIC_SWAP, line, 6'h10, 0, `GHA_ATSIZE_8, 64'h5a5a);
    wait_atomics(ATOMIC_FROM);
    wait_atomics(1);
    first = last_atomic(ATOMIC_FROM, line);
    second = last_atomic(1, line);
    expect_equal("run: first err", first.err, `GHA_ERR_OK);
    expect_equal("run: second err", second.err, `GHA_ERR_OK);
    expect_equal("run: first old value", first.old_value, dirty[16*8+:64]);
    expect_equal("run: second old value", second.old_value, dirty[16*8+:64] + 64'h1);
    wait_memory_quiet(50);
    expect_equal("run: memory reads", reads_of(line), 1);
    expect_equal("run: memory writes", writes_of(line), 1);
    if (mem_read_line(line)[16*8+:64] !== 64'h5a5a) tb_error("run: memory does not hold the swapped value");
    check_logged("run", ERRC_AXI_READ);
    mem_read_err.delete(line);
    atomic_owner_data_lines.delete(line);
    read_line(READER, line);

    // A clean E owner sends no data, so the failed read fails the atomic
    // with err DATA, a poisoned beat and no memory write.
    line = 42'hb_2200;
    read_line(OWNER, line);
    expect_state(OWNER, line, `GHA_ST_E);
    original = mem_read_line(line);
    mem_read_err[line] = `GHA_AXI_RESP_SLVERR;
    clear_logs();
    clear_log();
    atomic_line(ATOMIC_FROM, `GHA_REQ_ATOMIC_LOAD, line, 6'h0, `GHA_ATOP_ADD, `GHA_ATSIZE_4, 32'h1);
    expect_equal("clean owner: err", last_atomic(ATOMIC_FROM, line).err, `GHA_ERR_DATA);
    wait_memory_quiet(50);
    expect_equal("clean owner: memory writes", writes_of(line), 0);
    if (mem_read_line(line) !== original) tb_error("clean owner: memory changed after a failed read");
    check_logged("clean owner", ERRC_AXI_READ);
    mem_read_err.delete(line);
    finish_test();
  endtask
endmodule
