// Fields of the Comp of WriteUnique, CleanShared and CleanInvalid
`include "gha_defs.vh"

// Only an Upgrade's Comp grants a state, so every Comp here carries I.
// ack_cnt counts SnpInv with ack_to_req, which these flows never send, and
// no data comes as FwdData, so both must be 0.
module gha_tb_test;
  import gha_tb_pkg::*;

  typedef struct {
    int tgt;
    int txn;
    logic [2:0] state;
    int ack_cnt;
    bit fwd;
    logic [1:0] err;
  } comp_t;
  comp_t comps[$];

  always @(posedge gha_tb.clk) begin
    if (gha_tb.rst_n && gha_tb.m_rsp_valid && gha_tb.m_rsp_opcode == `GHA_RSP_COMP) begin
      comps.push_back('{tgt: int'(gha_tb.m_rsp_tgt), txn: int'(gha_tb.m_rsp_txn_id), state: gha_tb.m_rsp_state,
                        ack_cnt: int'(gha_tb.m_rsp_ack_cnt), fwd: gha_tb.m_rsp_fwd, err: gha_tb.m_rsp_err});
    end
  end

  typedef enum int {
    OP_WRITE_FULL,
    OP_WRITE_PTL,
    OP_CLEAN_SHARED,
    OP_CLEAN_INVALID
  } op_t;

  task automatic check_comp(string what, op_t op, int cache, line_t line);
    int txn;
    int found;
    case (op)
      OP_WRITE_FULL: do_write_unique(cache, line, 1);
      OP_WRITE_PTL: do_write_unique(cache, line, 0);
      OP_CLEAN_SHARED: do_clean(cache, line, 0);
      OP_CLEAN_INVALID: do_clean(cache, line, 1);
      default: ;
    endcase
    txn = int'(caches[cache].pending[line].txn);
    comps.delete();
    wait_line(cache, line);
    found = 0;
    foreach (comps[i]) begin
      if (comps[i].tgt != cache || comps[i].txn != txn) continue;
      found++;
      expect_equal({what, ": ack_cnt"}, comps[i].ack_cnt, 0);
      expect_equal({what, ": fwd"}, comps[i].fwd, 0);
      expect_equal({what, ": err"}, comps[i].err, `GHA_ERR_OK);
      expect_equal({what, ": state"}, comps[i].state, `GHA_ST_I);
    end
    expect_equal({what, ": Comp messages"}, found, 1);
  endtask

  task automatic run();
    line_t line;
    line = 42'h6_0500;
    quiet_mesh(4);
    wait_ready();

    check_comp("WriteUniqueFull, no entry", OP_WRITE_FULL, 0, line);
    read_line(1, line);
    read_line(2, line);
    check_comp("WriteUniqueFull, sharers", OP_WRITE_FULL, 0, line);
    write_line(1, line);
    check_comp("WriteUniqueFull, dirty owner", OP_WRITE_FULL, 0, line);

    check_comp("WriteUniquePtl, no entry", OP_WRITE_PTL, 0, line);
    read_line(1, line);
    read_line(2, line);
    check_comp("WriteUniquePtl, sharers", OP_WRITE_PTL, 0, line);
    write_line(1, line);
    check_comp("WriteUniquePtl, dirty owner", OP_WRITE_PTL, 0, line);

    check_comp("CleanShared, no entry", OP_CLEAN_SHARED, 0, line);
    read_line(1, line);
    read_line(2, line);
    check_comp("CleanShared, sharers", OP_CLEAN_SHARED, 0, line);
    evict_line(1, line);
    evict_line(2, line);
    write_line(1, line);
    check_comp("CleanShared, dirty owner", OP_CLEAN_SHARED, 0, line);
    evict_line(1, line);
    read_line(2, line);
    check_comp("CleanShared, clean owner", OP_CLEAN_SHARED, 0, line);
    evict_line(2, line);

    check_comp("CleanInvalid, no entry", OP_CLEAN_INVALID, 0, line);
    read_line(1, line);
    read_line(2, line);
    check_comp("CleanInvalid, sharers", OP_CLEAN_INVALID, 0, line);
    write_line(1, line);
    check_comp("CleanInvalid, dirty owner", OP_CLEAN_INVALID, 0, line);
    read_line(2, line);
    finish_test();
  endtask
endmodule
