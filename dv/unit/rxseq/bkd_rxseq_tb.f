+incdir+rtl/include
rtl/rxseq/bkd_rxseq_lane.v
rtl/rxseq/bkd_rxseq_decide.v
rtl/rxseq/bkd_rxseq_ack.v
rtl/rxseq/bkd_rxseq_demux.v
rtl/rxseq/bkd_rxseq.v
dv/checkers/bkd_rxseq_chk.sv
dv/checkers/bkd_rxseq_bind.sv
dv/unit/rxseq/bkd_rxseq_tb.sv
