// Formal checker of the logic BIST compactor, bound into the simulation at the build's size

bind ol_lbist_compact ol_lbist_compact_check #(
    .CHAINS  (CHAINS),
    .CHANNELS(CHANNELS)
) u_formal_check (
    .*
);
