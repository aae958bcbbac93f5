# ============================================================================
# equiv.sby : split bkd_retx_ctl against its reference copy
# ============================================================================
#
# Unbounded proof by k-induction at each RDI width, with RETRY_DEPTH 8. Both
# copies start in reset and take the same free inputs. The current copy's
# handshake NOP tag is set on the lanes where the reference finds a NOP
# header, which is the only assumption.

[tasks]
w64
w128
w256

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
w64:  read_slang -I rtl/include -G RDI_BYTES=64 --top equiv_retx_ctl rtl/common/bkd_popcount.v reference/bkd_retx_ctl.v rtl/retx/bkd_retx_hs.v rtl/retx/bkd_retx_ctl.v equiv_retx_ctl.sv
w128: read_slang -I rtl/include -G RDI_BYTES=128 --top equiv_retx_ctl rtl/common/bkd_popcount.v reference/bkd_retx_ctl.v rtl/retx/bkd_retx_hs.v rtl/retx/bkd_retx_ctl.v equiv_retx_ctl.sv
w256: read_slang -I rtl/include -G RDI_BYTES=256 --top equiv_retx_ctl rtl/common/bkd_popcount.v reference/bkd_retx_ctl.v rtl/retx/bkd_retx_hs.v rtl/retx/bkd_retx_ctl.v equiv_retx_ctl.sv
prep -top equiv_retx_ctl

[files]
rtl
reference
equiv_retx_ctl.sv
