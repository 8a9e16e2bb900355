// AXI4 memory with latency, reordering across IDs, backpressure and error lines
`include "gha_defs.vh"

module gha_tb_axi_mem #(
    parameter N_RD = 96
) (
    input logic clk,
    input logic rst_n,

    input logic m_axi_awvalid,
    output logic m_axi_awready,
    input logic [`GHA_HTID_W-1:0] m_axi_awid,
    input logic [`GHA_ADDR_W-1:0] m_axi_awaddr,
    input logic [7:0] m_axi_awlen,
    input logic [2:0] m_axi_awsize,
    input logic [1:0] m_axi_awburst,
    input logic m_axi_wvalid,
    output logic m_axi_wready,
    input logic [`GHA_DATA_W-1:0] m_axi_wdata,
    input logic [`GHA_BE_W-1:0] m_axi_wstrb,
    input logic m_axi_wlast,
    output logic m_axi_bvalid,
    input logic m_axi_bready,
    output logic [`GHA_HTID_W-1:0] m_axi_bid,
    output logic [1:0] m_axi_bresp,
    input logic m_axi_arvalid,
    output logic m_axi_arready,
    input logic [`GHA_HTID_W-1:0] m_axi_arid,
    input logic [`GHA_ADDR_W-1:0] m_axi_araddr,
    input logic [7:0] m_axi_arlen,
    input logic [2:0] m_axi_arsize,
    input logic [1:0] m_axi_arburst,
    output logic m_axi_rvalid,
    input logic m_axi_rready,
    output logic [`GHA_HTID_W-1:0] m_axi_rid,
    output logic [`GHA_DATA_W-1:0] m_axi_rdata,
    output logic [1:0] m_axi_rresp,
    output logic m_axi_rlast
);
  import gha_tb_pkg::*;

  typedef struct {
    logic [`GHA_HTID_W-1:0] id;
    logic [`GHA_ADDR_W-1:0] addr;
    longint ready;
    int beat;
  } job_t;

  // knobs
  int read_latency = 20;
  int write_latency = 20;
  int latency_jitter = 4;
  int ready_stall_pct = 0;
  bit reorder = 1;
  // pick the next read after every R beat, so beats of different IDs interleave
  bit interleave = 0;
  // Per channel overrides of ready_stall_pct (-1 keeps it). A stall, once
  // started, holds the ready low for 1 to stall_run_max cycles.
  int ar_stall_pct = -1;
  int aw_stall_pct = -1;
  int w_stall_pct = -1;
  int stall_run_max = 1;

  // figures
  longint r_busy_cycles;
  longint r_beats;
  longint reads_done;
  int reads_in_flight;
  int max_reads_in_flight;

  job_t reads[$];
  job_t writes_addr[$];
  job_t writes_done[$];
  beat_t wbeats[$];
  logic [`GHA_BE_W-1:0] wstrobes[$];
  bit wlasts[$];
  int read_current;

  // Memory accesses of each line. A read is in flight from its AR handshake to
  // its last R beat, a write from the first of its AW or W handshakes to its B
  // handshake, and a line may have one access in flight. A second access whose
  // handshake falls in the cycle of the first one's last handshake still counts
  // as an overlap, because the home drove it before it could see that answer.
  typedef struct {
    bit write;
    logic [`GHA_HTID_W-1:0] id;
    longint start;
    longint finish;
  } access_t;
  typedef access_t access_list_t[$];
  access_list_t line_open[line_t];
  access_t line_last[line_t];

  // A W burst can come before its AW, so its line is known only at the AW.
  // The cycles of such early first beats wait here in burst order.
  longint w_early[$];
  longint aw_count;
  longint w_beat_count;
  logic [`GHA_ADDR_W-1:0] b_addr;

  // accesses that start within 32 cycles of the end of the line's previous one
  int line_follow_ups;

  // B handshakes of each line
  int b_seen[line_t];

  // Each access of a line that had an earlier one: the cycles from the
  // earlier one's last handshake to its own first.
  typedef struct {
    line_t line;
    bit write;
    bit after_write;
    longint gap;
  } follow_up_t;
  follow_up_t follow_ups[$];

  function automatic string access_name(access_t access);
    return $sformatf("%s ID %0d", access.write ? "write" : "read", access.id);
  endfunction

  function automatic void overlap_error(line_t line, access_t access, access_t other);
    tb_error($sformatf("AXI %s of line %h starts in cycle %0d and overlaps %s of that line (cycle %0d to %s)",
                       access_name(access), line, access.start, access_name(other), other.start,
                       other.finish < 0 ? "now" : $sformatf("%0d", other.finish)));
  endfunction

  function automatic void access_begin(line_t line, bit write, logic [`GHA_HTID_W-1:0] id, longint start);
    access_t access;
    access = '{write: write, id: id, start: start, finish: -1};
    if (line_open.exists(line)) begin
      for (int i = 0; i < line_open[line].size(); i++) overlap_error(line, access, line_open[line][i]);
    end
    if (line_last.exists(line) && line_last[line].finish >= start) overlap_error(line, access, line_last[line]);
    if (line_last.exists(line) && start - line_last[line].finish <= 32) line_follow_ups++;
    if (line_last.exists(line)) begin
      follow_ups.push_back('{line: line, write: write, after_write: line_last[line].write,
                             gap: start - line_last[line].finish});
    end
    line_open[line].push_back(access);
  endfunction

  function automatic void access_end(line_t line, bit write, logic [`GHA_HTID_W-1:0] id);
    if (!line_open.exists(line)) return;
    for (int i = 0; i < line_open[line].size(); i++) begin
      if (line_open[line][i].write == write && line_open[line][i].id == id) begin
        line_last[line] = line_open[line][i];
        line_last[line].finish = cycle;
        line_open[line].delete(i);
        if (line_open[line].size() == 0) line_open.delete(line);
        return;
      end
    end
  endfunction

  function automatic void check_burst(string channel, logic [`GHA_ADDR_W-1:0] addr, logic [7:0] len,
                                      logic [2:0] size, logic [1:0] burst);
    if (len != `GHA_AXI_LEN_LINE || size != `GHA_AXI_SIZE_32B || burst != `GHA_AXI_BURST_INCR
        || addr[`GHA_OFFSET_W-1:0] != '0) begin
      tb_error($sformatf("AXI %s burst addr %h len %0d size %0d burst %0d is no line burst", channel, addr, len,
                         size, burst));
    end
  endfunction

  int ar_stall_left;
  int aw_stall_left;
  int w_stall_left;

  // next value of one ready output
  function automatic bit ready_next(int pct, ref int stall_left);
    if (stall_left > 0) begin
      stall_left--;
      return 1'b0;
    end
    if (!chance(pct < 0 ? ready_stall_pct : pct)) return 1'b1;
    stall_left = rand_range(1, stall_run_max) - 1;
    return 1'b0;
  endfunction

  function automatic bit read_allowed(logic [`GHA_HTID_W-1:0] id);
    return !mem_read_hold || (mem_read_allow.exists(int'(id)) && mem_read_allow[int'(id)] > 0);
  endfunction

  function automatic bit write_allowed(logic [`GHA_HTID_W-1:0] id);
    return !mem_write_hold || (mem_write_allow.exists(int'(id)) && mem_write_allow[int'(id)] > 0);
  endfunction

  // Pick the next read to return: the oldest of its ID, any ID once ready.
  function automatic int pick_read();
    int candidates[$];
    foreach (reads[i]) begin
      bit older_same_id;
      if (reads[i].ready > cycle || !read_allowed(reads[i].id)) continue;
      older_same_id = 0;
      for (int j = 0; j < i; j++) if (reads[j].id == reads[i].id) older_same_id = 1;
      if (!older_same_id) candidates.push_back(i);
      if (!reorder) break;
    end
    if (candidates.size() == 0) return -1;
    return candidates[reorder ? $urandom % candidates.size() : 0];
  endfunction

  function automatic void reset_state();
    reads.delete();
    writes_addr.delete();
    writes_done.delete();
    wbeats.delete();
    wstrobes.delete();
    wlasts.delete();
    line_open.delete();
    line_last.delete();
    b_seen.delete();
    follow_ups.delete();
    w_early.delete();
    aw_count = 0;
    w_beat_count = 0;
    mem_reads_open.delete();
    mem_writes_open.delete();
    read_current = -1;
    reads_in_flight = 0;
    ar_stall_left = 0;
    aw_stall_left = 0;
    w_stall_left = 0;
  endfunction

  initial reset_state();

  always @(posedge clk) begin
    if (!rst_n) begin
      m_axi_awready <= 1'b0;
      m_axi_wready <= 1'b0;
      m_axi_arready <= 1'b0;
      m_axi_bvalid <= 1'b0;
      m_axi_rvalid <= 1'b0;
      m_axi_rlast <= 1'b0;
      reset_state();
    end else begin
      // read address
      if (m_axi_arvalid && m_axi_arready) begin
        job_t job;
        check_burst("read", m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst);
        job.id = m_axi_arid;
        job.addr = {m_axi_araddr[`GHA_ADDR_W-1:`GHA_OFFSET_W], 6'h0};
        job.ready = cycle + read_latency + rand_range(0, latency_jitter);
        job.beat = 0;
        reads.push_back(job);
        access_begin(job.addr[`GHA_ADDR_W-1:`GHA_OFFSET_W], 1'b0, m_axi_arid, cycle);
        axi_reads[job.addr[`GHA_ADDR_W-1:`GHA_OFFSET_W]]++;
        port_check.on_ar(m_axi_arid, cycle);
        ar_log.push_back('{when: cycle, id: m_axi_arid, line: job.addr[`GHA_ADDR_W-1:`GHA_OFFSET_W]});
        if (mem_reads_open.exists(int'(m_axi_arid))) mem_reads_open[int'(m_axi_arid)]++;
        else mem_reads_open[int'(m_axi_arid)] = 1;
        reads_in_flight++;
        if (reads_in_flight > max_reads_in_flight) max_reads_in_flight = reads_in_flight;
        if (reads_in_flight > N_RD) tb_error($sformatf("%0d AXI reads in flight, limit %0d", reads_in_flight, N_RD));
      end
      m_axi_arready <= ready_next(ar_stall_pct, ar_stall_left);

      // read data
      if (m_axi_rvalid && m_axi_rready) begin
        r_busy_cycles++;
        r_beats++;
        reads[read_current].beat++;
        if (reads[read_current].beat == 2) begin
          int id;
          id = int'(reads[read_current].id);
          if (mem_read_hold && mem_read_allow.exists(id)) begin
            mem_read_allow[id]--;
            if (mem_read_allow[id] <= 0) mem_read_allow.delete(id);
          end
          mem_reads_open[id]--;
          if (mem_reads_open[id] <= 0) mem_reads_open.delete(id);
          access_end(reads[read_current].addr[`GHA_ADDR_W-1:`GHA_OFFSET_W], 1'b0, reads[read_current].id);
          r_last_log.push_back('{when: cycle, id: reads[read_current].id,
                                 line: reads[read_current].addr[`GHA_ADDR_W-1:`GHA_OFFSET_W]});
          reads.delete(read_current);
          read_current = -1;
          reads_in_flight--;
          reads_done++;
        end else if (interleave) begin
          read_current = -1;
        end
      end
      if (read_current < 0 || (m_axi_rvalid && m_axi_rready)) begin
        if (read_current < 0) read_current = pick_read();
        if (read_current >= 0) begin
          job_t job;
          line_t line;
          job = reads[read_current];
          line = job.addr[`GHA_ADDR_W-1:`GHA_OFFSET_W];
          m_axi_rvalid <= 1'b1;
          m_axi_rid <= job.id;
          m_axi_rdata <= mem_read_beat(job.addr + job.beat * 32);
          m_axi_rresp <= mem_read_err.exists(line) ? mem_read_err[line] : `GHA_AXI_RESP_OKAY;
          m_axi_rlast <= (job.beat == 1);
        end else begin
          m_axi_rvalid <= 1'b0;
          m_axi_rlast <= 1'b0;
        end
      end

      // write address and data
      if (m_axi_awvalid && m_axi_awready) begin
        job_t job;
        check_burst("write", m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst);
        job.id = m_axi_awid;
        job.addr = {m_axi_awaddr[`GHA_ADDR_W-1:`GHA_OFFSET_W], 6'h0};
        job.beat = 0;
        job.ready = 0;
        writes_addr.push_back(job);
        access_begin(job.addr[`GHA_ADDR_W-1:`GHA_OFFSET_W], 1'b1, m_axi_awid,
                     w_early.size() > 0 ? w_early.pop_front() : cycle);
        aw_count++;
        axi_writes[job.addr[`GHA_ADDR_W-1:`GHA_OFFSET_W]]++;
        if (mem_writes_open.exists(int'(m_axi_awid))) mem_writes_open[int'(m_axi_awid)]++;
        else mem_writes_open[int'(m_axi_awid)] = 1;
      end
      if (m_axi_wvalid && m_axi_wready) begin
        if (w_beat_count % 2 == 0 && w_beat_count / 2 >= aw_count) w_early.push_back(cycle);
        w_beat_count++;
        wbeats.push_back(m_axi_wdata);
        wstrobes.push_back(m_axi_wstrb);
        wlasts.push_back(m_axi_wlast);
      end
      m_axi_awready <= ready_next(aw_stall_pct, aw_stall_left);
      m_axi_wready <= ready_next(w_stall_pct, w_stall_left);

      // a write lands once its address and both beats are in
      if (writes_addr.size() > 0 && wbeats.size() >= 2) begin
        job_t job;
        line_t line;
        job = writes_addr.pop_front();
        line = job.addr[`GHA_ADDR_W-1:`GHA_OFFSET_W];
        if (wlasts[0] || !wlasts[1]) tb_error("AXI write burst has WLAST on the wrong beat");
        if (!mem_write_err.exists(line)) begin
          mem_write_beat(job.addr, wbeats[0], wstrobes[0]);
          mem_write_beat(job.addr + 32, wbeats[1], wstrobes[1]);
        end
        repeat (2) begin
          void'(wbeats.pop_front());
          void'(wstrobes.pop_front());
          void'(wlasts.pop_front());
        end
        job.ready = cycle + write_latency + rand_range(0, latency_jitter);
        writes_done.push_back(job);
      end

      // write response
      if (m_axi_bvalid && m_axi_bready) begin
        access_end(b_addr[`GHA_ADDR_W-1:`GHA_OFFSET_W], 1'b1, m_axi_bid);
        b_seen[b_addr[`GHA_ADDR_W-1:`GHA_OFFSET_W]]++;
        m_axi_bvalid <= 1'b0;
      end
      axi_outstanding = reads.size() + writes_addr.size() + writes_done.size() + wbeats.size()
                        + (m_axi_bvalid && !m_axi_bready);
      if (!m_axi_bvalid || m_axi_bready) begin
        int pick;
        pick = -1;
        foreach (writes_done[i]) begin
          if (writes_done[i].ready <= cycle && write_allowed(writes_done[i].id)) begin
            pick = i;
            if (!reorder || chance(50)) break;
          end
        end
        for (int j = 0; j < pick; j++) if (writes_done[j].id == writes_done[pick].id) pick = j;
        if (pick >= 0) begin
          line_t line;
          line = writes_done[pick].addr[`GHA_ADDR_W-1:`GHA_OFFSET_W];
          m_axi_bvalid <= 1'b1;
          m_axi_bid <= writes_done[pick].id;
          m_axi_bresp <= mem_write_err.exists(line) ? mem_write_err[line] : `GHA_AXI_RESP_OKAY;
          if (mem_write_hold && mem_write_allow.exists(int'(writes_done[pick].id))) begin
            mem_write_allow[int'(writes_done[pick].id)]--;
            if (mem_write_allow[int'(writes_done[pick].id)] <= 0) mem_write_allow.delete(int'(writes_done[pick].id));
          end
          mem_writes_open[int'(writes_done[pick].id)]--;
          if (mem_writes_open[int'(writes_done[pick].id)] <= 0) mem_writes_open.delete(int'(writes_done[pick].id));
          b_addr = writes_done[pick].addr;
          writes_done.delete(pick);
        end
      end
    end
  end

endmodule
