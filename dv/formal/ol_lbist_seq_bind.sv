// Formal checker of the logic BIST sequencer, bound into the simulation

bind ol_lbist_seq ol_lbist_seq_check u_formal_check (.*);
