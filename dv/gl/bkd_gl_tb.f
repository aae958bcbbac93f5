// ============================================================================
// bkd_gl_tb.f : top-level testbench around the synthesized netlist
// ============================================================================
+incdir+rtl/include
+incdir+dv/tb/tests
+define+BKD_GL
dv/model/bkd_rand_pkg.sv
-f dv/gl/bkd_gl.f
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
