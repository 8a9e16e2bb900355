// Reference model of the coherence decision, included inside tb_dec

typedef bit [N_REQ-1:0] mask_t;

typedef struct {
  bit valid;
  mask_t presence;
  bit owner_valid;
  int owner;
} entry_t;

typedef struct {
  bit valid;
  int op_type;
  int trk;
  int trk2;
  bit [`GHA_LINE_W-1:0] line;
  int set;
  bit hit;
  int hit_way;
  mask_t presence;
  bit owner_valid;
  int owner;
  bit uncorrectable;
  bit no_good_way;
  bit way_valid;
  int way;
  bit way_free;
  bit [`GHA_LINE_W-1:0] victim_line;
  mask_t victim_presence;
  bit victim_owner_valid;
  int victim_owner;
  bit victim_busy;
  bit a_recall;
  int a_opcode;
  int a_src;
  int a_txn;
  bit a_way_valid;
  int a_way;
  bit a_from_buf;
  bit a_pass_dirty;
  bit a_rd_issued;
  bit a_wildcard_done;
  bit a_malformed;
  bit a_stash;
  int a_stash_tgt;
  bit a_stash_live;
  bit a_stash_pulled;
  bit a_stash_grant_e;
  bit b_recall;
  int b_opcode;
  int b_src;
  int b_txn;
  int b_way;
  bit b_rd_issued;
  bit b_wildcard_done;
  bit b_stash;
  int b_stash_tgt;
  bit set_retry_wait;
  bit rc_avail;
  int rc_trk;
  mask_t online;
  mask_t exiting;
  bit force_bcast;
  bit stash_en;
} dec_in_t;

