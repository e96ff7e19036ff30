[tasks]
latency0
latency5

[options]
mode prove
latency0: depth 6
latency5: depth 10

[engines]
smtbmc yices

[script]
latency0: read_slang -DFORMAL --top lyr_closer_start -G DEPTH=4 -G BEAT_W=3 -G LATENCY=0 lyr_pkg.sv lyr_fifo.sv lyr_ram_1r1w.sv lyr_closer_fifo.sv lyr_formal_reset.sv lyr_closer_start.sv
latency5: read_slang -DFORMAL --top lyr_closer_start -G DEPTH=16 -G BEAT_W=5 -G LATENCY=5 -G SAFE_MAX=2 lyr_pkg.sv lyr_fifo.sv lyr_ram_1r1w.sv lyr_closer_fifo.sv lyr_formal_reset.sv lyr_closer_start.sv
prep -flatten -top lyr_closer_start
async2sync

[files]
rtl/lyr_pkg.sv
rtl/lyr_fifo.sv
rtl/lyr_ram_1r1w.sv
rtl/lyr_closer_fifo.sv
dv/formal/lyr_formal_reset.sv
dv/formal/lyr_closer_start.sv
