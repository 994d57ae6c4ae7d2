// Formal checker of the lockstep data port, bound into the simulation at the build's sizes

bind ol_ls_commit ol_ls_commit_check #(
    .COMMIT_DEPTH(COMMIT_DEPTH),
    .OUTSTANDING (OUTSTANDING)
) u_formal_check (
    .*
);
