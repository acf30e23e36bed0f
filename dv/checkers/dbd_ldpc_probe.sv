// Internal signals of dbd_ldpc that the ldpc benches count and place their accesses against.
module dbd_ldpc_probe (
    input logic fe_re,
    input logic fe_gnt,
    input logic raw_stall,
    input logic fetch_empty
);

  // No assertion here. The benches read these ports, so the bind below is the only place that
  // names the signals inside ldpc.

endmodule

bind dbd_ldpc dbd_ldpc_probe u_ldpc_probe (
    .fe_re(fe_re),
    .fe_gnt(fe_gnt),
    .raw_stall(raw_stall),
    // the issue wants an edge and the prefetch queue has none
    .fetch_empty(dec_run & ~hd_valid & (u_issue.pass_upd | u_issue.pass_synd))
);
