// Far atomics: request records, operand layout and the reference ALU

  typedef logic [127:0] atomic_value_t;

  typedef struct {
    logic [3:0] op;
    logic [`GHA_ATOP_W-1:0] atop;
    logic [`GHA_ATSIZE_W-1:0] size;
    logic [5:0] offset;
    line_t line;
    int cache;
    logic [`GHA_TXN_W-1:0] txn;
    beat_t operand;
    logic [`GHA_BE_W-1:0] be;
    bit malformed;
    bit poisoned;
    bit got_dbid;
    logic [`GHA_HTID_W-1:0] htid;
    longint issued;
    longint arrival;
    longint completed;
    longint done;
    logic [1:0] err;
    logic [1:0] expected_err;
    bit line_bad;
    bit unknown;
    atomic_value_t old_value;
    bit applied;
    bit executed;
    longint executed_at;
    int log_index;
  } atomic_t;

  // finished atomics in the order the home completed them
  atomic_t atomic_log[$];

  // Lines whose old value the home sees poisoned, set by the tests that poison an
  // owner's dirty data. Every atomic on such a line expects err DATA.
  bit atomic_poisoned_lines[line_t];

  // Lines whose old value comes whole from an owner's SnpRespData, set by the
  // tests that fail the memory read under a dirty owner. The failed read then
  // leaves the atomic's line good.
  bit atomic_owner_data_lines[line_t];

  // completions of atomics that the cache models checked
  longint stat_atomics;

  function automatic bit is_atomic(logic [4:0] op);
    return op == `GHA_REQ_ATOMIC_STORE || op == `GHA_REQ_ATOMIC_LOAD || op == `GHA_REQ_ATOMIC_SWAP
        || op == `GHA_REQ_ATOMIC_COMPARE;
  endfunction

  function automatic bit atomic_returns_data(logic [3:0] op);
    return op == `GHA_REQ_ATOMIC_LOAD || op == `GHA_REQ_ATOMIC_SWAP || op == `GHA_REQ_ATOMIC_COMPARE;
  endfunction

  function automatic string atomic_name(logic [3:0] op, logic [2:0] atop);
    string ops[8] = '{"ADD", "CLR", "EOR", "SET", "SMAX", "SMIN", "UMAX", "UMIN"};
    case (op)
      `GHA_REQ_ATOMIC_STORE: return {"AtomicStore ", ops[atop]};
      `GHA_REQ_ATOMIC_LOAD: return {"AtomicLoad ", ops[atop]};
      `GHA_REQ_ATOMIC_SWAP: return "AtomicSwap";
      `GHA_REQ_ATOMIC_COMPARE: return "AtomicCompare";
      default: return $sformatf("opcode %0d", op);
    endcase
  endfunction

  function automatic int atomic_bytes(logic [2:0] size);
    return 1 << size;
  endfunction

  function automatic bit atomic_malformed(logic [3:0] op, logic [2:0] atop, logic [2:0] size, logic [5:0] offset);
    int limit;
    limit = (op == `GHA_REQ_ATOMIC_COMPARE) ? 4 : 3;
    if (size > limit) return 1;
    if ((int'(offset) % atomic_bytes(size)) != 0) return 1;
    if ((op == `GHA_REQ_ATOMIC_SWAP || op == `GHA_REQ_ATOMIC_COMPARE) && atop != 0) return 1;
    return 0;
  endfunction

  // byte lane in the beat of the value that travels with the target (compare: the swap value)
  function automatic int atomic_swap_lane(logic [2:0] size, logic [5:0] offset);
    int bytes;
    int base;
    bytes = atomic_bytes(size);
    base = int'(offset[4:0]) & ~(2 * bytes - 1) & 31;
    return (int'(offset[4:0]) == base) ? base + bytes : base;
  endfunction

  function automatic atomic_value_t atomic_mask(logic [2:0] size);
    if (size >= 4) return '1;
    return (atomic_value_t'(1) << (8 * atomic_bytes(size))) - 1;
  endfunction

  // N bytes from byte `first` of a beat or line, zero-extended
  function automatic atomic_value_t beat_field(beat_t value, int first, int bytes);
    atomic_value_t field;
    field = '0;
    for (int b = 0; b < bytes && b < 16 && first + b < 32; b++) field[b*8+:8] = value[(first+b)*8+:8];
    return field;
  endfunction

  function automatic atomic_value_t line_field(line_data_t value, int first, int bytes);
    atomic_value_t field;
    field = '0;
    for (int b = 0; b < bytes && b < 16 && first + b < 64; b++) field[b*8+:8] = value[(first+b)*8+:8];
    return field;
  endfunction

  function automatic line_data_t line_insert(line_data_t value, int first, int bytes, atomic_value_t field);
    line_data_t result;
    result = value;
    for (int b = 0; b < bytes && b < 16 && first + b < 64; b++) result[(first+b)*8+:8] = field[b*8+:8];
    return result;
  endfunction

  // WrData beat of an atomic and its byte enables. The compare value takes
  // the target's own bytes and the swap value the other half of the window.
  function automatic beat_t atomic_operand_beat(logic [3:0] op, logic [2:0] size, logic [5:0] offset,
                                                atomic_value_t value, atomic_value_t swap_value,
                                                output logic [`GHA_BE_W-1:0] be);
    beat_t beat;
    int bytes;
    int lane;
    int other;
    beat = '0;
    be = '0;
    bytes = (size > 4) ? 32 : atomic_bytes(size);
    lane = int'(offset[4:0]);
    for (int b = 0; b < bytes && lane + b < 32; b++) begin
      beat[(lane+b)*8+:8] = value[(b%16)*8+:8];
      be[lane+b] = 1'b1;
    end
    if (op == `GHA_REQ_ATOMIC_COMPARE && size <= 4) begin
      other = atomic_swap_lane(size, offset);
      for (int b = 0; b < bytes && other + b < 32; b++) begin
        beat[(other+b)*8+:8] = swap_value[b*8+:8];
        be[other+b] = 1'b1;
      end
    end
    return beat;
  endfunction

  function automatic bit signed_greater(atomic_value_t a, atomic_value_t b, logic [2:0] size);
    atomic_value_t sign;
    sign = atomic_value_t'(1) << (8 * atomic_bytes(size) - 1);
    return (a ^ sign) > (b ^ sign);
  endfunction

  // new value of the field from old value V and the operand beat
  function automatic atomic_value_t atomic_result(logic [3:0] op, logic [2:0] atop, logic [2:0] size,
                                                  logic [5:0] offset, atomic_value_t old_value, beat_t operand);
    atomic_value_t d;
    atomic_value_t mask;
    int bytes;
    bytes = atomic_bytes(size);
    mask = atomic_mask(size);
    d = beat_field(operand, int'(offset[4:0]), bytes);
    case (op)
      `GHA_REQ_ATOMIC_SWAP: return d;
      `GHA_REQ_ATOMIC_COMPARE: begin
        if (old_value == d) return beat_field(operand, atomic_swap_lane(size, offset), bytes);
        return old_value;
      end
      default: begin
        case (atop)
          `GHA_ATOP_ADD: return (old_value + d) & mask;
          `GHA_ATOP_CLR: return old_value & ~d & mask;
          `GHA_ATOP_EOR: return (old_value ^ d) & mask;
          `GHA_ATOP_SET: return (old_value | d) & mask;
          `GHA_ATOP_SMAX: return signed_greater(old_value, d, size) ? old_value : d;
          `GHA_ATOP_SMIN: return signed_greater(old_value, d, size) ? d : old_value;
          `GHA_ATOP_UMAX: return (old_value > d) ? old_value : d;
          default: return (old_value > d) ? d : old_value;
        endcase
      end
    endcase
  endfunction

  // CompData beat of an atomic: the old value at the target's lanes, the rest zero
  function automatic beat_t atomic_return_beat(logic [2:0] size, logic [5:0] offset, atomic_value_t old_value);
    beat_t beat;
    beat = '0;
    for (int b = 0; b < atomic_bytes(size) && int'(offset[4:0]) + b < 32; b++) begin
      beat[(int'(offset[4:0])+b)*8+:8] = old_value[b*8+:8];
    end
    return beat;
  endfunction

  // atomics of the log on one line, in completion order
  function automatic int atomics_on(line_t line);
    int count;
    count = 0;
    foreach (atomic_log[i]) if (atomic_log[i].line == line) count++;
    return count;
  endfunction
