// Cycle identity against the second home, shared by the tests with and without atomics

  localparam int TRAFFIC_CYCLES = 20000;
  // event counter 6 counts RECALL from reset
  localparam logic [11:0] REG_EVC_LO_RECALL = 12'h264;

  line_t pool[$];

  function automatic logic [11:0] random_debug_register();
    case ($urandom % 8)
      0: return reg_dbg_lane_sel($urandom % 4);
      1: return reg_dbg_cmp($urandom % 4, $urandom % 5);
      2: return reg_dbg_branch($urandom % 8, $urandom % 4);
      3: return reg_dbg_cnt_cfg($urandom % 2);
      4: return reg_dbg_cnt_cmp($urandom % 2);
      5: return REG_DBG_TRIG_EVT;
      6: return REG_DBG_TRACE_CTRL;
      default: return REG_DBG_TRACE_POST;
    endcase
  endfunction

  // a program that keeps triggering and failing on live traffic
  task automatic busy_program();
    gha_tb.u_dbg.set_lane(0, `GHA_PRB_REQ_IN);
    gha_tb.u_dbg.set_lane(1, `GHA_PRB_SNP_OUT);
    gha_tb.u_dbg.set_lane(2, `GHA_PRB_PIPE_DECIDE);
    gha_tb.u_dbg.set_lane(3, `GHA_PRB_AXI_R);
    for (int m = 0; m < 4; m++) gha_tb.u_dbg.set_comparator(m, 42'h0, 42'h0, dbg_cmp_cfg_value(0, 0, 0, 0, m));
    gha_tb.u_dbg.write(REG_DBG_TRIG_EVT, 32'(`GHA_EVT_SNP_SENT) | (32'(`GHA_EVT_RECALL) << 8));
    gha_tb.u_dbg.set_counter(0, 0, 0, 32'd50);
    gha_tb.u_dbg.set_counter(1, 1, 1, 32'd3);
    gha_tb.u_dbg.write(reg_dbg_branch(0, 0), dbg_branch_value(8'h01, 8'h0, 1, 2'b11, 2'b00, 0, 0));
    gha_tb.u_dbg.write(reg_dbg_branch(1, 0), dbg_branch_value(8'h22, 8'h0, 0, 2'b00, 2'b00, 1, 0));
    gha_tb.u_dbg.write(reg_dbg_branch(1, 1), dbg_branch_value(8'h10, 8'h0, 0, 2'b00, 2'b00, 0, 1));
    gha_tb.u_dbg.write(reg_dbg_branch(1, 2), dbg_branch_value(8'h00, 8'h0, 1, 2'b00, 2'b11, 0, 0));
    gha_tb.u_dbg.arm();
  endtask

  task automatic debug_activity(ref bit stop);
    logic [31:0] value;
    int captures;
    int triggers;
    captures = 0;
    triggers = 0;
    busy_program();
    gha_tb.u_dbg.start_trace(1, 0, 4'h0, 100);
    while (!stop) begin
      case ($urandom % 10)
        0: begin
          gha_tb.u_dbg.read(REG_DBG_TRACE_STATUS, value);
          // only stored entries are read, the rest hold no defined value
          if (value[2] && (value[3] || value[26:16] != 0)) begin
            captures++;
            gha_tb.u_dbg.write(REG_DBG_TRACE_RD_PTR, $urandom % (value[3] ? DBG_DEPTH : int'(value[26:16])));
            for (int w = 0; w < 4; w++) gha_tb.u_dbg.read(reg_dbg_rd_data(w), value);
            gha_tb.u_dbg.write(REG_DBG_TRACE_CMD, 32'h1);
          end
        end
        1: begin
          gha_tb.u_dbg.read(REG_DBG_TRIG_STATUS, value);
          if (value[8]) triggers++;
          gha_tb.u_dbg.write(REG_DBG_TRIG_STATUS, 32'h300);
        end
        2: gha_tb.u_dbg.write(REG_DBG_TRACE_CMD, 32'(1 + $urandom % 3));
        3: gha_tb.u_dbg.write(REG_DBG_TRIG_CTRL, chance(80) ? 32'h1 : 32'h0);
        4: gha_tb.u_dbg.read(reg_dbg_cnt_val($urandom % 2), value);
        5: busy_program();
        default: gha_tb.u_dbg.write(random_debug_register(), $urandom);
      endcase
    end
    gha_tb.u_dbg.write(REG_DBG_TRIG_CTRL, 32'h0);
    gha_tb.u_dbg.stop_trace();
    note($sformatf("debug activity: %0d captures read, %0d times TRIGGERED seen", captures, triggers));
  endtask

  // Reads one at a time through the lines of one snoop filter set, which
  // no other traffic touches, so that every miss past the set's ways
  // recalls a victim that no transaction holds.
  task automatic recall_driver(ref bit stop);
    int ways;
    int index;
    ways  = (cfg.n_req > 4) ? 16 : 8;
    index = 0;
    while (!stop) begin
      read_line(index % cfg.n_req, same_set_line(42'h20_0000, index % (3 * ways)));
      index++;
      wait_cycles(int'($urandom % 20));
    end
  endtask

  task automatic non_intrusion_run(input bit with_atomics);
    bit stop;
    logic [31:0] recalls;
    for (int i = 0; i < 60; i++) pool.push_back(42'h30_0000 + i * 3);
    for (int i = 0; i < 3; i++) begin
      mem_read_err[pool[i]] = (i % 2) ? `GHA_AXI_RESP_DECERR : `GHA_AXI_RESP_SLVERR;
      unchecked[pool[i]] = 1'b1;
    end
    mem_write_err[pool[3]] = `GHA_AXI_RESP_SLVERR;
    unchecked[pool[3]] = 1'b1;
    cfg.capacity = 1000;
    if (with_atomics) cfg.pct_atomic_malformed = 2;
    cfg.home_in_stall_pct = 15;
    cfg.crd_stall_pct = 25;
    cfg.out_credits = 4;
    gha_tb.u_axi.ready_stall_pct = 15;
    wait_ready();

    stop = 0;
    fork
      debug_activity(stop);
      recall_driver(stop);
      begin
        for (int cycle_count = 0; cycle_count < TRAFFIC_CYCLES; cycle_count++) begin
          for (int r = 0; r < cfg.n_req; r++) begin
            if (chance(10)) begin
              line_t line;
              line = pool[$urandom%pool.size()];
              if (chance(8)) void'(caches[r].evict(line, 0));
              else if (with_atomics && chance(25) && !unchecked.exists(line)) void'(caches[r].random_atomic(line));
              else if (chance(35)) void'(caches[r].store(line));
              else void'(caches[r].load(line));
            end
          end
          wait_cycles(1);
        end
        stop = 1;
      end
    join
    wait_idle();
    gha_tb.u_apb.read(REG_EVC_LO_RECALL, recalls);
    note($sformatf("victim recalls: %0d", recalls));
    if (recalls == 0) tb_error("the traffic recalled no victim");
    finish_test();
    note($sformatf("ports compared with the second home in %0d cycles", gha_tb.u_twin.compared_cycles));
    if (gha_tb.u_twin.compared_cycles < TRAFFIC_CYCLES) tb_error("the second home was compared in too few cycles");
    if (with_atomics) begin
      note($sformatf("%0d atomics in the traffic", atomic_log.size()));
      if (atomic_log.size() < 200) tb_error("too few atomics in the traffic");
    end
  endtask
