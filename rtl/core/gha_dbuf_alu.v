// Atomic ALU of the data buffer
`include "gha_defs.vh"

// Three stages run one atomic on one beat. Align pulls the old field, the
// operand and, for a compare, the swap value down to bit 0 and extends them to
// the operation's width, operate does the add, compare or logic op, and insert
// shifts the result back to its lanes and merges it into the old beat. The old
// beat can be taken from our own insert register, so atomics to one line follow
// each other every third cycle.
module gha_dbuf_alu #(
    parameter TAG_W = 7
) (
    input wire clk,
    input wire rst_n,

    input wire s_valid,
    input wire [`GHA_REQ_OP_W-1:0] s_opcode,
    input wire [`GHA_ATOP_W-1:0] s_atomic_op,
    input wire [`GHA_ATSIZE_W-1:0] s_size,
    input wire [4:0] s_offset,
    input wire [255:0] s_old_beat,
    input wire s_old_forward,
    input wire [255:0] s_operand,
    input wire s_keep,
    input wire [TAG_W-1:0] s_tag,

    output wire m_valid,
    output wire [TAG_W-1:0] m_tag,
    output wire [255:0] m_new_beat,
    output wire [255:0] m_old_value
);

  localparam DATA_W = 256;
  localparam BE_W = DATA_W / 8;
  localparam FIELD_W = 128;
  localparam WORD_W = 64;
  localparam HALF_W = WORD_W / 2;
  localparam FN_W = 3;

  // operations after decode
  localparam [FN_W-1:0] FN_ADD = 3'd0;
  localparam [FN_W-1:0] FN_CLR = 3'd1;
  localparam [FN_W-1:0] FN_EOR = 3'd2;
  localparam [FN_W-1:0] FN_SET = 3'd3;
  localparam [FN_W-1:0] FN_MAX = 3'd4;
  localparam [FN_W-1:0] FN_MIN = 3'd5;
  localparam [FN_W-1:0] FN_SWAP = 3'd6;
  localparam [FN_W-1:0] FN_COMPARE = 3'd7;

  // decode
  reg [FN_W-1:0] fn;
  wire arith_op = (s_opcode == `GHA_REQ_ATOMIC_STORE) || (s_opcode == `GHA_REQ_ATOMIC_LOAD);
  wire signed_op = arith_op && ((s_atomic_op == `GHA_ATOP_SMAX) || (s_atomic_op == `GHA_ATOP_SMIN));

  always @(*) begin
    case (s_opcode)
      `GHA_REQ_ATOMIC_SWAP: fn = FN_SWAP;
      `GHA_REQ_ATOMIC_COMPARE: fn = FN_COMPARE;
      default: begin
        case (s_atomic_op)
          `GHA_ATOP_ADD: fn = FN_ADD;
          `GHA_ATOP_CLR: fn = FN_CLR;
          `GHA_ATOP_EOR: fn = FN_EOR;
          `GHA_ATOP_SET: fn = FN_SET;
          `GHA_ATOP_SMAX, `GHA_ATOP_UMAX: fn = FN_MAX;
          default: fn = FN_MIN;
        endcase
      end
    endcase
  end

  // field masks by size
  reg [FIELD_W-1:0] field_mask;
  reg [BE_W-1:0] size_lanes;
  reg [4:0] half_offset;

  always @(*) begin
    case (s_size)
      `GHA_ATSIZE_1: begin
        field_mask  = {{(FIELD_W - 8) {1'b0}}, {8{1'b1}}};
        size_lanes  = {{(BE_W - 1) {1'b0}}, 1'b1};
        half_offset = 5'd1;
      end
      `GHA_ATSIZE_2: begin
        field_mask  = {{(FIELD_W - 16) {1'b0}}, {16{1'b1}}};
        size_lanes  = {{(BE_W - 2) {1'b0}}, 2'b11};
        half_offset = 5'd2;
      end
      `GHA_ATSIZE_4: begin
        field_mask  = {{(FIELD_W - 32) {1'b0}}, {32{1'b1}}};
        size_lanes  = {{(BE_W - 4) {1'b0}}, 4'hf};
        half_offset = 5'd4;
      end
      `GHA_ATSIZE_8: begin
        field_mask  = {{(FIELD_W - 64) {1'b0}}, {64{1'b1}}};
        size_lanes  = {{(BE_W - 8) {1'b0}}, 8'hff};
        half_offset = 5'd8;
      end
      default: begin
        field_mask  = {FIELD_W{1'b1}};
        size_lanes  = {{(BE_W - 16) {1'b0}}, 16'hffff};
        half_offset = 5'd16;
      end
    endcase
  end

  // align
  wire [DATA_W-1:0] old_beat = s_old_forward ? m_new_beat : s_old_beat;
  wire [DATA_W-1:0] old_down = old_beat >> {s_offset, 3'b000};
  wire [DATA_W-1:0] operand_down = s_operand >> {s_offset, 3'b000};
  wire [DATA_W-1:0] swap_down = s_operand >> {s_offset ^ half_offset, 3'b000};
  wire [FIELD_W-1:0] old_field = old_down[FIELD_W-1:0] & field_mask;
  wire [FIELD_W-1:0] operand_field = operand_down[FIELD_W-1:0] & field_mask;

  // Only SMAX and SMIN extend the sign, so one 65-bit signed compare serves
  // both the signed and the unsigned min and max.
  wire [FIELD_W-1:0] sign_bits = ~field_mask & {FIELD_W{signed_op}};
  wire old_sign = |(old_field & ~(field_mask >> 1));
  wire operand_sign = |(operand_field & ~(field_mask >> 1));

  reg align_valid_reg;
  reg [TAG_W-1:0] align_tag_reg;
  reg [FN_W-1:0] align_fn_reg;
  reg align_keep_reg;
  reg [4:0] align_offset_reg;
  reg [BE_W-1:0] align_lanes_reg;
  reg [DATA_W-1:0] align_old_reg;
  reg [FIELD_W-1:0] align_old_field_reg;
  reg [FIELD_W-1:0] align_operand_field_reg;
  reg [FIELD_W-1:0] align_swap_field_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      align_valid_reg <= 1'b0;
    end else begin
      align_valid_reg <= s_valid;
    end
  end

  always @(posedge clk) begin
    if (s_valid) begin
      align_tag_reg <= s_tag;
      align_fn_reg <= fn;
      align_keep_reg <= s_keep;
      align_offset_reg <= s_offset;
      align_lanes_reg <= size_lanes << s_offset;
      align_old_reg <= old_beat;
      align_old_field_reg <= old_field | (sign_bits & {FIELD_W{old_sign}});
      align_operand_field_reg <= operand_field | (sign_bits & {FIELD_W{operand_sign}});
      align_swap_field_reg <= swap_down[FIELD_W-1:0];
    end
  end

  // operate
  wire [WORD_W-1:0] value = align_old_field_reg[WORD_W-1:0];
  wire [WORD_W-1:0] operand = align_operand_field_reg[WORD_W-1:0];
  wire [HALF_W-1:0] value_low = value[HALF_W-1:0];
  wire [HALF_W-1:0] value_high = value[WORD_W-1:HALF_W];
  wire [HALF_W-1:0] operand_low = operand[HALF_W-1:0];
  wire [HALF_W-1:0] operand_high = operand[WORD_W-1:HALF_W];

  // The synthesis builds a + as a ripple chain of full adders whenever its
  // estimate lets it, and 32 of them take most of the cycle. The sum therefore
  // comes from a Kogge-Stone carry tree written out in gates, six levels deep.
  localparam LEVELS = 6;
  wire [(LEVELS+1)*WORD_W-1:0] group_generate;
  wire [LEVELS*WORD_W-1:0] group_propagate;

  assign group_generate[WORD_W-1:0]  = value & operand;
  assign group_propagate[WORD_W-1:0] = value ^ operand;

  genvar level;
  generate
    for (level = 0; level < LEVELS; level = level + 1) begin : g_carry_tree
      localparam SPAN = 1 << level;
      wire [WORD_W-1:0] generate_in = group_generate[level*WORD_W+:WORD_W];
      wire [WORD_W-1:0] propagate_in = group_propagate[level*WORD_W+:WORD_W];
      wire [WORD_W-1:0] generate_below = {generate_in[WORD_W-SPAN-1:0], {SPAN{1'b0}}};

      assign group_generate[(level+1)*WORD_W+:WORD_W] = generate_in | (propagate_in & generate_below);

      if (level < LEVELS - 1) begin : g_propagate
        wire [WORD_W-1:0] propagate_below = {propagate_in[WORD_W-SPAN-1:0], {SPAN{1'b1}}};
        assign group_propagate[(level+1)*WORD_W+:WORD_W] = propagate_in & propagate_below;
      end
    end
  endgenerate

  wire [WORD_W-1:0] carry_out = group_generate[LEVELS*WORD_W+:WORD_W];
  wire [WORD_W-1:0] sum = group_propagate[WORD_W-1:0] ^ {carry_out[WORD_W-2:0], 1'b0};

  // The compare is split into 32-bit halves, joined at the start of insert.
  wire less_low = value_low < operand_low;
  wire less_high = value_high < operand_high;
  wire equal_high = value_high == operand_high;
  wire equal = (align_old_field_reg == align_operand_field_reg);

  // Bit 64 holds the sign only for SMAX and SMIN. When the signs differ, the
  // negative value is the lower one.
  wire value_negative = align_old_field_reg[WORD_W];
  wire operand_negative = align_operand_field_reg[WORD_W];

  reg [FIELD_W-1:0] result;
  reg [FIELD_W-1:0] other_result;

  always @(*) begin
    result = align_old_field_reg;
    other_result = {{(FIELD_W - WORD_W) {1'b0}}, operand};
    case (align_fn_reg)
      FN_CLR: result[WORD_W-1:0] = value & ~operand;
      FN_EOR: result[WORD_W-1:0] = value ^ operand;
      FN_SET: result[WORD_W-1:0] = value | operand;
      FN_SWAP: result[WORD_W-1:0] = operand;
      FN_COMPARE: other_result = align_swap_field_reg;
      default: ;
    endcase
  end

  reg operate_valid_reg;
  reg [TAG_W-1:0] operate_tag_reg;
  reg operate_keep_reg;
  reg [4:0] operate_offset_reg;
  reg [BE_W-1:0] operate_lanes_reg;
  reg [DATA_W-1:0] operate_old_reg;
  reg [FIELD_W-1:0] operate_result_reg;
  reg [FIELD_W-1:0] operate_other_reg;
  reg operate_take_sum_reg;
  reg operate_take_max_reg;
  reg operate_take_min_reg;
  reg operate_take_equal_reg;
  reg [WORD_W-1:0] operate_sum_reg;
  reg operate_less_low_reg;
  reg operate_less_high_reg;
  reg operate_equal_high_reg;
  reg operate_signs_differ_reg;
  reg operate_value_negative_reg;
  reg operate_equal_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      operate_valid_reg <= 1'b0;
    end else begin
      operate_valid_reg <= align_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (align_valid_reg) begin
      operate_tag_reg <= align_tag_reg;
      operate_keep_reg <= align_keep_reg;
      operate_offset_reg <= align_offset_reg;
      operate_lanes_reg <= align_lanes_reg;
      operate_old_reg <= align_old_reg;
      operate_result_reg <= result;
      operate_other_reg <= other_result;
      operate_take_sum_reg <= (align_fn_reg == FN_ADD);
      operate_take_max_reg <= (align_fn_reg == FN_MAX);
      operate_take_min_reg <= (align_fn_reg == FN_MIN);
      operate_take_equal_reg <= (align_fn_reg == FN_COMPARE);
      operate_sum_reg <= sum;
      operate_less_low_reg <= less_low;
      operate_less_high_reg <= less_high;
      operate_equal_high_reg <= equal_high;
      operate_signs_differ_reg <= (value_negative != operand_negative);
      operate_value_negative_reg <= value_negative;
      operate_equal_reg <= equal;
    end
  end

  // insert
  wire [FIELD_W-1:0] sum_field = {{(FIELD_W - WORD_W) {1'b0}}, operate_sum_reg};
  wire less = operate_signs_differ_reg ? operate_value_negative_reg :
      operate_less_high_reg || (operate_equal_high_reg && operate_less_low_reg);
  wire take_other = (operate_take_max_reg && less) || (operate_take_min_reg && !less) ||
      (operate_take_equal_reg && operate_equal_reg);
  wire [FIELD_W-1:0] chosen = operate_take_sum_reg ? sum_field :
      take_other ? operate_other_reg : operate_result_reg;
  wire [DATA_W-1:0] placed = {{(DATA_W - FIELD_W) {1'b0}}, chosen} << {operate_offset_reg, 3'b000};
  reg [DATA_W-1:0] new_beat;
  reg [DATA_W-1:0] old_value;
  integer lane;

  always @(*) begin
    for (lane = 0; lane < BE_W; lane = lane + 1) begin
      new_beat[lane*8+:8] = (operate_lanes_reg[lane] && !operate_keep_reg) ?
          placed[lane*8+:8] : operate_old_reg[lane*8+:8];
      old_value[lane*8+:8] = operate_lanes_reg[lane] ? operate_old_reg[lane*8+:8] : 8'h00;
    end
  end

  // The new beat is held until the next result, since a forward may come any
  // time after it.
  reg insert_valid_reg;
  reg [TAG_W-1:0] insert_tag_reg;
  reg [DATA_W-1:0] insert_new_beat_reg;
  reg [DATA_W-1:0] insert_old_value_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      insert_valid_reg <= 1'b0;
    end else begin
      insert_valid_reg <= operate_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (operate_valid_reg) begin
      insert_tag_reg <= operate_tag_reg;
      insert_new_beat_reg <= new_beat;
      insert_old_value_reg <= old_value;
    end
  end

  // verilator lint_off UNUSEDSIGNAL
  // A field never reaches past 16 bytes, so the top of each shifted beat goes
  // unread, and the carry out of the top bit has no use.
  wire unused_ok = &{1'b0, old_down[DATA_W-1:FIELD_W], operand_down[DATA_W-1:FIELD_W],
      swap_down[DATA_W-1:FIELD_W], carry_out[WORD_W-1]};
  // verilator lint_on UNUSEDSIGNAL

  assign m_valid = insert_valid_reg;
  assign m_tag = insert_tag_reg;
  assign m_new_beat = insert_new_beat_reg;
  assign m_old_value = insert_old_value_reg;

endmodule
