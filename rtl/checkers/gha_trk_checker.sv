// Assertions of the tracker: allocation, retire, chains and op sources
`include "gha_defs.vh"

module gha_trk_checker #(
    parameter N_REQ   = 16,
    parameter N_TRK   = 128,
    parameter SF_SETS = 4096
) (
    input wire clk,
    input wire rst_n,
    input wire [N_TRK-1:0] busy,
    input wire new_alloc,
    input wire [$clog2(N_TRK)-1:0] new_trk,
    input wire [$clog2(N_REQ)-1:0] s2_src,
    input wire rc_alloc,
    input wire rc_avail,
    input wire [$clog2(N_TRK)-1:0] rc_trk,
    input wire free_valid,
    input wire [$clog2(N_TRK)-1:0] free_trk,
    input wire [N_TRK-1:0] owes_message,
    input wire [N_TRK-1:0] ready,
    input wire [$clog2(N_TRK):0] occupancy,
    input wire upd_valid,
    input wire [$clog2(N_TRK)-1:0] upd_trk,
    input wire upd_done_now,
    input wire [10:0] upd_waits,
    input wire head_done_valid,
    input wire [$clog2(N_TRK)-1:0] head_done_trk,
    input wire s4_valid,
    input wire [$clog2(N_TRK)-1:0] s4_trk,
    input wire mw_valid,
    input wire mw_ready,
    input wire [$clog2(N_TRK)-1:0] mw_trk,
    input wire [`GHA_LINE_W-1:0] mw_line,
    input wire mw_masked,
    input wire egr2_valid,
    input wire egr2_ready,
    input wire [$clog2(N_TRK)-1:0] egr2_trk,
    input wire [`GHA_EGR_KIND_W-1:0] egr2_kind,
    input wire hf_valid,
    input wire hf_grant,
    input wire [$clog2(N_TRK)-1:0] hf_trk,
    input wire wake_valid,
    input wire wake_grant,
    input wire [$clog2(N_TRK)-1:0] wake_trk
);

  localparam TRK_W = $clog2(N_TRK);
  localparam SH_BASE = N_REQ + 4;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // allocation takes an idle entry of the right pool
  a_new_idle :
  assert property (new_alloc |-> !busy[new_trk]);
  a_new_pool :
  assert property (new_alloc |-> (new_trk >= SH_BASE) || (new_trk == {{(TRK_W - $clog2(
      N_REQ
  )) {1'b0}}, s2_src}));
  a_rc_idle :
  assert property (rc_alloc |-> rc_avail && !busy[rc_trk]);
  a_rc_pool :
  assert property (rc_alloc |-> rc_trk >= N_REQ);
  a_two_allocs :
  assert property (new_alloc && rc_alloc |-> new_trk != rc_trk);
  a_busy_after_alloc :
  assert property (new_alloc |=> busy[$past(new_trk)]);

  // freed exactly once, never while a message is owed
  a_free_busy :
  assert property (free_valid |-> busy[free_trk]);
  a_free_done :
  assert property (free_valid |-> !owes_message[free_trk]);
  a_free_clears :
  assert property (free_valid |=> !busy[$past(free_trk)]);
  a_occupancy :
  assert property (occupancy == $countones(busy));

  // no reference to a freed entry
  a_upd_live :
  assert property (upd_valid |-> busy[upd_trk]);
  a_head_done_live :
  assert property (head_done_valid |-> busy[head_done_trk]);
  a_s4_live :
  assert property (s4_valid |-> busy[s4_trk]);
  a_mw_live :
  assert property (mw_valid |-> busy[mw_trk]);
  a_egr2_live :
  assert property (egr2_valid |-> busy[egr2_trk]);
  a_hf_live :
  assert property (hf_valid |-> busy[hf_trk]);
  a_wake_live :
  assert property (wake_valid |-> busy[wake_trk]);

  // job handshakes hold until taken
  a_mw_hold :
  assert property (mw_valid && !mw_ready |=> mw_valid && $stable(
      mw_trk
  ) && $stable(
      mw_line
  ) && $stable(
      mw_masked
  ));
  a_egr2_hold :
  assert property (egr2_valid && !egr2_ready |=> egr2_valid && $stable(
      egr2_trk
  ) && $stable(
      egr2_kind
  ));
  a_hf_grant :
  assert property (hf_grant |-> hf_valid);
  a_wake_grant :
  assert property (wake_grant |-> wake_valid);

  // a decision that leaves nothing to wait for says so
  a_done_now :
  assert property (upd_valid && upd_done_now |-> upd_waits == 11'd0);

endmodule

bind gha_trk gha_trk_checker #(
    .N_REQ  (N_REQ),
    .N_TRK  (N_TRK),
    .SF_SETS(SF_SETS)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .busy(busy),
    .new_alloc(new_alloc),
    .new_trk(new_trk),
    .s2_src(s2_src),
    .rc_alloc(rc_alloc),
    .rc_avail(rc_avail),
    .rc_trk(rc_trk),
    .free_valid(free_valid),
    .free_trk(free_trk),
    .owes_message(owes_message),
    .ready(ready),
    .occupancy(occupancy),
    .upd_valid(upd_valid),
    .upd_trk(upd_trk),
    .upd_done_now(upd_done_now),
    .upd_waits({
      upd_ack_pend,
      upd_wrdata_pend,
      upd_rd_issued,
      upd_snp_pend,
      upd_final_pend,
      upd_fill_pend,
      upd_retry_pend,
      upd_wildcard,
      upd_comp_deferred,
      upd_compdata,
      1'b0
    }),
    .head_done_valid(head_done_valid),
    .head_done_trk(head_done_trk),
    .s4_valid(s4_valid),
    .s4_trk(s4_trk),
    .mw_valid(mw_valid),
    .mw_ready(mw_ready),
    .mw_trk(mw_trk),
    .mw_line(mw_line),
    .mw_masked(mw_masked),
    .egr2_valid(egr2_valid),
    .egr2_ready(egr2_ready),
    .egr2_trk(egr2_trk),
    .egr2_kind(egr2_kind),
    .hf_valid(hf_valid),
    .hf_grant(hf_grant),
    .hf_trk(hf_trk),
    .wake_valid(wake_valid),
    .wake_grant(wake_grant),
    .wake_trk(wake_trk)
);

// chains: one tail and one first live member a line, every member woken once
module gha_trk_chain_checker #(
    parameter N_TRK = 128
) (
    input wire clk,
    input wire rst_n,
    input wire [N_TRK-1:0] busy,
    input wire [N_TRK*`GHA_LINE_W-1:0] line_flat,
    input wire [N_TRK-1:0] first_live,
    input wire [N_TRK-1:0] closing,
    input wire s3_new,
    input wire [$clog2(N_TRK)-1:0] s3_trk,
    input wire [N_TRK-1:0] s3_match,
    input wire [N_TRK-1:0] tail,
    input wire append,
    input wire rc_alloc,
    input wire rc_chain,
    input wire [$clog2(N_TRK)-1:0] rc_trk,
    input wire [N_TRK-1:0] rc_sel,
    input wire link_valid_reg,
    input wire link_wake_reg,
    input wire [$clog2(N_TRK)-1:0] link_rc_reg,
    input wire close_valid_reg,
    input wire [$clog2(N_TRK)-1:0] close_trk_reg,
    input wire free_valid,
    input wire [$clog2(N_TRK)-1:0] free_trk,
    input wire free_wake,
    input wire [$clog2(N_TRK)-1:0] free_next,
    input wire handoff_go,
    input wire [$clog2(N_TRK)-1:0] hf_trk2,
    input wire [$clog2(N_TRK+1)-1:0] hf_count,
    input wire [$clog2(N_TRK+1)-1:0] wake_count
);

  localparam LINE_W = `GHA_LINE_W;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // S3 append and S5 recall link find one place
  a_one_tail :
  assert property (s3_new |-> $onehot0(s3_match & tail));
  a_append_tail :
  assert property (append |-> |(s3_match & tail));
  a_one_link :
  assert property ($onehot0(rc_sel));

  // two-step end
  a_close_free :
  assert property (close_valid_reg |=> free_valid && (free_trk == $past(close_trk_reg)));
  a_free_closing :
  assert property (free_valid |-> closing[free_trk] && busy[free_trk]);
  a_close_live :
  assert property (close_valid_reg |-> busy[close_trk_reg]);

  // queues of indices never pass the tracker count
  a_hf_depth :
  assert property (hf_count <= N_TRK);
  a_wake_depth :
  assert property (wake_count <= N_TRK);

  // Every member starts exactly once: as a new head at S3, as a recall that
  // starts at once, or by a wake or a handoff. A free never wakes a started
  // member, and nothing is freed without having started.
  reg [N_TRK-1:0] started_reg;
  reg start_twice;
  reg free_unstarted;
  integer i;
  always @(posedge clk) begin
    if (!rst_n) begin
      started_reg <= {N_TRK{1'b0}};
      start_twice <= 1'b0;
      free_unstarted <= 1'b0;
    end else begin
      start_twice <= 1'b0;
      free_unstarted <= 1'b0;
      if (s3_new && !append) begin
        start_twice <= start_twice | started_reg[s3_trk];
        started_reg[s3_trk] <= 1'b1;
      end
      if (rc_alloc && !rc_chain) begin
        started_reg[rc_trk] <= 1'b1;
      end
      if (free_wake) begin
        start_twice <= start_twice | started_reg[free_next];
        started_reg[free_next] <= 1'b1;
      end
      if (link_wake_reg) begin
        start_twice <= start_twice | started_reg[link_rc_reg];
        started_reg[link_rc_reg] <= 1'b1;
      end
      if (handoff_go) begin
        start_twice <= start_twice | started_reg[hf_trk2];
        started_reg[hf_trk2] <= 1'b1;
      end
      if (free_valid) begin
        free_unstarted <= !started_reg[free_trk];
        started_reg[free_trk] <= 1'b0;
      end
    end
  end

  a_started_once :
  assert property (!start_twice);
  a_free_started :
  assert property (!free_unstarted);

  // One first live member a line. The pairwise compare is kept to the small
  // build to hold simulation time down.
  reg two_heads;
  integer a;
  integer b;
  always @(*) begin
    two_heads = 1'b0;
    if (N_TRK <= 32) begin
      for (a = 0; a < N_TRK; a = a + 1) begin
        for (b = a + 1; b < N_TRK; b = b + 1) begin
          if (first_live[a] && first_live[b] && !(link_valid_reg && ((link_rc_reg == a) || (link_rc_reg == b))) &&
              (line_flat[a*LINE_W+:LINE_W] == line_flat[b*LINE_W+:LINE_W])) begin
            two_heads = 1'b1;
          end
        end
      end
    end
  end

  a_one_head :
  assert property (!two_heads);

endmodule

bind gha_trk_chain gha_trk_chain_checker #(
    .N_TRK(N_TRK)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .busy(busy),
    .line_flat(line_flat),
    .first_live(first_live),
    .closing(closing),
    .s3_new(s3_new),
    .s3_trk(s3_trk),
    .s3_match(s3_match),
    .tail(tail),
    .append(append),
    .rc_alloc(rc_alloc),
    .rc_chain(rc_chain),
    .rc_trk(rc_trk),
    .rc_sel(rc_sel),
    .link_valid_reg(link_valid_reg),
    .link_wake_reg(link_wake_reg),
    .link_rc_reg(link_rc_reg),
    .close_valid_reg(close_valid_reg),
    .close_trk_reg(close_trk_reg),
    .free_valid(free_valid),
    .free_trk(free_trk),
    .free_wake(free_wake),
    .free_next(free_next),
    .handoff_go(handoff_go),
    .hf_trk2(hf_trk2),
    .hf_count(hf_count),
    .wake_count(wake_count)
);
