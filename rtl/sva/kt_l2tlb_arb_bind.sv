// Checks on the L2 arbiter
bind kt_l2tlb_arb kt_l2tlb_arb_sva arb_checks (
    .clk(clk),
    .rst_n(rst_n),
    .lookup_valid(lookup_valid),
    .lookup_prefetch(lookup_prefetch),
    .install_valid(install_valid),
    .inv_valid(inv_valid),
    .prefetch_waiting(prefetch_waiting),
    .grant_lookup(grant_lookup),
    .grant_install(grant_install),
    .grant_inv(grant_inv)
);
