// APB4 master with read and write tasks
`include "gha_defs.vh"

module gha_tb_apb_master (
    input logic clk,
    input logic rst_n,
    output logic psel,
    output logic penable,
    output logic pwrite,
    output logic [`GHA_APB_ADDR_W-1:0] paddr,
    output logic [31:0] pwdata,
    output logic [3:0] pstrb,
    output logic [2:0] pprot,
    input logic [31:0] prdata,
    input logic pready,
    input logic pslverr
);
  import gha_tb_pkg::*;

  int timeout = 5000;
  // cycles the last access waited in its access phase
  int last_wait;
  // byte strobes of the next writes
  logic [3:0] write_strobe = 4'hf;

  initial begin
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
  end

  task automatic access(input bit write, input logic [`GHA_APB_ADDR_W-1:0] addr, input logic [31:0] wdata,
                        output logic [31:0] rdata, output bit slverr);
    int waited;
    @(posedge clk);
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= write;
    paddr <= addr;
    pwdata <= write ? wdata : 32'h0;
    pstrb <= write ? write_strobe : 4'h0;
    pprot <= 3'b000;
    @(posedge clk);
    penable <= 1'b1;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (!(pready === 1'b1) && waited < timeout);
    last_wait = waited - 1;
    if (pready !== 1'b1) tb_error($sformatf("APB access to %h got no PREADY in %0d cycles", addr, timeout));
    rdata = prdata;
    slverr = (pslverr === 1'b1);
    psel <= 1'b0;
    penable <= 1'b0;
  endtask

  task automatic write(input logic [`GHA_APB_ADDR_W-1:0] addr, input logic [31:0] wdata);
    logic [31:0] unused;
    bit slverr;
    access(1, addr, wdata, unused, slverr);
    if (slverr) tb_error($sformatf("APB write to %h answered PSLVERR", addr));
  endtask

  task automatic read(input logic [`GHA_APB_ADDR_W-1:0] addr, output logic [31:0] rdata);
    bit slverr;
    access(0, addr, 32'h0, rdata, slverr);
    if (slverr) tb_error($sformatf("APB read of %h answered PSLVERR", addr));
  endtask

endmodule
