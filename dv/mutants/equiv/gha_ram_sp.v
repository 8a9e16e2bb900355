// Single-port RAM of the equivalence proofs, whose read data both copies share
module gha_ram_sp #(
    parameter DEPTH = 1024,
    parameter WIDTH = 959
) (
    input wire clk,
    input wire ce,
    input wire we,
    input wire [$clog2(DEPTH)-1:0] addr,
    input wire [WIDTH-1:0] wdata,
    output wire [WIDTH-1:0] rdata
);
  wire [WIDTH-1:0] shared_rdata;
  wire seen_ce = ce;
  wire seen_we = ce && we;
  wire [$clog2(DEPTH)-1:0] seen_addr = ce ? addr : {$clog2(DEPTH) {1'b0}};
  wire [WIDTH-1:0] seen_wdata = (ce && we) ? wdata : {WIDTH{1'b0}};
  assign rdata = shared_rdata;
endmodule
