# ============================================================================
# equiv.sby : mutant 20 (bkd_txpack wrap flag reset value) equivalence
# ============================================================================
#
# Unbounded proof by k-induction at RDI_BYTES = 64, 128 and 256. The harness
# asserts that the outputs and every register of the two copies match, with
# txp_wrapped_q allowed to differ only in reset and in the first cycle after
# it. The block storage has no reset, so both copies start it from the same
# zero value. The environment assumption is that cfg_run is low in the first
# cycle after a reset.

[tasks]
w64
w128
w256

[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
w64: read_slang -I rtl/include -G RDI_BYTES=64 --top equiv_txpack rtl/txpack/bkd_txpack_f2.v rtl/txpack/bkd_txpack.v mutant.v equiv_txpack.sv
w128: read_slang -I rtl/include -G RDI_BYTES=128 --top equiv_txpack rtl/txpack/bkd_txpack_f2.v rtl/txpack/bkd_txpack.v mutant.v equiv_txpack.sv
w256: read_slang -I rtl/include -G RDI_BYTES=256 --top equiv_txpack rtl/txpack/bkd_txpack_f2.v rtl/txpack/bkd_txpack.v mutant.v equiv_txpack.sv
prep -top equiv_txpack
setundef -zero -init

[files]
rtl
mutant.v
equiv_txpack.sv
