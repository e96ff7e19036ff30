[tasks]
entries2
entries3

[options]
mode prove

[engines]
abc pdr

[script]
entries2: read_slang -DFORMAL --top lyr_qpc_own -G ENTRIES=2 lyr_pkg.sv lyr_ram_1p.sv lyr_qpc_store.sv lyr_formal_reset.sv lyr_formal_hold.sv lyr_qpc_own.sv
entries3: read_slang -DFORMAL --top lyr_qpc_own -G ENTRIES=3 lyr_pkg.sv lyr_ram_1p.sv lyr_qpc_store.sv lyr_formal_reset.sv lyr_formal_hold.sv lyr_qpc_own.sv
prep -flatten -top lyr_qpc_own
async2sync

[files]
rtl/lyr_pkg.sv
rtl/lyr_qpc_store.sv
dv/formal/stub/lyr_ram_1p.sv
dv/formal/lyr_formal_reset.sv
dv/formal/lyr_formal_hold.sv
dv/formal/lyr_qpc_own.sv
