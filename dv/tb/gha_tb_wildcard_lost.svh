// Wildcard cases: a set filled through one enabled way at a time, and a line that loses its entry
// to a double-bit error in LOST_WAY. The including case sets LOST_WAY, READER and ways.

// Every way of the set gets a dirty line, way k from requester k mod N_REQ,
// by enabling that way alone for the fill.
// With `clean` set, the lost way's line is read instead (E).
task automatic fill_set(line_t base, bit clean, output line_t lines[$]);
  lines.delete();
  for (int k = 0; k < ways; k++) begin
    lines.push_back(same_set_line(base, k));
    gha_tb.u_apb.write(REG_WI_WAY_DISABLE, ((32'h1 << ways) - 1) & ~(32'h1 << k));
    if (clean && k == LOST_WAY) begin
      read_line(k % cfg.n_req, lines[k]);
      expect_state(k % cfg.n_req, lines[k], `GHA_ST_E);
    end else begin
      write_line(k % cfg.n_req, lines[k]);
      expect_state(k % cfg.n_req, lines[k], `GHA_ST_M);
    end
  end
  gha_tb.u_apb.write(REG_WI_WAY_DISABLE, 0);
endtask

// A double-bit error in LOST_WAY, written by the row write of a read of
// way 0's line, so that way's line loses its entry.
task automatic lose_line(line_t lines[$]);
  logic [31:0] value;
  int set;
  set = set_of(lines[0]);
  sf_wildcard_sets[set] = 1'b1;
  gha_tb.u_apb.write(REG_SF_INJECT, sf_inject_value(set, LOST_WAY, 1));
  read_line(READER, lines[0]);
  gha_tb.u_apb.read(REG_SF_INJECT, value);
  expect_equal("injection applied", value[0], 0);
endtask

task automatic check_logged(string what, int set);
  logic [31:0] value;
  gha_tb.u_apb.read(REG_ERR_INFO, value);
  expect_equal({what, ": logged class"}, value[3:0], ERRC_SF_UNCORRECTABLE);
  gha_tb.u_apb.read(REG_ERR_SET, value);
  expect_equal({what, ": logged set"}, value[11:0], set);
endtask
