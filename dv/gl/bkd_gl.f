// ============================================================================
// bkd_gl.f : synthesized dual netlist with cell and RAM models
// ============================================================================
${BKD_GL_CELLS}/asap7sc7p5t_AO_RVT_TT_201020.v
${BKD_GL_CELLS}/asap7sc7p5t_INVBUF_RVT_TT_201020.v
${BKD_GL_CELLS}/asap7sc7p5t_OA_RVT_TT_201020.v
${BKD_GL_CELLS}/asap7sc7p5t_SEQ_RVT_TT_220101.v
${BKD_GL_CELLS}/asap7sc7p5t_SIMPLE_RVT_TT_201020.v
${BKD_GL_CELLS}/empty.v
rtl/common/fakeram7_256x256.v
rtl/common/fakeram7_64x256.v
${BKD_GL_NETLIST}
