[tasks]
regions3
regions5

[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
regions3: read_slang -DFORMAL --top lyr_dma_drop -G REGIONS=3 lyr_pkg.sv lyr_dma_tracker.sv lyr_formal_reset.sv lyr_formal_watch.sv lyr_dma_drop.sv
regions5: read_slang -DFORMAL --top lyr_dma_drop -G REGIONS=5 lyr_pkg.sv lyr_dma_tracker.sv lyr_formal_reset.sv lyr_formal_watch.sv lyr_dma_drop.sv
prep -flatten -top lyr_dma_drop
async2sync

[files]
rtl/lyr_pkg.sv
rtl/lyr_dma_tracker.sv
dv/formal/lyr_formal_reset.sv
dv/formal/lyr_formal_watch.sv
dv/formal/lyr_dma_drop.sv
