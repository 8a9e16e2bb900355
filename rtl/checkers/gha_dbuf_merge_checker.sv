// Bound assertions for the data buffer merge
`include "gha_defs.vh"

module gha_dbuf_merge_checker #(
    parameter N_TRK = 128
) (
    input logic clk,
    input logic rst_n,
    input logic s_dat_valid,
    input logic [`GHA_DAT_OP_W-1:0] s_dat_opcode,
    input logic [`GHA_HTID_W-1:0] s_dat_htid,
    input logic s_dat_beat,
    input logic [`GHA_DATA_W-1:0] s_dat_data,
    input logic [`GHA_BE_W-1:0] s_dat_be,
    input logic s_dat_poison,
    input logic r_wr_valid,
    input logic r_wr_ready,
    input logic [$clog2(N_TRK)-1:0] r_wr_trk,
    input logic r_wr_beat,
    input logic [`GHA_DATA_W-1:0] r_wr_data,
    input logic r_wr_poison,
    input logic alloc_valid,
    input logic [$clog2(N_TRK)-1:0] alloc_trk,
    input logic alloc_partial,
    input logic alloc_atomic,
    input logic alloc_stash,
    input logic slot_clear_valid,
    input logic [$clog2(N_TRK)-1:0] slot_clear_trk,
    input logic slot_reset_valid,
    input logic [$clog2(N_TRK)-1:0] slot_reset_trk,
    input logic [N_TRK-1:0] expect_wrdata,
    input logic [N_TRK-1:0] expect_snpdata,
    input logic wrdata_done_valid,
    input logic [$clog2(N_TRK)-1:0] wrdata_done_trk,
    input logic snpdata_done_valid,
    input logic [$clog2(N_TRK)-1:0] snpdata_done_trk,
    input logic rdb_valid,
    input logic rdb_ready,
    input logic [$clog2(N_TRK)-1:0] rdb_trk,
    input logic rdb_beat,
    input logic rdb_data_valid,
    input logic [`GHA_DATA_W-1:0] rdb_data,
    input logic [`GHA_BE_W-1:0] rdb_strb,
    input logic rda_valid,
    input logic rda_ready,
    input logic [$clog2(N_TRK)-1:0] rda_trk,
    input logic rda_beat,
    input logic rda_data_valid,
    input logic [`GHA_DATA_W-1:0] rda_data,
    input logic rda_poison,
    input logic rda_poison_any
);

  localparam TRK_W = $clog2(N_TRK);
  localparam DATA_W = `GHA_DATA_W;
  localparam BE_W = `GHA_BE_W;

  // Our own copy of the first WrData and SnpRespData beats that each slot expects, taken one cycle
  // after the port as the buffer decodes them. The byte enables count only for a WriteUniquePtl,
  // and any other WrData is a full line.
  logic port_valid;
  logic [`GHA_DAT_OP_W-1:0] port_opcode;
  logic [`GHA_HTID_W-1:0] port_htid;
  logic port_beat;
  logic [DATA_W-1:0] port_data;
  logic [BE_W-1:0] port_be;
  logic port_poison;

  logic [1:0] wr_got[N_TRK];
  logic [1:0] snp_got[N_TRK];
  logic [1:0] memory_written[N_TRK];
  logic [DATA_W-1:0] wr_data[N_TRK][2];
  logic [BE_W-1:0] wr_be[N_TRK][2];
  logic [DATA_W-1:0] snp_data[N_TRK][2];
  logic [N_TRK-1:0] wr_done;
  logic [N_TRK-1:0] snp_done;
  logic [N_TRK-1:0] partial;
  logic [N_TRK-1:0] atomic;
  logic [N_TRK-1:0] stash;
  logic [N_TRK-1:0] memory_failed;
  logic [DATA_W-1:0] memory_data[N_TRK][2];
  logic wr_poison[N_TRK][2];
  logic snp_poison[N_TRK][2];

  wire port_in_range = port_htid < N_TRK;
  wire [TRK_W-1:0] port_slot = port_htid[TRK_W-1:0];
  wire port_wr = port_valid && port_in_range && port_opcode == `GHA_DAT_WR_DATA &&
      expect_wrdata[port_slot];
  wire port_snp = port_valid && port_in_range && port_opcode == `GHA_DAT_SNP_RESP_DATA &&
      expect_snpdata[port_slot];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      port_valid <= 1'b0;
      partial <= '0;
      atomic <= '0;
      stash <= '0;
      memory_failed <= '0;
      wr_done <= '0;
      snp_done <= '0;
      for (int slot = 0; slot < N_TRK; slot++) begin
        wr_got[slot] <= '0;
        snp_got[slot] <= '0;
        memory_written[slot] <= '0;
      end
    end else begin
      port_valid <= s_dat_valid;
      port_opcode <= s_dat_opcode;
      port_htid <= s_dat_htid;
      port_beat <= s_dat_beat;
      port_data <= s_dat_data;
      port_be <= s_dat_be;
      port_poison <= s_dat_poison;

      if (port_wr && !wr_got[port_slot][port_beat]) begin
        wr_got[port_slot][port_beat] <= 1'b1;
        wr_data[port_slot][port_beat] <= port_data;
        wr_be[port_slot][port_beat] <= partial[port_slot] ? port_be : '1;
        wr_poison[port_slot][port_beat] <= port_poison;
      end
      if (port_snp && !snp_got[port_slot][port_beat]) begin
        snp_got[port_slot][port_beat] <= 1'b1;
        snp_data[port_slot][port_beat] <= port_data;
        snp_poison[port_slot][port_beat] <= port_poison;
      end
      if (alloc_valid) partial[alloc_trk] <= alloc_partial;
      if (alloc_valid) atomic[alloc_trk] <= alloc_atomic;
      if (alloc_valid) stash[alloc_trk] <= alloc_stash;
      if (r_wr_valid && r_wr_ready) begin
        memory_written[r_wr_trk][r_wr_beat] <= 1'b1;
        memory_data[r_wr_trk][r_wr_beat] <= r_wr_data;
        if (r_wr_poison) memory_failed[r_wr_trk] <= 1'b1;
      end
      if (wrdata_done_valid) wr_done[wrdata_done_trk] <= 1'b1;
      if (snpdata_done_valid) snp_done[snpdata_done_trk] <= 1'b1;

      if (slot_clear_valid) begin
        wr_got[slot_clear_trk] <= '0;
        snp_got[slot_clear_trk] <= '0;
        memory_written[slot_clear_trk] <= '0;
        memory_failed[slot_clear_trk] <= 1'b0;
        wr_done[slot_clear_trk] <= 1'b0;
        snp_done[slot_clear_trk] <= 1'b0;
      end
      if (slot_reset_valid) begin
        wr_got[slot_reset_trk] <= '0;
        snp_got[slot_reset_trk] <= '0;
        memory_written[slot_reset_trk] <= '0;
        memory_failed[slot_reset_trk] <= 1'b0;
        wr_done[slot_reset_trk] <= 1'b0;
        snp_done[slot_reset_trk] <= 1'b0;
      end
    end
  end

  // expected beat of a read on client B
  logic [DATA_W-1:0] merged;
  always_comb begin
    for (int index = 0; index < BE_W; index++) begin
      merged[index*8+:8] = wr_be[rdb_trk][rdb_beat][index] ? wr_data[rdb_trk][rdb_beat][index*8+:8] :
          snp_data[rdb_trk][rdb_beat][index*8+:8];
    end
  end

  // An atomic's WrData is its operand and never reaches the line.
  wire read = rdb_valid && rdb_ready && !memory_written[rdb_trk][rdb_beat] && !atomic[rdb_trk];
  wire read_merged = read && wr_done[rdb_trk] && snp_done[rdb_trk];
  wire read_alone = read && wr_done[rdb_trk] && !snp_got[rdb_trk][rdb_beat] &&
      !(port_snp && port_slot == rdb_trk && port_beat == rdb_beat);
  wire [BE_W-1:0] alone_be = wr_be[rdb_trk][rdb_beat];
  wire [DATA_W-1:0] alone_data = wr_data[rdb_trk][rdb_beat];

  logic [DATA_W-1:0] alone_mask;
  always_comb begin
    for (int index = 0; index < BE_W; index++) alone_mask[index*8+:8] = {8{alone_be[index]}};
  end

  // owner data under the requester's bytes, in either order
  a_merged_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_merged |=> rdb_data_valid && rdb_data == $past(merged) && rdb_strb == '1);

  // requester bytes alone, written with their strobes
  a_requester_bytes :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_alone |=> rdb_data_valid && rdb_strb == $past(alone_be) &&
          (rdb_data & $past(alone_mask)) == ($past(alone_data) & $past(alone_mask)));

  // A partial write with a stash, once both R beats and every message that has started are in.
  // Each byte comes from the requester, else the owner, else memory. After a failed read only
  // the requester's bytes and the owner's beats are written to memory, and a CompData beat is
  // poisoned where it needed the read, or where its own messages were poisoned.
  function automatic logic stash_settled(input int slot);
    return stash[slot] && (&memory_written[slot]) && (wr_done[slot] || wr_got[slot] == '0) &&
        (snp_done[slot] || snp_got[slot] == '0) && !(port_valid && port_slot == slot);
  endfunction

  function automatic logic [BE_W-1:0] stash_covered(input int slot, input int beat);
    return (wr_got[slot][beat] ? wr_be[slot][beat] : '0) | {BE_W{snp_got[slot][beat]}};
  endfunction

  function automatic logic [DATA_W-1:0] stash_line(input int slot, input int beat);
    logic [DATA_W-1:0] value;
    logic [BE_W-1:0] requester = wr_got[slot][beat] ? wr_be[slot][beat] : '0;
    for (int index = 0; index < BE_W; index++) begin
      value[index*8+:8] = requester[index] ? wr_data[slot][beat][index*8+:8] :
          snp_got[slot][beat] ? snp_data[slot][beat][index*8+:8] :
          memory_data[slot][beat][index*8+:8];
    end
    return value;
  endfunction

  function automatic logic [BE_W-1:0] stash_strb(input int slot, input int beat);
    return memory_failed[slot] ? stash_covered(slot, beat) : '1;
  endfunction

  function automatic logic stash_poison(input int slot, input int beat);
    return (wr_got[slot][beat] && wr_poison[slot][beat]) ||
        (snp_got[slot][beat] && snp_poison[slot][beat]) ||
        (memory_failed[slot] && stash_covered(slot, beat) != '1);
  endfunction

  function automatic logic [DATA_W-1:0] byte_lanes(input logic [BE_W-1:0] strb);
    logic [DATA_W-1:0] lanes;
    for (int index = 0; index < BE_W; index++) lanes[index*8+:8] = {8{strb[index]}};
    return lanes;
  endfunction

  wire stash_b = rdb_valid && rdb_ready && stash_settled(rdb_trk);
  wire [BE_W-1:0] stash_b_strb = stash_strb(rdb_trk, rdb_beat);
  wire [DATA_W-1:0] stash_b_line = stash_line(rdb_trk, rdb_beat);
  wire stash_a = rda_valid && rda_ready && stash_settled(rda_trk);
  wire [BE_W-1:0] stash_a_strb = stash_strb(rda_trk, rda_beat);
  wire [DATA_W-1:0] stash_a_line = stash_line(rda_trk, rda_beat);
  wire stash_a_poison = stash_poison(rda_trk, rda_beat);
  wire stash_a_poison_any = stash_poison(rda_trk, 0) || stash_poison(rda_trk, 1);

  a_stash_memory_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      stash_b |=> rdb_data_valid && rdb_strb == $past(stash_b_strb) &&
          (rdb_data & byte_lanes($past(stash_b_strb))) ==
          ($past(stash_b_line) & byte_lanes($past(stash_b_strb))));

  a_stash_comp_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      stash_a |=> rda_data_valid && rda_poison == $past(stash_a_poison) &&
          rda_poison_any == $past(stash_a_poison_any) &&
          (rda_data & byte_lanes($past(stash_a_strb))) ==
          ($past(stash_a_line) & byte_lanes($past(stash_a_strb))));

endmodule

bind gha_dbuf gha_dbuf_merge_checker #(
    .N_TRK(N_TRK)
) u_merge_checker (
    .clk(clk),
    .rst_n(rst_n),
    .s_dat_valid(s_dat_valid),
    .s_dat_opcode(s_dat_opcode),
    .s_dat_htid(s_dat_htid),
    .s_dat_beat(s_dat_beat),
    .s_dat_data(s_dat_data),
    .s_dat_be(s_dat_be),
    .s_dat_poison(s_dat_poison),
    .r_wr_valid(r_wr_valid),
    .r_wr_ready(r_wr_ready),
    .r_wr_trk(r_wr_trk),
    .r_wr_beat(r_wr_beat),
    .r_wr_data(r_wr_data),
    .r_wr_poison(r_wr_poison),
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
    .rdb_valid(rdb_valid),
    .rdb_ready(rdb_ready),
    .rdb_trk(rdb_trk),
    .rdb_beat(rdb_beat),
    .rdb_data_valid(rdb_data_valid),
    .rdb_data(rdb_data),
    .rdb_strb(rdb_strb),
    .rda_valid(rda_valid),
    .rda_ready(rda_ready),
    .rda_trk(rda_trk),
    .rda_beat(rda_beat),
    .rda_data_valid(rda_data_valid),
    .rda_data(rda_data),
    .rda_poison(rda_poison),
    .rda_poison_any(rda_poison_any)
);
