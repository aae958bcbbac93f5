+incdir+rtl/include
rtl/common/bkd_popcount.v
rtl/fdi/bkd_fdi_txq.v
rtl/fdi/bkd_fdi_rxq.v
rtl/fdi/bkd_fdi.v
dv/checkers/bkd_fdi_chk.sv
dv/checkers/bkd_fdi_bind.sv
dv/unit/fdi/bkd_fdi_tb.sv
