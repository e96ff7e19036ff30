[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang -DFORMAL --top lyr_dma_tags lyr_pkg.sv lyr_skid.sv lyr_fifo.sv lyr_dma_issue.sv lyr_formal_reset.sv lyr_formal_watch.sv lyr_dma_tags.sv
prep -flatten -top lyr_dma_tags
async2sync

[files]
rtl/lyr_pkg.sv
rtl/lyr_skid.sv
rtl/lyr_fifo.sv
rtl/lyr_dma_issue.sv
dv/formal/lyr_formal_reset.sv
dv/formal/lyr_formal_watch.sv
dv/formal/lyr_dma_tags.sv
