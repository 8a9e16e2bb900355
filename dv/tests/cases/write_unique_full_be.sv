// WriteUniqueFull whose WrData carries byte enables that are not all ones
`include "gha_defs.vh"

// The byte enables count only for WriteUniquePtl, so memory must take the
// whole line of a WriteUniqueFull whatever its be says.
module gha_tb_test;
  import gha_tb_pkg::*;

  // WrData beats on the port whose be is not all ones
  int partial_beats;

  always @(posedge gha_tb.clk) begin
    if (gha_tb.rst_n && gha_tb.s_dat_valid && gha_tb.s_dat_opcode == `GHA_DAT_WR_DATA && gha_tb.s_dat_be != '1) begin
      partial_beats++;
    end
  end

  // The cache model sends its stored strobe as be. The strobe is set back
  // to all ones once the WrData is out, so the image takes the whole line.
  task automatic full_write(string what, int cache, line_t line, logic [63:0] be);
    line_data_t value;
    int waited;
    value = random_line_data();
    void'(image_get(line));
    waited = 0;
    while (!(caches[cache].get_state(line) == `GHA_ST_I && caches[cache].can_issue(line)) && waited < 1000) begin
      wait_cycles(1);
      waited++;
    end
    if (!caches[cache].send_request(`GHA_REQ_WRITE_UNIQUE_FULL, line, 0, value, be)) begin
      tb_error($sformatf("%s: cache %0d could not send its request", what, cache));
      return;
    end
    waited = 0;
    while (caches[cache].pending.exists(line) && !caches[cache].pending[line].got_dbid && waited < 5000) begin
      wait_cycles(1);
      waited++;
    end
    if (caches[cache].pending.exists(line)) caches[cache].pending[line].write_strobe = '1;
    wait_line(cache, line);
    expect_equal({what, ": memory holds the whole line"}, mem_read_line(line) === value, 1);
    expect_equal({what, ": err"}, last_done(cache, line).err, `GHA_ERR_OK);
  endtask

  task automatic run();
    line_t line;
    line = 42'h6_0380;
    quiet_mesh(4);
    wait_ready();

    // no entry
    full_write("no entry, be 0", 0, line, 64'h0);
    read_line(1, line);
    full_write("sharer, low half of each beat", 0, line + 1, 64'h0000_ffff_0000_ffff);
    read_line(2, line + 1);

    // entry with sharers and with a dirty owner, answered by SnpInv
    read_line(1, line);
    read_line(2, line);
    full_write("sharers, beat 0 only", 0, line, 64'h0000_0000_ffff_ffff);
    expect_state(1, line, `GHA_ST_I);
    expect_state(2, line, `GHA_ST_I);
    read_line(3, line);
    write_line(1, line + 1);
    full_write("dirty owner, single byte", 0, line + 1, 64'h0000_0000_0000_0001);
    expect_state(1, line + 1, `GHA_ST_I);

    expect_equal("WrData beats with partial be", partial_beats, 7);

    // the data is read back against the image
    read_line(3, line + 1);
    read_line(2, line);
    finish_test();
  endtask
endmodule
