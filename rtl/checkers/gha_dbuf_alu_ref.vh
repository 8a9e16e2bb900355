// Reference results of the atomic ALU, read by its proof and its checker

// Whole-beat shifts and masks, with the sign of a min or max handled by
// flipping the top bit of the field. There is no include guard because every
// module that reads this file needs its own copy of the functions.

// byte lanes of the field
function automatic [255:0] gha_dbuf_alu_lanes;
  input [`GHA_ATSIZE_W-1:0] size;
  input [4:0] offset;
  reg [8:0] field_bits;
  begin
    field_bits = {6'd1 << size, 3'b000};
    gha_dbuf_alu_lanes = ((256'd1 << field_bits) - 256'd1) << {offset, 3'b000};
  end
endfunction

// beat after the operation
function automatic [255:0] gha_dbuf_alu_new_beat;
  input [`GHA_REQ_OP_W-1:0] opcode;
  input [`GHA_ATOP_W-1:0] atomic_op;
  input [`GHA_ATSIZE_W-1:0] size;
  input [4:0] offset;
  input [255:0] old_beat;
  input [255:0] operand;
  input keep;
  reg [5:0] bytes;
  reg [8:0] field_bits;
  reg [255:0] field_mask;
  reg [255:0] lanes;
  reg [255:0] top_bit;
  reg [255:0] v;
  reg [255:0] d;
  reg [255:0] w;
  reg [255:0] r;
  reg v_above_d;
  reg v_above_d_signed;
  begin
    bytes = 6'd1 << size;
    field_bits = {bytes, 3'b000};
    field_mask = (256'd1 << field_bits) - 256'd1;
    top_bit = 256'd1 << (field_bits - 9'd1);
    v = (old_beat >> {offset, 3'b000}) & field_mask;
    d = (operand >> {offset, 3'b000}) & field_mask;
    w = (operand >> {offset ^ bytes[4:0], 3'b000}) & field_mask;
    v_above_d = v > d;
    v_above_d_signed = (v ^ top_bit) > (d ^ top_bit);

    if (opcode == `GHA_REQ_ATOMIC_SWAP) r = d;
    else if (opcode == `GHA_REQ_ATOMIC_COMPARE) r = (v == d) ? w : v;
    else begin
      case (atomic_op)
        `GHA_ATOP_ADD: r = (v + d) & field_mask;
        `GHA_ATOP_CLR: r = v & ~d;
        `GHA_ATOP_EOR: r = v ^ d;
        `GHA_ATOP_SET: r = v | d;
        `GHA_ATOP_SMAX: r = v_above_d_signed ? v : d;
        `GHA_ATOP_SMIN: r = v_above_d_signed ? d : v;
        `GHA_ATOP_UMAX: r = v_above_d ? v : d;
        default: r = v_above_d ? d : v;
      endcase
    end

    lanes = gha_dbuf_alu_lanes(size, offset);
    if (keep) gha_dbuf_alu_new_beat = old_beat;
    else gha_dbuf_alu_new_beat = (old_beat & ~lanes) | (r << {offset, 3'b000});
  end
endfunction
