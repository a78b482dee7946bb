// Checkers on the RAM wrappers
bind eb_ram_1r1w eb_ram_1r1w_checker #(
    .DEPTH     (DEPTH),
    .ADDR_WIDTH(ADDR_WIDTH)
) u_ram_1r1w_checker (
    .clk    (clk),
    .wr_en  (wr_en),
    .wr_addr(wr_addr),
    .rd_en  (rd_en),
    .rd_addr(rd_addr)
);
