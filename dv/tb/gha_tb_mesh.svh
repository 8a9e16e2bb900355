// Mesh model: per-class credits at the home's ports, random latency a
// message, and the direct paths between caches

  gha_tb_cache caches[MAX_REQ];
  gha_tb_port_check port_check;

  class gha_tb_mesh;

    // toward the home, one queue a class and source, with the cycle each flit may leave
    flit_t to_home[4][MAX_REQ][$];
    longint to_home_ready[4][MAX_REQ][$];
    longint to_home_last[4][MAX_REQ];

    // credits the home has given for its inbound classes
    int req_credits[MAX_REQ];
    int rsp_credits;
    int dat_credits;
    bit home_ready;

    // toward the caches, one queue a class and destination
    flit_t to_cache[4][MAX_REQ][$];
    longint to_cache_ready[4][MAX_REQ][$];
    longint to_cache_last[4][MAX_REQ];

    // requester to requester (FwdData and InvAck)
    flit_t direct[MAX_REQ][$];
    longint direct_ready[MAX_REQ][$];
    longint direct_last[MAX_REQ];

    // outbound credits: held by the home, flits buffered, credits owed back
    int out_held[4];
    int out_given[4];
    int out_owed[4];

    // cycle each requester's DomainExit was on the request port, -1 when none
    longint exit_on_port[MAX_REQ];

    // Knobs for directed tests. They survive a reset.
    // QoS class of every request of a requester, -1 leaves it random
    int qos_force[MAX_REQ];
    // extra latency of one class and requester, toward the home and toward the cache
    int home_extra_lat[4][MAX_REQ];
    int cache_extra_lat[4][MAX_REQ];
    // WrData beats of a requester go out poisoned
    bit poison_wrdata[MAX_REQ];
    // SnpRespData beats of a requester go out poisoned
    bit poison_snpdata[MAX_REQ];
    // beats that the two poison knobs above poison, both by default
    logic [1:0] poison_beats[MAX_REQ];
    // dom_req rises with the reset release instead of after the sweep
    bit dom_req_early;
    // outbound credit pulses driven while reset is low, which the home must ignore
    bit credit_pulses_in_reset;
    // no outbound credit of a class goes back to the home while set
    bit hold_credits[4];

    // port logs for directed tests, kept until a test clears them
    typedef struct {
      longint when;
      flit_t flit;
    } port_event_t;
    port_event_t req_credit_log[$];
    port_event_t home_in_log[$];
    port_event_t home_out_log[$];
    // {src, htid} of WrData sent poisoned
    bit wrdata_poisoned[int];

    function new();
      for (int r = 0; r < MAX_REQ; r++) begin
        qos_force[r] = -1;
        poison_wrdata[r] = 0;
        poison_snpdata[r] = 0;
        poison_beats[r] = 2'b11;
        for (int c = 0; c < 4; c++) begin
          home_extra_lat[c][r] = 0;
          cache_extra_lat[c][r] = 0;
        end
      end
      dom_req_early = 0;
      credit_pulses_in_reset = 0;
      for (int c = 0; c < 4; c++) hold_credits[c] = 0;
      reset();
    endfunction

    function void clear_port_logs();
      req_credit_log.delete();
      home_in_log.delete();
      home_out_log.delete();
    endfunction

    function void reset();
      for (int c = 0; c < 4; c++) begin
        for (int r = 0; r < MAX_REQ; r++) begin
          to_home[c][r].delete();
          to_home_ready[c][r].delete();
          to_home_last[c][r] = 0;
          to_cache[c][r].delete();
          to_cache_ready[c][r].delete();
          to_cache_last[c][r] = 0;
        end
        out_held[c] = 0;
        out_given[c] = 0;
        out_owed[c] = (c == CLS_REQ) ? 0 : cfg.out_credits;
      end
      for (int r = 0; r < MAX_REQ; r++) begin
        direct[r].delete();
        direct_ready[r].delete();
        direct_last[r] = 0;
        req_credits[r] = 0;
        exit_on_port[r] = -1;
      end
      rsp_credits = 0;
      dat_credits = 0;
      home_ready = 0;
      for (int c = 0; c < 4; c++) rogue[c].delete();
    endfunction

    function longint latency_from(longint last);
      longint ready;
      ready = cycle + rand_range(cfg.lat_min, cfg.lat_max);
      return ready < last ? last : ready;
    endfunction

    // caches hand their flits toward the home
    function void collect();
      for (int r = 0; r < cfg.n_req; r++) begin
        while (caches[r].out_req.size() > 0) push_home(caches[r].out_req.pop_front());
        while (caches[r].out_rsp.size() > 0) push_home(caches[r].out_rsp.pop_front());
        while (caches[r].out_dat.size() > 0) push_home(caches[r].out_dat.pop_front());
      end
    endfunction

    function void push_home(flit_t f);
      longint ready;
      if (f.cls == CLS_REQ && qos_force[f.src] >= 0) f.qos = 2'(qos_force[f.src]);
      if (f.cls == CLS_DAT && f.opcode == `GHA_DAT_WR_DATA && poison_wrdata[f.src] && poison_beats[f.src][f.beat]) begin
        f.poison = 1'b1;
        if (waits_write_comp(f.src, f.htid)) wrdata_poisoned[int'(f.src) * HTID_NUM + int'(f.htid)] = 1'b1;
      end
      if (f.cls == CLS_DAT && f.opcode == `GHA_DAT_SNP_RESP_DATA && poison_snpdata[f.src] && poison_beats[f.src][f.beat]) begin
        f.poison = 1'b1;
      end
      ready = latency_from(to_home_last[f.cls][f.src]) + home_extra_lat[f.cls][f.src];
      to_home_last[f.cls][f.src] = ready;
      to_home[f.cls][f.src].push_back(f);
      to_home_ready[f.cls][f.src].push_back(ready);
    endfunction

    function void send_direct(flit_t f);
      longint ready;
      ready = latency_from(direct_last[f.tgt]);
      direct_last[f.tgt] = ready;
      direct[f.tgt].push_back(f);
      direct_ready[f.tgt].push_back(ready);
    endfunction

    // Flits that break the port rules on purpose, sent ahead of all others
    // and kept out of the port checks. Requests among them ignore credits.
    flit_t rogue[4][$];

    function bit pick_rogue(logic [1:0] cls, output flit_t f);
      if (rogue[cls].size() == 0) return 0;
      if (cls == CLS_RSP && rsp_credits == 0) return 0;
      if (cls == CLS_DAT && dat_credits == 0) return 0;
      f = rogue[cls].pop_front();
      home_in_log.push_back('{when: cycle + 1, flit: f});
      if (cls == CLS_RSP) rsp_credits--;
      if (cls == CLS_DAT) dat_credits--;
      return 1;
    endfunction

    // A WriteBack is released at its DBIDResp, so only a WriteUnique
    // still waits on the tracker when its WrData leaves.
    function bit waits_write_comp(logic [3:0] src, logic [`GHA_HTID_W-1:0] htid);
      foreach (caches[src].pending[line]) begin
        if (caches[src].pending[line].htid == htid && caches[src].pending[line].got_dbid
            && (caches[src].pending[line].op == `GHA_REQ_WRITE_UNIQUE_FULL
                || caches[src].pending[line].op == `GHA_REQ_WRITE_UNIQUE_PTL)) return 1;
      end
      return 0;
    endfunction

    // The Comp of a WriteUnique whose WrData was poisoned carries err DATA,
    // and memory still takes the data as sent. The Comp handed to the cache's
    // image update then counts as a clean write, unless memory was set to
    // fail that line's write.
    function flit_t poison_rule(flit_t f);
      int key;
      line_t line;
      flit_t seen;
      seen = f;
      key = int'(f.tgt) * HTID_NUM + int'(f.htid);
      if (!wrdata_poisoned.exists(key)) return seen;
      wrdata_poisoned.delete(key);
      if (f.err != `GHA_ERR_DATA) begin
        tb_error($sformatf("Comp to requester %0d tracker %0d after poisoned WrData carries err %0d, expected DATA",
                           f.tgt, f.htid, f.err));
      end
      if (caches[f.tgt].by_txn.exists(int'(f.txn))) begin
        line = caches[f.tgt].by_txn[int'(f.txn)];
        if (!mem_write_err.exists(line)) seen.err = `GHA_ERR_OK;
      end
      return seen;
    endfunction

    // Pick the flit driven on an inbound port of the home this cycle.
    function bit pick_home(logic [1:0] cls, output flit_t f);
      int candidates[$];
      int source;
      if (!home_ready || chance(cfg.home_in_stall_pct)) return 0;
      if (cls == CLS_RSP && rsp_credits == 0) return 0;
      if (cls == CLS_DAT && dat_credits == 0) return 0;
      for (int r = 0; r < cfg.n_req; r++) begin
        if (to_home[cls][r].size() > 0 && to_home_ready[cls][r][0] <= cycle
            && (cls != CLS_REQ || req_credits[r] > 0)) candidates.push_back(r);
      end
      if (candidates.size() == 0) return 0;
      source = candidates[$urandom % candidates.size()];
      f = to_home[cls][source].pop_front();
      void'(to_home_ready[cls][source].pop_front());
      if (dom_ack_pins[source] !== 1'b1) tb_error($sformatf("requester %0d sends on class %0d while offline", source, cls));
      if (cls == CLS_REQ && f.opcode == `GHA_REQ_DOMAIN_EXIT) exit_on_port[source] = cycle + 1;
      if (cls != CLS_REQ) home_in_log.push_back('{when: cycle + 1, flit: f});
      case (cls)
        CLS_REQ: req_credits[source]--;
        CLS_RSP: rsp_credits--;
        default: dat_credits--;
      endcase
      return 1;
    endfunction

    // cycle 0 of the specification: the first edge with reset released
    longint released;

    // The first inbound credit marks the end of the reset sweep. Response
    // and data credits must start within 8 cycles of its end.
    function void inbound_credit(logic [1:0] cls, int source);
      if (!home_ready) begin
        longint since;
        since = cycle - released;
        if (since < longint'(cfg.sweep_cycles)) begin
          tb_error($sformatf("home returned a credit %0d cycles after reset, inside its %0d-cycle sweep", since,
                             cfg.sweep_cycles));
        end
        if (cls != CLS_REQ && since > longint'(cfg.sweep_cycles) + 10) begin
          tb_error($sformatf("first response or data credit %0d cycles after reset, sweep %0d", since,
                             cfg.sweep_cycles));
        end
      end
      home_ready = 1;
      case (cls)
        CLS_REQ: begin
          flit_t pulse;
          pulse = '0;
          pulse.src = 4'(source);
          req_credit_log.push_back('{when: cycle, flit: pulse});
          if (dom_ack_pins[source] !== 1'b1) begin
            tb_error($sformatf("home returned a request credit to requester %0d while its dom_ack is low", source));
          end
          if (exit_on_port[source] >= 0 && cycle > exit_on_port[source]) begin
            tb_error($sformatf("home returned a request credit to requester %0d after its DomainExit (cycle %0d)", source,
                               exit_on_port[source]));
          end
          req_credits[source]++;
          if (req_credits[source] > `GHA_REQ_CREDITS) begin
            tb_error($sformatf("home returned request credit %0d to requester %0d", req_credits[source], source));
          end
        end
        CLS_RSP: begin
          rsp_credits++;
          if (rsp_credits > `GHA_RSP_IN_CREDITS) tb_error($sformatf("home returned response credit %0d", rsp_credits));
        end
        default: begin
          dat_credits++;
          if (dat_credits > `GHA_DAT_IN_CREDITS) tb_error($sformatf("home returned data credit %0d", dat_credits));
        end
      endcase
    endfunction

    // flit sent by the home on an outbound class
    function void from_home(flit_t f);
      longint ready;
      if (out_given[f.cls] == 0) tb_error($sformatf("home sent on class %0d without a credit", f.cls));
      else out_given[f.cls]--;
      out_held[f.cls]++;
      if (f.tgt >= cfg.n_req) begin
        tb_error($sformatf("home sent class %0d flit to requester %0d", f.cls, f.tgt));
        return;
      end
      // The Comp of a DomainExit comes after the fall of dom_ack, and
      // nothing else may reach an offline requester.
      if (f.cls == CLS_RSP && f.opcode == {1'b0, `GHA_RSP_COMP} && caches[f.tgt].exit_waits(f.txn)) begin
        if (dom_ack_pins[f.tgt] === 1'b1) tb_error($sformatf("Comp of the DomainExit of requester %0d while its dom_ack is high", f.tgt));
        if (f.state != `GHA_ST_I || f.ack_cnt != 0 || f.fwd) begin
          tb_error($sformatf("Comp of the DomainExit of requester %0d with state %0d, ack_cnt %0d, fwd %0d", f.tgt, f.state,
                             f.ack_cnt, f.fwd));
        end
      end else if (dom_ack_pins[f.tgt] !== 1'b1) begin
        tb_error($sformatf("home sent class %0d opcode %0d (htid %0d) to requester %0d while its dom_ack is low", f.cls,
                           f.opcode, f.htid, f.tgt));
      end
      home_out_log.push_back('{when: cycle, flit: f});
      ready = latency_from(to_cache_last[f.cls][f.tgt]) + cache_extra_lat[f.cls][f.tgt];
      to_cache_last[f.cls][f.tgt] = ready;
      to_cache[f.cls][f.tgt].push_back(f);
      to_cache_ready[f.cls][f.tgt].push_back(ready);
    endfunction

    // credit pulse owed to the home on an outbound class this cycle
    function bit credit_pulse(logic [1:0] cls);
      if (hold_credits[cls] || out_owed[cls] == 0 || chance(cfg.crd_stall_pct)) return 0;
      out_owed[cls]--;
      out_given[cls]++;
      return 1;
    endfunction

    function void deliver();
      for (int r = 0; r < cfg.n_req; r++) begin
        for (int c = 1; c < 4; c++) begin
          while (to_cache[c][r].size() > 0 && to_cache_ready[c][r][0] <= cycle) begin
            flit_t f;
            f = to_cache[c][r].pop_front();
            void'(to_cache_ready[c][r].pop_front());
            out_held[c]--;
            out_owed[c]++;
            caches[r].receive(f);
          end
        end
        while (direct[r].size() > 0 && direct_ready[r][0] <= cycle) begin
          flit_t f;
          f = direct[r].pop_front();
          void'(direct_ready[r].pop_front());
          caches[r].receive(f);
        end
      end
    endfunction

    // nothing in the mesh from or to one requester
    function bit requester_quiet(int id);
      for (int c = 0; c < 4; c++) begin
        if (to_home[c][id].size() > 0 || to_cache[c][id].size() > 0) return 0;
      end
      if (direct[id].size() > 0) return 0;
      for (int r = 0; r < MAX_REQ; r++) begin
        for (int i = 0; i < direct[r].size(); i++) if (direct[r][i].src == id) return 0;
      end
      return 1;
    endfunction

    function bit idle();
      for (int c = 0; c < 4; c++) begin
        for (int r = 0; r < MAX_REQ; r++) begin
          if (to_home[c][r].size() > 0 || to_cache[c][r].size() > 0) return 0;
        end
      end
      for (int r = 0; r < MAX_REQ; r++) if (direct[r].size() > 0) return 0;
      return 1;
    endfunction

  endclass
