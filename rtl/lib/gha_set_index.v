// Snoop filter set index: low line bits XOR-folded with the tag
`include "gha_defs.vh"

module gha_set_index #(
    parameter SF_SETS = 4096
) (
    input wire [`GHA_LINE_W-1:0] line,
    output wire [$clog2(SF_SETS)-1:0] set,
    output wire [`GHA_LINE_W-$clog2(SF_SETS)-1:0] tag,
    input wire [$clog2(SF_SETS)-1:0] rebuild_set,
    input wire [`GHA_LINE_W-$clog2(SF_SETS)-1:0] rebuild_tag,
    output wire [`GHA_LINE_W-1:0] rebuild_line
);

  localparam SET_W = $clog2(SF_SETS);
  localparam TAG_W = `GHA_LINE_W - SET_W;
  localparam CHUNKS = (TAG_W + SET_W - 1) / SET_W;
  localparam PAD_W = CHUNKS * SET_W;

  wire [PAD_W-1:0] tag_padded = {{(PAD_W - TAG_W) {1'b0}}, line[`GHA_LINE_W-1:SET_W]};
  wire [PAD_W-1:0] rebuild_padded = {{(PAD_W - TAG_W) {1'b0}}, rebuild_tag};

  // fold both tags into SET_W bits
  reg [SET_W-1:0] fold;
  reg [SET_W-1:0] rebuild_fold;
  integer chunk;
  always @(*) begin
    fold = {SET_W{1'b0}};
    rebuild_fold = {SET_W{1'b0}};
    for (chunk = 0; chunk < CHUNKS; chunk = chunk + 1) begin
      fold = fold ^ tag_padded[chunk*SET_W+:SET_W];
      rebuild_fold = rebuild_fold ^ rebuild_padded[chunk*SET_W+:SET_W];
    end
  end

  assign tag = line[`GHA_LINE_W-1:SET_W];
  assign set = line[SET_W-1:0] ^ fold;
  assign rebuild_line = {rebuild_tag, rebuild_set ^ rebuild_fold};

endmodule
