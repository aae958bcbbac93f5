+incdir+rtl/include
+incdir+dv/tb/tests
dv/model/bkd_rand_pkg.sv
-f rtl/bkd_adapter.f
dv/model/bkd_ref_pkg.sv
dv/model/bkd_phy_model.sv
dv/model/bkd_channel_model.sv
dv/model/bkd_sb_channel.sv
dv/model/bkd_partner_model.sv
dv/tb/bkd_tb_pkg.sv
dv/tb/bkd_tb_fdi_src.sv
dv/tb/bkd_tb_fdi_snk.sv
dv/tb/bkd_tb_apb.sv
dv/tb/bkd_tb_wire_mon.sv
dv/tb/bkd_tb_sb_mon.sv
dv/tb/bkd_tb_top.sv
dv/checkers/bkd_arb_chk.sv
dv/checkers/bkd_arb_bind.sv
dv/checkers/bkd_csr_chk.sv
dv/checkers/bkd_csr_bind.sv
dv/checkers/bkd_fdi_chk.sv
dv/checkers/bkd_fdi_bind.sv
dv/checkers/bkd_lsm_chk.sv
dv/checkers/bkd_lsm_bind.sv
dv/checkers/bkd_parity_chk.sv
dv/checkers/bkd_parity_bind.sv
dv/checkers/bkd_pex_chk.sv
dv/checkers/bkd_pex_bind.sv
dv/checkers/bkd_retx_chk.sv
dv/checkers/bkd_retx_bind.sv
dv/checkers/bkd_rxseq_chk.sv
dv/checkers/bkd_rxseq_bind.sv
dv/checkers/bkd_rxunpack_chk.sv
dv/checkers/bkd_rxunpack_bind.sv
dv/checkers/bkd_txfmt_chk.sv
dv/checkers/bkd_txfmt_bind.sv
dv/checkers/bkd_txpack_chk.sv
dv/checkers/bkd_txpack_bind.sv
dv/checkers/bkd_prop_crc.sv
dv/checkers/bkd_prop_lsm.sv
dv/checkers/bkd_prop_throttle.sv
dv/checkers/bkd_prop_replay.sv
dv/checkers/bkd_prop_stream.sv
dv/checkers/bkd_prop_bind.sv
