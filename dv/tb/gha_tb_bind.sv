// Shadow copies of the RAM wrappers for the inclusion check
bind gha_ram_sp gha_tb_ram_shadow #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_shadow (
    .clk(clk),
    .ce(ce),
    .we(we),
    .addr(addr),
    .wdata(wdata)
);
