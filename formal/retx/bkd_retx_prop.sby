# ============================================================================
# bkd_retx_prop.sby : replayed flits at 512 bytes and RETRY_DEPTH 4
# ============================================================================
#
# bkd_retx runs alone at S = 8 with free Acks, Naks and replay grants.
# The arbiter stage is a model that sends NEW flits with room only, numbered
# from rtx_next_seq, and takes whole replay beats whenever the grant input
# asks. The p task runs the 256-byte formats, two flit slots a beat, to
# depth 10 (one lclk a step), and the f task Format 2 at eight lanes to
# depth 8. The c task reaches a two-flit replay beat that starts on the
# last flit index, so that its second flit wraps into row 0, by step 9. The
# s task adds the stack and protocol identifier checks, which bring the
# 256-entry side table into the model, to depth 9. The run starts once after
# reset and stays on, with the reset limits and flit time.
#
# The copy of the RTL is read with BKD_BLOCK_BITS cut to the 10 tag bits of
# the harness, because every bit of a block takes the same path through the
# banks and the prefetch queue. read_slang keeps the variables of a static
# function as module storage, so the copy is also read with every function
# automatic, as in the replay proof.

[tasks]
p512  r512  prove
f512  r512f prove
s512  r512s prove
c512  r512  cover
cf512 r512f cover

[options]
prove: mode bmc
cover: mode cover
r512:  depth 10
r512f: depth 8
r512s: depth 9

[engines]
prove: abc bmc3
cover: smtbmc bitwuzla

[script]
exec -- sed -i -E 's/^( *)function (automatic )?/\1function automatic /' rtl/*/*.v
exec -- sed -i -E 's/^(localparam integer BKD_BLOCK_BITS +)= 512;/\1= 10;/' rtl/include/bkd_defs.vh
exec -- grep -q 'BKD_BLOCK_BITS *= 10;' rtl/include/bkd_defs.vh
r512:  read_slang -G RDI_BYTES=512 -I rtl/include --top bkd_retx_prop rtl/common/bkd_ram_sp.v rtl/retx/*.v formal/retx/bkd_retx_prop.sv
r512s: read_slang -D BKD_SIDE -G RDI_BYTES=512 -I rtl/include --top bkd_retx_prop rtl/common/bkd_ram_sp.v rtl/retx/*.v formal/retx/bkd_retx_prop.sv
r512f: read_slang -D BKD_F2 -G RDI_BYTES=512 -I rtl/include --top bkd_retx_prop rtl/common/bkd_ram_sp.v rtl/retx/*.v formal/retx/bkd_retx_prop.sv
prep -flatten -top bkd_retx_prop
setundef -undriven -anyseq

[files]
rtl                          rtl
formal/retx/bkd_retx_prop.sv formal/retx/bkd_retx_prop.sv
