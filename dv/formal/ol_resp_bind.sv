// Formal checker of the comparator, bound into the top-level simulation

bind ol_resp ol_resp_check #(
    .MEM_INDEX(MEM_INDEX),
    .GEOM     (GEOM)
) u_formal_check (
    .queue_count_i(queue_count),
    .track_i      (1'b1),
    .*
);
