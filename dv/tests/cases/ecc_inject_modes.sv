// Snoop filter error injection: single-bit errors in every way, double-bit errors in a held and an empty way
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;

  localparam int COUNTER_CORRECTED = 0;
  localparam int COUNTER_UNCORRECTABLE = 1;
  localparam int COUNTER_HIT = 2;

  task automatic expect_reg(logic [11:0] addr, logic [31:0] expected, string what);
    logic [31:0] value;
    gha_tb.u_apb.read(addr, value);
    if (value !== expected) tb_error($sformatf("%s: %h read %h, expected %h", what, addr, value, expected));
  endtask

  task automatic counter(int index, output logic [31:0] value);
    gha_tb.u_apb.read(reg_evc_lo(index), value);
  endtask

  // The capture of a snoop filter class: SET, WAY and a nonzero syndrome,
  // and neither requester nor line
  task automatic expect_sf_capture(string what, logic [3:0] error_class, int set, int way);
    logic [31:0] value;
    gha_tb.u_apb.read(REG_ERR_STATUS, value);
    expect_equal({what, ": VALID"}, value[0], 1);
    gha_tb.u_apb.read(REG_ERR_INFO, value);
    expect_equal({what, ": class"}, value[3:0], error_class);
    expect_equal({what, ": requester"}, value[7:4], 0);
    expect_equal({what, ": way"}, value[19:16], way);
    if (value[14:8] == 0) tb_error($sformatf("%s: syndrome 0", what));
    expect_equal({what, ": ERR_INFO unused bits"}, {value[31:20], value[15]}, 0);
    expect_reg(REG_ERR_SET, 32'(set), {what, ": ERR_SET"});
    expect_reg(REG_ERR_ADDR_LO, 32'h0, {what, ": ERR_ADDR_LO"});
    expect_reg(REG_ERR_ADDR_HI, 32'h0, {what, ": ERR_ADDR_HI"});
  endtask

  task automatic clear_log();
    gha_tb.u_apb.write(REG_ERR_STATUS, 32'h103);
    gha_tb.u_apb.write(REG_INT_STATUS, INT_ALL_MASK);
  endtask

  task automatic expect_applied(string what);
    logic [31:0] value;
    gha_tb.u_apb.read(REG_SF_INJECT, value);
    expect_equal({what, ": ARM cleared"}, value[0], 0);
    gha_tb.u_apb.read(REG_INT_RAW, value);
    expect_equal({what, ": INJECT_DONE"}, value[INT_INJECT_DONE], 1);
  endtask

  // Single-bit error in one way of the line's set: the Evict's row write
  // carries the error, and the next ReadShared finds, corrects and logs it.
  task automatic single_bit(int cache, line_t line, int way);
    int set;
    logic [31:0] count_before[3];
    logic [31:0] count_after[3];
    logic [31:0] value;
    set = set_of(line);
    for (int i = 0; i < 3; i++) counter(i, count_before[i]);
    clear_log();
    // the checker skips the set while a way holds a flipped bit
    sf_wildcard_sets[set] = 1'b1;
    gha_tb.u_apb.write(REG_SF_INJECT, sf_inject_value(set, way, 0));
    evict_line(cache, line);
    expect_applied($sformatf("single-bit way %0d", way));
    clear_logs();
    read_line(cache, line);
    sf_wildcard_sets.delete(set);
    gha_tb.u_inclusion.check_set(set);
    expect_sf_capture($sformatf("single-bit way %0d", way), ERRC_SF_CORRECTED, set, way);
    gha_tb.u_apb.read(REG_INT_RAW, value);
    expect_equal("SF_CORRECTED interrupt", value[INT_SF_CORRECTED], 1);
    expect_equal("SF_UNCORRECTABLE interrupt after a single-bit error", value[INT_SF_UNCORRECTABLE], 0);
    expect_equal("no broadcast for a corrected way", snoops_seen(line, `GHA_SNP_CLEAN_INV), 0);
    for (int i = 0; i < 3; i++) counter(i, count_after[i]);
    expect_equal("ECC_CORRECTED counted once", count_after[COUNTER_CORRECTED] - count_before[COUNTER_CORRECTED], 1);
    expect_equal("ECC_UNCORRECTABLE not counted", count_after[COUNTER_UNCORRECTABLE] - count_before[COUNTER_UNCORRECTABLE], 0);
    gha_tb.u_apb.read(REG_ERR_COUNT, value);
    expect_equal("ERR_COUNT after a single-bit error", value, 1);

    // the corrected row went back: another op of the set finds nothing
    clear_log();
    read_line((cache + 1) % cfg.n_req, line);
    for (int i = 0; i < 3; i++) counter(i, count_before[i]);
    expect_equal("corrected entry read again: ECC_CORRECTED", count_before[COUNTER_CORRECTED] - count_after[COUNTER_CORRECTED], 0);
    if (count_before[COUNTER_HIT] == count_after[COUNTER_HIT]) tb_error("corrected entry read again: no SF_HIT counted");
    expect_reg(REG_ERR_STATUS, 32'h0, "corrected entry read again: log");
    expect_reg(REG_ERR_COUNT, 32'h0, "corrected entry read again: ERR_COUNT");
    evict_line((cache + 1) % cfg.n_req, line);
  endtask

  task automatic run();
    line_t line;
    line_t other;
    int set;
    int way;
    int targets;
    logic [31:0] value;
    logic [31:0] uncorrectable;
    quiet_mesh(4);
    wait_ready();
    gha_tb.u_apb.write(reg_evc_sel(COUNTER_CORRECTED), EVT_ECC_CORRECTED);
    gha_tb.u_apb.write(reg_evc_sel(COUNTER_UNCORRECTABLE), EVT_ECC_UNCORRECTABLE);
    gha_tb.u_apb.write(reg_evc_sel(COUNTER_HIT), EVT_SF_HIT);
    gha_tb.u_apb.write(REG_EVC_CTRL, 32'h2);

    // single-bit errors in every way of one set: first the ways that lines
    // of the set hold, then empty ways
    line = 42'h12_0345;
    set = set_of(line);
    for (int i = 0; i < reg_ways() / 2; i++) read_line(i % cfg.n_req, same_set_line(line, i + 1));
    read_line(0, line);
    for (int w = 0; w < reg_ways(); w++) single_bit(0, line, w);

    // an armed injection cancelled by writing ARM 0 changes nothing
    clear_log();
    gha_tb.u_apb.write(REG_SF_INJECT, sf_inject_value(set, 0, 1));
    gha_tb.u_apb.write(REG_SF_INJECT, 32'h0);
    evict_line(0, line);
    read_line(0, line);
    expect_reg(REG_ERR_COUNT, 32'h0, "cancelled injection: ERR_COUNT");
    gha_tb.u_apb.read(REG_INT_RAW, value);
    expect_equal("cancelled injection: INJECT_DONE", value[INT_INJECT_DONE], 0);

    // an injection whose set is never written stays armed
    gha_tb.u_apb.write(REG_SF_INJECT, sf_inject_value(set ^ 1, 0, 0));
    read_line(1, 42'h12_0345);
    gha_tb.u_apb.read(REG_SF_INJECT, value);
    expect_equal("injection of an unwritten set still armed", value[0], 1);
    gha_tb.u_apb.write(REG_SF_INJECT, 32'h0);

    // double-bit error in the way of a dirty line: the way becomes a wildcard
    line = 42'h2C_0A11;
    other = same_set_line(line, 3);
    set = set_of(line);
    write_line(1, line);
    way = gha_tb.u_inclusion.way_of(line);
    if (way < 0) tb_error($sformatf("line %h not found in set %0d", line, set));
    clear_log();
    counter(COUNTER_UNCORRECTABLE, uncorrectable);
    sf_wildcard_sets[set] = 1'b1;
    gha_tb.u_apb.write(REG_SF_INJECT, sf_inject_value(set, way, 1));
    read_line(2, other);
    expect_applied("double-bit on a held way");

    // the dirty line now misses every good way: SnpCleanInv to every online
    // requester with acks to home, its data goes to memory, then a miss
    clear_logs();
    read_line(0, line);
    targets = 0;
    for (int r = 0; r < cfg.n_req; r++) if (snoops_seen(line, `GHA_SNP_CLEAN_INV, r, 0) > 0) targets++;
    expect_equal("wildcard broadcast targets", targets, cfg.n_req);
    expect_equal("wildcard broadcast: no other snoop", snoops_seen(line), cfg.n_req);
    expect_equal("wildcard broadcast: dirty data written", writes_of(line), 1);
    expect_equal("wildcard broadcast: memory read of the miss", reads_of(line), 1);
    expect_state(0, line, `GHA_ST_E);
    expect_sf_capture("double-bit on a held way", ERRC_SF_UNCORRECTABLE, set, way);
    gha_tb.u_apb.read(REG_INT_RAW, value);
    expect_equal("SF_UNCORRECTABLE interrupt", value[INT_SF_UNCORRECTABLE], 1);
    expect_equal("irq for SF_UNCORRECTABLE at reset enables", gha_tb.irq, 1);
    counter(COUNTER_UNCORRECTABLE, value);
    if (value == uncorrectable) tb_error("ECC_UNCORRECTABLE not counted");

    // a line in a good way of the set is served without a broadcast
    clear_logs();
    read_line(3 % cfg.n_req, other);
    expect_equal("good way beside a wildcard: SnpCleanInv", snoops_seen(other, `GHA_SNP_CLEAN_INV), 0);

    // double-bit error in an empty way of another set; the last op of the
    // forward above reads the wildcard set again, so it must be over first
    line = 42'h3D_1777;
    set = set_of(line);
    wait_memory_quiet(50);
    clear_log();
    sf_wildcard_sets[set] = 1'b1;
    gha_tb.u_apb.write(REG_SF_INJECT, sf_inject_value(set, reg_ways() - 1, 1));
    read_line(1, same_set_line(line, 5));
    expect_applied("double-bit on an empty way");
    clear_logs();
    read_line(2, line);
    targets = 0;
    for (int r = 0; r < cfg.n_req; r++) if (snoops_seen(line, `GHA_SNP_CLEAN_INV, r, 0) > 0) targets++;
    expect_equal("empty wildcard broadcast targets", targets, cfg.n_req);
    expect_sf_capture("double-bit on an empty way", ERRC_SF_UNCORRECTABLE, set, reg_ways() - 1);

    // a reset sweep clears the wildcards
    final_flush();
    wait_memory_quiet();
    compare_memory();
    apply_reset(4);
    wait_ready();
    clear_logs();
    read_line(1, line);
    read_line(2, 42'h2C_0A11);
    expect_equal("after reset: no broadcast", snoops_seen(line) + snoops_seen(42'h2C_0A11), 0);
    expect_reg(REG_ERR_COUNT, 32'h0, "after reset: ERR_COUNT");
    finish_test();
  endtask
endmodule
