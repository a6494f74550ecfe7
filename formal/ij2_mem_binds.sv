// Proof properties bound into the memory master

bind ij2_mem ij2_mem_sva #(
    .NCLIENT        (NCLIENT),
    .MAX_OUTSTANDING(MAX_OUTSTANDING)
) u_fv_mem (
    .*,
    .ar_grant(u_rd.u_req.grant),
    .aw_grant(u_wr.u_req.grant)
);
