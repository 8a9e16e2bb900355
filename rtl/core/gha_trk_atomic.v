// Execution of far atomics
//
// An atomic is sent to the data buffer's ALU once its operand, both memory read beats and every
// snoop answer it waits for are in. We pick the lowest such tracker, register the command with the
// operation's fields and keep a started flag, and the data buffer reports the result back by
// tracker index. Both flags are cleared when the tracker is freed.
`include "gha_defs.vh"

module gha_trk_atomic #(
    parameter N_TRK = 128
) (
    input wire clk,
    input wire rst_n,

    // entries
    input wire [N_TRK-1:0] atomic_live,
    input wire [N_TRK-1:0] atomic_inputs_in,
    input wire [N_TRK*`GHA_REQ_OP_W-1:0] opcode_flat,
    input wire [N_TRK*`GHA_ATOP_W-1:0] atomic_op_flat,
    input wire [N_TRK*`GHA_ATSIZE_W-1:0] atomic_size_flat,
    input wire [N_TRK*`GHA_OFFSET_W-1:0] atomic_offset_flat,
    input wire free_valid,
    input wire [$clog2(N_TRK)-1:0] free_trk,

    // command to the data buffer
    output reg exec_valid,
    output reg [$clog2(N_TRK)-1:0] exec_trk,
    output reg [`GHA_REQ_OP_W-1:0] exec_opcode,
    output reg [`GHA_ATOP_W-1:0] exec_atomic_op,
    output reg [`GHA_ATSIZE_W-1:0] exec_size,
    output reg [`GHA_OFFSET_W-1:0] exec_offset,
    input wire exec_ready,

    // result written
    input wire exec_done_valid,
    input wire [$clog2(N_TRK)-1:0] exec_done_trk,
    output wire [N_TRK-1:0] exec_done,

    output wire evt_atomic_exec
);

  localparam TRK_W = $clog2(N_TRK);
  localparam OP_W = `GHA_REQ_OP_W;
  localparam ATOP_W = `GHA_ATOP_W;
  localparam ATSIZE_W = `GHA_ATSIZE_W;
  localparam OFFSET_W = `GHA_OFFSET_W;

  reg [N_TRK-1:0] started_reg;
  reg [N_TRK-1:0] done_reg;
  reg evt_exec_reg;

  wire pick_valid;
  wire [N_TRK-1:0] pick_onehot;
  wire [TRK_W-1:0] pick_index;
  // verilator lint_off UNUSEDSIGNAL
  wire [N_TRK-1:0] pick_above;
  // verilator lint_on UNUSEDSIGNAL

  gha_trk_pick #(
      .N(N_TRK)
  ) u_pick (
      .req(atomic_live & atomic_inputs_in & ~started_reg),
      .valid(pick_valid),
      .onehot(pick_onehot),
      .above(pick_above),
      .index(pick_index)
  );

  wire load = !exec_valid || exec_ready;
  wire take = load && pick_valid;
  wire [N_TRK-1:0] free_onehot = free_valid ? ({{(N_TRK - 1) {1'b0}}, 1'b1} << free_trk) :
      {N_TRK{1'b0}};
  wire [N_TRK-1:0] done_onehot = exec_done_valid ?
      ({{(N_TRK - 1) {1'b0}}, 1'b1} << exec_done_trk) : {N_TRK{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      started_reg <= {N_TRK{1'b0}};
      done_reg <= {N_TRK{1'b0}};
      exec_valid <= 1'b0;
      exec_trk <= {TRK_W{1'b0}};
      evt_exec_reg <= 1'b0;
    end else begin
      evt_exec_reg <= exec_valid && exec_ready;
      started_reg <= (started_reg | (take ? pick_onehot : {N_TRK{1'b0}})) & ~free_onehot;
      done_reg <= (done_reg | done_onehot) & ~free_onehot;
      if (load) begin
        exec_valid <= pick_valid;
        exec_trk   <= pick_index;
      end
    end
  end

  // command fields
  always @(posedge clk) begin
    if (take) begin
      exec_opcode <= opcode_flat[pick_index*OP_W+:OP_W];
      exec_atomic_op <= atomic_op_flat[pick_index*ATOP_W+:ATOP_W];
      exec_size <= atomic_size_flat[pick_index*ATSIZE_W+:ATSIZE_W];
      exec_offset <= atomic_offset_flat[pick_index*OFFSET_W+:OFFSET_W];
    end
  end

  assign exec_done = done_reg;
  // counted from a flop, in the cycle after the command was taken
  assign evt_atomic_exec = evt_exec_reg;

endmodule
