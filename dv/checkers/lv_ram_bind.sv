// RAM wrapper checker attachments

bind lv_ram_sp lv_ram_checker #(
    .DEPTH(DEPTH)
) u_ram_checker (
    .clk(clk),
    .re(ce && !we),
    .we(ce && we),
    .raddr(addr),
    .waddr(addr)
);

bind lv_ram_1r1w lv_ram_checker #(
    .DEPTH(DEPTH)
) u_ram_checker (
    .clk(clk),
    .re(re),
    .we(we),
    .raddr(raddr),
    .waddr(waddr)
);
