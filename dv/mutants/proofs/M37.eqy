# =============================================================================
# M37.eqy : Read response remainder step with a narrowed cast
# =============================================================================

# The mutant runner places the original RTL in gold/ and the mutated copy in rtl/.
# Only register outputs and ports are matched, and each is proved in one partition.
# The response queue RAM is the same on both sides, so it stays a black box.

[gold]
read_slang -D SYNTHESIS --top lyr_seg_front gold/lyr_pkg.sv gold/lyr_seg_pkg.sv gold/lyr_fifo.sv gold/lyr_skid.sv gold/lyr_ram_1r1w.sv gold/lyr_seg_front.sv
hierarchy -top lyr_seg_front
blackbox lyr_ram_1r1w*
prep -top lyr_seg_front
select -set regs t:$*dff* %x:+[Q] t:$*dff* %d
rename -hide w:* @regs x:* %u %d

[gate]
read_slang -D SYNTHESIS --top lyr_seg_front rtl/lyr_pkg.sv rtl/lyr_seg_pkg.sv rtl/lyr_fifo.sv rtl/lyr_skid.sv rtl/lyr_ram_1r1w.sv rtl/lyr_seg_front.sv
hierarchy -top lyr_seg_front
blackbox lyr_ram_1r1w*
prep -top lyr_seg_front
select -set regs t:$*dff* %x:+[Q] t:$*dff* %d
rename -hide w:* @regs x:* %u %d

[collect *]
join *

[strategy sat]
use sat
depth 2
