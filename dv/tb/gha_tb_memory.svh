// Memory contents, the global memory image and the single-writer table

  // AXI memory contents, one entry a 32-byte beat, keyed by addr[47:5]
  beat_t mem_beats[logic [`GHA_ADDR_W-6:0]];

  // AXI accesses in flight, kept by the memory model
  int axi_outstanding;

  // memory accesses of each line, for directed tests
  int axi_reads[line_t];
  int axi_writes[line_t];

  // every snoop the home sent, for directed tests
  typedef struct {
    longint when;
    logic [2:0] opcode;
    int tgt;
    line_t line;
    logic [`GHA_HTID_W-1:0] htid;
    bit ack_to_req;
    int fwd_id;
  } snoop_record_t;
  snoop_record_t snoop_log[$];

  // While mem_read_hold is set, a read returns data only when
  // mem_read_allow holds a grant for its ID, and each returned read uses
  // one grant. B responses follow the same rule with the write knobs.
  bit mem_read_hold;
  int mem_read_allow[int];
  bit mem_write_hold;
  int mem_write_allow[int];

  // reads accepted on AR and not yet returned, and writes accepted on AW
  // and not yet answered on B, counted by ID
  int mem_reads_open[int];
  int mem_writes_open[int];

  // AR handshakes, for directed tests
  typedef struct {
    longint when;
    logic [`GHA_HTID_W-1:0] id;
    line_t line;
  } ar_record_t;
  ar_record_t ar_log[$];
  // last R beats, for the stash latency figures
  ar_record_t r_last_log[$];

  // lines whose AXI accesses fail, with the response to give
  logic [1:0] mem_read_err[line_t];
  logic [1:0] mem_write_err[line_t];

  // global image: the last store in the global order of every line touched
  line_data_t image[line_t];

  // Lines whose data may legally differ from the image (poisoned or lost
  // by an injected memory error). Data checks skip them.
  bit unchecked[line_t];

  // state of every cache for every line, 3 bits a requester
  logic [MAX_REQ*3-1:0] global_state[line_t];

  typedef struct packed {
    logic [3:0] cache;
    line_t line;
  } cache_line_t;

  // cache lines that became valid this cycle, drained by the inclusion check
  cache_line_t newly_valid[$];

  // valid lines of each snoop filter set, for the inclusion check
  typedef bit line_set_t[line_t];
  line_set_t set_lines[int];

  // snoop filter sets holding an injected error, which the inclusion check skips
  bit sf_wildcard_sets[int];

  function automatic beat_t mem_initial(logic [`GHA_ADDR_W-6:0] index);
    beat_t value;
    for (int i = 0; i < 8; i++) value[i*32+:32] = 32'h9e37_79b9 * (index[31:0] + i) ^ {index[42:32], 21'h0} ^ (i << 28);
    return value;
  endfunction

  function automatic beat_t mem_read_beat(logic [`GHA_ADDR_W-1:0] addr);
    logic [`GHA_ADDR_W-6:0] index;
    index = addr[`GHA_ADDR_W-1:5];
    if (!mem_beats.exists(index)) return mem_initial(index);
    return mem_beats[index];
  endfunction

  function automatic void mem_write_beat(logic [`GHA_ADDR_W-1:0] addr, beat_t data, logic [`GHA_BE_W-1:0] strobe);
    beat_t value;
    value = mem_read_beat(addr);
    for (int b = 0; b < `GHA_BE_W; b++) if (strobe[b]) value[b*8+:8] = data[b*8+:8];
    mem_beats[addr[`GHA_ADDR_W-1:5]] = value;
    trace(addr[`GHA_ADDR_W-1:`GHA_OFFSET_W], $sformatf("memory beat %0d strobe %h", addr[5], strobe));
  endfunction

  function automatic line_data_t mem_read_line(line_t line);
    return {mem_read_beat({line, 6'h20}), mem_read_beat({line, 6'h00})};
  endfunction

  function automatic line_data_t image_get(line_t line);
    if (!image.exists(line)) image[line] = mem_read_line(line);
    return image[line];
  endfunction

  // one line whose every event is printed, for debugging
  bit trace_enable;
  line_t trace_line;

  function automatic void trace(line_t line, string what);
    if (trace_enable && line == trace_line) $display("[%0d] trace %h: %s", cycle, line, what);
  endfunction

  function automatic void image_store(line_t line, line_data_t data);
    trace(line, $sformatf("image %h", data[127:0]));
    image[line] = data;
  endfunction

  // Merge bytes under a 64-bit line strobe.
  function automatic line_data_t merge_bytes(line_data_t old_data, line_data_t new_data, logic [63:0] strobe);
    line_data_t value;
    value = old_data;
    for (int b = 0; b < 64; b++) if (strobe[b]) value[b*8+:8] = new_data[b*8+:8];
    return value;
  endfunction

  function automatic void check_line_data(line_t line, line_data_t seen, string what);
    line_data_t expected;
    if (unchecked.exists(line)) return;
    expected = image_get(line);
    if (seen !== expected) begin
      tb_error($sformatf("%s line %h: data differs from the global image\n  expected %h\n  seen     %h",
                         what, line, expected, seen));
    end
  endfunction

  function automatic logic [2:0] state_of(int cache, line_t line);
    if (!global_state.exists(line)) return `GHA_ST_I;
    return global_state[line][cache*3+:3];
  endfunction

  // Every change of a cache line state goes through here, so the
  // single-writer rule is checked at each change.
  function automatic void set_global_state(int cache, line_t line, logic [2:0] state);
    logic [MAX_REQ*3-1:0] vector;
    int exclusive;
    int owned;
    int valid;
    int set;
    logic [2:0] old_state;
    vector = global_state.exists(line) ? global_state[line] : '0;
    old_state = vector[cache*3+:3];
    trace(line, $sformatf("cache %0d %s -> %s", cache, state_name(old_state), state_name(state)));
    vector[cache*3+:3] = state;
    exclusive = 0;
    owned = 0;
    valid = 0;
    for (int r = 0; r < MAX_REQ; r++) begin
      case (vector[r*3+:3])
        `GHA_ST_E, `GHA_ST_M: exclusive++;
        `GHA_ST_O: owned++;
        default: ;
      endcase
      if (vector[r*3+:3] != `GHA_ST_I) valid++;
    end
    if (exclusive > 1 || (exclusive == 1 && valid > 1) || owned > 1) begin
      string states;
      states = "";
      for (int r = 0; r < cfg.n_req; r++) states = {states, state_name(vector[r*3+:3])};
      tb_error($sformatf("single writer broken on line %h after cache %0d went to %s: states %s",
                         line, cache, state_name(state), states));
    end
    set = set_of(line);
    if (vector == '0) begin
      global_state.delete(line);
      if (set_lines.exists(set)) begin
        set_lines[set].delete(line);
        if (set_lines[set].num() == 0) set_lines.delete(set);
      end
    end else begin
      global_state[line] = vector;
      set_lines[set][line] = 1'b1;
    end
    if (old_state == `GHA_ST_I && state != `GHA_ST_I) newly_valid.push_back('{cache: 4'(cache), line: line});
  endfunction

  function automatic void clear_models_state();
    global_state.delete();
    set_lines.delete();
    newly_valid.delete();
    image.delete();
    unchecked.delete();
    sf_wildcard_sets.delete();
  endfunction
