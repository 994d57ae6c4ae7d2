[options]
mode prove
timeout 1800

[engines]
abc pdr

[script]
!sed -e 's/TIMEOUT_W = 24;/TIMEOUT_W = 4;/' -e "s/TIMEOUT_RESET = 24'h01_0000;/TIMEOUT_RESET = 4'd6;/" -e 's/COUNT_W = 16;/COUNT_W = 2;/' ol_lbist_pkg.sv > ol_lbist_pkg_narrow.sv
read_slang -D OL_FORMAL -D OL_FORMAL_SKIP_LOADS --top ol_lbist_seq_formal ol_lbist_pkg_narrow.sv ol_sync.sv ol_lbist_seq.sv ol_lbist_seq_check.sv
prep -top ol_lbist_seq_formal

[files]
rtl/ol_lbist_pkg.sv
rtl/ol_assert.svh
rtl/ol_sync.sv
rtl/ol_lbist_seq.sv
dv/formal/ol_lbist_seq_check.sv
