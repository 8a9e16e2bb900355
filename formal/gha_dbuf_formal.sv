// Formal harness for the merges and the atomics of gha_dbuf
`default_nettype none
`include "gha_defs.vh"

module gha_dbuf_formal #(
    parameter N_REQ = 2,
    parameter N_TRK = 2,
    parameter SLOT = 1,
    parameter BEAT = 0,
    parameter BYTE = 0,
    parameter GROUP = 0
) (
    input wire clk,
    input wire rst_n,
    input wire s_dat_valid,
    input wire [`GHA_DAT_OP_W-1:0] s_dat_opcode,
    input wire [`GHA_NODE_W-1:0] s_dat_src,
    input wire [`GHA_HTID_W-1:0] s_dat_htid,
    input wire s_dat_beat,
    input wire [`GHA_DATA_W-1:0] s_dat_data,
    input wire [`GHA_BE_W-1:0] s_dat_be,
    input wire s_dat_poison,
    input wire sweep_done,
    input wire r_wr_valid,
    input wire [$clog2(N_TRK)-1:0] r_wr_trk,
    input wire r_wr_beat,
    input wire [`GHA_DATA_W-1:0] r_wr_data,
    input wire r_wr_poison,
    input wire alloc_valid,
    input wire [$clog2(N_TRK)-1:0] alloc_trk,
    input wire alloc_partial,
    input wire alloc_atomic,
    input wire alloc_stash,
    input wire slot_clear_valid,
    input wire [$clog2(N_TRK)-1:0] slot_clear_trk,
    input wire slot_reset_valid,
    input wire [$clog2(N_TRK)-1:0] slot_reset_trk,
    input wire [N_TRK-1:0] expect_wrdata,
    input wire [N_TRK-1:0] expect_snpdata,
    input wire rda_valid,
    input wire [$clog2(N_TRK)-1:0] rda_trk,
    input wire rda_beat,
    input wire rdb_valid,
    input wire [$clog2(N_TRK)-1:0] rdb_trk,
    input wire rdb_beat,
    input wire ex_valid,
    input wire [$clog2(N_TRK)-1:0] ex_trk,
    input wire [`GHA_REQ_OP_W-1:0] ex_opcode,
    input wire [`GHA_ATOP_W-1:0] ex_atomic_op,
    input wire [`GHA_ATSIZE_W-1:0] ex_size,
    input wire [5:0] ex_offset,
    input wire ex_keep,
    input wire ex_pass,
    input wire [$clog2(N_TRK)-1:0] ex_pass_trk
);

  // proof groups
  localparam MERGE = 0;
  localparam EXEC = 1;
  localparam REACH = 2;
  localparam EXEC_REACH = 3;
  localparam STASH = 4;
  localparam STASH_REACH = 5;
  localparam WATCH_STASH = GROUP == STASH || GROUP == STASH_REACH;
  localparam WATCH_MERGE = GROUP == MERGE || GROUP == REACH || WATCH_STASH;
  localparam WATCH_EXEC = GROUP == EXEC || GROUP == EXEC_REACH;

  localparam TRK_W = $clog2(N_TRK);
  localparam CRD_W = `GHA_CRD_CNT_W;

  wire s_dat_crd_rtn;
  wire r_wr_ready;
  wire wrdata_done_valid;
  wire [TRK_W-1:0] wrdata_done_trk;
  wire snpdata_done_valid;
  wire [TRK_W-1:0] snpdata_done_trk;
  wire dat_poison;
  wire rda_ready;
  wire [`GHA_DATA_W-1:0] rda_data;
  wire rda_poison;
  wire rda_poison_any;
  wire rda_data_valid;
  wire rdb_ready;
  wire [`GHA_DATA_W-1:0] rdb_data;
  wire [`GHA_BE_W-1:0] rdb_strb;
  wire rdb_data_valid;
  wire err_valid;
  wire [`GHA_ERRC_W-1:0] err_class;
  wire [$clog2(N_REQ)-1:0] err_src;
  wire [`GHA_LINE_W-1:0] err_line;
  wire ex_ready;
  wire ex_done_valid;
  wire [TRK_W-1:0] ex_done_trk;
  wire ex_done_err;
  wire ex_done_dirty;
  wire ex_done_failed;

  gha_dbuf #(
      .N_REQ(N_REQ),
      .N_TRK(N_TRK)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_dat_valid(s_dat_valid),
      .s_dat_opcode(s_dat_opcode),
      .s_dat_src(s_dat_src),
      .s_dat_htid(s_dat_htid),
      .s_dat_beat(s_dat_beat),
      .s_dat_data(s_dat_data),
      .s_dat_be(s_dat_be),
      .s_dat_poison(s_dat_poison),
      .s_dat_crd_rtn(s_dat_crd_rtn),
      .sweep_done(sweep_done),
      .r_wr_valid(r_wr_valid),
      .r_wr_trk(r_wr_trk),
      .r_wr_beat(r_wr_beat),
      .r_wr_data(r_wr_data),
      .r_wr_poison(r_wr_poison),
      .r_wr_ready(r_wr_ready),
      .alloc_valid(alloc_valid),
      .alloc_trk(alloc_trk),
      .alloc_partial(alloc_partial),
      .alloc_atomic(alloc_atomic),
      .alloc_stash(alloc_stash),
      .slot_clear_valid(slot_clear_valid),
      .slot_clear_trk(slot_clear_trk),
      .slot_reset_valid(slot_reset_valid),
      .slot_reset_trk(slot_reset_trk),
      .expect_wrdata(expect_wrdata),
      .expect_snpdata(expect_snpdata),
      .wrdata_done_valid(wrdata_done_valid),
      .wrdata_done_trk(wrdata_done_trk),
      .snpdata_done_valid(snpdata_done_valid),
      .snpdata_done_trk(snpdata_done_trk),
      .dat_poison(dat_poison),
      .rda_valid(rda_valid),
      .rda_trk(rda_trk),
      .rda_beat(rda_beat),
      .rda_ready(rda_ready),
      .rda_data(rda_data),
      .rda_poison(rda_poison),
      .rda_poison_any(rda_poison_any),
      .rda_data_valid(rda_data_valid),
      .rdb_valid(rdb_valid),
      .rdb_trk(rdb_trk),
      .rdb_beat(rdb_beat),
      .rdb_ready(rdb_ready),
      .rdb_data(rdb_data),
      .rdb_strb(rdb_strb),
      .rdb_data_valid(rdb_data_valid),
      .ex_valid(ex_valid),
      .ex_ready(ex_ready),
      .ex_trk(ex_trk),
      .ex_opcode(ex_opcode),
      .ex_atomic_op(ex_atomic_op),
      .ex_size(ex_size),
      .ex_offset(ex_offset),
      .ex_keep(ex_keep),
      .ex_pass(ex_pass),
      .ex_pass_trk(ex_pass_trk),
      .ex_done_valid(ex_done_valid),
      .ex_done_trk(ex_done_trk),
      .ex_done_err(ex_done_err),
      .ex_done_dirty(ex_done_dirty),
      .ex_done_failed(ex_done_failed),
      .err_valid(err_valid),
      .err_class(err_class),
      .err_src(err_src),
      .err_line(err_line)
  );

  // reset in the first cycle
  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;

  // data credits held by the senders
  reg [CRD_W-1:0] credits;
  reg sweep_seen;
  always @(posedge clk) begin
    if (!rst_n) begin
      credits <= 0;
      sweep_seen <= 1'b0;
    end else begin
      credits <= credits + s_dat_crd_rtn - s_dat_valid;
      sweep_seen <= sweep_seen || sweep_done;
    end
  end

  // R beats of the watched slot, and the one held on the port
  reg [1:0] r_slot_taken;
  reg r_failed;
  reg r_watched_got;
  reg [7:0] r_byte;
  reg r_stalled;
  reg [TRK_W-1:0] r_stalled_trk;
  reg r_stalled_beat;
  reg r_stalled_poison;
  wire r_slot_take = r_wr_valid && r_wr_ready && r_wr_trk == SLOT;

  always @(posedge clk) begin
    if (!rst_n) begin
      r_slot_taken <= 2'b00;
      r_failed <= 1'b0;
      r_watched_got <= 1'b0;
      r_stalled <= 1'b0;
    end else begin
      if (r_slot_take) begin
        r_slot_taken[r_wr_beat] <= 1'b1;
        if (r_wr_poison) r_failed <= 1'b1;
        if (r_wr_beat == BEAT) begin
          r_watched_got <= 1'b1;
          r_byte <= r_wr_data[BYTE*8+:8];
        end
      end
      r_stalled <= r_wr_valid && !r_wr_ready;
    end
    r_stalled_trk <= r_wr_trk;
    r_stalled_beat <= r_wr_beat;
    r_stalled_poison <= r_wr_poison;
  end

  // The watched slot serves one WriteUniquePtl for the whole run. It is allocated once, takes no
  // data before that, expects both messages, is never cleared and reads no memory. The other slot
  // is free, and may serve atomics. An execute command never names the watched slot, since it is
  // not an atomic's, and is otherwise free. In the stash proof the watched WriteUniquePtl carries
  // a stash and reads memory, each of its R beats is taken once, and an R beat that waits stays
  // on the port unchanged, as the AXI unit holds it. No other slot serves a stash.
  reg watched_open;
  always @(posedge clk) begin
    if (!rst_n) begin
      watched_open <= 1'b0;
    end else if (alloc_valid && alloc_trk == SLOT) begin
      watched_open <= 1'b1;
    end
  end

  wire watched_in = s_dat_htid == SLOT && s_dat_beat == BEAT;
  always @(*) begin
    if (!started) assume (!rst_n);
    assume (!s_dat_valid || credits != 0 || s_dat_crd_rtn);
    assume (!sweep_seen || sweep_done);
    assume (!alloc_valid || !(alloc_partial && alloc_atomic));
    if (WATCH_MERGE) begin
      assume (!alloc_valid || alloc_trk != SLOT || (!watched_open && alloc_partial && !alloc_atomic));
      assume (watched_open || !s_dat_valid || s_dat_htid != SLOT);
      assume (expect_wrdata[SLOT] && expect_snpdata[SLOT]);
      assume (!slot_clear_valid || slot_clear_trk != SLOT);
      assume (!slot_reset_valid || slot_reset_trk != SLOT);
      assume (!ex_valid || (ex_trk != SLOT && (!ex_pass || ex_pass_trk != SLOT)));
    end
    if (WATCH_STASH) begin
      assume (!alloc_valid || alloc_stash == (alloc_trk == SLOT));
      assume (!r_wr_valid || r_wr_trk != SLOT || (watched_open && !r_slot_taken[r_wr_beat]));
      if (r_stalled) assume (r_wr_valid && r_wr_trk == r_stalled_trk && r_wr_beat == r_stalled_beat &&
          r_wr_poison == r_stalled_poison);
    end else begin
      assume (!alloc_valid || !alloc_stash);
      if (WATCH_MERGE) assume (!r_wr_valid || r_wr_trk != SLOT);
    end
  end

  // model of the watched byte
  reg wr_got;
  reg wr_keep;
  reg [7:0] wr_byte;
  reg snp_got;
  reg [7:0] snp_byte;
  reg wr_done_seen;
  reg snp_done_seen;
  wire wr_in = s_dat_valid && s_dat_opcode == `GHA_DAT_WR_DATA && watched_in;
  wire snp_in = s_dat_valid && s_dat_opcode == `GHA_DAT_SNP_RESP_DATA && watched_in;

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_got <= 1'b0;
      snp_got <= 1'b0;
      wr_done_seen <= 1'b0;
      snp_done_seen <= 1'b0;
    end else begin
      if (wr_in && !wr_got) begin
        wr_got <= 1'b1;
        wr_keep <= s_dat_be[BYTE];
        wr_byte <= s_dat_data[BYTE*8+:8];
      end
      if (snp_in && !snp_got) begin
        snp_got <= 1'b1;
        snp_byte <= s_dat_data[BYTE*8+:8];
      end
      if (wrdata_done_valid && wrdata_done_trk == SLOT) wr_done_seen <= 1'b1;
      if (snpdata_done_valid && snpdata_done_trk == SLOT) snp_done_seen <= 1'b1;
    end
  end

  // A read of the watched beat once both messages are written must give the requester's byte where
  // its strobe is set and the owner's elsewhere, with the full strobe. With the requester's data
  // alone and no owner beat, the strobe is the requester's own.
  reg check_merged;
  reg check_alone;
  reg [7:0] expect_byte;
  reg expect_keep;
  wire read_watched = rdb_valid && rdb_ready && rdb_trk == SLOT && rdb_beat == BEAT;

  always @(posedge clk) begin
    if (!rst_n) begin
      check_merged <= 1'b0;
      check_alone <= 1'b0;
    end else begin
      check_merged <= read_watched && wr_done_seen && snp_done_seen;
      check_alone <= read_watched && wr_done_seen && !snp_got && !snp_in && !r_watched_got;
      expect_byte <= wr_keep ? wr_byte : snp_byte;
      expect_keep <= wr_keep;
    end
  end

  wire [7:0] read_byte = rdb_data[BYTE*8+:8];

  // Link between the model and the buffer. These checks make the properties inductive. Every
  // message of the watched beat is, from the cycle after the port, in exactly one of the decode
  // register, the direct write stage, the merge queue and the bank, and carries the model's byte.
  localparam DATA_W = `GHA_DATA_W;
  localparam BE_W = `GHA_BE_W;
  localparam DEPTH = `GHA_DAT_IN_CREDITS;
  localparam PTR_W = $clog2(DEPTH);
  localparam KIND_WR = 1'b0;
  localparam KIND_SNP = 1'b1;
  localparam [TRK_W:0] WATCHED = {SLOT[TRK_W-1:0], BEAT[0]};
  localparam M_KEEP_LSB = DATA_W;
  localparam M_KIND_BIT = DATA_W + BE_W + 1;
  localparam M_BEAT_BIT = M_KIND_BIT + 1;
  localparam M_OPERAND_BIT = M_BEAT_BIT + 1;
  localparam ATOMIC_BIT = 31;
  localparam M_SLOT_LSB = M_OPERAND_BIT + 1;
  localparam M_ENTRY_W = M_SLOT_LSB + TRK_W;

  wire [DATA_W-1:0] stored = dut.g_bank[BEAT].u_ram.g_flops.mem[SLOT];
  wire [DATA_W-1:0] bank_read = dut.g_bank[BEAT].u_ram.g_flops.rd_data_reg;
  wire [7:0] stored_byte = stored[BYTE*8+:8];
  wire seen_wr = dut.seen_wr_reg[WATCHED];
  wire seen_snp = dut.seen_snp_reg[WATCHED];
  wire written_wr = dut.written_wr_reg[WATCHED];
  wire written_snp = dut.written_snp_reg[WATCHED];
  wire [BE_W-1:0] mask = dut.mask_reg[WATCHED*BE_W+:BE_W];
  wire in_watched = dut.in_valid_reg && dut.in_htid_reg == SLOT && dut.in_beat_reg == BEAT;
  wire in_wr = in_watched && dut.in_opcode_reg == `GHA_DAT_WR_DATA;
  wire in_snp = in_watched && dut.in_opcode_reg == `GHA_DAT_SNP_RESP_DATA;
  wire c_watched = dut.c_valid_reg && dut.c_slot_reg == SLOT && dut.c_beat_reg == BEAT;
  wire c_wr = c_watched && dut.c_kind_reg == KIND_WR;
  wire c_snp = c_watched && dut.c_kind_reg == KIND_SNP;
  wire [7:0] c_byte = dut.c_data_reg[BYTE*8+:8];
  wire [PTR_W-1:0] queue_rd_ptr = dut.u_merge_queue.rd_ptr_reg;
  wire [PTR_W:0] queue_count = dut.u_merge_queue.count_reg;
  wire merge_busy = dut.merge_state_reg != 2'd0;
  wire merge_watched = merge_busy && dut.m_slot_reg == SLOT && dut.m_beat_reg == BEAT;
  wire merge_mesh = merge_busy && !dut.m_from_r_reg;
  wire r_held = dut.rm_valid_reg && dut.rm_slot_reg == SLOT && dut.rm_beat_reg == BEAT;
  wire r_written = r_watched_got && !r_held;
  wire [7:0] merged_byte = dut.merged_reg[BYTE*8+:8];
  wire [7:0] final_byte = wr_keep ? wr_byte : snp_byte;

  reg [31:0] link_fail;
  reg [3:0] queue_wr;
  reg [3:0] queue_snp;
  reg [PTR_W-1:0] queue_offset;
  reg [PTR_W-1:0] wr_offset;
  reg [PTR_W-1:0] snp_offset;
  reg snp_keep;
  reg wr_behind;
  reg [M_ENTRY_W-1:0] queue_entry;
  reg [M_ENTRY_W-1:0] queue_head;
  reg [5:0] in_flight;
  integer word;
  always @(*) begin
    link_fail = 0;

    // credits and the merge queue
    in_flight = credits + dut.crd_rtn_reg + dut.crd_owed_reg + dut.in_valid_reg + queue_count;
    if (in_flight != (dut.crd_granted_reg ? DEPTH : 0)) link_fail[0] = 1'b1;
    if (dut.crd_granted_reg != sweep_seen) link_fail[0] = 1'b1;
    if (queue_count > DEPTH) link_fail[1] = 1'b1;
    if (dut.u_merge_queue.wr_ptr_reg != queue_rd_ptr + queue_count[PTR_W-1:0]) link_fail[1] = 1'b1;
    if (dut.merge_state_reg == 2'd3 || (merge_mesh && queue_count == 0)) link_fail[2] = 1'b1;
    queue_head = dut.u_merge_queue.store_reg[queue_rd_ptr];
    if (merge_mesh && (dut.m_slot_reg != queue_head[M_SLOT_LSB+:TRK_W] || dut.m_beat_reg != queue_head[M_BEAT_BIT] ||
        dut.m_kind_reg != queue_head[M_KIND_BIT]))
      link_fail[2] = 1'b1;

    // the watched slot takes no operand and no executed line
    if (dut.atomic_reg[SLOT] || (merge_busy && dut.m_slot_reg == SLOT && dut.m_operand_reg)) link_fail[ATOMIC_BIT] = 1'b1;
    for (word = 0; word < DEPTH; word = word + 1) begin
      queue_offset = word[PTR_W-1:0] - queue_rd_ptr;
      queue_entry = dut.u_merge_queue.store_reg[word];
      if ({1'b0, queue_offset} < queue_count && queue_entry[M_OPERAND_BIT] && queue_entry[M_SLOT_LSB+:TRK_W] == SLOT)
        link_fail[ATOMIC_BIT] = 1'b1;
    end
    if ((dut.u_exec.read_valid_reg && dut.u_exec.read_dest_reg == SLOT) ||
        (dut.u_exec.align_valid_reg && dut.u_exec.align_dest_reg == SLOT) ||
        (dut.u_exec.operate_valid_reg && dut.u_exec.operate_dest_reg == SLOT) ||
        (dut.u_exec.insert_valid_reg && dut.u_exec.insert_dest_reg == SLOT))
      link_fail[ATOMIC_BIT] = 1'b1;

    // Without a stash no R beat waits for the merge. In the stash proof only the watched slot has
    // one, and a held R beat is that slot's, taken after a message of its beat, and is the beat
    // that a merge from R works on.
    if (!WATCH_STASH && (dut.stash_reg != 0 || dut.rm_valid_reg || (merge_busy && dut.m_from_r_reg)))
      link_fail[23] = 1'b1;
    if (r_watched_got != r_slot_taken[BEAT] || (!WATCH_STASH && r_slot_taken != 0)) link_fail[24] = 1'b1;
    if (WATCH_STASH) begin
      if (dut.stash_reg != ({{(N_TRK - 1) {1'b0}}, watched_open} << SLOT)) link_fail[23] = 1'b1;
      if (dut.rm_valid_reg && !(dut.rm_slot_reg == SLOT && r_slot_taken[dut.rm_beat_reg])) link_fail[23] = 1'b1;
      if (r_held && !(seen_wr || seen_snp)) link_fail[23] = 1'b1;
      if (r_held && dut.rm_data_reg[BYTE*8+:8] != r_byte) link_fail[23] = 1'b1;
      if (merge_busy && dut.m_from_r_reg && !(dut.rm_valid_reg && dut.m_slot_reg == dut.rm_slot_reg &&
          dut.m_beat_reg == dut.rm_beat_reg))
        link_fail[23] = 1'b1;
      if (dut.failed_reg[SLOT] != (r_failed || (r_stalled && r_stalled_trk == SLOT && r_stalled_poison)))
        link_fail[24] = 1'b1;
      if (r_stalled && r_stalled_trk == SLOT && r_slot_taken[r_stalled_beat]) link_fail[24] = 1'b1;
      if ((r_slot_taken != 0) && !watched_open) link_fail[24] = 1'b1;

      // R merge of the watched beat: its overlay holds memory's byte unless a message had the
      // byte when the stored row was read
      if (merge_watched && dut.m_from_r_reg && dut.merge_state_reg == 2'd2 && !seen_snp && !(seen_wr && wr_keep) &&
          merged_byte != r_byte)
        link_fail[25] = 1'b1;
      if (merge_watched && dut.m_from_r_reg && dut.merge_state_reg == 2'd2 && (written_snp || (written_wr && wr_keep)) &&
          merged_byte != stored_byte)
        link_fail[25] = 1'b1;
      // memory's byte stays in the bank until a message that has the byte is written over it
      if (r_written && !seen_snp && !(seen_wr && wr_keep) && stored_byte != r_byte) link_fail[25] = 1'b1;
    end

    // the watched slot
    if (dut.partial_reg[SLOT] != watched_open) link_fail[3] = 1'b1;
    if ((wr_got || snp_got) && !watched_open) link_fail[3] = 1'b1;
    if (dut.full_reg[WATCHED] != (seen_snp || r_watched_got)) link_fail[4] = 1'b1;
    if (!seen_wr && mask != 0) link_fail[4] = 1'b1;
    if (seen_wr && mask[BYTE] != wr_keep) link_fail[4] = 1'b1;

    // decode register
    if (wr_got != (seen_wr || in_wr)) link_fail[5] = 1'b1;
    if (snp_got != (seen_snp || in_snp)) link_fail[6] = 1'b1;
    if (in_wr && !seen_wr && (dut.in_data_reg[BYTE*8+:8] != wr_byte || dut.in_be_reg[BYTE] != wr_keep))
      link_fail[5] = 1'b1;
    if (in_snp && !seen_snp && dut.in_data_reg[BYTE*8+:8] != snp_byte) link_fail[6] = 1'b1;

    // Merge queue. A beat that an execute write sends round the queue may get there before the other
    // message is written. An owner beat queued before the WrData is decoded keeps every byte, and
    // the WrData then queues behind it.
    queue_wr = 0;
    queue_snp = 0;
    wr_offset = 0;
    snp_offset = 0;
    snp_keep = 1'b0;
    for (word = 0; word < DEPTH; word = word + 1) begin
      queue_offset = word[PTR_W-1:0] - queue_rd_ptr;
      queue_entry = dut.u_merge_queue.store_reg[word];
      if ({1'b0, queue_offset} < queue_count && queue_entry[M_SLOT_LSB+:TRK_W] == SLOT &&
          queue_entry[M_BEAT_BIT] == BEAT) begin
        if (queue_entry[M_KIND_BIT] == KIND_WR) begin
          queue_wr = queue_wr + 1'b1;
          wr_offset = queue_offset;
          if (queue_entry[BYTE*8+:8] != wr_byte || queue_entry[M_KEEP_LSB+BYTE] != wr_keep) link_fail[7] = 1'b1;
        end else begin
          queue_snp = queue_snp + 1'b1;
          snp_offset = queue_offset;
          snp_keep = queue_entry[M_KEEP_LSB+BYTE];
          if (queue_entry[BYTE*8+:8] != snp_byte) link_fail[8] = 1'b1;
        end
        if (c_watched) link_fail[9] = 1'b1;
      end
    end
    if (queue_wr != 0 && mask == 0 && !seen_snp && !r_watched_got) link_fail[9] = 1'b1;
    wr_behind = queue_wr != 0 && queue_snp != 0 && wr_offset > snp_offset;
    if (queue_snp != 0 && snp_keep != !(seen_wr && wr_keep && !wr_behind)) link_fail[8] = 1'b1;
    if (wr_behind && !(in_wr || seen_wr)) link_fail[8] = 1'b1;
    if (queue_snp != 0 && !seen_wr && in_wr && !dut.full_reg[WATCHED]) link_fail[8] = 1'b1;

    // exactly one place after the decode
    if (seen_wr != (c_wr + queue_wr + written_wr == 1) || (c_wr + queue_wr + written_wr > 1)) link_fail[10] = 1'b1;
    if (seen_snp != (c_snp + queue_snp + written_snp == 1) || (c_snp + queue_snp + written_snp > 1))
      link_fail[11] = 1'b1;
    if (c_wr && (c_byte != wr_byte || seen_snp || r_watched_got)) link_fail[12] = 1'b1;
    // An execute write takes the bank only from a WrData beat without strobes.
    if (c_watched && dut.ex_wr_bank[BEAT] && !(c_wr && mask == 0)) link_fail[22] = 1'b1;
    if (c_snp && (c_byte != snp_byte || (seen_wr && mask != 0) || r_watched_got)) link_fail[13] = 1'b1;

    // bank contents
    if (written_wr && !written_snp && wr_keep && stored_byte != wr_byte) link_fail[14] = 1'b1;
    if (written_snp && !written_wr && stored_byte != snp_byte) link_fail[15] = 1'b1;
    if (written_wr && written_snp && stored_byte != final_byte) link_fail[16] = 1'b1;

    // A merge of the watched beat reads the stored row and holds the overlay until its write.
    if (merge_watched && dut.merge_state_reg == 2'd1 && bank_read[BYTE*8+:8] != stored_byte) link_fail[18] = 1'b1;
    if (merge_watched && !dut.m_from_r_reg && dut.merge_state_reg == 2'd2 &&
        merged_byte != (queue_head[M_KEEP_LSB+BYTE] ? queue_head[BYTE*8+:8] : stored_byte))
      link_fail[19] = 1'b1;
    if (merge_watched && !dut.m_from_r_reg && dut.m_kind_reg == KIND_SNP && !queue_head[M_KEEP_LSB+BYTE] &&
        !written_wr)
      link_fail[17] = 1'b1;

    // done reports
    if (dut.wrdata_done_reg && dut.done_trk_reg == SLOT && !written_wr) link_fail[20] = 1'b1;
    if (dut.snpdata_done_reg && dut.done_trk_reg == SLOT && !written_snp) link_fail[21] = 1'b1;
    if (wr_done_seen && !written_wr) link_fail[20] = 1'b1;
    if (snp_done_seen && !written_snp) link_fail[21] = 1'b1;
  end

  a_link :
  assert property (@(posedge clk) !rst_n || !started || !WATCH_MERGE || link_fail == 0);

  a_done_after_data :
  assert property (@(posedge clk) !rst_n || !WATCH_MERGE || ((!wr_done_seen || wr_got) &&
      (!snp_done_seen || snp_got)));

  a_merged :
  assert property (@(posedge clk) !rst_n || !WATCH_MERGE || !check_merged || (rdb_data_valid &&
      read_byte == expect_byte && rdb_strb[BYTE]));

  a_alone :
  assert property (@(posedge clk) !rst_n || !WATCH_MERGE || !check_alone || (rdb_data_valid &&
      rdb_strb[BYTE] == expect_keep && (!expect_keep || read_byte == expect_byte)));

  // A read of the watched beat of the stash slot once WrData, both R beats and any owner data are
  // in gives the requester's byte where its strobe is set, else the owner's, else memory's. After
  // a failed read memory gets only the requester's and the owner's bytes, and the byte's value is
  // then checked only where it is written.
  wire stash_settled = wr_done_seen && (snp_done_seen || (!snp_got && !snp_in)) && r_slot_taken == 2'b11;
  wire [7:0] stash_byte = wr_keep ? wr_byte : snp_got ? snp_byte : r_byte;
  wire stash_strobe = !r_failed || wr_keep || snp_got;
  wire read_watched_a = rda_valid && rda_ready && rda_trk == SLOT && rda_beat == BEAT;
  reg check_stash_b;
  reg check_stash_a;
  reg [7:0] expect_stash_byte;
  reg expect_stash_strobe;

  always @(posedge clk) begin
    if (!rst_n) begin
      check_stash_b <= 1'b0;
      check_stash_a <= 1'b0;
    end else begin
      check_stash_b <= WATCH_STASH && read_watched && stash_settled;
      check_stash_a <= WATCH_STASH && read_watched_a && stash_settled;
    end
    expect_stash_byte <= stash_byte;
    expect_stash_strobe <= stash_strobe;
  end

  a_stash_memory_write :
  assert property (@(posedge clk) !rst_n || !check_stash_b || (rdb_data_valid &&
      rdb_strb[BYTE] == expect_stash_strobe && (!expect_stash_strobe || read_byte == expect_stash_byte)));

  a_stash_comp_data :
  assert property (@(posedge clk) !rst_n || !check_stash_a || (rda_data_valid &&
      (!expect_stash_strobe || rda_data[BYTE*8+:8] == expect_stash_byte)));

  // reachability of the stash checks, run by hand with the stash_reach task: memory's byte merged
  // under a message, a failed read, and the owner's byte over memory
  generate
    if (GROUP == STASH_REACH) begin : g_stash_reach
      c_stash_held :
      cover property (@(posedge clk) rst_n && r_held && dut.merge_state_reg == 2'd2 && dut.m_from_r_reg);

      c_stash_memory_byte :
      cover property (@(posedge clk) rst_n && check_stash_b && expect_stash_strobe && !wr_keep && !snp_got &&
          dut.seen_wr_reg[WATCHED]);

      c_stash_failed :
      cover property (@(posedge clk) rst_n && check_stash_b && !expect_stash_strobe);

      c_stash_owner :
      cover property (@(posedge clk) rst_n && check_stash_a && snp_got && !wr_keep && r_failed);
    end
  endgenerate

  // reachability of both checks, run by hand with the reach task
  generate
    if (GROUP == REACH) begin : g_reach
      c_merged :
      cover property (@(posedge clk) rst_n && check_merged && expect_keep);

      c_merged_owner :
      cover property (@(posedge clk) rst_n && check_merged && !expect_keep);

      c_alone :
      cover property (@(posedge clk) rst_n && check_alone && expect_keep);

      // the watched beat sent round the merge queue by an execute write to its bank, and a merge
      // write of the watched beat held back by one
      c_exec_detour :
      cover property (@(posedge clk) rst_n && in_watched && dut.dec_take && dut.ex_wr_bank_next[BEAT] &&
          !dut.dec_empty_wr);

      c_exec_wait :
      cover property (@(posedge clk) rst_n && merge_watched && dut.merge_state_reg == 2'd2 && dut.ex_wr_bank[BEAT]);
    end
  endgenerate

  // reference shared with the checker
  `include "gha_dbuf_alu_ref.vh"

  // Atomics
  //
  // Every slot may serve an atomic. A slot is allocated once and never cleared, and an atomic's
  // slot expects WrData (its operand) and holds its SnpRespData expectation. The execute command
  // follows the tracker: the operand's done report has come, and the line is in, either as both
  // memory beats and, when expected, the owner's data, or as a line passed from the member ahead.
  // A pass goes to an atomic that has not executed, has no line of its own and expects no owner
  // data. Fields are one or two bytes and start in the two byte lanes, so that no result reaches
  // a lane that the two-lane buffer drops. Nothing is poisoned.
  localparam BEATS = 2;
  localparam IDX_W = TRK_W + 1;
  localparam LAT = 4;

  reg [N_TRK-1:0] live;
  reg [N_TRK-1:0] atom;
  reg [N_TRK-1:0] snp_expect_last;
  reg [N_TRK-1:0] op_got;
  reg [N_TRK-1:0] op_beat;
  reg [DATA_W-1:0] op_data[0:N_TRK-1];
  reg [N_TRK-1:0] op_done;
  reg [N_TRK*BEATS-1:0] r_got;
  reg [N_TRK*BEATS-1:0] owner_got;
  reg [N_TRK-1:0] owner_done;
  reg [DATA_W-1:0] line[0:N_TRK*BEATS-1];
  reg [N_TRK-1:0] pass_got;
  reg [N_TRK-1:0] passed_out;
  reg [N_TRK-1:0] executed;
  reg [N_TRK-1:0] finished;
  reg [DATA_W-1:0] old_value[0:N_TRK-1];

  wire port_in_range = s_dat_htid < N_TRK;
  wire [TRK_W-1:0] port_slot = s_dat_htid[TRK_W-1:0];
  wire [IDX_W-1:0] port_idx = {port_slot, s_dat_beat};
  wire port_wr = s_dat_valid && port_in_range && s_dat_opcode == `GHA_DAT_WR_DATA;
  wire port_snp = s_dat_valid && port_in_range && s_dat_opcode == `GHA_DAT_SNP_RESP_DATA;
  wire operand_in = port_wr && atom[port_slot] && !op_got[port_slot];
  wire owner_in = port_snp && atom[port_slot] && expect_snpdata[port_slot] && !owner_got[port_idx];
  wire [IDX_W-1:0] r_idx = {r_wr_trk, r_wr_beat};
  wire r_take = r_wr_valid && r_wr_ready;

  // well-formed commands in the two lanes
  wire ex_arith = ex_opcode == `GHA_REQ_ATOMIC_STORE || ex_opcode == `GHA_REQ_ATOMIC_LOAD;
  wire ex_formed = (ex_arith || ex_opcode == `GHA_REQ_ATOMIC_SWAP || ex_opcode == `GHA_REQ_ATOMIC_COMPARE) &&
      (ex_arith || ex_atomic_op == 3'd0) && ex_size <= `GHA_ATSIZE_2 && ex_offset[4:1] == 4'd0 &&
      !(ex_size == `GHA_ATSIZE_2 && ex_offset[0]);
  wire ex_beat = ex_offset[5];
  wire line_in = pass_got[ex_trk] || (r_got[{ex_trk, 1'b0}] && r_got[{ex_trk, 1'b1}] &&
      (!expect_snpdata[ex_trk] || owner_done[ex_trk]));
  wire pass_target_ok = ex_pass_trk != ex_trk && live[ex_pass_trk] && atom[ex_pass_trk] &&
      !executed[ex_pass_trk] && !pass_got[ex_pass_trk] && !r_got[{ex_pass_trk, 1'b0}] &&
      !r_got[{ex_pass_trk, 1'b1}] && !owner_got[{ex_pass_trk, 1'b0}] && !owner_got[{ex_pass_trk, 1'b1}] &&
      !expect_snpdata[ex_pass_trk];

  always @(*) begin
    if (WATCH_EXEC) begin
      assume (!s_dat_valid || !s_dat_poison);
      assume (!r_wr_valid || !r_wr_poison);
      assume (!slot_clear_valid);
      assume (!slot_reset_valid);
      assume (!alloc_valid || !live[alloc_trk]);
      assume (!s_dat_valid || (port_in_range && live[port_slot]));
      assume (!r_wr_valid || live[r_wr_trk]);
      for (int slot = 0; slot < N_TRK; slot = slot + 1) begin
        if (live[slot] && atom[slot]) begin
          assume (expect_wrdata[slot]);
          assume (expect_snpdata[slot] == snp_expect_last[slot]);
        end
      end
      if (r_wr_valid && atom[r_wr_trk])
        assume (!r_got[r_idx] && !executed[r_wr_trk] && !pass_got[r_wr_trk] &&
            !(ex_valid && ex_pass && ex_pass_trk == r_wr_trk));
      if (ex_valid) begin
        assume (live[ex_trk] && atom[ex_trk] && !executed[ex_trk] && op_done[ex_trk] && line_in && ex_formed);
        assume (!ex_pass || pass_target_ok);
      end
    end
  end

  // expected results, from the accept to the write four cycles later
  wire ex_take = ex_valid && ex_ready;
  wire [TRK_W-1:0] ex_dest = ex_pass ? ex_pass_trk : ex_trk;
  wire [DATA_W-1:0] ex_old = line[{ex_trk, ex_beat}];
  wire [DATA_W-1:0] ex_other = line[{ex_trk, !ex_beat}];
  wire ex_keep_all = ex_keep || op_beat[ex_trk] != ex_beat;
  wire [255:0] ex_new_full = gha_dbuf_alu_new_beat(
      ex_opcode, ex_atomic_op, ex_size, ex_offset[4:0], {{(256 - DATA_W) {1'b0}}, ex_old},
      {{(256 - DATA_W) {1'b0}}, op_data[ex_trk]}, ex_keep_all
  );
  wire [255:0] ex_lanes = gha_dbuf_alu_lanes(ex_size, ex_offset[4:0]);
  wire [DATA_W-1:0] ex_new = ex_new_full[DATA_W-1:0];
  wire [DATA_W-1:0] ex_old_value = ex_old & ex_lanes[DATA_W-1:0];

  reg [LAT-1:0] pipe_valid;
  reg [TRK_W-1:0] pipe_trk[0:LAT-1];
  reg [TRK_W-1:0] pipe_dest[0:LAT-1];
  reg [LAT-1:0] pipe_beat;
  reg [LAT-1:0] pipe_pass;
  reg [DATA_W-1:0] pipe_new[0:LAT-1];
  reg [DATA_W-1:0] pipe_other[0:LAT-1];
  reg [DATA_W-1:0] pipe_old[0:LAT-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      pipe_valid <= 0;
    end else begin
      pipe_valid <= {pipe_valid[LAT-2:0], ex_take};
    end
    pipe_trk[0] <= ex_trk;
    pipe_dest[0] <= ex_dest;
    pipe_beat[0] <= ex_beat;
    pipe_pass[0] <= ex_pass;
    pipe_new[0] <= ex_new;
    pipe_other[0] <= ex_other;
    pipe_old[0] <= ex_old_value;
    for (int stage = 1; stage < LAT; stage = stage + 1) begin
      pipe_trk[stage] <= pipe_trk[stage-1];
      pipe_dest[stage] <= pipe_dest[stage-1];
      pipe_beat[stage] <= pipe_beat[stage-1];
      pipe_pass[stage] <= pipe_pass[stage-1];
      pipe_new[stage] <= pipe_new[stage-1];
      pipe_other[stage] <= pipe_other[stage-1];
      pipe_old[stage] <= pipe_old[stage-1];
    end
  end

  // model of the slots
  always @(posedge clk) begin
    snp_expect_last <= expect_snpdata;
    if (!rst_n) begin
      live <= 0;
      atom <= 0;
      op_got <= 0;
      op_done <= 0;
      r_got <= 0;
      owner_got <= 0;
      owner_done <= 0;
      pass_got <= 0;
      passed_out <= 0;
      executed <= 0;
      finished <= 0;
    end else begin
      if (alloc_valid) begin
        live[alloc_trk] <= 1'b1;
        atom[alloc_trk] <= alloc_atomic;
      end
      if (operand_in) begin
        op_got[port_slot] <= 1'b1;
        op_beat[port_slot] <= s_dat_beat;
        op_data[port_slot] <= s_dat_data;
      end
      if (wrdata_done_valid && atom[wrdata_done_trk]) op_done[wrdata_done_trk] <= 1'b1;
      if (snpdata_done_valid && atom[snpdata_done_trk]) owner_done[snpdata_done_trk] <= 1'b1;

      // owner data stays over the memory beat, whichever comes first
      if (r_take && atom[r_wr_trk]) begin
        r_got[r_idx] <= 1'b1;
        if (!owner_got[r_idx] && !(owner_in && port_idx == r_idx)) line[r_idx] <= r_wr_data;
      end
      if (owner_in) begin
        owner_got[port_idx] <= 1'b1;
        line[port_idx] <= s_dat_data;
      end

      if (ex_take) begin
        executed[ex_trk] <= 1'b1;
        old_value[ex_trk] <= ex_old_value;
        line[{ex_dest, ex_beat}] <= ex_new;
        if (ex_pass) begin
          line[{ex_dest, !ex_beat}] <= ex_other;
          pass_got[ex_dest] <= 1'b1;
          passed_out[ex_trk] <= 1'b1;
        end
      end
      if (ex_done_valid) finished[ex_done_trk] <= 1'b1;
    end
  end

  // The execute writes the new beat, and for a pass the other beat too, into the successor's slot,
  // and the old value into the operand entry.
  wire [TRK_W-1:0] done_trk = pipe_trk[LAT-1];
  wire [TRK_W-1:0] done_dest = pipe_dest[LAT-1];
  wire done_beat = pipe_beat[LAT-1];
  wire bank_wr_en[0:1];
  wire [TRK_W-1:0] bank_wr_addr[0:1];
  wire [DATA_W-1:0] bank_wr_data[0:1];
  wire [DATA_W-1:0] bank_row[0:N_TRK*BEATS-1];
  wire [DATA_W-1:0] operand_row[0:N_TRK-1];
  genvar bank_index;
  genvar row_index;
  generate
    for (bank_index = 0; bank_index < BEATS; bank_index = bank_index + 1) begin : g_bank_port
      assign bank_wr_en[bank_index] = dut.g_bank[bank_index].wr_en;
      assign bank_wr_addr[bank_index] = dut.g_bank[bank_index].wr_addr;
      assign bank_wr_data[bank_index] = dut.g_bank[bank_index].wr_data;
      for (row_index = 0; row_index < N_TRK; row_index = row_index + 1) begin : g_row
        assign bank_row[row_index*BEATS+bank_index] = dut.g_bank[bank_index].u_ram.g_flops.mem[row_index];
      end
    end
    for (row_index = 0; row_index < N_TRK; row_index = row_index + 1) begin : g_operand_row
      assign operand_row[row_index] = dut.u_operand_ram.g_flops.mem[row_index];
    end
  endgenerate

  wire write_ok = bank_wr_en[done_beat] && bank_wr_addr[done_beat] == done_dest &&
      bank_wr_data[done_beat] == pipe_new[LAT-1] && (!pipe_pass[LAT-1] || (bank_wr_en[!done_beat] &&
      bank_wr_addr[!done_beat] == done_dest && bank_wr_data[!done_beat] == pipe_other[LAT-1])) &&
      dut.operand_wr_en && dut.operand_wr_addr == done_trk && dut.operand_wr_data == pipe_old[LAT-1];

  a_exec_write :
  assert property (@(posedge clk) !rst_n || !WATCH_EXEC || !pipe_valid[LAT-1] || write_ok);

  // Reads after the done report: client B (the memory write) gets the new line with every strobe
  // set, and client A (CompData) the old value in the field's lanes.
  reg check_line;
  reg [DATA_W-1:0] expect_line;
  reg check_old;
  reg [DATA_W-1:0] expect_old;
  always @(posedge clk) begin
    if (!rst_n) begin
      check_line <= 1'b0;
      check_old <= 1'b0;
    end else begin
      check_line <= rdb_valid && rdb_ready && atom[rdb_trk] && finished[rdb_trk] && !passed_out[rdb_trk];
      check_old <= rda_valid && rda_ready && atom[rda_trk] && finished[rda_trk];
    end
    expect_line <= line[{rdb_trk, rdb_beat}];
    expect_old <= old_value[rda_trk];
  end

  a_exec_line :
  assert property (@(posedge clk) !rst_n || !WATCH_EXEC || !check_line || (rdb_data_valid &&
      rdb_data == expect_line && rdb_strb == {BE_W{1'b1}}));

  a_exec_old :
  assert property (@(posedge clk) !rst_n || !WATCH_EXEC || !check_old || (rda_data_valid && rda_data == expect_old));

  // Link between the model and the buffer for the atomic proof. The credit and merge queue checks
  // of the merge proof hold here as well.
  reg [23:0] exec_fail;
  reg [3:0] operand_places;
  reg [3:0] owner_places;
  reg in_first_wr;
  reg in_first_snp;
  reg exec_pending;
  reg old_pending;
  reg [IDX_W-1:0] idx;
  reg [DATA_W-1:0] queue_data;
  always @(*) begin
    exec_fail = 0;
    if (link_fail[2:0] != 0 || link_fail[23]) exec_fail[0] = 1'b1;

    // nothing is poisoned
    if (dut.beat_poison_reg != 0 || dut.msg_poison_wr_reg != 0 || dut.msg_poison_snp_reg != 0 || dut.failed_reg != 0)
      exec_fail[1] = 1'b1;
    if ((dut.in_valid_reg && dut.in_poison_reg) || (dut.c_valid_reg && dut.c_poison_reg) ||
        (merge_busy && dut.m_poison_reg))
      exec_fail[1] = 1'b1;
    for (word = 0; word < DEPTH; word = word + 1) begin
      queue_offset = word[PTR_W-1:0] - queue_rd_ptr;
      queue_entry = dut.u_merge_queue.store_reg[word];
      if ({1'b0, queue_offset} < queue_count && queue_entry[M_KIND_BIT-1]) exec_fail[1] = 1'b1;
    end

    // the execute stages carry the model's commands
    if (dut.u_exec.read_valid_reg != pipe_valid[0] || dut.u_exec.align_valid_reg != pipe_valid[1] ||
        dut.u_exec.operate_valid_reg != pipe_valid[2] || dut.u_exec.insert_valid_reg != pipe_valid[3])
      exec_fail[2] = 1'b1;
    if (pipe_valid[0] && (dut.u_exec.read_trk_reg != pipe_trk[0] || dut.u_exec.read_dest_reg != pipe_dest[0] ||
        dut.u_exec.read_pass_reg != pipe_pass[0] || dut.u_exec.read_beat_reg != pipe_beat[0]))
      exec_fail[2] = 1'b1;
    if (pipe_valid[1] && (dut.u_exec.align_trk_reg != pipe_trk[1] || dut.u_exec.align_dest_reg != pipe_dest[1] ||
        dut.u_exec.align_pass_reg != pipe_pass[1] || dut.u_exec.align_beat_reg != pipe_beat[1]))
      exec_fail[2] = 1'b1;
    if (pipe_valid[2] && (dut.u_exec.operate_trk_reg != pipe_trk[2] ||
        dut.u_exec.operate_dest_reg != pipe_dest[2] || dut.u_exec.operate_pass_reg != pipe_pass[2] ||
        dut.u_exec.operate_beat_reg != pipe_beat[2]))
      exec_fail[2] = 1'b1;
    if (pipe_valid[3] && (dut.u_exec.insert_trk_reg != pipe_trk[3] || dut.u_exec.insert_dest_reg != pipe_dest[3] ||
        dut.u_exec.insert_pass_reg != pipe_pass[3] || dut.u_exec.insert_beat_reg != pipe_beat[3]))
      exec_fail[2] = 1'b1;
    if (dut.u_exec.done_valid_reg && !(executed[dut.u_exec.done_trk_reg] && !finished[dut.u_exec.done_trk_reg]))
      exec_fail[2] = 1'b1;

    // A command in flight has executed, and its results stay in the model until the successor
    // that took a passed line executes in turn.
    for (int stage = 0; stage < LAT; stage = stage + 1) begin
      if (pipe_valid[stage]) begin
        if (!executed[pipe_trk[stage]] || finished[pipe_trk[stage]] || old_value[pipe_trk[stage]] != pipe_old[stage])
          exec_fail[3] = 1'b1;
        if (pipe_pass[stage] && !(passed_out[pipe_trk[stage]] && pass_got[pipe_dest[stage]] &&
            pipe_dest[stage] != pipe_trk[stage]))
          exec_fail[3] = 1'b1;
        if (!pipe_pass[stage] && (pipe_dest[stage] != pipe_trk[stage] || passed_out[pipe_trk[stage]] ||
            line[{pipe_trk[stage], pipe_beat[stage]}] != pipe_new[stage]))
          exec_fail[3] = 1'b1;
        if (pipe_pass[stage] && !executed[pipe_dest[stage]] && (line[{pipe_dest[stage], pipe_beat[stage]}] !=
            pipe_new[stage] || line[{pipe_dest[stage], !pipe_beat[stage]}] != pipe_other[stage]))
          exec_fail[3] = 1'b1;
        for (int later = 0; later < stage; later = later + 1) begin
          if (pipe_valid[later] && pipe_trk[later] == pipe_trk[stage]) exec_fail[3] = 1'b1;
        end
      end
    end

    for (int slot = 0; slot < N_TRK; slot = slot + 1) begin
      // slot flags
      if (dut.atomic_reg[slot] != (live[slot] && atom[slot])) exec_fail[4] = 1'b1;
      if (atom[slot] && (!live[slot] || dut.partial_reg[slot])) exec_fail[4] = 1'b1;
      if (!live[slot] && (op_got[slot] || executed[slot] || pass_got[slot] || r_got[slot*BEATS+:BEATS] != 0 ||
          owner_got[slot*BEATS+:BEATS] != 0))
        exec_fail[4] = 1'b1;
      if (!atom[slot] && (op_got[slot] || op_done[slot] || executed[slot] || pass_got[slot] ||
          r_got[slot*BEATS+:BEATS] != 0 || owner_got[slot*BEATS+:BEATS] != 0 || owner_done[slot] || finished[slot]))
        exec_fail[4] = 1'b1;
      if (atom[slot] && dut.mask_reg[slot*BEATS*BE_W+:BEATS*BE_W] != 0) exec_fail[4] = 1'b1;
      if (!live[slot] && (dut.seen_wr_reg[slot*BEATS+:BEATS] != 0 || dut.seen_snp_reg[slot*BEATS+:BEATS] != 0 ||
          dut.written_wr_reg[slot*BEATS+:BEATS] != 0 || dut.written_snp_reg[slot*BEATS+:BEATS] != 0 ||
          dut.full_reg[slot*BEATS+:BEATS] != 0 || dut.mask_reg[slot*BEATS*BE_W+:BEATS*BE_W] != 0 ||
          (dut.in_valid_reg && dut.in_htid_reg == slot) || (dut.c_valid_reg && dut.c_slot_reg == slot)))
        exec_fail[4] = 1'b1;
      for (word = 0; word < DEPTH; word = word + 1) begin
        queue_offset = word[PTR_W-1:0] - queue_rd_ptr;
        queue_entry = dut.u_merge_queue.store_reg[word];
        if ({1'b0, queue_offset} < queue_count && queue_entry[M_SLOT_LSB+:TRK_W] == slot && !live[slot])
          exec_fail[4] = 1'b1;
      end
      if (op_done[slot] && !op_got[slot]) exec_fail[5] = 1'b1;
      if (executed[slot] && !(op_done[slot] && (pass_got[slot] || (r_got[slot*BEATS+:BEATS] == 2'b11 &&
          (!snp_expect_last[slot] || owner_done[slot])))))
        exec_fail[5] = 1'b1;
      if ((passed_out[slot] || finished[slot]) && !executed[slot]) exec_fail[5] = 1'b1;
      if (pass_got[slot] && (r_got[slot*BEATS+:BEATS] != 0 || owner_got[slot*BEATS+:BEATS] != 0 ||
          snp_expect_last[slot]))
        exec_fail[5] = 1'b1;
      if (owner_got[slot*BEATS+:BEATS] != 0 && !snp_expect_last[slot]) exec_fail[5] = 1'b1;
      if (owner_done[slot] && !(dut.written_snp_reg[slot*BEATS+:BEATS] == 2'b11)) exec_fail[5] = 1'b1;
      if (dut.snpdata_done_reg && dut.done_trk_reg == slot && atom[slot] &&
          dut.written_snp_reg[slot*BEATS+:BEATS] != 2'b11)
        exec_fail[5] = 1'b1;

      // operand: the decode register, then the merge queue, then the operand entry
      in_first_wr = dut.in_valid_reg && dut.in_opcode_reg == `GHA_DAT_WR_DATA && dut.in_htid_reg == slot &&
          !dut.seen_wr_reg[{slot[TRK_W-1:0], dut.in_beat_reg}];
      if (atom[slot]) begin
        if (op_got[slot] != (dut.seen_wr_reg[slot*BEATS] || in_first_wr)) exec_fail[6] = 1'b1;
        if (dut.seen_wr_reg[slot*BEATS] != dut.seen_wr_reg[slot*BEATS+1]) exec_fail[6] = 1'b1;
        if (in_first_wr && (dut.in_data_reg != op_data[slot] || dut.in_beat_reg != op_beat[slot])) exec_fail[6] = 1'b1;
        if (dut.seen_wr_reg[slot*BEATS] && dut.operand_beat_reg[slot] != op_beat[slot]) exec_fail[6] = 1'b1;
      end
      operand_places = {3'd0, in_first_wr && atom[slot]};
      for (word = 0; word < DEPTH; word = word + 1) begin
        queue_offset = word[PTR_W-1:0] - queue_rd_ptr;
        queue_entry = dut.u_merge_queue.store_reg[word];
        queue_data = queue_entry[DATA_W-1:0];
        if ({1'b0, queue_offset} < queue_count && queue_entry[M_SLOT_LSB+:TRK_W] == slot && atom[slot]) begin
          if (queue_entry[M_KIND_BIT] == KIND_WR) begin
            operand_places = operand_places + 1'b1;
            if (!queue_entry[M_OPERAND_BIT] || queue_data != op_data[slot] ||
                queue_entry[M_KEEP_LSB+:BE_W] != {BE_W{1'b1}})
              exec_fail[7] = 1'b1;
          end else begin
            idx = {slot[TRK_W-1:0], queue_entry[M_BEAT_BIT]};
            if (queue_entry[M_OPERAND_BIT] || queue_data != line[idx] || queue_entry[M_KEEP_LSB+:BE_W] != {BE_W{1'b1}} ||
                !owner_got[idx] || dut.written_snp_reg[idx] || (dut.c_valid_reg && dut.c_slot_reg == slot &&
                dut.c_beat_reg == queue_entry[M_BEAT_BIT]))
              exec_fail[8] = 1'b1;
          end
        end
        if ({1'b0, queue_offset} < queue_count && queue_entry[M_SLOT_LSB+:TRK_W] == slot && !atom[slot] &&
            queue_entry[M_OPERAND_BIT])
          exec_fail[7] = 1'b1;
      end
      if (merge_busy && dut.m_slot_reg == slot && atom[slot] && dut.merge_state_reg == 2'd2 &&
          dut.merged_reg != (dut.m_operand_reg ? op_data[slot] : line[{slot[TRK_W-1:0], dut.m_beat_reg}]))
        exec_fail[7] = 1'b1;
      if (merge_busy && dut.m_slot_reg == slot && atom[slot] && dut.m_operand_reg != (dut.m_kind_reg == KIND_WR))
        exec_fail[7] = 1'b1;
      if (atom[slot] && op_got[slot] && !(op_done[slot] || (dut.wrdata_done_reg && dut.done_trk_reg == slot))) begin
        if (operand_places != 1) exec_fail[9] = 1'b1;
      end else if (operand_places != 0) begin
        exec_fail[9] = 1'b1;
      end
      if (dut.wrdata_done_reg && dut.done_trk_reg == slot && atom[slot] && (!op_got[slot] || op_done[slot]))
        exec_fail[9] = 1'b1;

      // operand entry: the operand, then the old value once the execute has written it
      old_pending = 1'b0;
      for (int stage = 0; stage < LAT; stage = stage + 1) begin
        if (pipe_valid[stage] && pipe_trk[stage] == slot) old_pending = 1'b1;
      end
      if (atom[slot] && !executed[slot] && (op_done[slot] || (dut.wrdata_done_reg && dut.done_trk_reg == slot)) &&
          operand_row[slot] != op_data[slot])
        exec_fail[10] = 1'b1;
      if (executed[slot] && !old_pending && operand_row[slot] != old_value[slot]) exec_fail[10] = 1'b1;
      if (finished[slot] && old_pending) exec_fail[10] = 1'b1;

      for (int beat = 0; beat < BEATS; beat = beat + 1) begin
        idx = {slot[TRK_W-1:0], beat[0]};

        // owner data: the decode register, the direct stage or the merge queue, then the bank
        in_first_snp = dut.in_valid_reg && dut.in_opcode_reg == `GHA_DAT_SNP_RESP_DATA && dut.in_htid_reg == slot &&
            dut.in_beat_reg == beat[0] && !dut.seen_snp_reg[idx] && snp_expect_last[slot];
        if (atom[slot]) begin
          if (owner_got[idx] != (dut.seen_snp_reg[idx] || in_first_snp)) exec_fail[11] = 1'b1;
          if (in_first_snp && dut.in_data_reg != line[idx]) exec_fail[11] = 1'b1;
          if (dut.written_snp_reg[idx] && !dut.seen_snp_reg[idx]) exec_fail[11] = 1'b1;
          if (dut.seen_snp_reg[idx] && !dut.full_reg[idx]) exec_fail[11] = 1'b1;
          if (dut.written_wr_reg[idx]) exec_fail[11] = 1'b1;
          owner_places = {3'd0, in_first_snp};
          if (dut.c_valid_reg && dut.c_slot_reg == slot && dut.c_beat_reg == beat[0]) begin
            owner_places = owner_places + 1'b1;
            if (dut.c_kind_reg != KIND_SNP || dut.c_data_reg != line[idx]) exec_fail[12] = 1'b1;
          end
          for (word = 0; word < DEPTH; word = word + 1) begin
            queue_offset = word[PTR_W-1:0] - queue_rd_ptr;
            queue_entry = dut.u_merge_queue.store_reg[word];
            if ({1'b0, queue_offset} < queue_count && queue_entry[M_SLOT_LSB+:TRK_W] == slot &&
                queue_entry[M_KIND_BIT] == KIND_SNP && queue_entry[M_BEAT_BIT] == beat[0])
              owner_places = owner_places + 1'b1;
          end
          if (owner_places != (owner_got[idx] && !dut.written_snp_reg[idx])) exec_fail[12] = 1'b1;
          if (owner_got[idx] && (executed[slot] || pass_got[slot]) && !dut.written_snp_reg[idx]) exec_fail[12] = 1'b1;

          // bank contents, once the last write of the beat has landed
          exec_pending = 1'b0;
          for (int stage = 0; stage < LAT; stage = stage + 1) begin
            if (pipe_valid[stage] && pipe_dest[stage] == slot && (pipe_pass[stage] || pipe_beat[stage] == beat[0]))
              exec_pending = 1'b1;
          end
          if ((r_got[idx] || owner_got[idx] || pass_got[slot]) && !(owner_got[idx] && !dut.written_snp_reg[idx]) &&
              !exec_pending && bank_row[idx] != line[idx])
            exec_fail[13] = 1'b1;
          if ((r_got[idx] || dut.written_snp_reg[idx] || (pass_got[slot] && !exec_pending)) && !dut.full_reg[idx])
            exec_fail[13] = 1'b1;
        end
      end
    end
  end

  a_exec_link :
  assert property (@(posedge clk) !rst_n || !started || !WATCH_EXEC || exec_fail == 0);

  generate
    if (GROUP == EXEC_REACH) begin : g_exec_reach
      c_exec_write :
      cover property (@(posedge clk) rst_n && pipe_valid[LAT-1] && !pipe_pass[LAT-1]);

      c_pass_write :
      cover property (@(posedge clk) rst_n && pipe_valid[LAT-1] && pipe_pass[LAT-1]);

      c_line_read :
      cover property (@(posedge clk) rst_n && check_line && |pass_got);

      c_old_read :
      cover property (@(posedge clk) rst_n && check_old);

      // a successor three cycles behind takes the line from the insert stage
      c_forward :
      cover property (@(posedge clk) rst_n && dut.u_exec.read_valid_reg && dut.u_exec.read_forward_reg);
    end
  endgenerate

endmodule
