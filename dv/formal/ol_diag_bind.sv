// Formal checker of the fail FIFO, bound into the top-level simulation

bind ol_diag ol_diag_check #(
    .NUM_MEMS(NUM_MEMS)
) u_formal_check (
    .track_i(1'b1),
    .*
);
