[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang -DFORMAL --top lyr_axi_route lyr_pkg.sv lyr_skid.sv lyr_axi_master.sv lyr_formal_reset.sv lyr_formal_watch.sv lyr_formal_hold.sv lyr_axi_route.sv
prep -flatten -top lyr_axi_route
async2sync

[files]
rtl/lyr_pkg.sv
rtl/lyr_skid.sv
rtl/lyr_axi_master.sv
dv/formal/lyr_formal_reset.sv
dv/formal/lyr_formal_watch.sv
dv/formal/lyr_formal_hold.sv
dv/formal/lyr_axi_route.sv
