[tasks]
regions3
regions5

[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
regions3: read_slang -DFORMAL --top lyr_dma_regions -G REGIONS=3 lyr_pkg.sv lyr_dma_tracker.sv lyr_formal_reset.sv lyr_formal_watch.sv lyr_dma_regions.sv
regions5: read_slang -DFORMAL --top lyr_dma_regions -G REGIONS=5 lyr_pkg.sv lyr_dma_tracker.sv lyr_formal_reset.sv lyr_formal_watch.sv lyr_dma_regions.sv
prep -flatten -top lyr_dma_regions
async2sync

[files]
rtl/lyr_pkg.sv
rtl/lyr_dma_tracker.sv
dv/formal/lyr_formal_reset.sv
dv/formal/lyr_formal_watch.sv
dv/formal/lyr_dma_regions.sv
