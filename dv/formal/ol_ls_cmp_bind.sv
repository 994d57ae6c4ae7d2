// Formal checker of the lockstep comparator, bound into the simulation

bind ol_ls_cmp ol_ls_cmp_check u_formal_check (.*);
