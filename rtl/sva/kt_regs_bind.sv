// Checker binding for kt_regs
bind kt_regs kt_regs_sva u_regs_sva (
    .clk(clk),
    .rst_n(rst_n),
    .psel(apb.psel),
    .penable(apb.penable),
    .pwrite(apb.pwrite),
    .paddr(apb.paddr),
    .pwdata(apb.pwdata),
    .pstrb(apb.pstrb),
    .pprot(apb.pprot),
    .pready(apb.pready),
    .prdata(apb.prdata),
    .pslverr(apb.pslverr)
);
