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
    .pslverr(apb.pslverr),
    .overflow_set(fq.overflow_set),
    .write_error_set(fq.write_error_set),
    .overflow(fq_overflow_q),
    .write_error(fq_write_error_q)
);
