bind bnt_snp bnt_snp_props #(
    .NTRK(NTRK)
) u_props (
    .*,
    .i_data_bit('0)
);
