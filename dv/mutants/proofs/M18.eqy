# =============================================================================
# M18.eqy : next SGE select in the walk, widened part-select
# =============================================================================

# The mutant runner places the original RTL in gold/ and the mutated copy in rtl/.
# Only register outputs and ports are matched, which keeps the partitions few.

[gold]
read_slang -D SYNTHESIS --top lyr_seg_walk gold/lyr_pkg.sv gold/lyr_seg_pkg.sv gold/lyr_fifo.sv gold/lyr_seg_walk.sv
prep -top lyr_seg_walk
select -set regs t:$*dff* %x:+[Q] t:$*dff* %d
rename -hide w:* @regs x:* %u %d

[gate]
read_slang -D SYNTHESIS --top lyr_seg_walk rtl/lyr_pkg.sv rtl/lyr_seg_pkg.sv rtl/lyr_fifo.sv rtl/lyr_seg_walk.sv
prep -top lyr_seg_walk
select -set regs t:$*dff* %x:+[Q] t:$*dff* %d
rename -hide w:* @regs x:* %u %d

[strategy sat]
use sat
depth 5
