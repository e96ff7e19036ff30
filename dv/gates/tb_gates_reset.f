rtl/lyr_pkg.sv
dv/gates/tb_gates_ram_watch.sv
dv/gates/tb_gates_reset.sv
