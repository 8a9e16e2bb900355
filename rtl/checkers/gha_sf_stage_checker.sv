// Bound assertions for the snoop filter stages S2 to S6

module gha_sf_stage_checker #(
    parameter SF_SETS = 4096
) (
    input wire clk,
    input wire rst_n,
    input wire sweep_done,
    input wire [3:0] grants,
    input wire s2_valid,
    input wire [$clog2(SF_SETS)-1:0] s2_set,
    input wire s4_valid,
    input wire [$clog2(SF_SETS)-1:0] s4_set,
    input wire s5_valid,
    input wire [$clog2(SF_SETS)-1:0] s5_set
);

  localparam SET_W = $clog2(SF_SETS);
  localparam STAGES = 5;

  // S3 follows S2, S6 follows S5, and every op at S5 counts as writing at S6
  logic s3_valid;
  logic [SET_W-1:0] s3_set;
  logic s6_valid;
  logic [SET_W-1:0] s6_set;
  logic issued_in_sweep;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s3_valid <= 1'b0;
      s6_valid <= 1'b0;
      issued_in_sweep <= 1'b0;
    end else begin
      s3_valid <= s2_valid;
      s6_valid <= s5_valid;
      issued_in_sweep <= (|grants) && !sweep_done;
    end
    s3_set <= s2_set;
    s6_set <= s5_set;
  end

  wire [STAGES-1:0] stage_valid = {s6_valid, s5_valid, s4_valid, s3_valid, s2_valid};
  wire [STAGES*SET_W-1:0] stage_set = {s6_set, s5_set, s4_set, s3_set, s2_set};

  for (genvar first = 0; first < STAGES; first++) begin : g_first
    for (genvar second = first + 1; second < STAGES; second++) begin : g_second
      a_stage_sets_apart :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(stage_valid[first] && stage_valid[second] &&
            stage_set[first*SET_W+:SET_W] == stage_set[second*SET_W+:SET_W]));
    end
  end

  a_stage_port_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(s2_valid && s6_valid && s2_set[1:0] == s6_set[1:0]));

  a_stage_sweep_first :
  assert property (@(posedge clk) disable iff (!rst_n) !issued_in_sweep);

endmodule

bind gha_sf gha_sf_stage_checker #(
    .SF_SETS(SF_SETS)
) u_stage_checker (
    .clk(clk),
    .rst_n(rst_n),
    .sweep_done(sweep_done),
    .grants({new_grant, bi_grant, wake_grant, hf_grant}),
    .s2_valid(s2_valid),
    .s2_set(s2_set),
    .s4_valid(s4_valid),
    .s4_set(s4_set),
    .s5_valid(s5_valid),
    .s5_set(s5_set)
);
