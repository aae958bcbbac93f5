# ============================================================================
# equiv.sby : bkd_rxunpack_f2 against its reference copy
# ============================================================================
#
# Unbounded proof by k-induction at each RDI width. Both copies start in
# reset and take the same free inputs, with no other assumption.

[tasks]
w64
w128
w256

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
w64:  read_slang -I rtl/include -G RDI_BYTES=64 --top equiv_rxunpack_f2 rtl/common/bkd_crc16_blk.v rtl/rxunpack/bkd_rxunpack_grid.v reference/bkd_rxunpack_f2.v rtl/rxunpack/bkd_rxunpack_f2.v equiv_rxunpack_f2.sv
w128: read_slang -I rtl/include -G RDI_BYTES=128 --top equiv_rxunpack_f2 rtl/common/bkd_crc16_blk.v rtl/rxunpack/bkd_rxunpack_grid.v reference/bkd_rxunpack_f2.v rtl/rxunpack/bkd_rxunpack_f2.v equiv_rxunpack_f2.sv
w256: read_slang -I rtl/include -G RDI_BYTES=256 --top equiv_rxunpack_f2 rtl/common/bkd_crc16_blk.v rtl/rxunpack/bkd_rxunpack_grid.v reference/bkd_rxunpack_f2.v rtl/rxunpack/bkd_rxunpack_f2.v equiv_rxunpack_f2.sv
prep -flatten -top equiv_rxunpack_f2
opt -fast

[files]
rtl
reference
equiv_rxunpack_f2.sv
