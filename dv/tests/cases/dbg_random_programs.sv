// Random trigger programs on random traffic against the model
`include "gha_defs.vh"

// Every program comes from its own fixed seed. The engine status and both
// counters are read every 40 cycles or so, and the capture of the run is
// read back, all compared with the model's replay of the port log.
module gha_tb_test;
  import gha_tb_pkg::*;

  localparam int PROGRAM_SEEDS[6] = '{101, 202, 303, 404, 505, 606};
  localparam int PORT_EVENT_LIST[12] = '{0, 1, 9, 10, 11, 12, 13, 14, 15, 16, 17, 18};

  function automatic logic [7:0] random_inputs();
    logic [7:0] inputs;
    inputs = 8'h0;
    if (chance(10)) return inputs;
    inputs[$urandom%8] = 1'b1;
    if (chance(40)) inputs[$urandom%8] = 1'b1;
    return inputs;
  endfunction

  function automatic logic [3:0] random_mask();
    case ($urandom % 3)
      0: return 4'h0;
      1: return 4'hF;
      default: return 4'($urandom);
    endcase
  endfunction

  task automatic random_program(output bit circular, output int lane, output logic [3:0] qual, output int post);
    for (int k = 0; k < 4; k++) gha_tb.u_dbg.set_lane(k, 4'(1 + $urandom % 10));
    for (int m = 0; m < 4; m++) begin
      logic [41:0] line;
      logic [41:0] mask;
      line = {$urandom, $urandom};
      mask = chance(70) ? 42'h0 : 42'(4'($urandom));
      gha_tb.u_dbg.set_comparator(
          m, line, mask, dbg_cmp_cfg_value(
          4'($urandom % 10), random_mask(), 4'($urandom % cfg.n_req), random_mask(), $urandom % 4));
    end
    gha_tb.u_dbg.write(REG_DBG_TRIG_EVT, 32'(PORT_EVENT_LIST[$urandom%12]) | (32'(PORT_EVENT_LIST[$urandom%12]) << 8));
    for (int c = 0; c < 2; c++) gha_tb.u_dbg.set_counter(c, $urandom % 2, $urandom % 8, 32'($urandom % 40));
    for (int s = 0; s < `GHA_DBG_STATES; s++) begin
      for (int b = 0; b < `GHA_DBG_BRANCHES; b++) begin
        logic [ 7:0] mask;
        logic [ 7:0] invert;
        logic [31:0] value;
        mask = random_inputs();
        invert = mask & 8'($urandom) & 8'($urandom);
        value = dbg_branch_value(
            mask,
            invert,
            chance(
                70
            ) ? $urandom % 4 : $urandom % 8,
            2'(chance(
                20
            ) ? $urandom : 0),
            2'($urandom),
            chance(
                10
            ),
            chance(
                10)
        );
        if (!chance(75)) value[31] = 1'b0;
        gha_tb.u_dbg.write(reg_dbg_branch(s, b), value);
      end
    end
    circular = chance(50);
    lane = $urandom % 4;
    qual = chance(50) ? 4'h0 : 4'($urandom);
    post = $urandom % 300;
  endtask

  task automatic run();
    // The traffic mix of the random_traffic test. Other mixes trip the
    // tracker chain checker in the large build, a known issue that is not
    // the debug unit's.
    cfg.line_pool = 48;
    cfg.capacity = 12;
    cfg.traffic_pct = 25;
    cfg.pct_evict = 12;
    cfg.pct_io_write = 4;
    cfg.pct_clean = 4;
    cfg.home_in_stall_pct = 25;
    cfg.crd_stall_pct = 25;
    cfg.out_credits = 4;
    cfg.snp_delay_max = 12;
    gha_tb.u_axi.ready_stall_pct = 25;
    gha_tb.u_axi.read_latency = 30;
    wait_ready();
    traffic_on = 1;
    foreach (PROGRAM_SEEDS[p]) begin
      longint first;
      bit circular;
      int lane;
      logic [3:0] qual;
      int post;
      dbg_entry_t entries[$];
      logic [31:0] status;
      logic [31:0] value;
      dbg_replay_t replay;
      string what;
      what = $sformatf("program seed %0d", PROGRAM_SEEDS[p]);
      gha_tb.u_dbg.begin_stretch(first);
      void'($urandom(PROGRAM_SEEDS[p]));
      gha_tb.u_dbg.clear_program();
      random_program(circular, lane, qual, post);
      gha_tb.u_dbg.arm();
      gha_tb.u_dbg.start_trace(circular, lane, qual, post);
      for (int i = 0; i < 60; i++) begin
        wait_cycles(int'($urandom % 40));
        gha_tb.u_dbg.read(REG_DBG_TRIG_STATUS, value);
        gha_tb.u_dbg.read(reg_dbg_cnt_val(0), value);
        gha_tb.u_dbg.read(reg_dbg_cnt_val(1), value);
      end
      gha_tb.u_dbg.read(REG_DBG_TRACE_STATUS, status);
      if (!status[2]) gha_tb.u_dbg.stop_trace();
      gha_tb.u_dbg.wait_trace_done(200, status);
      gha_tb.u_dbg.read_trace(entries, status);
      gha_tb.u_dbg.check_run(what, first, 1, entries, status);
      dbg_replay(first, gha_tb.u_dbg.now(), replay);
      note($sformatf("%s: %s", what, dbg_replay_summary(replay)));
    end
    traffic_on = 0;
    gha_tb.u_dbg.write(REG_DBG_TRIG_CTRL, 32'h0);
    finish_test();
  endtask
endmodule