typedef struct {
  // snoop filter write
  bit wr_en;
  int wr_way;
  bit wr_valid;
  mask_t wr_presence;
  bit wr_owner_valid;
  int wr_owner;
  // tracker update
  bit upd_valid;
  int upd_trk;
  bit upd_way_valid;
  int upd_way;
  bit upd_ack_pend;
  bit upd_wrdata_pend;
  bit upd_rd_issued;
  bit upd_snp_pend;
  bit upd_final_pend;
  bit upd_fill_pend;
  bit upd_retry_pend;
  bit upd_wildcard;
  bit upd_comp_deferred;
  bit upd_compdata;
  int upd_dat_state;
  int upd_ack_cnt;
  int upd_err;
  bit upd_fwd;
  bit upd_rsp_now;
  bit upd_done_now;
  bit head_done_valid;
  int head_done_trk;
  // recall start
  bit rc_alloc;
  bit [`GHA_LINE_W-1:0] rc_line;
  int rc_set;
  int rc_way;
  int rc_miss_trk;
  bit rc_snp_sent;
  bit rc_chain;
  bit fill_done_valid;
  int fill_miss_trk;
  int fill_recall_trk;
  // snoop job
  bit sj_valid;
  int sj_trk;
  bit [`GHA_LINE_W-1:0] sj_line;
  int sj_req;
  int sj_req_txn;
  bit sj_fwd_valid;
  int sj_fwd_opcode;
  int sj_fwd_tgt;
  mask_t sj_inv_mask;
  int sj_inv_opcode;
  bit sj_ack_to_req;
  int sj_home_cnt;
  // memory read
  bit ar_valid;
  int ar_trk;
  bit [`GHA_LINE_W-1:0] ar_line;
  // immediate message
  bit egr1_valid;
  int egr1_kind;
  int egr1_trk;
  int egr1_tgt;
  int egr1_txn;
  int egr1_state;
  int egr1_ack_cnt;
  bit egr1_fwd;
  int egr1_err;
  // error log
  bit err_valid;
  int err_class;
  int err_src;
  bit [`GHA_LINE_W-1:0] err_line;
  // stash served or dropped, and whether one of the refusal reasons holds for that stash
  bit upd_stash_go;
  bit upd_stash_grant_e;
  bit ss_valid;
  int ss_trk;
  bit [`GHA_LINE_W-1:0] ss_line;
  int ss_tgt;
  int ss_opcode;
  bit ss_after_job;
  bit evt_stash_drop;
  bit stash_refused;
} dec_out_t;

class dec_model;

  static function mask_t bit_of(int r);
    mask_t m = '0;
    m[r] = 1'b1;
    return m;
  endfunction

  static function int count(mask_t m);
    int n = 0;
    for (int i = 0; i < N_REQ; i++) n += m[i];
    return n;
  endfunction

  // Offline requesters hold nothing, so their bits are ignored everywhere.
  static function entry_t seen(bit valid, mask_t presence, bit owner_valid, int owner,
                               mask_t online);
    entry_t e;
    e.presence = valid ? presence & online : '0;
    e.owner_valid = valid && owner_valid && e.presence[owner];
    e.owner = owner;
    e.valid = (e.presence != '0);
    return e;
  endfunction

  static function entry_t make_entry(mask_t presence, bit owner_valid, int owner);
    entry_t e;
    e.presence = presence;
    e.owner_valid = owner_valid;
    e.owner = owner;
    e.valid = (presence != '0) || owner_valid;
    return e;
  endfunction

  // final entry of a head after its snoops and CompAck, from the entry it finds at that time
  static function entry_t final_entry(int opcode, int req, entry_t now, bit from_buf,
                                      bit pass_dirty);
    entry_t e = now;
    case (opcode)
      `GHA_REQ_READ_SHARED: begin
        if (now.valid && now.owner_valid && now.owner != req && from_buf) begin
          mask_t p = (now.presence & ~bit_of(now.owner)) | bit_of(req);
          e = make_entry(p, pass_dirty, req);
        end
      end
      `GHA_REQ_READ_UNIQUE, `GHA_REQ_UPGRADE: e = make_entry(bit_of(req), 1'b1, req);
      `GHA_REQ_WRITE_UNIQUE_FULL, `GHA_REQ_WRITE_UNIQUE_PTL, `GHA_REQ_CLEAN_INVALID,
      `GHA_REQ_ATOMIC_STORE, `GHA_REQ_ATOMIC_LOAD, `GHA_REQ_ATOMIC_SWAP,
      `GHA_REQ_ATOMIC_COMPARE:
      e = make_entry('0, 1'b0, 0);
      `GHA_REQ_CLEAN_SHARED: begin
        if (now.valid && now.owner_valid) begin
          mask_t p = from_buf ? now.presence & ~bit_of(now.owner) : now.presence;
          e = make_entry(p, 1'b0, 0);
        end
      end
      `GHA_REQ_WRITE_BACK, `GHA_REQ_EVICT, `GHA_REQ_DOMAIN_EXIT: begin
        e = make_entry(now.presence & ~bit_of(req), now.owner_valid && now.owner != req,
                       now.owner);
      end
      default: e = now;
    endcase
    return e;
  endfunction

  static function void clear(inout dec_out_t o);
    o = '{default: 0};
  endfunction

  static function void write_entry(inout dec_out_t o, input int way, entry_t e);
    o.wr_en = 1'b1;
    o.wr_way = way;
    o.wr_valid = e.valid;
    o.wr_presence = e.valid ? e.presence : '0;
    o.wr_owner_valid = e.valid && e.owner_valid;
    o.wr_owner = e.owner;
  endfunction

  static function void send_comp(inout dec_out_t o, input int kind, int trk, int req, int txn,
                                 int state, int ack_cnt, bit fwd, int err);
    o.egr1_valid = 1'b1;
    o.egr1_kind = kind;
    o.egr1_trk = trk;
    o.egr1_tgt = req;
    o.egr1_txn = txn;
    o.egr1_state = state;
    o.egr1_ack_cnt = ack_cnt;
    o.egr1_fwd = fwd;
    o.egr1_err = err;
  endfunction

  // snoop job: first snoop to one target, then invalidations to a mask
  static function void send_job(inout dec_out_t o, input int trk, bit [`GHA_LINE_W-1:0] line,
                                int req, int txn, bit first_valid, int first_opcode,
                                int first_tgt, mask_t inv, int inv_opcode, bit ack_to_req);
    if (!first_valid && inv == '0) return;
    o.sj_valid = 1'b1;
    o.sj_trk = trk;
    o.sj_line = line;
    o.sj_req = req;
    o.sj_req_txn = txn;
    o.sj_fwd_valid = first_valid;
    o.sj_fwd_opcode = first_opcode;
    o.sj_fwd_tgt = first_tgt;
    o.sj_inv_mask = inv;
    o.sj_inv_opcode = inv_opcode;
    o.sj_ack_to_req = ack_to_req;
    o.sj_home_cnt = first_valid + (ack_to_req ? 0 : count(inv));
  endfunction

  // SnpInv targets of a row that sends SnpInv; the forced broadcast takes every online requester
  // but the excluded ones
  static function mask_t widen(mask_t inv, mask_t online, bit force_bcast, mask_t exclude);
    if (force_bcast) return inv | (online & ~exclude);
    return inv;
  endfunction

  // snoops of a recall: clean invalidate to the owner, invalidate the sharers, answers home
  static function void recall_snoops(inout dec_out_t o, input int trk,
                                     bit [`GHA_LINE_W-1:0] line, int req, int txn,
                                     entry_t victim, mask_t online, bit force_bcast);
    mask_t owner_bit = victim.owner_valid ? bit_of(victim.owner) : '0;
    mask_t inv = widen(victim.presence & ~owner_bit, online, force_bcast, owner_bit);
    send_job(o, trk, line, req, txn, victim.owner_valid, `GHA_SNP_CLEAN_INV, victim.owner, inv,
             `GHA_SNP_INV, 1'b0);
  endfunction

  static function void finish_upd(inout dec_out_t o);
    o.upd_done_now = !(o.upd_ack_pend || o.upd_wrdata_pend || o.upd_rd_issued ||
                       o.upd_snp_pend || o.upd_final_pend || o.upd_fill_pend ||
                       o.upd_retry_pend || o.upd_wildcard || o.upd_comp_deferred ||
                       o.upd_compdata);
    o.upd_rsp_now = o.egr1_valid;
  endfunction

  static function void read_memory(inout dec_out_t o, input int trk,
                                   bit [`GHA_LINE_W-1:0] line, bit rd_issued);
    if (!rd_issued) begin
      o.upd_rd_issued = 1'b1;
      o.ar_valid = 1'b1;
      o.ar_trk = trk;
      o.ar_line = line;
    end
  endfunction

  static function void protocol_error(inout dec_out_t o, input dec_in_t in, int trk, int req,
                                      int txn, int err_class);
    send_comp(o, `GHA_EGR_COMP, trk, req, txn, `GHA_ST_I, 0, 1'b0, `GHA_ERR_PROTOCOL);
    o.upd_err = `GHA_ERR_PROTOCOL;
    o.err_valid = 1'b1;
    o.err_class = err_class;
    o.err_src = req;
    o.err_line = in.line;
  endfunction

  // A new entry for a line with no entry, owned by node: the line's own way, a free way, a victim
  // recall or a retry. A read miss takes it for its requester, a stash for its target.
  static function void take_way(inout dec_out_t o, input dec_in_t in, int trk, int req, int txn,
                                bit in_way, int hit_way, int node);
    bit may_take;
    // every way of the set is a wildcard: served without an entry, nothing to wait for
    if (in.no_good_way && !in_way) return;
    // an older miss of the set waits for a way: only the retry op itself may take a new one
    may_take = in.way_valid && !(in.set_retry_wait && in.op_type != `GHA_OP_RETRY && !in_way);
    if (in_way || (may_take && in.way_free)) begin
      int way = in_way ? hit_way : in.way;
      write_entry(o, way, make_entry(bit_of(node), 1'b1, node));
      o.upd_way_valid = 1'b1;
      o.upd_way = way;
    end else if (may_take && in.rc_avail) begin
      entry_t victim = seen(1'b1, in.victim_presence, in.victim_owner_valid, in.victim_owner,
                            in.online);
      o.rc_alloc = 1'b1;
      o.rc_line = in.victim_line;
      o.rc_set = in.set;
      o.rc_way = in.way;
      o.rc_miss_trk = trk;
      o.rc_chain = in.victim_busy;
      if (!in.victim_busy && victim.valid) begin
        recall_snoops(o, in.rc_trk, in.victim_line, req, txn, victim, in.online,
                      in.force_bcast);
      end
      o.rc_snp_sent = o.sj_valid;
      o.upd_fill_pend = 1'b1;
      o.upd_way_valid = 1'b1;
      o.upd_way = in.way;
    end else begin
      o.upd_retry_pend = 1'b1;
    end
  endfunction

  // read of a line with no entry: E from memory, a way for the new entry
  static function void miss(inout dec_out_t o, input dec_in_t in, int trk, int req, int txn,
                            bit rd_issued, bit in_way, int hit_way);
    read_memory(o, trk, in.line, rd_issued);
    o.upd_compdata = 1'b1;
    o.upd_dat_state = `GHA_ST_E;
    o.upd_ack_cnt = 0;
    o.upd_ack_pend = 1'b1;
    take_way(o, in, trk, req, txn, in_way, hit_way, req);
  endfunction

  // T's entry: its bit added to the line's entry, owner unchanged, or a new entry of its own
  static function void target_entry(inout dec_out_t o, input dec_in_t in, int trk, int req,
                                    int txn, entry_t e, bit in_way, int hit_way, int tgt);
    if (e.valid) write_entry(o, hit_way, make_entry(e.presence | bit_of(tgt), e.owner_valid,
                                                    e.owner));
    else take_way(o, in, trk, req, txn, in_way, hit_way, tgt);
  endfunction

  // Stash that passed the drop reasons, on top of its request's own row: the stash snoop, T's
  // entry, the StashOnceUnique's SnpInv to the holders, the memory read and the final write.
  static function void serve_stash(inout dec_out_t o, input dec_in_t in, int trk, int opcode,
                                   int req, int txn, bit rd_issued, entry_t e, bit in_way,
                                   int hit_way, int tgt);
    bit write_stash = (opcode == `GHA_REQ_WRITE_UNIQUE_FULL) ||
        (opcode == `GHA_REQ_WRITE_UNIQUE_PTL);
    bit job = e.valid && (write_stash || opcode == `GHA_REQ_STASH_ONCE_UNIQUE);
    o.upd_stash_go = 1'b1;
    o.upd_stash_grant_e = !(opcode == `GHA_REQ_STASH_ONCE_SHARED && e.valid);
    o.ss_valid = 1'b1;
    o.ss_trk = trk;
    o.ss_line = in.line;
    o.ss_tgt = tgt;
    o.ss_opcode = (opcode == `GHA_REQ_STASH_ONCE_SHARED) ? `GHA_SNP_STASH_SHARED
        : `GHA_SNP_STASH_UNIQUE;
    // the write's own snoops, or the StashOnceUnique's, reach T: the stash snoop waits for them
    o.ss_after_job = job && (e.presence[tgt] || in.force_bcast);
    if (opcode == `GHA_REQ_STASH_ONCE_UNIQUE && e.valid) begin
      send_job(o, trk, in.line, req, txn, 1'b0, 0, 0,
               widen(e.presence, in.online, in.force_bcast, '0), `GHA_SNP_INV, 1'b0);
      o.upd_snp_pend = 1'b1;
    end
    if (opcode != `GHA_REQ_WRITE_UNIQUE_FULL) read_memory(o, trk, in.line, rd_issued);
    o.upd_final_pend = 1'b1;
    target_entry(o, in, trk, req, txn, e, in_way, hit_way, tgt);
  endfunction

  static function bit is_atomic(int opcode);
    return opcode >= `GHA_REQ_ATOMIC_STORE && opcode <= `GHA_REQ_ATOMIC_COMPARE;
  endfunction

  static function bit is_stash_once(int opcode);
    return opcode == `GHA_REQ_STASH_ONCE_SHARED || opcode == `GHA_REQ_STASH_ONCE_UNIQUE;
  endfunction

  // Reasons of the interface specification to drop a stash in its decision. A target at or
  // above N_REQ is also logged.
  static function bit stash_refused(dec_in_t in, int opcode, int req, int tgt, entry_t e,
                                    bit in_way);
    if (tgt >= N_REQ) return 1'b1;
    if (tgt == req) return 1'b1;
    if (!in.online[tgt] || in.exiting[tgt]) return 1'b1;
    if (!in.stash_en) return 1'b1;
    if (in.no_good_way) return 1'b1;
    if (is_stash_once(opcode) &&
        (e.owner_valid || e.presence[tgt] || (in.uncorrectable && !in_way))) return 1'b1;
    return 1'b0;
  endfunction

  // Atomic: memory read in every row, DBIDResp on the first pass only, the old value or a Comp
  // once it has run. Holders are snooped with answers to home and the entry is freed afterwards.
  static function void atomic(inout dec_out_t o, input dec_in_t in, int trk, int opcode, int req,
                              int txn, bit rd_issued, bit first, entry_t e, bit broadcast);
    mask_t owner_bit = e.owner_valid ? bit_of(e.owner) : '0;
    if (first) begin
      send_comp(o, `GHA_EGR_DBID, trk, req, txn, `GHA_ST_I, 0, 1'b0, `GHA_ERR_OK);
      o.upd_wrdata_pend = 1'b1;
    end
    read_memory(o, trk, in.line, rd_issued);
    if (opcode == `GHA_REQ_ATOMIC_STORE) o.upd_comp_deferred = 1'b1;
    else o.upd_compdata = 1'b1;
    o.upd_dat_state = `GHA_ST_I;
    if (broadcast) begin
      send_job(o, trk, in.line, req, txn, 1'b0, 0, 0, in.online, `GHA_SNP_CLEAN_INV, 1'b0);
      o.upd_snp_pend = 1'b1;
    end else if (e.valid) begin
      mask_t inv = widen(e.presence & ~owner_bit, in.online, in.force_bcast, owner_bit);
      send_job(o, trk, in.line, req, txn, e.owner_valid, `GHA_SNP_CLEAN_INV, e.owner, inv,
               `GHA_SNP_INV, 1'b0);
      o.upd_snp_pend = 1'b1;
      o.upd_final_pend = 1'b1;
    end
  endfunction

  // Decision for a request tracker on entry e. in_way says whether the line sits in a way of the
  // set (hit_way); a miss then reuses that way.
  static function void decide_request(inout dec_out_t o, input dec_in_t in, int trk, int opcode,
                                      int req, int txn, bit rd_issued, bit wildcard_done,
                                      entry_t e, bit in_way, int hit_way, bit first = 1'b0,
                                      bit malformed = 1'b0, bit stash = 1'b0,
                                      int stash_tgt = 0, bit live = 1'b0);
    mask_t online = in.online;
    mask_t others;
    mask_t inv;
    mask_t owner_bit;
    bit present;
    bit owner_is_req;
    bit owner_other;
    int op;

    o.upd_valid = 1'b1;
    o.upd_trk = trk;

    // a line in a way keeps that way busy for the tracker's life
    if (in_way) begin
      o.upd_way_valid = 1'b1;
      o.upd_way = hit_way;
    end

    // illegal opcodes and malformed atomics
    if (opcode > `GHA_REQ_STASH_ONCE_UNIQUE) begin
      protocol_error(o, in, trk, req, txn, `GHA_ERRC_ILLEGAL_OPCODE);
      finish_upd(o);
      return;
    end
    if (is_atomic(opcode) && malformed) begin
      protocol_error(o, in, trk, req, txn, `GHA_ERRC_ATOMIC_MALFORMED);
      finish_upd(o);
      return;
    end

    // a retry of a live stash only looks for T's way and sends nothing of its own row again
    if (live) begin
      o.upd_final_pend = 1'b1;
      target_entry(o, in, trk, req, txn, e, in_way, hit_way, stash_tgt);
      finish_upd(o);
      return;
    end

    // DomainExit: its Comp waits for the end of the exit
    if (opcode == `GHA_REQ_DOMAIN_EXIT) begin
      o.upd_comp_deferred = 1'b1;
      o.upd_dat_state = `GHA_ST_I;
      finish_upd(o);
      return;
    end

    // line hidden by an uncorrectable way: clean every online cache first
    if (!in_way && in.uncorrectable && !wildcard_done && online != '0 && is_atomic(opcode)) begin
      atomic(o, in, trk, opcode, req, txn, rd_issued, first, e, 1'b1);
      finish_upd(o);
      return;
    end
    if (!in_way && in.uncorrectable && !wildcard_done && online != '0 &&
        !is_stash_once(opcode)) begin
      send_job(o, trk, in.line, req, txn, 1'b0, 0, 0, online, `GHA_SNP_CLEAN_INV, 1'b0);
      o.upd_wildcard = 1'b1;
      o.upd_snp_pend = 1'b1;
      finish_upd(o);
      return;
    end

    present = e.valid && e.presence[req];
    owner_is_req = e.valid && e.owner_valid && e.owner == req;
    owner_other = e.valid && e.owner_valid && e.owner != req;
    others = e.presence & ~bit_of(req);
    owner_bit = e.owner_valid ? bit_of(e.owner) : '0;
    op = opcode;
    if (op == `GHA_REQ_UPGRADE && !present) op = `GHA_REQ_READ_UNIQUE;

    case (op)
      `GHA_REQ_READ_SHARED, `GHA_REQ_READ_UNIQUE: begin
        if (owner_is_req) begin
          protocol_error(o, in, trk, req, txn, `GHA_ERRC_READ_FROM_OWNER);
        end else if (!e.valid) begin
          miss(o, in, trk, req, txn, rd_issued, in_way, hit_way);
        end else if (owner_other) begin
          // forward from the owner
          bit unique_read = (op == `GHA_REQ_READ_UNIQUE);
          int fwd_op = unique_read ? `GHA_SNP_FWD_UNIQUE : `GHA_SNP_FWD_SHARED;
          inv = '0;
          if (unique_read) begin
            inv = widen(others & ~owner_bit, online, in.force_bcast, bit_of(req) | owner_bit);
          end
          send_job(o, trk, in.line, req, txn, 1'b1, fwd_op, e.owner, inv, `GHA_SNP_INV, 1'b1);
          send_comp(o, `GHA_EGR_COMP, trk, req, txn, `GHA_ST_I, count(inv), 1'b1, `GHA_ERR_OK);
          write_entry(o, hit_way, make_entry(e.presence | bit_of(req), 1'b1, e.owner));
          o.upd_ack_pend = 1'b1;
          o.upd_snp_pend = 1'b1;
          o.upd_final_pend = 1'b1;
          o.upd_fwd = 1'b1;
        end else if (op == `GHA_REQ_READ_SHARED) begin
          // sharers only: data from memory, S
          read_memory(o, trk, in.line, rd_issued);
          o.upd_compdata = 1'b1;
          o.upd_dat_state = `GHA_ST_S;
          o.upd_ack_pend = 1'b1;
          write_entry(o, hit_way, make_entry(e.presence | bit_of(req), 1'b0, 0));
        end else begin
          // sharers only, unique: data from memory, invalidate the others
          inv = widen(others, online, in.force_bcast, bit_of(req));
          read_memory(o, trk, in.line, rd_issued);
          o.upd_compdata = 1'b1;
          o.upd_dat_state = `GHA_ST_E;
          o.upd_ack_cnt = count(inv);
          o.upd_ack_pend = 1'b1;
          if (inv != '0) begin
            send_job(o, trk, in.line, req, txn, 1'b0, 0, 0, inv, `GHA_SNP_INV, 1'b1);
            write_entry(o, hit_way, make_entry(e.presence | bit_of(req), 1'b0, 0));
            o.upd_final_pend = 1'b1;
          end else begin
            write_entry(o, hit_way, make_entry(bit_of(req), 1'b1, req));
          end
        end
      end

      `GHA_REQ_UPGRADE: begin
        inv = widen(others, online, in.force_bcast, bit_of(req));
        // the dataless Comp grants M: an invalidated O owner's data may live on only here
        send_comp(o, `GHA_EGR_COMP, trk, req, txn, `GHA_ST_M, count(inv), 1'b0, `GHA_ERR_OK);
        o.upd_ack_pend = 1'b1;
        if (inv != '0) begin
          send_job(o, trk, in.line, req, txn, 1'b0, 0, 0, inv, `GHA_SNP_INV, 1'b1);
          write_entry(o, hit_way, make_entry(e.presence | bit_of(req), e.owner_valid, e.owner));
          o.upd_final_pend = 1'b1;
        end else begin
          write_entry(o, hit_way, make_entry(bit_of(req), 1'b1, req));
        end
      end

      `GHA_REQ_WRITE_BACK: begin
        if (owner_is_req) begin
          send_comp(o, `GHA_EGR_DBID, trk, req, txn, `GHA_ST_I, 0, 1'b0, `GHA_ERR_OK);
          o.upd_wrdata_pend = 1'b1;
          write_entry(o, hit_way, make_entry(e.presence & ~bit_of(req), 1'b0, 0));
        end else begin
          send_comp(o, `GHA_EGR_COMP_STALE, trk, req, txn, `GHA_ST_I, 0, 1'b0, `GHA_ERR_OK);
          if (present) begin
            write_entry(o, hit_way, make_entry(e.presence & ~bit_of(req), e.owner_valid,
                                               e.owner));
          end
        end
      end

      `GHA_REQ_EVICT: begin
        send_comp(o, `GHA_EGR_COMP, trk, req, txn, `GHA_ST_I, 0, 1'b0, `GHA_ERR_OK);
        if (present) begin
          write_entry(o, hit_way, make_entry(e.presence & ~bit_of(req), owner_other, e.owner));
        end
      end

      `GHA_REQ_WRITE_UNIQUE_FULL, `GHA_REQ_WRITE_UNIQUE_PTL: begin
        bit clean_owner = (op == `GHA_REQ_WRITE_UNIQUE_PTL) && e.owner_valid;
        mask_t clean_bit = clean_owner ? owner_bit : '0;
        send_comp(o, `GHA_EGR_DBID, trk, req, txn, `GHA_ST_I, 0, 1'b0, `GHA_ERR_OK);
        o.upd_wrdata_pend = 1'b1;
        o.upd_comp_deferred = 1'b1;
        if (e.valid) begin
          inv = widen(e.presence & ~clean_bit, online, in.force_bcast, clean_bit);
          send_job(o, trk, in.line, req, txn, clean_owner, `GHA_SNP_CLEAN_INV, e.owner, inv,
                   `GHA_SNP_INV, 1'b0);
          o.upd_snp_pend = 1'b1;
          o.upd_final_pend = 1'b1;
        end else if (in_way) begin
          write_entry(o, hit_way, make_entry('0, 1'b0, 0));
        end
      end

      `GHA_REQ_CLEAN_SHARED: begin
        if (e.owner_valid) begin
          send_job(o, trk, in.line, req, txn, 1'b1, `GHA_SNP_CLEAN_SHARED, e.owner, '0,
                   `GHA_SNP_INV, 1'b0);
          o.upd_snp_pend = 1'b1;
          o.upd_final_pend = 1'b1;
          o.upd_comp_deferred = 1'b1;
        end else begin
          send_comp(o, `GHA_EGR_COMP, trk, req, txn, `GHA_ST_I, 0, 1'b0, `GHA_ERR_OK);
        end
      end

      `GHA_REQ_CLEAN_INVALID: begin
        if (e.valid) begin
          inv = widen(e.presence & ~owner_bit, online, in.force_bcast, owner_bit);
          send_job(o, trk, in.line, req, txn, e.owner_valid, `GHA_SNP_CLEAN_INV, e.owner, inv,
                   `GHA_SNP_INV, 1'b0);
          o.upd_snp_pend = 1'b1;
          o.upd_final_pend = 1'b1;
          o.upd_comp_deferred = 1'b1;
        end else begin
          send_comp(o, `GHA_EGR_COMP, trk, req, txn, `GHA_ST_I, 0, 1'b0, `GHA_ERR_OK);
          if (in_way) write_entry(o, hit_way, make_entry('0, 1'b0, 0));
        end
      end

      `GHA_REQ_ATOMIC_STORE, `GHA_REQ_ATOMIC_LOAD, `GHA_REQ_ATOMIC_SWAP,
      `GHA_REQ_ATOMIC_COMPARE:
      atomic(o, in, trk, op, req, txn, rd_issued, first, e, 1'b0);

      // a StashOnce whose stash is dropped: its Comp and nothing else, entry unchanged
      `GHA_REQ_STASH_ONCE_SHARED, `GHA_REQ_STASH_ONCE_UNIQUE:
      send_comp(o, `GHA_EGR_COMP, trk, req, txn, `GHA_ST_I, 0, 1'b0, `GHA_ERR_OK);

      default: ;
    endcase

    // The request is served by its own row, and its stash is served on top of it or dropped for
    // one of the refusal reasons. Only a target at or above N_REQ is logged.
    if (stash) begin
      o.stash_refused = stash_refused(in, opcode, req, stash_tgt, e, in_way);
      if (o.stash_refused) o.evt_stash_drop = 1'b1;
      else serve_stash(o, in, trk, opcode, req, txn, rd_issued, e, in_way, hit_way, stash_tgt);
      if (stash_tgt >= N_REQ) begin
        o.err_valid = 1'b1;
        o.err_class = `GHA_ERRC_STASH_TARGET;
        o.err_src = req;
        o.err_line = in.line;
      end
    end
    finish_upd(o);
  endfunction

  // recall tracker at the head of the victim's chain
  static function void decide_recall(inout dec_out_t o, input dec_in_t in, int trk, int req,
                                     int txn, bit way_valid, int way, entry_t e, bit holds,
                                     int opcode, bit in_way, bit wildcard_done);
    o.upd_valid = 1'b1;
    o.upd_trk = trk;
    o.upd_way_valid = way_valid;
    o.upd_way = way;
    if (opcode == `GHA_REQ_DOMAIN_EXIT) begin
      // recall of the exit walk: the exiting requester alone, or every online one for a line
      // that a wildcard may hide
      if (!in_way && in.uncorrectable && !wildcard_done && in.online != '0) begin
        send_job(o, trk, in.line, req, txn, 1'b0, 0, 0, in.online, `GHA_SNP_CLEAN_INV, 1'b0);
        o.upd_wildcard = 1'b1;
        o.upd_snp_pend = 1'b1;
      end else if (in_way && e.valid && e.presence[req]) begin
        send_job(o, trk, in.line, req, txn, 1'b0, 0, 0, bit_of(req), `GHA_SNP_CLEAN_INV, 1'b0);
        o.upd_snp_pend = 1'b1;
        o.upd_final_pend = 1'b1;
      end
    end else if (holds && e.valid) begin
      recall_snoops(o, trk, in.line, req, txn, e, in.online, in.force_bcast);
      o.upd_snp_pend = o.sj_valid;
    end
    finish_upd(o);
  endfunction

  // Final entry of a live stash: T alone after a pull in E, the entry as read after a pull in S,
  // and after a decline the request's own final entry without T (empty for a StashOnceUnique,
  // whose SnpInv cleared the holders).
  static function entry_t stash_final(dec_in_t in, entry_t fresh, entry_t own);
    int tgt = in.a_stash_tgt;
    if (in.a_stash_pulled && in.a_stash_grant_e) return make_entry(bit_of(tgt), 1'b1, tgt);
    if (in.a_stash_pulled) return make_entry(fresh.presence, 1'b0, 0);
    if (in.a_opcode == `GHA_REQ_STASH_ONCE_UNIQUE) return make_entry('0, 1'b0, 0);
    return make_entry(own.presence & ~bit_of(tgt), own.owner_valid && own.owner != tgt,
                      own.owner);
  endfunction

  static function dec_out_t decide(dec_in_t in);
    dec_out_t o;
    entry_t fresh;
    entry_t head_final;
    clear(o);
    if (!in.valid) return o;
    fresh = seen(in.hit, in.presence, in.owner_valid, in.owner, in.online);

    case (in.op_type)
      `GHA_OP_NEW, `GHA_OP_WAKE, `GHA_OP_RETRY, `GHA_OP_RECALL: begin
        if (in.a_recall || in.op_type == `GHA_OP_RECALL) begin
          decide_recall(o, in, in.trk, in.a_src, in.a_txn, in.a_way_valid, in.a_way, fresh,
                        in.hit && in.hit_way == in.a_way, in.a_opcode, in.hit,
                        in.a_wildcard_done);
        end else begin
          decide_request(o, in, in.trk, in.a_opcode, in.a_src, in.a_txn, in.a_rd_issued,
                         in.a_wildcard_done, fresh, in.hit, in.hit_way,
                         in.op_type == `GHA_OP_NEW, in.a_malformed, in.a_stash,
                         in.a_stash_tgt, in.a_stash_live);
        end
      end

      `GHA_OP_FINAL: begin
        o.head_done_valid = 1'b1;
        o.head_done_trk = in.trk;
        if (in.hit) begin
          head_final = final_entry(in.a_opcode, in.a_src, fresh, in.a_from_buf, in.a_pass_dirty);
          if (in.a_stash_live) head_final = stash_final(in, fresh, head_final);
          write_entry(o, in.hit_way, head_final);
        end
      end

      `GHA_OP_HANDOFF: begin
        dec_out_t succ;
        clear(succ);
        head_final = in.hit ? final_entry(in.a_opcode, in.a_src, fresh, in.a_from_buf,
                                          in.a_pass_dirty) : fresh;
        if (in.b_recall) begin
          decide_recall(succ, in, in.trk2, in.b_src, in.b_txn, 1'b1, in.b_way, head_final,
                        in.hit && in.hit_way == in.b_way, in.b_opcode, in.hit,
                        in.b_wildcard_done);
        end else begin
          decide_request(succ, in, in.trk2, in.b_opcode, in.b_src, in.b_txn, in.b_rd_issued,
                         in.b_wildcard_done, head_final, in.hit, in.hit_way, 1'b0, 1'b0,
                         in.b_stash, in.b_stash_tgt);
        end
        o = succ;
        if (!succ.wr_en && in.hit) write_entry(o, in.hit_way, head_final);
        o.head_done_valid = 1'b1;
        o.head_done_trk = in.trk;
      end

      `GHA_OP_FILL: begin
        int node = in.a_stash_live ? in.a_stash_tgt : in.a_src;
        write_entry(o, in.a_way, make_entry(bit_of(node), 1'b1, node));
        o.fill_done_valid = 1'b1;
        o.fill_miss_trk = in.trk;
        o.fill_recall_trk = in.trk2;
      end

      default: ;
    endcase
    return o;
  endfunction

endclass
