+incdir+rtl/include
rtl/rxseq/bkd_rxseq_lane.v
rtl/rxseq/bkd_rxseq.v
dv/unit/rxseq/bkd_rxseq_tb.sv
