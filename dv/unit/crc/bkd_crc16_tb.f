+incdir+rtl/include
rtl/common/bkd_crc16_blk.v
formal/crc/bkd_crc_prop.sv
dv/unit/crc/bkd_crc16_tb.sv
