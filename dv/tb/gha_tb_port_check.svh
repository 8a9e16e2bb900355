// Transaction checks at the home ports: nothing lost or duplicated,
// same-line order, tracker ids not reused while live, latency figures

  typedef struct {
    logic [4:0] op;
    line_t line;
    longint arrival;
    bit started;
    logic [`GHA_HTID_W-1:0] htid;
    bit htid_known;
    int wrdata_beats;
    bit atomic;
    bit malformed;
    bit got_dbid;
    bit stash;
    logic [3:0] stash_tgt;
  } port_request_t;

  // A stash snoop names its target and the HTID of the request that carried
  // it, and the HTID stays in use until the target has declined, or has
  // pulled, taken its CompData and sent CompAck.
  typedef struct {
    int tgt;
    line_t line;
    bit pulled;
    logic [`GHA_TXN_W-1:0] txn;
    logic [1:0] beats;
    logic [2:0] snoop;
    logic [4:0] op;
    int writer;
    longint arrival;
    longint snooped;
    longint answered;
    longint data_first;
    longint data_last;
    longint acked;
    bit unresolved;
  } port_stash_t;

  class gha_tb_port_check;

    // live requests keyed by {src, txn}
    port_request_t live[int];
    // live requests of each line, in port arrival order
    int line_queue[line_t][$];
    // request key holding each tracker id, -1 when free
    int htid_holder[HTID_NUM];
    // home-directed snoops waiting for their SnpResp, keyed by {htid, tgt},
    // holding the snoop opcode
    int snoop_wait[int];
    // stash-carrying request that last held each tracker id, and the live stashes
    int stash_carrier[HTID_NUM];
    logic [3:0] stash_carrier_tgt[HTID_NUM];
    line_t stash_carrier_line[HTID_NUM];
    logic [4:0] stash_carrier_op[HTID_NUM];
    longint stash_carrier_arrival[HTID_NUM];
    port_stash_t stash_live[int];
    // stashes that ended at the port, in the order they ended
    port_stash_t stash_ended[$];
    longint ar_time[HTID_NUM];
    bit compdata_beat0[HTID_NUM];

    // latency figures
    longint max_issue_latency;
    longint sum_issue_latency;
    longint count_issue_latency;
    longint max_handoff_latency;
    longint request_count;

    function new();
      reset();
    endfunction

    function void reset();
      live.delete();
      line_queue.delete();
      snoop_wait.delete();
      stash_live.delete();
      stash_ended.delete();
      for (int h = 0; h < HTID_NUM; h++) begin
        htid_holder[h] = -1;
        stash_carrier[h] = -1;
        ar_time[h] = -1;
        compdata_beat0[h] = 0;
      end
      max_issue_latency = 0;
      sum_issue_latency = 0;
      count_issue_latency = 0;
      request_count = 0;
    endfunction

    function int key_of(int src, int txn);
      return src * 256 + txn;
    endfunction

    function string key_name(int key);
      return $sformatf("requester %0d txn %0d", key / 256, key % 256);
    endfunction

    function void note_issue_latency(longint latency);
      if (latency > max_issue_latency) max_issue_latency = latency;
      sum_issue_latency += latency;
      count_issue_latency++;
    endfunction

    // request flit accepted by the home in cycle `when`
    function void on_request(flit_t f, longint when);
      int key;
      port_request_t r;
      key = key_of(f.src, f.txn);
      if (live.exists(key)) begin
        tb_error($sformatf("request from %s sent while the same txn id is live", key_name(key)));
        return;
      end
      r.op = f.opcode;
      r.line = f.addr[`GHA_ADDR_W-1:`GHA_OFFSET_W];
      r.arrival = when;
      r.started = 0;
      r.htid = '0;
      r.htid_known = 0;
      r.wrdata_beats = 0;
      r.atomic = is_atomic(f.opcode);
      r.malformed = r.atomic && atomic_malformed(f.opcode, f.atomic_op, f.size, f.addr[5:0]);
      r.got_dbid = 0;
      r.stash = carries_stash(f);
      r.stash_tgt = f.stash_tgt;
      if (r.stash) stash_requests++;
      // T's CompAck and its next request travel on different classes, so
      // only a request before the CompData has left is sure to break rule 8
      foreach (stash_live[h]) begin
        if (stash_live[h].tgt == int'(f.src) && stash_live[h].line == r.line && stash_live[h].pulled
            && stash_live[h].beats != 2'b11) begin
          tb_error($sformatf("request opcode %0d of %s for line %h after its pull of tracker %0d, before the CompData",
                             f.opcode, key_name(key), r.line, h));
        end
      end
      live[key] = r;
      // a malformed atomic takes no place in the line's order
      if (!r.malformed) line_queue[r.line].push_back(key);
      request_count++;
    endfunction

    // A request of a line starts only after every stash of the line ended,
    // apart from the request that carries the stash.
    function void stash_ahead(int key, logic [`GHA_HTID_W-1:0] htid, string what);
      foreach (stash_live[h]) begin
        if (stash_live[h].line == live[key].line && h != int'(htid)) begin
          tb_error($sformatf("%s starts %s (line %h) while the stash of tracker %0d to requester %0d has not ended", what,
                             key_name(key), live[key].line, h, stash_live[h].tgt));
        end
      end
    endfunction

    // first message of the home that names a request
    function void start(int key, logic [`GHA_HTID_W-1:0] htid, longint when, bit is_snoop, string what);
      int head;
      if (!bind_htid(key, htid, what)) return;
      if (live[key].started) return;
      live[key].started = 1;

      // every earlier request of the line must have all its answers in
      stash_ahead(key, htid, what);
      head = line_queue[live[key].line][0];
      if (head != key) begin
        tb_error($sformatf("%s starts %s (line %h, arrived cycle %0d) before %s, which arrived earlier, is done",
                           what, key_name(key), live[key].line, live[key].arrival, key_name(head)));
      end
      if (is_snoop) note_issue_latency(when - live[key].arrival);
    endfunction

    // tracker named by a message of the home, which no other live request may hold
    function bit bind_htid(int key, logic [`GHA_HTID_W-1:0] htid, string what);
      if (!live.exists(key)) begin
        tb_error($sformatf("%s names %s, which has no live request", what, key_name(key)));
        return 0;
      end
      if (live[key].htid_known && live[key].htid != htid) begin
        tb_error($sformatf("%s names %s with tracker %0d, earlier messages used tracker %0d",
                           what, key_name(key), htid, live[key].htid));
      end
      if (!live[key].htid_known) begin
        if (htid_holder[htid] >= 0 && htid_holder[htid] != key) begin
          tb_error($sformatf("%s gives %s tracker %0d, still live for %s",
                             what, key_name(key), htid, key_name(htid_holder[htid])));
        end
        // an unsettled stash snoop of this tracker was this request's own
        if (stash_live.exists(int'(htid)) && !(stash_live[int'(htid)].unresolved && live[key].stash
                                               && live[key].line == stash_live[int'(htid)].line)) begin
          tb_error($sformatf("%s gives %s tracker %0d, whose stash to requester %0d has not ended", what, key_name(key),
                             htid, stash_live[int'(htid)].tgt));
        end

        // one on another tracker belonged to the request bound there before
        foreach (stash_live[other]) begin
          if (other != int'(htid) && stash_live[other].unresolved && live[key].stash
              && stash_live[other].line == live[key].line) begin
            stash_resolve(other);
          end
        end
        htid_holder[htid] = key;
        stash_carrier[htid] = live[key].stash ? key : -1;
        stash_carrier_tgt[htid] = live[key].stash_tgt;
        stash_carrier_line[htid] = live[key].line;
        stash_carrier_op[htid] = live[key].op;
        stash_carrier_arrival[htid] = live[key].arrival;
        if (stash_live.exists(int'(htid)) && stash_live[int'(htid)].unresolved) stash_resolve(int'(htid));
        live[key].htid = htid;
        live[key].htid_known = 1;
      end
      return 1;
    endfunction

    // An atomic's DBIDResp may come while it waits in the chain, so only its
    // completion counts as its start in the line's order. The completion may
    // not leave before the operand is in.
    function void on_atomic_out(int key, flit_t f, longint when);
      string what;
      what = (f.cls == CLS_DAT) ? "CompData" : (f.opcode == `GHA_RSP_DBID) ? "DBIDResp" : "Comp";
      if (f.cls == CLS_RSP && f.opcode == `GHA_RSP_DBID) begin
        if (!bind_htid(key, f.htid, what)) return;
        if (live[key].malformed) tb_error($sformatf("DBIDResp for the malformed atomic of %s", key_name(key)));
        if (live[key].got_dbid) tb_error($sformatf("second DBIDResp for the atomic of %s", key_name(key)));
        live[key].got_dbid = 1;
        return;
      end
      if (f.cls == CLS_RSP && f.opcode != `GHA_RSP_COMP) begin
        tb_error($sformatf("home sent response opcode %0d for the atomic of %s", f.opcode, key_name(key)));
        return;
      end
      if (live[key].malformed) begin
        if (!bind_htid(key, f.htid, what)) return;
        live[key].started = 1;
        finish(key, what);
        return;
      end
      if (!bind_htid(key, f.htid, what)) return;
      live[key].started = 1;

      // members of a run execute in order, but their completions may leave out of order
      for (int i = 0; i < line_queue[live[key].line].size(); i++) begin
        int other;
        other = line_queue[live[key].line][i];
        if (other == key) break;
        if (!live[other].atomic) begin
          tb_error($sformatf("%s of the atomic of %s (line %h, arrived cycle %0d) before %s, which arrived earlier, is done",
                             what, key_name(key), live[key].line, live[key].arrival, key_name(other)));
        end
      end
      stash_ahead(key, f.htid, what);
      if (!live[key].got_dbid) tb_error($sformatf("%s of the atomic of %s before any DBIDResp", what, key_name(key)));
      if (live[key].wrdata_beats != 1) begin
        tb_error($sformatf("%s of the atomic of %s left with %0d operand beats in", what, key_name(key),
                           live[key].wrdata_beats));
      end
      finish(key, what);
    endfunction

    function void finish(int key, string what);
      if (!live.exists(key)) return;
      if (!live[key].started) tb_error($sformatf("%s ends %s before any answer", what, key_name(key)));
      if (live[key].htid_known && htid_holder[live[key].htid] == key) htid_holder[live[key].htid] = -1;
      for (int i = 0; i < line_queue[live[key].line].size(); i++) begin
        if (line_queue[live[key].line][i] == key) begin
          line_queue[live[key].line].delete(i);
          break;
        end
      end
      if (line_queue[live[key].line].size() == 0) line_queue.delete(live[key].line);
      live.delete(key);
    endfunction

    function bit is_read(logic [4:0] op);
      return op == `GHA_REQ_READ_SHARED || op == `GHA_REQ_READ_UNIQUE || op == `GHA_REQ_UPGRADE;
    endfunction

    function void on_ar(logic [`GHA_HTID_W-1:0] id, longint when);
      ar_time[id] = when;
    endfunction

    function string out_name(flit_t f);
      if (f.cls == CLS_SNP) begin
        case (f.opcode[2:0])
          `GHA_SNP_FWD_SHARED: return "SnpFwdShared";
          `GHA_SNP_FWD_UNIQUE: return "SnpFwdUnique";
          `GHA_SNP_INV: return "SnpInv";
          `GHA_SNP_CLEAN_INV: return "SnpCleanInv";
          `GHA_SNP_CLEAN_SHARED: return "SnpCleanShared";
          `GHA_SNP_STASH_UNIQUE: return "SnpStashUnique";
          `GHA_SNP_STASH_SHARED: return "SnpStashShared";
          default: return $sformatf("snoop opcode %0d", f.opcode);
        endcase
      end
      if (f.cls == CLS_RSP) begin
        case (f.opcode[2:0])
          `GHA_RSP_COMP: return "Comp";
          `GHA_RSP_DBID: return "DBIDResp";
          `GHA_RSP_COMP_STALE: return "CompStale";
          default: return $sformatf("response opcode %0d", f.opcode);
        endcase
      end
      return (f.opcode == `GHA_DAT_COMP_DATA) ? "CompData" : $sformatf("data opcode %0d", f.opcode);
    endfunction

    // A field that a message does not list must be 0 on the port. CompData
    // and Comp list every field of their class, so only snoops, DBIDResp and
    // CompStale are checked.
    function void unlisted_fields(flit_t f);
      string what;
      what = $sformatf("%s of tracker %0d to requester %0d", out_name(f), f.htid, f.tgt);
      case (f.cls)
        CLS_SNP: begin
          if (f.addr[`GHA_OFFSET_W-1:0] != '0) tb_error($sformatf("%s has address bits 5:0 at %h", what, f.addr[5:0]));
          case (f.opcode[2:0])
            `GHA_SNP_FWD_SHARED, `GHA_SNP_FWD_UNIQUE: begin
              if (f.ack_to_req) tb_error($sformatf("%s carries ack_to_req 1, which it does not list", what));
            end
            `GHA_SNP_INV: begin
              if (!f.ack_to_req && (f.fwd_id != 0 || f.fwd_txn != 0)) begin
                tb_error($sformatf("%s without ack_to_req carries fwd_id %0d and fwd_txn_id 0x%h, expected 0", what,
                                   f.fwd_id, f.fwd_txn));
              end
            end
            default: begin
              if (f.fwd_id != 0 || f.fwd_txn != 0 || f.ack_to_req) begin
                tb_error($sformatf("%s carries fwd_id %0d, fwd_txn_id 0x%h and ack_to_req %0d, expected 0", what,
                                   f.fwd_id, f.fwd_txn, f.ack_to_req));
              end
            end
          endcase
        end
        CLS_RSP: begin
          if ((f.opcode == `GHA_RSP_DBID || f.opcode == `GHA_RSP_COMP_STALE)
              && (f.state != 0 || f.ack_cnt != 0 || f.fwd || f.err != 0)) begin
            tb_error($sformatf("%s carries state %0d, ack_cnt %0d, fwd %0d and err %0d, expected 0", what, f.state,
                               f.ack_cnt, f.fwd, f.err));
          end
        end
        default: ;
      endcase
    endfunction

    // outbound flit of the home seen on its port in cycle `when`
    function void on_home_out(flit_t f, longint when);
      int key;
      int skey;
      unlisted_fields(f);
      case (f.cls)
        CLS_SNP: begin
          if (f.tgt >= cfg.n_req) tb_error($sformatf("snoop to requester %0d, beyond the build", f.tgt));
          skey = f.htid * 16 + f.tgt;
          snoop_log.push_back('{when: when, opcode: f.opcode[2:0], tgt: int'(f.tgt),
                                line: f.addr[`GHA_ADDR_W-1:`GHA_OFFSET_W], htid: f.htid,
                                ack_to_req: f.ack_to_req, fwd_id: int'(f.fwd_id)});
          if (f.opcode == `GHA_SNP_FWD_SHARED || f.opcode == `GHA_SNP_FWD_UNIQUE || f.ack_to_req) begin
            key = key_of(f.fwd_id, f.fwd_txn);
            if (live.exists(key) && live[key].atomic) begin
              tb_error($sformatf("snoop opcode %0d names the atomic of %s as its requester", f.opcode, key_name(key)));
            end
            start(key, f.htid, when, 1, "snoop");
          end
          if (is_stash_snoop(f.opcode)) on_stash_snoop(f, when);
          if (!f.ack_to_req) begin
            if (snoop_wait.exists(skey)) begin
              tb_error($sformatf("second snoop of tracker %0d to requester %0d before its SnpResp", f.htid, f.tgt));
            end
            snoop_wait[skey] = int'(f.opcode);
          end
        end
        CLS_RSP: begin
          key = key_of(f.tgt, f.txn);
          if (live.exists(key) && live[key].atomic) begin
            on_atomic_out(key, f, when);
            return;
          end
          start(key, f.htid, when, 0, "response");
          if (!live.exists(key)) return;
          case (f.opcode)
            `GHA_RSP_COMP: begin
              if ((live[key].op == `GHA_REQ_WRITE_UNIQUE_FULL || live[key].op == `GHA_REQ_WRITE_UNIQUE_PTL)
                  && (f.state != `GHA_ST_I || f.ack_cnt != 0 || f.fwd || f.err == `GHA_ERR_PROTOCOL)) begin
                tb_error($sformatf("Comp of the WriteUnique of %s with state %0d, ack_cnt %0d, fwd %0d, err %0d",
                                   key_name(key), f.state, f.ack_cnt, f.fwd, f.err));
              end
              if (!is_read(live[key].op) || f.err == `GHA_ERR_PROTOCOL) finish(key, "Comp");
            end
            `GHA_RSP_COMP_STALE: begin
              if (live[key].op != `GHA_REQ_WRITE_BACK) begin
                tb_error($sformatf("CompStale for %s, which is no WriteBack", key_name(key)));
              end
              finish(key, "CompStale");
            end
            `GHA_RSP_DBID: begin
              if (live[key].op != `GHA_REQ_WRITE_BACK && live[key].op != `GHA_REQ_WRITE_UNIQUE_FULL
                  && live[key].op != `GHA_REQ_WRITE_UNIQUE_PTL) begin
                tb_error($sformatf("DBIDResp for %s, which writes nothing", key_name(key)));
              end
            end
            default: tb_error($sformatf("home sent response opcode %0d", f.opcode));
          endcase
        end
        CLS_DAT: begin
          key = key_of(f.tgt, f.txn);
          if (f.opcode != `GHA_DAT_COMP_DATA) tb_error($sformatf("home sent data opcode %0d", f.opcode));
          if (stash_live.exists(int'(f.htid)) && stash_live[int'(f.htid)].pulled
              && stash_live[int'(f.htid)].tgt == int'(f.tgt) && stash_live[int'(f.htid)].txn == f.txn) begin
            on_stash_data(f, when);
            return;
          end
          if (live.exists(key) && live[key].atomic) begin
            on_atomic_out(key, f, when);
            return;
          end
          if (f.beat == 1'b0 && compdata_beat0[f.htid]) begin
            tb_error($sformatf("CompData beat 0 of tracker %0d sent twice", f.htid));
          end
          if (f.beat == 1'b1 && !compdata_beat0[f.htid]) begin
            tb_error($sformatf("CompData beat 1 of tracker %0d sent before beat 0", f.htid));
          end
          compdata_beat0[f.htid] = (f.beat == 1'b0);
          start(key, f.htid, when, 0, "CompData");
          if (live.exists(key) && !is_read(live[key].op)) begin
            tb_error($sformatf("CompData for %s, which is no read", key_name(key)));
          end
          if (live.exists(key) && ar_time[f.htid] >= live[key].arrival && f.beat == 1'b0) begin
            note_issue_latency(ar_time[f.htid] - live[key].arrival);
            ar_time[f.htid] = -1;
          end
        end
        default: ;
      endcase
    endfunction

    // inbound response or data flit seen at the home port
    function void on_home_in(flit_t f);
      int skey;
      if (f.cls == CLS_RSP) begin
        if (f.opcode == `GHA_RSP_SNP_RESP) begin
          skey = f.htid * 16 + f.src;
          if (!snoop_wait.exists(skey)) begin
            tb_error($sformatf("SnpResp from requester %0d for tracker %0d matches no snoop", f.src, f.htid));
          end else begin
            if (is_stash_snoop(5'(snoop_wait[skey]))) begin
              stash_declines++;
              if (f.state != `GHA_ST_I || f.with_data || f.pass_dirty || f.from_buf) begin
                tb_error($sformatf("decline from requester %0d for the stash of tracker %0d with state %0d and flags", f.src,
                                   f.htid, f.state));
              end
              stash_live[int'(f.htid)].answered = cycle + 1;
              stash_end(int'(f.htid));
            end
            snoop_wait.delete(skey);
          end
        end else if (f.opcode == `GHA_RSP_SNP_RESP_PULL) begin
          skey = f.htid * 16 + f.src;
          if (!snoop_wait.exists(skey) || !is_stash_snoop(5'(snoop_wait[skey]))) begin
            tb_error($sformatf("SnpRespPull from requester %0d for tracker %0d matches no stash snoop", f.src, f.htid));
          end else begin
            snoop_wait.delete(skey);
            stash_pulls++;
            stash_live[int'(f.htid)].pulled = 1;
            stash_live[int'(f.htid)].txn = f.txn;
            stash_live[int'(f.htid)].answered = cycle + 1;
          end
        end else if (f.opcode == `GHA_RSP_COMP_ACK && stash_live.exists(int'(f.htid))
                     && stash_live[int'(f.htid)].tgt == int'(f.src)) begin
          if (stash_live[int'(f.htid)].beats != 2'b11) begin
            tb_error($sformatf("CompAck from requester %0d for the stash of tracker %0d before its CompData", f.src,
                               f.htid));
          end
          stash_live[int'(f.htid)].acked = cycle + 1;
          stash_end(int'(f.htid));
        end else if (f.opcode == `GHA_RSP_COMP_ACK) begin
          if (htid_holder[f.htid] >= 0 && live[htid_holder[f.htid]].atomic) begin
            tb_error($sformatf("CompAck from requester %0d for tracker %0d, which serves an atomic", f.src, f.htid));
          end else if (htid_holder[f.htid] < 0 || htid_holder[f.htid] / 256 != f.src) begin
            tb_error($sformatf("CompAck from requester %0d for tracker %0d, which serves no read of it", f.src, f.htid));
          end else begin
            finish(htid_holder[f.htid], "CompAck");
          end
        end
      end else if (f.cls == CLS_DAT && f.opcode == `GHA_DAT_WR_DATA) begin
        int key;
        key = htid_holder[f.htid];
        if (key < 0 || key / 256 != f.src) begin
          tb_error($sformatf("WrData from requester %0d for tracker %0d, which awaits no write of it", f.src, f.htid));
        end else begin
          live[key].wrdata_beats++;
          if (live[key].op == `GHA_REQ_WRITE_BACK && live[key].wrdata_beats == 2) finish(key, "WrData");
          else if (live.exists(key) && live[key].atomic && live[key].wrdata_beats > 1) begin
            tb_error($sformatf("second operand beat for the atomic of %s", key_name(key)));
          end
        end
      end
    endfunction

    function void final_check();
      foreach (live[key]) begin
        tb_error($sformatf("%s (opcode %0d, line %h, arrived cycle %0d) never completed at the port",
                           key_name(key), live[key].op, live[key].line, live[key].arrival));
      end
      foreach (snoop_wait[skey]) begin
        tb_error($sformatf("snoop of tracker %0d to requester %0d never answered", skey / 16, skey % 16));
      end
      foreach (stash_live[htid]) begin
        tb_error($sformatf("stash of tracker %0d to requester %0d (line %h) never ended", htid, stash_live[htid].tgt,
                           stash_live[htid].line));
      end
    endfunction

    function void stash_end(int h);
      stash_ended.push_back(stash_live[h]);
      stash_live.delete(h);
    endfunction

    // A stash snoop goes to the target named by the request that holds its
    // tracker, for that request's line, once per stash. StashOnceShared
    // offers with SnpStashShared, the others with SnpStashUnique.
    function void on_stash_snoop(flit_t f, longint when);
      port_stash_t st;
      line_t line;
      int h;
      int carrier;
      int waiting;
      h = int'(f.htid);
      line = f.addr[`GHA_ADDR_W-1:`GHA_OFFSET_W];
      stash_snoops++;
      if (stash_live.exists(h)) tb_error($sformatf("second stash snoop of tracker %0d", h));
      if (f.ack_to_req) tb_error($sformatf("stash snoop of tracker %0d with ack_to_req set", h));
      st = '{default: '0};
      st.writer = -1;
      st.tgt = int'(f.tgt);
      st.line = line;
      st.snoop = f.opcode[2:0];
      st.snooped = when;
      st.answered = -1;
      st.data_first = -1;
      st.data_last = -1;
      st.acked = -1;

      // a stash request of the line that has no tracker yet
      waiting = -1;
      if (line_queue.exists(line)) begin
        foreach (line_queue[line][i]) begin
          if (live[line_queue[line][i]].stash && !live[line_queue[line][i]].htid_known) begin
            waiting = line_queue[line][i];
            break;
          end
        end
      end

      // The request last bound to this tracker may still own the stash, since
      // a StashOnce ends at its Comp and that can leave before the snoop, or
      // its stash may have been dropped. When a stash request of the line
      // waits without a tracker, its first message tells which it was.
      carrier = stash_carrier[h];
      if (carrier >= 0 && stash_carrier_line[h] == line && !live.exists(carrier) && waiting >= 0) begin
        st.unresolved = 1;
        stash_live[h] = st;
        return;
      end

      // the snoop can be the first message of its request
      if ((carrier < 0 || stash_carrier_line[h] != line) && waiting >= 0) start(waiting, f.htid, when, 1, "stash snoop");
      stash_live[h] = st;
      if (stash_carrier[h] < 0) begin
        tb_error($sformatf("stash snoop of tracker %0d to requester %0d, whose request carried no stash", h, f.tgt));
      end else begin
        stash_resolve(h);
      end
    endfunction

    // The stash snoop against the request that carried it: the target, the
    // line, and SnpStashShared for StashOnceShared, SnpStashUnique otherwise.
    function void stash_resolve(int h);
      logic [2:0] expected_snoop;
      stash_live[h].unresolved = 0;
      stash_live[h].op = stash_carrier_op[h];
      stash_live[h].arrival = stash_carrier_arrival[h];
      stash_live[h].writer = is_stash_once(stash_carrier_op[h]) ? -1 : stash_carrier[h] / 256;
      expected_snoop = (stash_carrier_op[h] == REQ_STASH_ONCE_SHARED) ? `GHA_SNP_STASH_SHARED : `GHA_SNP_STASH_UNIQUE;
      if (stash_live[h].snoop != expected_snoop) begin
        tb_error($sformatf("stash snoop of tracker %0d has opcode %0d, its request (opcode %0d) calls for %0d", h,
                           stash_live[h].snoop, stash_carrier_op[h], expected_snoop));
      end
      if (stash_carrier_tgt[h] != stash_live[h].tgt) begin
        tb_error($sformatf("stash snoop of tracker %0d to requester %0d, the request named requester %0d", h,
                           stash_live[h].tgt, stash_carrier_tgt[h]));
      end
      if (stash_carrier_line[h] != stash_live[h].line) begin
        tb_error($sformatf("stash snoop of tracker %0d for line %h, the request was for line %h", h, stash_live[h].line,
                           stash_carrier_line[h]));
      end
      stash_carrier[h] = -1;
    endfunction

    function void on_stash_data(flit_t f, longint when);
      int h;
      h = int'(f.htid);
      if (stash_live[h].data_first < 0) stash_live[h].data_first = when;
      stash_live[h].data_last = when;
      if (stash_live[h].beats[f.beat]) tb_error($sformatf("stash CompData beat %0d of tracker %0d sent twice", f.beat, h));
      if (f.beat == 1'b1 && !stash_live[h].beats[0]) begin
        tb_error($sformatf("stash CompData beat 1 of tracker %0d sent before beat 0", h));
      end
      if (f.ack_cnt != 0) tb_error($sformatf("stash CompData of tracker %0d with ack_cnt %0d", h, f.ack_cnt));
      stash_live[h].beats[f.beat] = 1'b1;
    endfunction

  endclass
