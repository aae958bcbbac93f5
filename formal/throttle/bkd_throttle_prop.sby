# ============================================================================
# bkd_throttle_prop.sby : throttled stack never sends back to back
# ============================================================================
#
# Every input of bkd_arb is free apart from the reset, the configuration held
# while the datapath runs and the ranges of the credit and queue counts. An
# input that the harness leaves open is made free as well. The f2 tasks run
# Format 2, where every lane of a beat is a flit position, and the others
# Formats 3 to 6. At RDI_BYTES = 512 the two flit slots of a beat are two
# positions, read in lanes 0 and 4. The prove tasks close by k-induction at
# depth 4, with the invariants of the harness that tie the arbiter's
# last-position registers and its format flops to the positions seen on a1, so
# the rule holds at every depth.
#
# The e8_walk task compares the eight-lane walks of bkd_arb_walk, which place
# flits by prefix counts, with the serial walks of the narrower builds, built
# at eight lanes from the same file, for every input. It is combinational, so
# its induction holds at every depth.
#
# In one run of make formal PROOFS=throttle JOBS=2 the tasks at RDI_BYTES 512
# took 12 s (w512_flit), 14 s (w512_f2), 27 s (c512_flit) and 28 s (c512_f2)
# of processor time, e8_walk 17 s, and all 15 tasks 140 s.
#
# read_slang keeps the variables of a static function as module storage,
# which gives latches and multiple drivers where a function is called in a
# loop. The copy of the RTL is therefore read with every function automatic,
# which describes the same logic because no RTL function keeps a value from
# one call to the next.

[tasks]
w512_flit b512flit prove
w256_flit b256flit prove
w64_flit  b64flit  prove
w512_f2   b512f2   prove
w256_f2   b256f2   prove
w128_f2   b128f2   prove
w64_f2    b64f2    prove
e8_walk   walk     prove
c512_flit b512flit cover
c256_flit b256flit cover
c64_flit  b64flit  cover
c512_f2   b512f2   cover
c256_f2   b256f2   cover
c128_f2   b128f2   cover
c64_f2    b64f2    cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 24

[engines]
smtbmc bitwuzla

[script]
exec -- sed -i -E 's/^( *)function (automatic )?/\1function automatic /' rtl/*/*.v
b64flit:  read_slang -G RDI_BYTES=64 -I rtl/include --top bkd_throttle_prop rtl/common/*.v rtl/arb/*.v formal/throttle/bkd_throttle_prop.sv
b512flit: read_slang -G RDI_BYTES=512 -I rtl/include --top bkd_throttle_prop rtl/common/*.v rtl/arb/*.v formal/throttle/bkd_throttle_prop.sv
b256flit: read_slang -G RDI_BYTES=256 -I rtl/include --top bkd_throttle_prop rtl/common/*.v rtl/arb/*.v formal/throttle/bkd_throttle_prop.sv
b64f2:    read_slang -D BKD_FMT2 -G RDI_BYTES=64 -I rtl/include --top bkd_throttle_prop rtl/common/*.v rtl/arb/*.v formal/throttle/bkd_throttle_prop.sv
b128f2:   read_slang -D BKD_FMT2 -G RDI_BYTES=128 -I rtl/include --top bkd_throttle_prop rtl/common/*.v rtl/arb/*.v formal/throttle/bkd_throttle_prop.sv
b512f2:   read_slang -D BKD_FMT2 -G RDI_BYTES=512 -I rtl/include --top bkd_throttle_prop rtl/common/*.v rtl/arb/*.v formal/throttle/bkd_throttle_prop.sv
b256f2:   read_slang -D BKD_FMT2 -G RDI_BYTES=256 -I rtl/include --top bkd_throttle_prop rtl/common/*.v rtl/arb/*.v formal/throttle/bkd_throttle_prop.sv
walk:     exec -- sh -c "sed -e 's/^module bkd_arb_walk /module bkd_arb_walk_serial /' -e 's/if (LANES != 8) begin : g_serial/if (1) begin : g_serial/' rtl/arb/bkd_arb_walk.v > walk_serial.v && grep -q 'if (1) begin : g_serial' walk_serial.v"
walk:     read_slang -I rtl/include --top bkd_walk_equiv rtl/arb/bkd_arb_walk.v walk_serial.v formal/throttle/bkd_walk_equiv.sv
~walk:    prep -flatten -top bkd_throttle_prop
walk:     prep -flatten -top bkd_walk_equiv
setundef -undriven -anyseq

[files]
rtl                                  rtl
formal/throttle/bkd_throttle_prop.sv formal/throttle/bkd_throttle_prop.sv
formal/throttle/bkd_walk_equiv.sv    formal/throttle/bkd_walk_equiv.sv
