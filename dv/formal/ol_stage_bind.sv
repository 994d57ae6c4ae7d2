// Formal checker of the register stages, bound to every stage of the simulation

bind ol_stage ol_stage_check #(
    .WIDTH (WIDTH),
    .STAGES(STAGES)
) u_formal_check (
    .*
);
