// Events ERROR and TRK_FULL: one count for each error kind, and every cycle with the shared tracker pool full
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;

  localparam int C_ERROR = 0;
  localparam int C_TRK_FULL = 1;
  localparam int C_ECC_CORRECTED = 2;
  localparam int C_ECC_UNCORRECTABLE = 3;
  localparam int C_CYCLE = 4;

  task automatic counter(int index, output longint value);
    logic [31:0] low;
    gha_tb.u_apb.read(reg_evc_lo(index), low);
    value = low;
  endtask

  // ERROR must count exactly one for an error event that is alone in its cycle
  task automatic expect_one_error(string what, longint errors_before, logic [31:0] err_count_before);
    longint errors;
    logic [31:0] err_count;
    counter(C_ERROR, errors);
    gha_tb.u_apb.read(REG_ERR_COUNT, err_count);
    expect_equal({what, ": ERR_COUNT"}, err_count - err_count_before, 1);
    expect_equal({what, ": ERROR"}, errors - errors_before, 1);
  endtask

  task automatic run();
    longint errors;
    longint full;
    longint cycles;
    longint value;
    longint from;
    logic [31:0] err_count;
    line_t line;
    int set;
    int trackers;
    flit_t f;
    quiet_mesh(4);
    wait_ready();
    gha_tb.u_apb.write(reg_evc_sel(C_ERROR), EVT_ERROR);
    gha_tb.u_apb.write(reg_evc_sel(C_TRK_FULL), EVT_TRK_FULL);
    gha_tb.u_apb.write(reg_evc_sel(C_ECC_CORRECTED), EVT_ECC_CORRECTED);
    gha_tb.u_apb.write(reg_evc_sel(C_ECC_UNCORRECTABLE), EVT_ECC_UNCORRECTABLE);
    gha_tb.u_apb.write(reg_evc_sel(C_CYCLE), EVT_CYCLE);
    gha_tb.u_apb.write(REG_EVC_CTRL, 32'h2);

    // an error seen at a port: an unexpected SnpResp
    counter(C_ERROR, errors);
    gha_tb.u_apb.read(REG_ERR_COUNT, err_count);
    f = '0;
    f.cls = CLS_RSP;
    f.opcode = `GHA_RSP_SNP_RESP;
    f.src = 4'd1;
    f.htid = 7'(first_shared_htid() + 1);
    mesh.rogue[CLS_RSP].push_back(f);
    wait_cycles(30);
    expect_one_error("unexpected response", errors, err_count);

    // a single-bit snoop filter error, found by one op
    line = 42'h21_0300;
    set = set_of(line);
    read_line(0, line);
    sf_wildcard_sets[set] = 1'b1;
    gha_tb.u_apb.write(REG_SF_INJECT, sf_inject_value(set, gha_tb.u_inclusion.way_of(line), 0));
    evict_line(0, line);
    counter(C_ERROR, errors);
    gha_tb.u_apb.read(REG_ERR_COUNT, err_count);
    read_line(0, line);
    wait_cycles(30);
    sf_wildcard_sets.delete(set);
    counter(C_ECC_CORRECTED, value);
    expect_equal("single-bit error: ECC_CORRECTED", value, 1);
    expect_one_error("single-bit error", errors, err_count);

    // a double-bit snoop filter error: ERROR counts at least once
    line = 42'h22_0400;
    set = set_of(line);
    sf_wildcard_sets[set] = 1'b1;
    gha_tb.u_apb.write(REG_SF_INJECT, sf_inject_value(set, 0, 1));
    read_line(1, same_set_line(line, 1));
    counter(C_ERROR, errors);
    read_line(2, line);
    wait_cycles(30);
    counter(C_ECC_UNCORRECTABLE, value);
    if (value == 0) tb_error("double-bit error: ECC_UNCORRECTABLE not counted");
    counter(C_ERROR, value);
    if (value == errors) tb_error("double-bit error: ERROR not counted");
    wait_memory_quiet(50);

    // TRK_FULL in every cycle of a full shared pool; a read meanwhile is
    // served on its requester's reserved tracker
    trackers = cfg.n_req > 4 ? 128 : 32;
    counter(C_TRK_FULL, full);
    expect_equal("TRK_FULL with free shared trackers", full, 0);
    hold_trackers(trackers, 42'h9_0000, '0);
    counter(C_TRK_FULL, full);
    counter(C_CYCLE, cycles);
    read_line(3 % cfg.n_req, 42'h9_8100);
    wait_cycles(200);
    counter(C_TRK_FULL, value);
    counter(C_CYCLE, from);
    if (value - full < from - cycles - 2) begin
      tb_error($sformatf("TRK_FULL counted %0d in %0d cycles with the shared pool full", value - full, from - cycles));
    end
    mem_write_hold = 0;
    finish_test();
  endtask
endmodule
