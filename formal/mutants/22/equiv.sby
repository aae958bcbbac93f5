# ============================================================================
# equiv.sby : mutant 22 (bkd_fdi_txq room after a flush) equivalence
# ============================================================================
#
# Unbounded proof by k-induction at RDI_BYTES = 64 and 256. The harness
# asserts that the outputs and every register of the two copies match, with
# fdi_tx_room allowed to differ only in the first cycle after a flush, which
# makes the property inductive. The queue storage has no reset, so both
# copies start it from the same zero value. The environment assumption is
# that the stack is not Active in the first cycle after a flush.

[tasks]
w64
w256

[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
w64: read_slang -I rtl/include -G RDI_BYTES=64 --top equiv_fdi_txq rtl/fdi/bkd_fdi_txq.v rtl/common/bkd_popcount.v mutant.v equiv_fdi_txq.sv
w256: read_slang -I rtl/include -G RDI_BYTES=256 --top equiv_fdi_txq rtl/fdi/bkd_fdi_txq.v rtl/common/bkd_popcount.v mutant.v equiv_fdi_txq.sv
prep -top equiv_fdi_txq
setundef -zero -init

[files]
rtl
mutant.v
equiv_fdi_txq.sv
