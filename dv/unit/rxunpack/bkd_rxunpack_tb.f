+incdir+rtl/include
rtl/common/bkd_crc16_blk.v
rtl/rxunpack/bkd_rxunpack_grid.v
rtl/rxunpack/bkd_rxunpack_f2.v
rtl/rxunpack/bkd_rxunpack_crc.v
rtl/rxunpack/bkd_rxunpack.v
rtl/parity/bkd_parity_win.v
rtl/parity/bkd_parity.v
dv/checkers/bkd_rxunpack_chk.sv
dv/checkers/bkd_rxunpack_bind.sv
dv/checkers/bkd_parity_chk.sv
dv/checkers/bkd_parity_bind.sv
dv/unit/rxunpack/bkd_rxunpack_tb.sv
