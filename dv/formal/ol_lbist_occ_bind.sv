// Formal checker of the logic BIST clock controller, bound into the simulation

bind ol_lbist_occ ol_lbist_occ_check u_formal_check (
    .functional_i  (mode_q == MODE_FUNC),
    .fast_i        (edge_q.fast),
    .pulse_i       (edge_q.pulse),
    .select_i      (edge_q.sel),
    .scan_en_sync_i(scan_en_sync),
    .window_i      (window_q != WIN_NONE),
    .*
);
