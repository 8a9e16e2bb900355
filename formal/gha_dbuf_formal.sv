// Formal harness for the merge of gha_dbuf
`default_nettype none
`include "gha_defs.vh"

module gha_dbuf_formal #(
    parameter N_REQ = 2,
    parameter N_TRK = 2,
    parameter SLOT = 1,
    parameter BEAT = 0,
    parameter BYTE = 0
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
    input wire slot_clear_valid,
    input wire [$clog2(N_TRK)-1:0] slot_clear_trk,
    input wire [N_TRK-1:0] expect_wrdata,
    input wire [N_TRK-1:0] expect_snpdata,
    input wire rda_valid,
    input wire [$clog2(N_TRK)-1:0] rda_trk,
    input wire rda_beat,
    input wire rdb_valid,
    input wire [$clog2(N_TRK)-1:0] rdb_trk,
    input wire rdb_beat
);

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
  wire rda_data_valid;
  wire rdb_ready;
  wire [`GHA_DATA_W-1:0] rdb_data;
  wire [`GHA_BE_W-1:0] rdb_strb;
  wire rdb_data_valid;
  wire err_valid;
  wire [`GHA_ERRC_W-1:0] err_class;
  wire [$clog2(N_REQ)-1:0] err_src;
  wire [`GHA_LINE_W-1:0] err_line;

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
      .alloc_atomic(1'b0),
      .slot_clear_valid(slot_clear_valid),
      .slot_clear_trk(slot_clear_trk),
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
      .rda_data_valid(rda_data_valid),
      .rdb_valid(rdb_valid),
      .rdb_trk(rdb_trk),
      .rdb_beat(rdb_beat),
      .rdb_ready(rdb_ready),
      .rdb_data(rdb_data),
      .rdb_strb(rdb_strb),
      .rdb_data_valid(rdb_data_valid),
      .ex_valid(1'b0),
      .ex_ready(),
      .ex_trk({TRK_W{1'b0}}),
      .ex_opcode({`GHA_REQ_OP_W{1'b0}}),
      .ex_atomic_op({`GHA_ATOP_W{1'b0}}),
      .ex_size({`GHA_ATSIZE_W{1'b0}}),
      .ex_offset(6'd0),
      .ex_keep(1'b0),
      .ex_pass(1'b0),
      .ex_pass_trk({TRK_W{1'b0}}),
      .ex_done_valid(),
      .ex_done_trk(),
      .ex_done_err(),
      .ex_done_dirty(),
      .ex_done_failed(),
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

  // The watched slot serves one WriteUniquePtl for the whole run. It is allocated once, takes no
  // data before that, expects both messages, is never cleared and reads no memory. The other slot
  // is free.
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
    assume (!alloc_valid || alloc_trk != SLOT || (!watched_open && alloc_partial));
    assume (watched_open || !s_dat_valid || s_dat_htid != SLOT);
    assume (expect_wrdata[SLOT] && expect_snpdata[SLOT]);
    assume (!slot_clear_valid || slot_clear_trk != SLOT);
    assume (!r_wr_valid || r_wr_trk != SLOT);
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
      check_alone <= read_watched && wr_done_seen && !snp_got && !snp_in;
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
  wire [7:0] merged_byte = dut.merged_reg[BYTE*8+:8];
  wire [7:0] final_byte = wr_keep ? wr_byte : snp_byte;

  reg [31:0] link_fail;
  reg [3:0] queue_wr;
  reg [3:0] queue_snp;
  reg [PTR_W-1:0] queue_offset;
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
    if (dut.merge_state_reg == 2'd3 || (merge_busy && queue_count == 0)) link_fail[2] = 1'b1;
    queue_head = dut.u_merge_queue.store_reg[queue_rd_ptr];
    if (merge_busy && (dut.m_slot_reg != queue_head[M_SLOT_LSB+:TRK_W] || dut.m_beat_reg != queue_head[M_BEAT_BIT] ||
        dut.m_kind_reg != queue_head[M_KIND_BIT]))
      link_fail[2] = 1'b1;

    // no atomics in these proofs
    if (dut.atomic_reg != 0 || (merge_busy && dut.m_operand_reg)) link_fail[ATOMIC_BIT] = 1'b1;
    for (word = 0; word < DEPTH; word = word + 1) begin
      queue_offset = word[PTR_W-1:0] - queue_rd_ptr;
      queue_entry = dut.u_merge_queue.store_reg[word];
      if ({1'b0, queue_offset} < queue_count && queue_entry[M_OPERAND_BIT]) link_fail[ATOMIC_BIT] = 1'b1;
    end
    if (dut.u_exec.read_valid_reg || dut.u_exec.align_valid_reg || dut.u_exec.operate_valid_reg ||
        dut.u_exec.insert_valid_reg)
      link_fail[ATOMIC_BIT] = 1'b1;

    // the watched slot
    if (dut.partial_reg[SLOT] != watched_open) link_fail[3] = 1'b1;
    if ((wr_got || snp_got) && !watched_open) link_fail[3] = 1'b1;
    if (dut.full_reg[WATCHED] != seen_snp) link_fail[4] = 1'b1;
    if (!seen_wr && mask != 0) link_fail[4] = 1'b1;
    if (seen_wr && mask[BYTE] != wr_keep) link_fail[4] = 1'b1;

    // decode register
    if (wr_got != (seen_wr || in_wr)) link_fail[5] = 1'b1;
    if (snp_got != (seen_snp || in_snp)) link_fail[6] = 1'b1;
    if (in_wr && !seen_wr && (dut.in_data_reg[BYTE*8+:8] != wr_byte || dut.in_be_reg[BYTE] != wr_keep))
      link_fail[5] = 1'b1;
    if (in_snp && !seen_snp && dut.in_data_reg[BYTE*8+:8] != snp_byte) link_fail[6] = 1'b1;

    // merge queue
    queue_wr = 0;
    queue_snp = 0;
    for (word = 0; word < DEPTH; word = word + 1) begin
      queue_offset = word[PTR_W-1:0] - queue_rd_ptr;
      queue_entry = dut.u_merge_queue.store_reg[word];
      if ({1'b0, queue_offset} < queue_count && queue_entry[M_SLOT_LSB+:TRK_W] == SLOT &&
          queue_entry[M_BEAT_BIT] == BEAT) begin
        if (queue_entry[M_KIND_BIT] == KIND_WR) begin
          queue_wr = queue_wr + 1'b1;
          if (queue_entry[BYTE*8+:8] != wr_byte || queue_entry[M_KEEP_LSB+BYTE] != wr_keep || !written_snp)
            link_fail[7] = 1'b1;
        end else begin
          queue_snp = queue_snp + 1'b1;
          if (queue_entry[BYTE*8+:8] != snp_byte || queue_entry[M_KEEP_LSB+BYTE] != !wr_keep || !written_wr)
            link_fail[8] = 1'b1;
        end
        if (c_watched) link_fail[9] = 1'b1;
      end
    end

    // exactly one place after the decode
    if (seen_wr != (c_wr + queue_wr + written_wr == 1) || (c_wr + queue_wr + written_wr > 1)) link_fail[10] = 1'b1;
    if (seen_snp != (c_snp + queue_snp + written_snp == 1) || (c_snp + queue_snp + written_snp > 1))
      link_fail[11] = 1'b1;
    if (c_wr && (c_byte != wr_byte || seen_snp)) link_fail[12] = 1'b1;
    if (c_snp && (c_byte != snp_byte || (seen_wr && mask != 0))) link_fail[13] = 1'b1;

    // bank contents
    if (written_wr && !written_snp && wr_keep && stored_byte != wr_byte) link_fail[14] = 1'b1;
    if (written_snp && !written_wr && stored_byte != snp_byte) link_fail[15] = 1'b1;
    if (written_wr && written_snp && stored_byte != final_byte) link_fail[16] = 1'b1;

    // a merge of the watched beat finds the other message written
    if (merge_watched && !(dut.m_kind_reg == KIND_WR ? written_snp : written_wr)) link_fail[17] = 1'b1;
    if (merge_watched && dut.merge_state_reg == 2'd1 && bank_read[BYTE*8+:8] != stored_byte) link_fail[18] = 1'b1;
    if (merge_watched && dut.merge_state_reg == 2'd2 && merged_byte != final_byte) link_fail[19] = 1'b1;

    // done reports
    if (dut.wrdata_done_reg && dut.done_trk_reg == SLOT && !written_wr) link_fail[20] = 1'b1;
    if (dut.snpdata_done_reg && dut.done_trk_reg == SLOT && !written_snp) link_fail[21] = 1'b1;
    if (wr_done_seen && !written_wr) link_fail[20] = 1'b1;
    if (snp_done_seen && !written_snp) link_fail[21] = 1'b1;
  end

  a_link :
  assert property (@(posedge clk) !rst_n || !started || link_fail == 0);

  a_done_after_data :
  assert property (@(posedge clk) !rst_n || ((!wr_done_seen || wr_got) && (!snp_done_seen || snp_got)));

  a_merged :
  assert property (@(posedge clk) !rst_n || !check_merged || (rdb_data_valid && read_byte == expect_byte &&
      rdb_strb[BYTE]));

  // reachability of both checks, run by hand with the reach task
  c_merged :
  cover property (@(posedge clk) rst_n && check_merged && expect_keep);

  c_merged_owner :
  cover property (@(posedge clk) rst_n && check_merged && !expect_keep);

  c_alone :
  cover property (@(posedge clk) rst_n && check_alone && expect_keep);

  a_alone :
  assert property (@(posedge clk) !rst_n || !check_alone || (rdb_data_valid && rdb_strb[BYTE] == expect_keep &&
      (!expect_keep || read_byte == expect_byte)));

endmodule
