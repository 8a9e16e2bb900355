// Trigger-to-stop latency of the trace, measured against the cycle of the trigger sample
`include "gha_defs.vh"

// Each round triggers on one ReadShared and reads the trace status with
// its access phase a chosen number of cycles after the request was on the
// port. The smallest distance at which DONE reads 1 is the latency.
module gha_tb_test;
  import gha_tb_pkg::*;

  localparam logic [5:0] MARK = 6'h2A;

  // One triggered capture; returns the status read `distance` cycles after
  // the last stored sample, which is the trigger sample when `post` is 0
  // and otherwise the post-th request after it.
  task automatic round(int distance, int post, output logic [31:0] status, output longint last);
    longint first;
    longint seen[$];
    int offsets[$];
    logic [5:0] tags[$];
    dbg_entry_t entries[$];
    logic [31:0] final_status;
    gha_tb.u_dbg.begin_stretch(first);
    gha_tb.u_dbg.clear_program();
    gha_tb.u_dbg.set_comparator(0, {MARK, 36'h0}, {6'h3F, 36'h0}, dbg_cmp_cfg_value(4'h0, 4'h0, 4'h0, 4'h0, 0));
    gha_tb.u_dbg.write(reg_dbg_branch(0, 0), dbg_branch_value(8'h01, 8'h0, 1, 2'b00, 2'b00, 1, 0));
    gha_tb.u_dbg.arm();
    gha_tb.u_dbg.start_trace(1, 0, 4'b0001, post);
    wait_cycles(4);

    // the trigger request, then `post` more a few cycles apart
    for (int i = 0; i <= post; i++) begin
      offsets.push_back(3 * i);
      tags.push_back(MARK);
    end
    fork
      gha_tb.u_dbg.send_pattern(offsets, tags, seen);
      begin
        longint when;
        // the last request is on the port a fixed latency after its load
        when = -1;
        while (when < 0) begin
          @(gha_tb.u_dbg.sampled);
          for (longint t = first; t < dbg_samples.size(); t++) begin
            logic [63:0] lane;
            lane = dbg_samples[t].group[`GHA_PRB_REQ_IN];
            if (lane[`GHA_LANE_VALID] && lane[`GHA_LANE_LINE] >> 36 == MARK) when = t;
          end
          if (when >= 0 && post > 0) begin
            int found;
            found = 0;
            for (longint t = first; t < dbg_samples.size(); t++) begin
              logic [63:0] lane;
              lane = dbg_samples[t].group[`GHA_PRB_REQ_IN];
              if (lane[`GHA_LANE_VALID] && lane[`GHA_LANE_LINE] >> 36 == MARK) found++;
            end
            if (found <= post) when = -1;
          end
        end
        last = when;
        gha_tb.u_dbg.read_at(REG_DBG_TRACE_STATUS, last + distance, status);
      end
    join
    wait_idle();
    gha_tb.u_dbg.wait_trace_done(200, final_status);
    gha_tb.u_dbg.read_trace(entries, final_status);
    gha_tb.u_dbg.check_run($sformatf("stop %0d cycles after the last sample", distance), first, 1, entries,
                           final_status);
    if (entries.size() == 0 || entries[entries.size()-1].when != last) begin
      tb_error($sformatf(
               "last entry of cycle %0d, the last request was on the port in cycle %0d",
               entries.size() > 0 ? entries[entries.size()-1].when : -1,
               last
               ));
    end
  endtask

  task automatic run();
    logic [31:0] status;
    logic [31:0] info;
    longint last;
    int measured;
    quiet_mesh(4);
    cfg.capacity = 1000;
    wait_ready();
    gha_tb.u_dbg.set_lane(0, `GHA_PRB_REQ_IN);

    // scan the distance with COUNT = 0
    measured = -1;
    for (int distance = 3; distance <= 9; distance++) begin
      round(distance, 0, status, last);
      note($sformatf("trigger in cycle %0d, status %h read %0d cycles later", last, status, distance));
      if (status[0] == status[2]) tb_error($sformatf("status %h shows RUNNING and DONE alike", status));
      if (status[2] && measured < 0) measured = distance;
      if (measured >= 0 && !status[2]) tb_error($sformatf("DONE low again %0d cycles after the trigger", distance));
    end
    gha_tb.u_dbg.read(REG_DBG_INFO, info);
    expect_equal("DBG_INFO trigger-to-stop latency", info[23:16], DBG_STOP_LATENCY);
    figure("dbg_trigger_to_stop", real'(measured), "cycles", measured == DBG_STOP_LATENCY);

    // the same edge when the capture ends two samples after its trigger
    round(DBG_STOP_LATENCY - 1, 2, status, last);
    if (status[2:0] !== 3'b011) tb_error($sformatf("status %h one cycle before the stop, post count 2", status));
    round(DBG_STOP_LATENCY, 2, status, last);
    if (status[2:0] !== 3'b110) tb_error($sformatf("status %h at the stop, post count 2", status));
    finish_test();
  endtask
endmodule
