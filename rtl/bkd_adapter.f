+incdir+rtl/include
rtl/common/bkd_rst_sync.v
rtl/common/bkd_popcount.v
rtl/common/bkd_crc16_blk.v
rtl/common/bkd_ram_sp.v
rtl/common/fakeram7_256x256.v
rtl/common/fakeram7_64x256.v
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
rtl/parity/bkd_parity_win.v
rtl/parity/bkd_parity.v
rtl/rxunpack/bkd_rxunpack_grid.v
rtl/rxunpack/bkd_rxunpack_f2.v
rtl/rxunpack/bkd_rxunpack_crc.v
rtl/rxunpack/bkd_rxunpack.v
rtl/rxseq/bkd_rxseq_lane.v
rtl/rxseq/bkd_rxseq_decide.v
rtl/rxseq/bkd_rxseq_ack.v
rtl/rxseq/bkd_rxseq_demux.v
rtl/rxseq/bkd_rxseq.v
rtl/retx/bkd_retx_hs.v
rtl/retx/bkd_retx_ctl.v
rtl/retx/bkd_retx_buf.v
rtl/retx/bkd_retx.v
rtl/lsm/bkd_lsm_stack.v
rtl/lsm/bkd_lsm.v
rtl/pex/bkd_pex.v
rtl/csr/bkd_csr_cnt.v
rtl/csr/bkd_csr.v
rtl/bkd_adapter.v
