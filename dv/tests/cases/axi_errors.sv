// SLVERR and DECERR on chosen lines: poisoned CompData, Comp with err DATA
// for a WriteUnique, and the error log
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;

  task automatic run();
    line_t read_bad;
    line_t write_bad;
    line_t decode_bad;
    done_record_t done;
    logic [31:0] value;
    read_bad = 42'h40_0010;
    write_bad = 42'h40_0020;
    decode_bad = 42'h40_0030;
    mem_read_err[read_bad] = `GHA_AXI_RESP_SLVERR;
    mem_read_err[decode_bad] = `GHA_AXI_RESP_DECERR;
    mem_write_err[write_bad] = `GHA_AXI_RESP_SLVERR;
    quiet_mesh(4);
    wait_ready();
    gha_tb.u_apb.write(REG_INT_ENABLE, 32'h1ff);

    // read error: both beats poisoned, err DATA, CompAck still sent
    unchecked[read_bad] = 1'b1;
    read_line(0, read_bad);
    done = last_done(0, read_bad);
    expect_equal("read error: poison", done.poison, 1);
    expect_equal("read error: err", done.err, `GHA_ERR_DATA);
    gha_tb.u_apb.read(REG_ERR_INFO, value);
    expect_equal("read error: class", value[3:0], ERRC_AXI_READ);
    expect_equal("read error: requester", value[7:4], 0);
    gha_tb.u_apb.read(REG_ERR_ADDR_LO, value);
    expect_equal("read error: line", value, read_bad[31:0]);
    gha_tb.u_apb.read(REG_INT_RAW, value);
    expect_equal("AXI error interrupt", value[INT_AXI_ERROR], 1);
    gha_tb.u_apb.write(REG_ERR_STATUS, 32'h3);
    unchecked[decode_bad] = 1'b1;
    read_line(1, decode_bad);
    expect_equal("decode error: poison", last_done(1, decode_bad).poison, 1);

    // the line is held as usual afterwards
    write_line(2, read_bad);

    // write error on a WriteUnique: Comp carries err DATA
    gha_tb.u_apb.write(REG_ERR_STATUS, 32'h3);
    unchecked[write_bad] = 1'b1;
    do_write_unique(3, write_bad, 1);
    wait_line(3, write_bad);
    expect_equal("write error: err", last_done(3, write_bad).err, `GHA_ERR_DATA);
    gha_tb.u_apb.read(REG_ERR_INFO, value);
    expect_equal("write error: class", value[3:0], ERRC_AXI_WRITE);

    // write error on a WriteBack: logged only
    write_line(0, write_bad);
    evict_line(0, write_bad);
    wait_memory_quiet(50);
    gha_tb.u_apb.read(REG_ERR_COUNT, value);
    if (value < 4) tb_error($sformatf("error count %0d, expected at least 4", value));

    // good lines still work
    read_line(1, 42'h40_0040);
    write_line(2, 42'h40_0040);
    finish_test();
  endtask
endmodule
