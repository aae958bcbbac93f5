# ============================================================================
# equiv.sby : mutant 28 (bkd_rxunpack u2 valid reset value) equivalence
# ============================================================================
#
# Unbounded proof by k-induction at RDI_BYTES = 64 and 256. The outputs of
# the two copies match, rxu_data_u3 whenever rxu_valid_u3 is high. The mutant
# can load a different rxu_data_u3 while rxu_valid_u3 is low, which no
# receiver reads. The environment assumption is that cfg_run is low in the
# first cycle after a reset.

[tasks]
w64
w256

[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
w64: read_slang -I rtl/include -G RDI_BYTES=64 --top equiv_rxunpack rtl/rxunpack/bkd_rxunpack_grid.v rtl/rxunpack/bkd_rxunpack_f2.v rtl/rxunpack/bkd_rxunpack.v rtl/rxunpack/bkd_rxunpack_crc.v rtl/common/bkd_crc16_blk.v mutant.v equiv_rxunpack.sv
w256: read_slang -I rtl/include -G RDI_BYTES=256 --top equiv_rxunpack rtl/rxunpack/bkd_rxunpack_grid.v rtl/rxunpack/bkd_rxunpack_f2.v rtl/rxunpack/bkd_rxunpack.v rtl/rxunpack/bkd_rxunpack_crc.v rtl/common/bkd_crc16_blk.v mutant.v equiv_rxunpack.sv
prep -top equiv_rxunpack

[files]
rtl
mutant.v
equiv_rxunpack.sv
