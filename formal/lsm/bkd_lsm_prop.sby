# ============================================================================
# bkd_lsm_prop.sby : LSM Active only with RDI Active
# ============================================================================
#
# Every input of bkd_lsm but the clock, the reset and the RDI status is left
# open in the harness and made free here, so the proof holds for any PHY,
# sideband and protocol layer behaviour. LCLK_KHZ = 1 shortens the
# millisecond timers, which the property does not depend on.
#
# read_slang keeps the variables of a static function as module storage,
# which gives latches and multiple drivers where a function is called in a
# loop. The copy of the RTL is therefore read with every function automatic,
# which describes the same logic because no RTL function keeps a value from
# one call to the next.

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 24

[engines]
smtbmc bitwuzla

[script]
exec -- sed -i -E 's/^( *)function (automatic )?/\1function automatic /' rtl/*/*.v
read_slang -I rtl/include --top bkd_lsm_prop rtl/lsm/*.v formal/lsm/bkd_lsm_prop.sv
prep -flatten -top bkd_lsm_prop
setundef -undriven -anyseq

[files]
rtl                        rtl
formal/lsm/bkd_lsm_prop.sv formal/lsm/bkd_lsm_prop.sv
