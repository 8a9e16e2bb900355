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

  a_done_after_data :
  assert property (@(posedge clk) !rst_n || ((!wr_done_seen || wr_got) && (!snp_done_seen || snp_got)));

  a_merged :
  assert property (@(posedge clk) !rst_n || !check_merged || (rdb_data_valid && read_byte == expect_byte &&
      rdb_strb[BYTE]));

  a_alone :
  assert property (@(posedge clk) !rst_n || !check_alone || (rdb_data_valid && rdb_strb[BYTE] == expect_keep &&
      (!expect_keep || read_byte == expect_byte)));

endmodule
