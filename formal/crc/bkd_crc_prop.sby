# ============================================================================
# bkd_crc_prop.sby : CRC-16 detects every error of one to three bits
# ============================================================================
#
# The harness holds no state, so the free inputs of the first step reach
# every error pattern. The clocked assertion samples them in step 0 and is
# checked in step 1, so depth 2 is a complete proof (depth 1 checks nothing).
# The tasks split the range of the first position, with equal work each.

[tasks]
p00
p01
p02
p03
p04
p05
p06
p07
p08
p09
p10
p11
p12
p13
p14
p15
p16
p17
p18
p19
p20
p21
p22
p23
p24
p25
p26
p27
p28
p29
p30
p31

[options]
mode bmc
depth 2

[engines]
smtbmc bitwuzla

[script]
p00: read_slang -D BKD_CRC_P0_LOW=0 -D BKD_CRC_P0_HIGH=11 -I rtl/include --top bkd_crc_prop rtl/common/bkd_crc16_blk.v formal/crc/bkd_crc_prop.sv
p01: read_slang -D BKD_CRC_P0_LOW=11 -D BKD_CRC_P0_HIGH=22 -I rtl/include --top bkd_crc_prop rtl/common/bkd_crc16_blk.v formal/crc/bkd_crc_prop.sv
p02: read_slang -D BKD_CRC_P0_LOW=22 -D BKD_CRC_P0_HIGH=34 -I rtl/include --top bkd_crc_prop rtl/common/bkd_crc16_blk.v formal/crc/bkd_crc_prop.sv
p03: read_slang -D BKD_CRC_P0_LOW=34 -D BKD_CRC_P0_HIGH=45 -I rtl/include --top bkd_crc_prop rtl/common/bkd_crc16_blk.v formal/crc/bkd_crc_prop.sv
p04: read_slang -D BKD_CRC_P0_LOW=45 -D BKD_CRC_P0_HIGH=57 -I rtl/include --top bkd_crc_prop rtl/common/bkd_crc16_blk.v formal/crc/bkd_crc_prop.sv
p05: read_slang -D BKD_CRC_P0_LOW=57 -D BKD_CRC_P0_HIGH=69 -I rtl/include --top bkd_crc_prop rtl/common/bkd_crc16_blk.v formal/crc/bkd_crc_prop.sv
p06: read_slang -D BKD_CRC_P0_LOW=69 -D BKD_CRC_P0_HIGH=81 -I rtl/include --top bkd_crc_prop rtl/common/bkd_crc16_blk.v formal/crc/bkd_crc_prop.sv
p07: read_slang -D BKD_CRC_P0_LOW=81 -D BKD_CRC_P0_HIGH=94 -I rtl/include --top bkd_crc_prop rtl/common/bkd_crc16_blk.v formal/crc/bkd_crc_prop.sv
p08: read_slang -D BKD_CRC_P0_LOW=94 -D BKD_CRC_P0_HIGH=107 -I rtl/include --top bkd_crc_prop rtl/common/bkd_crc16_blk.v formal/crc/bkd_crc_prop.sv
p09: read_slang -D BKD_CRC_P0_LOW=107 -D BKD_CRC_P0_HIGH=121 -I rtl/include --top bkd_crc_prop rtl/common/bkd_crc16_blk.v formal/crc/bkd_crc_prop.sv
p10: read_slang -D BKD_CRC_P0_LOW=121 -D BKD_CRC_P0_HIGH=135 -I rtl/include --top bkd_crc_prop rtl/common/bkd_crc16_blk.v formal/crc/bkd_crc_prop.sv
p11: read_slang -D BKD_CRC_P0_LOW=135 -D BKD_CRC_P0_HIGH=149 -I rtl/include --top bkd_crc_prop rtl/common/bkd_crc16_blk.v formal/crc/bkd_crc_prop.sv
p12: read_slang -D BKD_CRC_P0_LOW=149 -D BKD_CRC_P0_HIGH=164 -I rtl/include --top bkd_crc_prop rtl/common/bkd_crc16_blk.v formal/crc/bkd_crc_prop.sv
p13: read_slang -D BKD_CRC_P0_LOW=164 -D BKD_CRC_P0_HIGH=179 -I rtl/include --top bkd_crc_prop rtl/common/bkd_crc16_blk.v formal/crc/bkd_crc_prop.sv
p14: read_slang -D BKD_CRC_P0_LOW=179 -D BKD_CRC_P0_HIGH=195 -I rtl/include --top bkd_crc_prop rtl/common/bkd_crc16_blk.v formal/crc/bkd_crc_prop.sv
p15: read_slang -D BKD_CRC_P0_LOW=195 -D BKD_CRC_P0_HIGH=212 -I rtl/include --top bkd_crc_prop rtl/common/bkd_crc16_blk.v formal/crc/bkd_crc_prop.sv
p16: read_slang -D BKD_CRC_P0_LOW=212 -D BKD_CRC_P0_HIGH=229 -I rtl/include --top bkd_crc_prop rtl/common/bkd_crc16_blk.v formal/crc/bkd_crc_prop.sv
p17: read_slang -D BKD_CRC_P0_LOW=229 -D BKD_CRC_P0_HIGH=247 -I rtl/include --top bkd_crc_prop rtl/common/bkd_crc16_blk.v formal/crc/bkd_crc_prop.sv
p18: read_slang -D BKD_CRC_P0_LOW=247 -D BKD_CRC_P0_HIGH=266 -I rtl/include --top bkd_crc_prop rtl/common/bkd_crc16_blk.v formal/crc/bkd_crc_prop.sv
p19: read_slang -D BKD_CRC_P0_LOW=266 -D BKD_CRC_P0_HIGH=286 -I rtl/include --top bkd_crc_prop rtl/common/bkd_crc16_blk.v formal/crc/bkd_crc_prop.sv
p20: read_slang -D BKD_CRC_P0_LOW=286 -D BKD_CRC_P0_HIGH=307 -I rtl/include --top bkd_crc_prop rtl/common/bkd_crc16_blk.v formal/crc/bkd_crc_prop.sv
p21: read_slang -D BKD_CRC_P0_LOW=307 -D BKD_CRC_P0_HIGH=330 -I rtl/include --top bkd_crc_prop rtl/common/bkd_crc16_blk.v formal/crc/bkd_crc_prop.sv
p22: read_slang -D BKD_CRC_P0_LOW=330 -D BKD_CRC_P0_HIGH=354 -I rtl/include --top bkd_crc_prop rtl/common/bkd_crc16_blk.v formal/crc/bkd_crc_prop.sv
p23: read_slang -D BKD_CRC_P0_LOW=354 -D BKD_CRC_P0_HIGH=379 -I rtl/include --top bkd_crc_prop rtl/common/bkd_crc16_blk.v formal/crc/bkd_crc_prop.sv
p24: read_slang -D BKD_CRC_P0_LOW=379 -D BKD_CRC_P0_HIGH=408 -I rtl/include --top bkd_crc_prop rtl/common/bkd_crc16_blk.v formal/crc/bkd_crc_prop.sv
p25: read_slang -D BKD_CRC_P0_LOW=408 -D BKD_CRC_P0_HIGH=438 -I rtl/include --top bkd_crc_prop rtl/common/bkd_crc16_blk.v formal/crc/bkd_crc_prop.sv
p26: read_slang -D BKD_CRC_P0_LOW=438 -D BKD_CRC_P0_HIGH=473 -I rtl/include --top bkd_crc_prop rtl/common/bkd_crc16_blk.v formal/crc/bkd_crc_prop.sv
p27: read_slang -D BKD_CRC_P0_LOW=473 -D BKD_CRC_P0_HIGH=513 -I rtl/include --top bkd_crc_prop rtl/common/bkd_crc16_blk.v formal/crc/bkd_crc_prop.sv
p28: read_slang -D BKD_CRC_P0_LOW=513 -D BKD_CRC_P0_HIGH=559 -I rtl/include --top bkd_crc_prop rtl/common/bkd_crc16_blk.v formal/crc/bkd_crc_prop.sv
p29: read_slang -D BKD_CRC_P0_LOW=559 -D BKD_CRC_P0_HIGH=618 -I rtl/include --top bkd_crc_prop rtl/common/bkd_crc16_blk.v formal/crc/bkd_crc_prop.sv
p30: read_slang -D BKD_CRC_P0_LOW=618 -D BKD_CRC_P0_HIGH=702 -I rtl/include --top bkd_crc_prop rtl/common/bkd_crc16_blk.v formal/crc/bkd_crc_prop.sv
p31: read_slang -D BKD_CRC_P0_LOW=702 -D BKD_CRC_P0_HIGH=1024 -I rtl/include --top bkd_crc_prop rtl/common/bkd_crc16_blk.v formal/crc/bkd_crc_prop.sv
prep -top bkd_crc_prop

[files]
rtl/include/bkd_defs.vh      rtl/include/bkd_defs.vh
rtl/include/bkd_crc_table.vh rtl/include/bkd_crc_table.vh
rtl/common/bkd_crc16_blk.v   rtl/common/bkd_crc16_blk.v
formal/crc/bkd_crc_prop.sv   formal/crc/bkd_crc_prop.sv
