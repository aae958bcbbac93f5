+incdir+rtl/include
rtl/common/bkd_ram_sp.v
rtl/common/bkd_popcount.v
rtl/common/fakeram7_256x256.v
rtl/common/fakeram7_64x256.v
rtl/retx/bkd_retx_hs.v
rtl/retx/bkd_retx_ctl.v
rtl/retx/bkd_retx_buf.v
rtl/retx/bkd_retx.v
dv/unit/retx/bkd_retx_tb.sv
