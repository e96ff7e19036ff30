[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang -DFORMAL --top lyr_cmpl_order lyr_pkg.sv lyr_skid.sv lyr_cmpl_writer.sv lyr_formal_reset.sv lyr_formal_watch.sv lyr_formal_hold.sv lyr_cmpl_order.sv
prep -flatten -top lyr_cmpl_order
async2sync

[files]
rtl/lyr_pkg.sv
rtl/lyr_skid.sv
rtl/lyr_cmpl_writer.sv
dv/formal/lyr_formal_reset.sv
dv/formal/lyr_formal_watch.sv
dv/formal/lyr_formal_hold.sv
dv/formal/lyr_cmpl_order.sv
