// Activity monitor binds, simulation only.

bind sal_reg sal_reg_activity #(
    .WIDTH(WIDTH)
) u_activity (
    .clk(clk),
    .en (en)
);

bind sal_reg_nr sal_reg_activity #(
    .WIDTH(WIDTH)
) u_activity (
    .clk(clk),
    .en (en)
);

bind sal_ram_1p sal_ram_activity #(
    .PORTS(1)
) u_activity (
    .clk   (clk),
    .access(req)
);

bind sal_ram_2p sal_ram_activity #(
    .PORTS(2)
) u_activity (
    .clk   (clk),
    .access({wr_en, rd_en})
);

bind sal_timebase sal_cycle_activity u_activity (.clk(clk));
