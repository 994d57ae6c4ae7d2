// Formal checkers of the collar, bound into every simulation that holds one

bind ol_collar ol_collar_order_check #(
    .MEM_INDEX(MEM_INDEX),
    .GEOM     (GEOM)
) u_order_check (
    .stat_now_i     (stat_d),
    .queue_count_i  (count_q),
    .func_access_i  (func_access),
    .test_access_i  (test_access),
    .win_access_i   (win_access),
    .restoring_i    (restoring),
    .close_head_i   (head_valid && head_flags_q.close),
    .slide_restore_i(head_valid && head_flags_q.slide &&
                     u_window.step_q < ol_pkg::WIN_IDX_W'(ol_pkg::WIN_SLIDE)),
    .live_count_i   ((ol_pkg::WIN_IDX_W + 1)'($countones(u_window.live))),
    .track_i        (1'b1),
    .*
);
