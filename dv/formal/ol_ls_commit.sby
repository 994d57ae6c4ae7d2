[options]
mode prove
depth 6
timeout 1800

[engines]
smtbmc yices

[script]
!sed -e 's/ADDR_W = 32;/ADDR_W = 4;/' -e 's/DATA_W = 32;/DATA_W = 16;/' -e "s/BOOT_ADDR_RESET = 32'h0000_0000;/BOOT_ADDR_RESET = 4'h0;/" ol_ls_pkg.sv > ol_ls_pkg_narrow.sv
read_slang -D OL_FORMAL --top ol_ls_commit_formal ol_ls_pkg_narrow.sv ol_ls_commit.sv ol_ls_commit_check.sv
prep -top ol_ls_commit_formal

[files]
rtl/ol_ls_pkg.sv
rtl/ol_assert.svh
rtl/ol_ls_commit.sv
dv/formal/ol_ls_commit_check.sv
