// Checker binding for kt_ctx
bind kt_ctx kt_ctx_sva u_ctx_sva (
    .clk(clk),
    .rst_n(rst_n),
    .req_valid(desc.req_valid),
    .req_ready(desc.req_ready),
    .req(desc.req),
    .rsp_valid(desc.rsp_valid),
    .rsp(desc.rsp),
    .miss_ready(miss_ready),
    .fill_valid(desc_fill_valid),
    .fill(desc_fill),
    .install(install_here),
    .slot_valid(valid_q),
    .slot_sid(sid_q),
    .slot_loaded(loaded_q),
    .busy(inv.busy),
    .replace(desc.rsp_valid && fill_d.install && evict),
    .refuse(deny_take)
);
