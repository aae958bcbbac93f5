+incdir+rtl/include
dv/tests/cases/bkd_regs_header.c
dv/tests/cases/bkd_regs_header_tb.sv
