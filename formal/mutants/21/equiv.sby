# ============================================================================
# equiv.sby : mutant 21 (bkd_txfmt CRC1 accumulator clear value) equivalence
# ============================================================================
#
# Unbounded proof by PDR at RDI_BYTES = 64 and 256. The mutant sets
# the CRC1 accumulator to FFFFh instead of 0 when cfg_run is low or dp_start
# pulses. The accumulator is read only on a beat that does not start a flit,
# and the harness assumes that the first beat after such a clear starts one
# (the arbiter drops a flit that dp_run cut). The harness asserts that the
# outputs and every register of the two copies match, with txf_acc1 allowed
# to differ from a clear to the next flit beat. PDR is used because
# k-induction over the Format 2 lanes and their CRC terms did not finish at
# 256 bytes in 20 minutes, while PDR proves each size in under 10 minutes.

[tasks]
w64
w256

[options]
mode prove
depth 3

[engines]
abc pdr

[script]
w64: read_slang -I rtl/include -G RDI_BYTES=64 --top equiv_txfmt rtl/txfmt/bkd_txfmt.v rtl/txfmt/bkd_txfmt_lane.v rtl/common/bkd_crc16_blk.v rtl/common/bkd_popcount.v mutant.v equiv_txfmt.sv
w256: read_slang -I rtl/include -G RDI_BYTES=256 --top equiv_txfmt rtl/txfmt/bkd_txfmt.v rtl/txfmt/bkd_txfmt_lane.v rtl/common/bkd_crc16_blk.v rtl/common/bkd_popcount.v mutant.v equiv_txfmt.sv
prep -top equiv_txfmt

[files]
rtl
mutant.v
equiv_txfmt.sv
