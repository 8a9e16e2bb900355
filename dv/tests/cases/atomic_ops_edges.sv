// Every atomic operation and size at the edges of its arithmetic, on lines no cache holds
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;

  localparam line_t BASE = 42'h9_0000;

  int cases;

  // targets rotate through the first and last lanes of both beats
  function automatic logic [5:0] target_offset(int index, logic [2:0] size);
    int bytes;
    bytes = atomic_bytes(size);
    case (index % 4)
      0: return 6'h0;
      1: return 6'(64 - bytes);
      2: return 6'h20;
      default: return 6'(32 - bytes);
    endcase
  endfunction

  // set a field with swaps of at most 8 bytes
  task automatic set_field(line_t line, logic [5:0] offset, logic [2:0] size, atomic_value_t value);
    if (size == `GHA_ATSIZE_16) begin
      atomic_line(2, `GHA_REQ_ATOMIC_SWAP, line, offset, 0, `GHA_ATSIZE_8, value[63:0]);
      atomic_line(2, `GHA_REQ_ATOMIC_SWAP, line, offset + 6'd8, 0, `GHA_ATSIZE_8, value[127:64]);
    end else begin
      atomic_line(2, `GHA_REQ_ATOMIC_SWAP, line, offset, 0, size, value);
    end
  endtask

  // read a field back with AtomicLoad ADD 0, which leaves it unchanged
  task automatic read_field(line_t line, logic [5:0] offset, logic [2:0] size, output atomic_value_t value);
    atomic_t low;
    atomic_t high;
    if (size == `GHA_ATSIZE_16) begin
      atomic_line(3, `GHA_REQ_ATOMIC_LOAD, line, offset, `GHA_ATOP_ADD, `GHA_ATSIZE_8, 0);
      low = last_atomic(3, line);
      atomic_line(3, `GHA_REQ_ATOMIC_LOAD, line, offset + 6'd8, `GHA_ATOP_ADD, `GHA_ATSIZE_8, 0);
      high = last_atomic(3, line);
      value = {high.old_value[63:0], low.old_value[63:0]};
    end else begin
      atomic_line(3, `GHA_REQ_ATOMIC_LOAD, line, offset, `GHA_ATOP_ADD, size, 0);
      low = last_atomic(3, line);
      value = low.old_value;
    end
  endtask

  // V is set, the operation applies D (and W), and the field must end as expected
  task automatic check_case(logic [3:0] op, logic [2:0] atop, logic [2:0] size, atomic_value_t old_value,
                            atomic_value_t operand, atomic_value_t swap_value, atomic_value_t expected);
    line_t line;
    logic [5:0] offset;
    atomic_t done;
    atomic_value_t seen;
    string what;
    line = BASE + line_t'(cases);
    offset = target_offset(cases, size);
    cases++;
    what = $sformatf("%s size %0d offset %0d V %h D %h", atomic_name(op, atop), atomic_bytes(size), offset, old_value,
                     operand);
    set_field(line, offset, size, old_value);
    atomic_line(1, op, line, offset, atop, size, operand, swap_value);
    done = last_atomic(1, line);
    if (done.old_value !== old_value) tb_error($sformatf("%s: old value %h", what, done.old_value));
    read_field(line, offset, size, seen);
    if (seen !== expected) tb_error($sformatf("%s: field ends as %h, expected %h", what, seen, expected));
    read_line(0, line);
  endtask

  task automatic run();
    atomic_value_t mask;
    atomic_value_t sign;
    atomic_value_t smax;
    quiet_mesh(4);
    wait_ready();
    cases = 0;

    for (int s = 0; s < 4; s++) begin
      logic [2:0] size;
      size = 3'(s);
      mask = atomic_mask(size);
      sign = atomic_value_t'(1) << (8 * atomic_bytes(size) - 1);
      smax = mask >> 1;
      for (int store = 0; store < 2; store++) begin
        logic [3:0] op;
        op = store ? `GHA_REQ_ATOMIC_STORE : `GHA_REQ_ATOMIC_LOAD;

        // carry out and signed overflow
        check_case(op, `GHA_ATOP_ADD, size, mask, 1, 0, 0);
        check_case(op, `GHA_ATOP_ADD, size, smax, 1, 0, sign);
        check_case(op, `GHA_ATOP_ADD, size, mask, mask, 0, mask - 1);

        // bitwise
        check_case(op, `GHA_ATOP_CLR, size, mask, sign | 1, 0, mask & ~(sign | 1));
        check_case(op, `GHA_ATOP_EOR, size, mask, smax, 0, sign);
        check_case(op, `GHA_ATOP_SET, size, 0, sign, 0, sign);

        // signed min and max against each other, and -1 against 0
        check_case(op, `GHA_ATOP_SMAX, size, sign, smax, 0, smax);
        check_case(op, `GHA_ATOP_SMAX, size, mask, 0, 0, 0);
        check_case(op, `GHA_ATOP_SMIN, size, sign, smax, 0, sign);
        check_case(op, `GHA_ATOP_SMIN, size, 0, mask, 0, mask);

        // unsigned, where -1 is the largest
        check_case(op, `GHA_ATOP_UMAX, size, mask, 0, 0, mask);
        check_case(op, `GHA_ATOP_UMAX, size, smax, sign, 0, sign);
        check_case(op, `GHA_ATOP_UMIN, size, mask, 0, 0, 0);
        check_case(op, `GHA_ATOP_UMIN, size, sign, smax, 0, smax);
      end
      check_case(`GHA_REQ_ATOMIC_SWAP, 0, size, sign, mask, 0, mask);
      check_case(`GHA_REQ_ATOMIC_SWAP, 0, size, mask, 0, 0, 0);
    end

    // compare hit and miss on every size, 16 bytes included
    for (int s = 0; s < 5; s++) begin
      logic [2:0] size;
      atomic_value_t value;
      atomic_value_t swap_value;
      size = 3'(s);
      mask = atomic_mask(size);
      value = {$urandom, $urandom, $urandom, $urandom} & mask;
      swap_value = {$urandom, $urandom, $urandom, $urandom} & mask;
      check_case(`GHA_REQ_ATOMIC_COMPARE, 0, size, value, value, swap_value, swap_value);
      check_case(`GHA_REQ_ATOMIC_COMPARE, 0, size, value, value ^ 1, swap_value, value);
      check_case(`GHA_REQ_ATOMIC_COMPARE, 0, size, mask, mask, 0, 0);
      check_case(`GHA_REQ_ATOMIC_COMPARE, 0, size, 0, atomic_value_t'(1) << (8 * atomic_bytes(size) - 1), mask, 0);
    end
    note($sformatf("%0d cases", cases));
    finish_test();
  endtask
endmodule
