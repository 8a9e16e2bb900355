// SF_INJECT inverts data bit 0 of the way (DOUBLE 0), or data bits 0 and 1 (DOUBLE 1)
`include "gha_defs.vh"

// The stored row is read from the RAM shadow right after the injected
// write, and its syndrome names the inverted bits whatever the entry holds.
// The op that reads the set next must report the same syndrome in ERR_INFO.
module gha_tb_test;
  import gha_tb_pkg::*;

  // syndrome of one stored way: its check bits against those of its data
  // bits (valid, tag, presence, owner valid and owner id)
  function automatic logic [6:0] stored_syndrome(int set, int way);
    logic [1023:0] row;
    int entry_w;
    int way_w;
    logic [6:0] check;
    entry_w = 1 + (`GHA_LINE_W - cfg.set_w) + cfg.n_req + 1 + $clog2(cfg.n_req);
    way_w = entry_w + `GHA_ECC_W;
    row = 1024'(gha_tb.u_inclusion.read_row(set % `GHA_SF_BANKS, set / `GHA_SF_BANKS)) >> (way * way_w);
    check = row[entry_w+:`GHA_ECC_W];
    for (int i = 0; i < entry_w; i++) if (row[i]) check ^= gha_secded_column(i);
    return check;
  endfunction

  task automatic inject(string what, line_t line, bit double_bit);
    int set;
    int way;
    logic [6:0] expected;
    logic [31:0] value;
    set = set_of(line);
    read_line(0, line);
    way = gha_tb.u_inclusion.way_of(line);
    if (way < 0) begin
      tb_error($sformatf("%s: line %h not found in set %0d", what, line, set));
      return;
    end
    for (int w = 0; w < reg_ways(); w++) begin
      if (stored_syndrome(set, w) != 0)
        tb_error($sformatf("%s: way %0d stored with syndrome %h before", what, w, stored_syndrome(set, w)));
    end
    expected = sf_inject_syndrome(double_bit);

    gha_tb.u_apb.write(REG_ERR_STATUS, 32'h103);
    sf_wildcard_sets[set] = 1'b1;
    gha_tb.u_apb.write(REG_SF_INJECT, sf_inject_value(set, way, double_bit));
    evict_line(0, line);
    gha_tb.u_apb.read(REG_SF_INJECT, value);
    expect_equal({what, ": ARM cleared"}, value[0], 0);
    for (int w = 0; w < reg_ways(); w++) begin
      if (stored_syndrome(set, w) != (w == way ? expected : 7'h0)) begin
        tb_error($sformatf(
                 "%s: way %0d stored with syndrome %h, expected %h",
                 what,
                 w,
                 stored_syndrome(
                     set, w
                 ),
                 w == way ? expected : 7'h0
                 ));
      end
    end

    // the next op of the set finds it and logs the same syndrome
    read_line(1, line);
    gha_tb.u_apb.read(REG_ERR_INFO, value);
    expect_equal({what, ": ERR_INFO.CLASS"}, value[3:0], double_bit ? ERRC_SF_UNCORRECTABLE : ERRC_SF_CORRECTED);
    expect_equal({what, ": ERR_INFO.WAY"}, value[19:16], way);
    expect_equal({what, ": ERR_INFO.SYNDROME"}, value[14:8], expected);
    if (!double_bit) sf_wildcard_sets.delete(set);
    gha_tb.u_apb.write(REG_ERR_STATUS, 32'h103);
    gha_tb.u_apb.write(REG_INT_STATUS, INT_ALL_MASK);
  endtask

  task automatic run();
    quiet_mesh(4);
    wait_ready();
    inject("single-bit", 42'h21_0457, 0);
    inject("double-bit", 42'h22_0911, 1);
    finish_test();
  endtask
endmodule
