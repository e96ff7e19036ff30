# =============================================================================
# M23.eqy : QP data reset loop runs one word past the array
# =============================================================================

# The mutant runner places the original RTL in gold/ and the mutated copy in rtl/.
# Only register outputs and ports are matched, and each is proved in one partition.

[gold]
read_slang -D SYNTHESIS --top lyr_regs gold/lyr_pkg.sv gold/lyr_regs_pkg.sv gold/lyr_fifo.sv gold/lyr_regs_qpcmd.sv gold/lyr_regs_stats.sv gold/lyr_regs.sv
prep -top lyr_regs
memory_map
opt_clean
select -set regs t:$*dff* %x:+[Q] t:$*dff* %d
rename -hide w:* @regs x:* %u %d

[gate]
read_slang -D SYNTHESIS --top lyr_regs rtl/lyr_pkg.sv rtl/lyr_regs_pkg.sv rtl/lyr_fifo.sv rtl/lyr_regs_qpcmd.sv rtl/lyr_regs_stats.sv rtl/lyr_regs.sv
prep -top lyr_regs
memory_map
opt_clean
select -set regs t:$*dff* %x:+[Q] t:$*dff* %d
rename -hide w:* @regs x:* %u %d

[collect *]
join *

# The CQ tables make large partitions, which this solver takes in seconds.
[strategy sby]
use sby
depth 1
engine smtbmc bitwuzla
