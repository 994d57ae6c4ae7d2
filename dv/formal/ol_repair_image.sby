[options]
mode prove
depth 6
timeout 1800

[engines]
smtbmc bitwuzla

[script]
read_slang -DOL_NO_ASSERT --top ol_repair_image_formal ol_pkg.sv ol_collar_window.sv ol_collar.sv ol_stage.sv ol_repair.sv ol_repair_image_check.sv
prep -top ol_repair_image_formal

[files]
rtl/ol_pkg.sv
rtl/ol_assert.svh
rtl/ol_collar_window.sv
rtl/ol_collar.sv
rtl/ol_stage.sv
rtl/ol_repair.sv
dv/formal/ol_repair_image_check.sv
