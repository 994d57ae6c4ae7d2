// Formal checker of the lockstep recovery controller, bound into the simulation at the build's
// number of state words

bind ol_ls_ctrl ol_ls_ctrl_check #(
    .STATE_WORDS(STATE_WORDS)
) u_formal_check (
    .*
);
