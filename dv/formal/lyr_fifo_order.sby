[tasks]
depth3
depth4

[options]
mode prove

[engines]
abc pdr

[script]
depth3: read_slang -DFORMAL --top lyr_fifo_order -G DEPTH=3 lyr_fifo.sv lyr_skid.sv lyr_fifo_order.sv
depth4: read_slang -DFORMAL --top lyr_fifo_order -G DEPTH=4 lyr_fifo.sv lyr_skid.sv lyr_fifo_order.sv
prep -top lyr_fifo_order
async2sync

[files]
rtl/lyr_fifo.sv
rtl/lyr_skid.sv
dv/formal/lyr_fifo_order.sv
