bind bnt_ord bnt_ord_props #(
    .NTRK    (NTRK),
    .NCHAIN  (NCHAIN),
    .CQD     (CQD),
    .PROGRESS(1'b1)
) u_props (
    .*,
    .i_take_idx('0)
);
