// Two errors on the ports in one cycle: both counted, one captured, the other an overflow
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;

  function automatic longint first_valid(int group, longint from);
    for (longint t = from; t < dbg_samples.size(); t++) begin
      logic [63:0] lane;
      lane = dbg_samples[t].group[group];
      if (lane[0]) return t;
    end
    return -1;
  endfunction

  task automatic run();
    flit_t response;
    flit_t beat;
    longint from;
    longint response_at;
    longint beat_at;
    logic [31:0] value;
    logic [31:0] errors;
    quiet_mesh(4);
    wait_ready();
    gha_tb.u_apb.write(reg_evc_sel(0), EVT_ERROR);
    gha_tb.u_apb.write(reg_evc_sel(1), EVT_SNP_RESP);
    gha_tb.u_apb.write(REG_INT_ENABLE, 32'h8);
    gha_tb.u_apb.write(REG_EVC_CTRL, 32'h2);

    // a SnpResp and a data beat that no tracker expects, queued together so
    // that the mesh drives both in the same cycle
    response = '0;
    response.cls = CLS_RSP;
    response.opcode = `GHA_RSP_SNP_RESP;
    response.src = 4'd1;
    response.htid = 7'(first_shared_htid() + 2);
    beat = '0;
    beat.cls = CLS_DAT;
    beat.opcode = `GHA_DAT_SNP_RESP_DATA;
    beat.src = 4'd2;
    beat.htid = 7'(first_shared_htid() + 4);
    from = gha_tb.u_dbg.now();
    mesh.rogue[CLS_RSP].push_back(response);
    mesh.rogue[CLS_DAT].push_back(beat);
    wait_cycles(40);
    response_at = first_valid(`GHA_PRB_RSP_IN, from);
    beat_at = first_valid(`GHA_PRB_DAT_IN, from);
    if (response_at < 0 || response_at != beat_at) begin
      tb_error($sformatf("the two rogue flits were on the ports in cycles %0d and %0d, not one", response_at, beat_at));
    end

    gha_tb.u_apb.read(REG_ERR_COUNT, errors);
    expect_equal("both events counted", errors, 2);
    gha_tb.u_apb.read(REG_ERR_STATUS, value);
    expect_equal("ERR_STATUS: one captured, one overflow", value, 3);
    gha_tb.u_apb.read(REG_ERR_INFO, value);
    if (!((value == {24'h0, 4'h1, ERRC_UNEXPECTED_RSP}) || (value == {24'h0, 4'h2, ERRC_UNEXPECTED_DAT}))) begin
      tb_error($sformatf("ERR_INFO %h is neither the response (class 9, requester 1) nor the beat (class A, requester 2)",
                         value));
    end
    gha_tb.u_apb.read(REG_INT_RAW, value);
    expect_equal("INT_RAW: PROTOCOL_ERROR and ERR_OVERFLOW", value, 32'h108);
    expect_equal("irq with PROTOCOL_ERROR enabled", gha_tb.irq, 1);
    // both errors fall in one error cycle
    gha_tb.u_apb.read(reg_evc_lo(0), value);
    expect_equal("ERROR counts one cycle of two port errors", value, 1);
    gha_tb.u_apb.read(reg_evc_lo(1), value);
    expect_equal("SNP_RESP counts the rogue SnpResp", value, 1);

    // both cleared in one write, and the home still serves requests
    gha_tb.u_apb.write(REG_ERR_STATUS, 32'h103);
    gha_tb.u_apb.write(REG_INT_STATUS, 32'h108);
    wait_cycles(6);
    expect_equal("irq after the clear", gha_tb.irq, 0);
    gha_tb.u_apb.read(REG_ERR_INFO, value);
    expect_equal("ERR_INFO after the clear", value, 0);
    gha_tb.u_apb.write(REG_INT_ENABLE, INT_ENABLE_RESET);
    write_line(1, 42'h6_6040);
    read_line(2, 42'h6_6040);
    finish_test();
  endtask
endmodule
