# =============================================================================
# M62.sby : walk stage known flag reset to one, proved from reset
# =============================================================================

# The mutant runner places the original RTL in gold/ and the mutated copy in rtl/.
# Each copy is read alone and renamed, and every register except the known flag
# is made a port, so the miter asserts all other registers equal as well as the
# outputs. That is the induction invariant, and the known flag itself is compared
# outside IDLE only. Unreset registers start at zero in both copies.

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS --top m62_side gold/lyr_pkg.sv gold/lyr_rtx_pkg.sv gold/lyr_rtx_bound.sv gold/lyr_rtx_walk.sv gold/lyr_rtx_recover.sv gold/lyr_rtx_decide.sv M62_side.sv
rename m62_side m62_gold
read_slang -D SYNTHESIS --top m62_side rtl/lyr_pkg.sv rtl/lyr_rtx_pkg.sv rtl/lyr_rtx_bound.sv rtl/lyr_rtx_walk.sv rtl/lyr_rtx_recover.sv rtl/lyr_rtx_decide.sv M62_side.sv
rename m62_side m62_mutant
expose -dff m62_gold/w:* m62_gold/w:u_decide.known_q %d
expose -dff m62_mutant/w:* m62_mutant/w:u_decide.known_q %d
async2sync
setundef -zero -init
miter -equiv -flatten -make_assert m62_gold m62_mutant m62_miter
hierarchy -top m62_miter

[files]
gold/lyr_pkg.sv         gold/lyr_pkg.sv
gold/lyr_rtx_pkg.sv     gold/lyr_rtx_pkg.sv
gold/lyr_rtx_bound.sv   gold/lyr_rtx_bound.sv
gold/lyr_rtx_walk.sv    gold/lyr_rtx_walk.sv
gold/lyr_rtx_recover.sv gold/lyr_rtx_recover.sv
gold/lyr_rtx_decide.sv  gold/lyr_rtx_decide.sv
rtl/lyr_pkg.sv          rtl/lyr_pkg.sv
rtl/lyr_rtx_pkg.sv      rtl/lyr_rtx_pkg.sv
rtl/lyr_rtx_bound.sv    rtl/lyr_rtx_bound.sv
rtl/lyr_rtx_walk.sv     rtl/lyr_rtx_walk.sv
rtl/lyr_rtx_recover.sv  rtl/lyr_rtx_recover.sv
rtl/lyr_rtx_decide.sv   rtl/lyr_rtx_decide.sv
M62_side.sv             dv/mutants/proofs/M62_side.sv
