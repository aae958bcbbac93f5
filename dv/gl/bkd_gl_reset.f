// ============================================================================
// bkd_gl_reset.f : reset-from-X bench around the synthesized netlist
// ============================================================================
+incdir+rtl/include
-f dv/gl/bkd_gl.f
dv/gl/bkd_gl_reset_tb.sv
