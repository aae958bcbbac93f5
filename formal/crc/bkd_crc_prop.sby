# ============================================================================
# bkd_crc_prop.sby : CRC-16 engine, lane, flit and error detection
# ============================================================================
#
# The engine, the lane and the formatter's CRC terms are linear over GF(2) by
# construction, each CRC bit the parity of a masked set of message bits. Two
# linear functions that agree on every single-bit message agree on every
# message, so the tasks compare with the bitwise LFSR one message bit at a
# time.
#
# The single, double and lane harnesses hold no state. Their assertions
# sample the free inputs in step 0 and are checked in step 1, so depth 2 is a
# complete proof (depth 1 checks nothing).
#
# A flit of the flit tasks carries either one payload bit under a fixed
# header or a free header and no payload. The formatter adds the header term
# apart from the payload terms, so the two cases reach every flit. The tasks
# are bounded to the first flit after reset, which ends on f1 in step 3 at 256
# bytes, 4 at 128 and 6 at 64 and is checked one step later. The formatter
# restarts its CRC sums at every first beat, so a later flit differs from the
# first only in its header.
#
# read_slang keeps the variables of a static function as module storage,
# which gives latches and multiple drivers where a function is called in a
# loop. The copy of the RTL is therefore read with every function automatic,
# which describes the same logic because no RTL function keeps a value from
# one call to the next.

[tasks]
f64       flit64  prove
f256      flit256 prove
f128      flit128 prove
double    pattern prove
single    pattern prove
lane                prove
c256_flit flit256 cover
c64_flit  flit64  cover

[options]
prove: mode bmc
cover: mode cover
pattern: depth 2
lane: depth 2
flit256: depth 5
flit128: depth 6
flit64: depth 8

[engines]
smtbmc bitwuzla

[script]
exec -- sed -i -E 's/^( *)function (automatic )?/\1function automatic /' rtl/*/*.v
single:  read_slang -I rtl/include --top bkd_crc_column rtl/common/bkd_crc16_blk.v formal/crc/bkd_crc_prop.sv formal/crc/bkd_crc_column.sv
double:  read_slang -D BKD_CRC_DOUBLE -I rtl/include --top bkd_crc_column rtl/common/bkd_crc16_blk.v formal/crc/bkd_crc_prop.sv formal/crc/bkd_crc_column.sv
lane:    read_slang -D BKD_CRC_LANE -I rtl/include --top bkd_crc_column rtl/common/bkd_crc16_blk.v rtl/txfmt/bkd_txfmt_lane.v formal/crc/bkd_crc_column.sv
flit256: read_slang -G RDI_BYTES=256 -I rtl/include --top bkd_crc_flit rtl/common/*.v rtl/txfmt/*.v formal/crc/bkd_crc_flit.sv
flit128: read_slang -G RDI_BYTES=128 -I rtl/include --top bkd_crc_flit rtl/common/*.v rtl/txfmt/*.v formal/crc/bkd_crc_flit.sv
flit64:  read_slang -G RDI_BYTES=64 -I rtl/include --top bkd_crc_flit rtl/common/*.v rtl/txfmt/*.v formal/crc/bkd_crc_flit.sv
pattern: prep -top bkd_crc_column
lane:    prep -top bkd_crc_column
flit256: prep -flatten -top bkd_crc_flit
flit128: prep -flatten -top bkd_crc_flit
flit64:  prep -flatten -top bkd_crc_flit
flit256: setundef -undriven -anyseq
flit128: setundef -undriven -anyseq
flit64:  setundef -undriven -anyseq

[files]
rtl                          rtl
formal/crc/bkd_crc_prop.sv   formal/crc/bkd_crc_prop.sv
formal/crc/bkd_crc_column.sv formal/crc/bkd_crc_column.sv
formal/crc/bkd_crc_flit.sv   formal/crc/bkd_crc_flit.sv
