# ============================================================================
# equiv.sby : mutant 3 (bkd_pex stall timer reset value) equivalence
# ============================================================================
#
# Unbounded proof by property-directed reachability. The only assumption is
# that CTRL.HOLDBACK is low in the first cycle after a reset. The timers run
# at LCLK_KHZ = 50, so their count width is the only difference from the
# shipped value.

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -I rtl/include --top equiv_pex rtl/pex/bkd_pex.v mutant.v equiv_pex.sv
prep -top equiv_pex

[files]
rtl
mutant.v
equiv_pex.sv
