// Execution of far atomics
//
// An atomic is sent to the data buffer's ALU once its operand, both memory read beats, every
// snoop answer and its final entry write are in. The pick takes the lowest such tracker, and a
// cycle later we look up its chain successor: a well-formed atomic there takes the new line in its
// own slot (a pass), otherwise the head writes the line to memory. The command holds until the
// data buffer takes it, and the pass starts the successor in that cycle.
`include "gha_defs.vh"

module gha_trk_atomic #(
    parameter N_TRK = 128
) (
    input wire clk,
    input wire rst_n,

    // entries
    input wire [N_TRK-1:0] atomic_live,
    input wire [N_TRK-1:0] atomic_inputs_in,
    input wire [N_TRK-1:0] final_pend,
    input wire [N_TRK*`GHA_REQ_OP_W-1:0] opcode_flat,
    input wire [N_TRK*`GHA_ATOP_W-1:0] atomic_op_flat,
    input wire [N_TRK*`GHA_ATSIZE_W-1:0] atomic_size_flat,
    input wire [N_TRK*`GHA_OFFSET_W-1:0] atomic_offset_flat,
    input wire [N_TRK-1:0] has_next,
    input wire [N_TRK*$clog2(N_TRK)-1:0] next_flat,
    input wire free_valid,
    input wire [$clog2(N_TRK)-1:0] free_trk,

    // command to the data buffer
    output reg exec_valid,
    output reg [$clog2(N_TRK)-1:0] exec_trk,
    output reg [`GHA_REQ_OP_W-1:0] exec_opcode,
    output reg [`GHA_ATOP_W-1:0] exec_atomic_op,
    output reg [`GHA_ATSIZE_W-1:0] exec_size,
    output reg [`GHA_OFFSET_W-1:0] exec_offset,
    output reg exec_pass,
    output reg [$clog2(N_TRK)-1:0] exec_pass_trk,
    input wire exec_ready,

    // line passed, in the cycle the command is taken
    output wire pass_go,
    output wire [$clog2(N_TRK)-1:0] pass_from,
    output wire [$clog2(N_TRK)-1:0] pass_to,

    // result written
    input wire exec_done_valid,
    input wire [$clog2(N_TRK)-1:0] exec_done_trk,
    output wire [N_TRK-1:0] exec_done,
    output wire [N_TRK-1:0] exec_started,

    output wire evt_atomic_exec,
    output wire evt_line_pass
);

  localparam TRK_W = $clog2(N_TRK);
  localparam OP_W = `GHA_REQ_OP_W;
  localparam ATOP_W = `GHA_ATOP_W;
  localparam ATSIZE_W = `GHA_ATSIZE_W;
  localparam OFFSET_W = `GHA_OFFSET_W;

  reg [N_TRK-1:0] started_reg;
  reg [N_TRK-1:0] done_reg;
  reg evt_exec_reg;
  reg evt_pass_reg;

  wire pick_valid;
  wire [N_TRK-1:0] pick_onehot;
  wire [TRK_W-1:0] pick_index;
  // verilator lint_off UNUSEDSIGNAL
  wire [N_TRK-1:0] pick_above;
  // verilator lint_on UNUSEDSIGNAL

  gha_trk_pick #(
      .N(N_TRK)
  ) u_pick (
      .req(atomic_live & atomic_inputs_in & ~final_pend & ~started_reg),
      .valid(pick_valid),
      .onehot(pick_onehot),
      .above(pick_above),
      .index(pick_index)
  );

  // pick, successor lookup, command
  reg look_valid_reg;
  reg [TRK_W-1:0] look_trk_reg;

  wire cmd_load = !exec_valid || exec_ready;
  wire look_load = !look_valid_reg || cmd_load;
  wire take = look_load && pick_valid;
  wire [TRK_W-1:0] look_next = next_flat[look_trk_reg*TRK_W+:TRK_W];
  wire look_pass = has_next[look_trk_reg] && atomic_live[look_next] && !started_reg[look_next];

  wire [N_TRK-1:0] free_onehot = free_valid ? ({{(N_TRK - 1) {1'b0}}, 1'b1} << free_trk) :
      {N_TRK{1'b0}};
  wire [N_TRK-1:0] done_onehot = exec_done_valid ?
      ({{(N_TRK - 1) {1'b0}}, 1'b1} << exec_done_trk) : {N_TRK{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      started_reg <= {N_TRK{1'b0}};
      done_reg <= {N_TRK{1'b0}};
      look_valid_reg <= 1'b0;
      look_trk_reg <= {TRK_W{1'b0}};
      exec_valid <= 1'b0;
      exec_trk <= {TRK_W{1'b0}};
      exec_pass <= 1'b0;
      exec_pass_trk <= {TRK_W{1'b0}};
      evt_exec_reg <= 1'b0;
      evt_pass_reg <= 1'b0;
    end else begin
      evt_exec_reg <= exec_valid && exec_ready;
      evt_pass_reg <= pass_go;
      started_reg <= (started_reg | (take ? pick_onehot : {N_TRK{1'b0}})) & ~free_onehot;
      done_reg <= (done_reg | done_onehot) & ~free_onehot;
      if (look_load) begin
        look_valid_reg <= pick_valid;
        look_trk_reg   <= pick_index;
      end
      if (cmd_load) begin
        exec_valid <= look_valid_reg;
        exec_trk <= look_trk_reg;
        exec_pass <= look_valid_reg && look_pass;
        exec_pass_trk <= look_next;
      end
    end
  end

  // command fields
  always @(posedge clk) begin
    if (cmd_load && look_valid_reg) begin
      exec_opcode <= opcode_flat[look_trk_reg*OP_W+:OP_W];
      exec_atomic_op <= atomic_op_flat[look_trk_reg*ATOP_W+:ATOP_W];
      exec_size <= atomic_size_flat[look_trk_reg*ATSIZE_W+:ATSIZE_W];
      exec_offset <= atomic_offset_flat[look_trk_reg*OFFSET_W+:OFFSET_W];
    end
  end

  assign pass_go = exec_valid && exec_ready && exec_pass;
  assign pass_from = exec_trk;
  assign pass_to = exec_pass_trk;
  assign exec_done = done_reg;
  assign exec_started = started_reg;

  // both counted from flops, in the cycle after the command was taken
  assign evt_atomic_exec = evt_exec_reg;
  assign evt_line_pass = evt_pass_reg;

endmodule
