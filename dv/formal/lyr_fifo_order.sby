[tasks]
depth3
depth4

[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
depth3: read_slang -DFORMAL --top lyr_fifo_order -G DEPTH=3 lyr_fifo.sv lyr_skid.sv lyr_formal_reset.sv lyr_formal_watch.sv lyr_fifo_order.sv
depth4: read_slang -DFORMAL --top lyr_fifo_order -G DEPTH=4 lyr_fifo.sv lyr_skid.sv lyr_formal_reset.sv lyr_formal_watch.sv lyr_fifo_order.sv
prep -flatten -top lyr_fifo_order
async2sync

[files]
rtl/lyr_fifo.sv
rtl/lyr_skid.sv
dv/formal/lyr_formal_reset.sv
dv/formal/lyr_formal_watch.sv
dv/formal/lyr_fifo_order.sv
