// Stash requests, pulled stashes and the stash counts seen at the ports

  localparam logic [4:0] REQ_STASH_ONCE_SHARED = 5'h0E;
  localparam logic [4:0] REQ_STASH_ONCE_UNIQUE = 5'h0F;

  function automatic bit is_stash_once(logic [4:0] op);
    return op == REQ_STASH_ONCE_SHARED || op == REQ_STASH_ONCE_UNIQUE;
  endfunction

  function automatic bit is_stash_snoop(logic [4:0] op);
    return op == 5'(`GHA_SNP_STASH_UNIQUE) || op == 5'(`GHA_SNP_STASH_SHARED);
  endfunction

  // A StashOnce always carries a stash, and a WriteUnique carries one when
  // stash_valid is set. The home ignores the stash fields of other opcodes.
  function automatic bit carries_stash(flit_t f);
    if (is_stash_once(f.opcode)) return 1;
    return f.stash_valid && (f.opcode == 5'(`GHA_REQ_WRITE_UNIQUE_FULL) || f.opcode == 5'(`GHA_REQ_WRITE_UNIQUE_PTL));
  endfunction

  function automatic string stash_op_name(logic [4:0] op, bit stash_valid);
    case (op)
      REQ_STASH_ONCE_SHARED: return "StashOnceShared";
      REQ_STASH_ONCE_UNIQUE: return "StashOnceUnique";
      5'(`GHA_REQ_WRITE_UNIQUE_FULL): return stash_valid ? "WriteUniqueFull with a stash" : "WriteUniqueFull";
      5'(`GHA_REQ_WRITE_UNIQUE_PTL): return stash_valid ? "WriteUniquePtl with a stash" : "WriteUniquePtl";
      default: return $sformatf("opcode 0x%0h", op);
    endcase
  endfunction

  // a stash that a target has pulled, kept by the target under its own txn
  typedef struct {
    line_t line;
    logic [`GHA_HTID_W-1:0] htid;
    logic [2:0] snoop;
    logic [1:0] beats;
    line_data_t data;
    logic [2:0] grant;
    bit poison;
    logic [1:0] err;
    logic [1:0] poison_beats;
    logic [1:0] err_beats;
    longint pulled;
  } stash_pull_t;

  // every stash a target finished, pulled or declined, for the directed tests
  typedef struct {
    int cache;
    line_t line;
    logic [`GHA_HTID_W-1:0] htid;
    logic [2:0] snoop;
    bit pulled;
    logic [2:0] grant;
    logic [1:0] poison_beats;
    logic [1:0] err;
    line_data_t data;
    longint answered;
    longint filled;
  } stash_answer_t;
  stash_answer_t stash_answer_log[$];

  // counts from the ports, for the event identities of the stash events
  longint stash_requests;
  longint stash_snoops;
  longint stash_pulls;
  longint stash_declines;
  longint stash_fills;

  // Written lines of live WriteUniques with a stash. The target's CompData
  // may leave before the writer's Comp, which is where the image takes the
  // write, so the target may see either value.
  // A write that a stashed line has shown is in the image from then on, and
  // the writer's Comp leaves the image alone, because the target may store
  // into its E copy before that Comp.
  typedef struct {
    int writer;
    line_data_t data;
    logic [63:0] strobe;
    bit applied;
  } stash_write_t;
  stash_write_t stash_writes[line_t][$];

  function automatic void stash_counts_clear();
    stash_requests = 0;
    stash_snoops = 0;
    stash_pulls = 0;
    stash_declines = 0;
    stash_fills = 0;
  endfunction

  function automatic void stash_model_reset();
    stash_counts_clear();
    stash_writes.delete();
    stash_answer_log.delete();
  endfunction

  // whether the writer's live stash write is already in the image
  function automatic bit stash_write_applied(int writer, line_t line);
    if (!stash_writes.exists(line)) return 0;
    foreach (stash_writes[line][i]) if (stash_writes[line][i].writer == writer) return stash_writes[line][i].applied;
    return 0;
  endfunction

  function automatic int stash_answers(line_t line, int cache = -1, int pulled = -1);
    int count;
    count = 0;
    foreach (stash_answer_log[i]) begin
      if (stash_answer_log[i].line != line) continue;
      if (cache >= 0 && stash_answer_log[i].cache != cache) continue;
      if (pulled >= 0 && stash_answer_log[i].pulled != pulled) continue;
      count++;
    end
    return count;
  endfunction

  function automatic void stash_write_done(int writer, line_t line);
    if (!stash_writes.exists(line)) return;
    for (int i = 0; i < stash_writes[line].size(); i++) begin
      if (stash_writes[line][i].writer == writer) begin
        stash_writes[line].delete(i);
        break;
      end
    end
    if (stash_writes[line].size() == 0) stash_writes.delete(line);
  endfunction

  function automatic void check_stash_data(line_t line, line_data_t seen, string what);
    line_data_t expected;
    if (unchecked.exists(line)) return;
    expected = image_get(line);
    if (seen === expected) return;
    if (stash_writes.exists(line)) begin
      for (int i = 0; i < stash_writes[line].size(); i++) begin
        line_data_t merged;
        if (stash_writes[line][i].applied) continue;
        merged = merge_bytes(expected, stash_writes[line][i].data, stash_writes[line][i].strobe);
        if (seen === merged) begin
          image_store(line, merged);
          stash_writes[line][i].applied = 1;
          return;
        end
      end
    end
    tb_error($sformatf("%s line %h: stashed data differs from the global image\n  expected %h\n  seen     %h", what,
                       line, expected, seen));
  endfunction
