+incdir+rtl/include
rtl/txpack/bkd_txpack_f2.v
rtl/txpack/bkd_txpack.v
dv/checkers/bkd_txpack_chk.sv
dv/checkers/bkd_txpack_bind.sv
dv/unit/txpack/bkd_txpack_tb.sv
