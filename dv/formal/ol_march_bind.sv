// Formal checker of the March engine, bound into the top-level simulation at the build's size

bind ol_march ol_march_check #(
    .NUM_MEMS   (NUM_MEMS),
    .INDEX_LIMIT(1 << ol_pkg::MAX_ADDR_W)
) u_formal_check (
    .credit_count_i(credit_q[NUM_MEMS-1:0]),
    .*
);
