+incdir+rtl/include
dv/model/bkd_rand_pkg.sv
rtl/common/bkd_popcount.v
rtl/common/bkd_crc16_blk.v
rtl/fdi/bkd_fdi_txq.v
rtl/fdi/bkd_fdi_rxq.v
rtl/fdi/bkd_fdi.v
rtl/arb/bkd_arb_walk.v
rtl/arb/bkd_arb_fields.v
rtl/arb/bkd_arb_held.v
rtl/arb/bkd_arb_lanes.v
rtl/arb/bkd_arb.v
rtl/txfmt/bkd_txfmt_lane.v
rtl/txfmt/bkd_txfmt.v
rtl/txpack/bkd_txpack_f2.v
rtl/txpack/bkd_txpack.v
dv/checkers/bkd_fdi_chk.sv
dv/checkers/bkd_fdi_bind.sv
dv/checkers/bkd_arb_chk.sv
dv/checkers/bkd_arb_bind.sv
dv/checkers/bkd_txfmt_chk.sv
dv/checkers/bkd_txfmt_bind.sv
dv/checkers/bkd_txpack_chk.sv
dv/checkers/bkd_txpack_bind.sv
dv/checkers/bkd_prop_throttle.sv
dv/checkers/bkd_prop_crc.sv
dv/checkers/bkd_prop_front_bind.sv
dv/unit/front/bkd_front_tb.sv
