# ============================================================================
# bkd_replay_prop.sby : replay-start bound at RETRY_DEPTH 4
# ============================================================================
#
# bkd_retx and bkd_arb run together with full credit and no parity. The
# receive side is free, and an input that the harness leaves open is made
# free as well. The t tasks let the stacks be throttled. The prove tasks are
# bounded to depth 32 at 64 bytes, 28 at 128 and 24 at 256 (one lclk a step).
#
# The f tasks run Format 2 on through bkd_txfmt and bkd_txpack to the RDI
# output register, tf with throttled stacks. Depth 33 at 64 bytes, 28 at 128
# and 24 at 256 follow a replay that starts by step 12, 12 or 10 over its
# whole bound, F steps earlier with a throttled stack. The 128-byte tasks run
# on Yices, which reached their last step where Bitwuzla ran past the limit.
# Their prove tasks give Yices the model after gate-level synthesis, which it
# decides in about two thirds of the time that the word-level model takes.
#
# read_slang keeps the variables of a static function as module storage,
# which gives latches and multiple drivers where a function is called in a
# loop. The copy of the RTL is therefore read with every function automatic,
# which describes the same logic because no RTL function keeps a value from
# one call to the next.

[tasks]
tf64  r64ft  prove
f64   r64f   prove
tf128 r128ft prove
f128  r128f  prove
f256  r256f  prove
p64   r64    prove
p128  r128   prove
p256  r256   prove
p512  r512   prove
t64   r64t   prove
t128  r128t  prove
t256  r256t  prove
t512  r512t  prove
cf64  r64f   cover
cf128 r128f  cover
c64   r64    cover
c128  r128   cover
c256  r256   cover
c512  r512   cover

[options]
prove:  mode bmc
cover:  mode cover
r64:    depth 32
r64t:   depth 32
r128:   depth 28
r128t:  depth 28
r256:   depth 24
r256t:  depth 24
r512:   depth 20
r512t:  depth 20
r64f:   depth 33
r64ft:  depth 33
r128f:  depth 28
r128ft: depth 28
r256f:  depth 24
cf64:   vcd off
cf128:  vcd off

[engines]
r64:    smtbmc bitwuzla
r128:   smtbmc bitwuzla
r256:   smtbmc bitwuzla
r64t:   smtbmc bitwuzla
r128t:  smtbmc bitwuzla
r256t:  smtbmc bitwuzla
r512:   smtbmc bitwuzla
r512t:  smtbmc bitwuzla
r64f:   smtbmc bitwuzla
r64ft:  smtbmc bitwuzla
f128:   smtbmc --syn yices
tf128:  smtbmc --syn yices
cf128:  smtbmc yices
r256f:  smtbmc bitwuzla

[script]
exec -- sed -i -E 's/^( *)function (automatic )?/\1function automatic /' rtl/*/*.v
r64:    read_slang -G RDI_BYTES=64 -I rtl/include --top bkd_replay_prop rtl/common/*.v rtl/arb/*.v rtl/retx/*.v formal/replay/bkd_replay_prop.sv
r128:   read_slang -G RDI_BYTES=128 -I rtl/include --top bkd_replay_prop rtl/common/*.v rtl/arb/*.v rtl/retx/*.v formal/replay/bkd_replay_prop.sv
r256:   read_slang -G RDI_BYTES=256 -I rtl/include --top bkd_replay_prop rtl/common/*.v rtl/arb/*.v rtl/retx/*.v formal/replay/bkd_replay_prop.sv
r64t:   read_slang -D BKD_THROTTLE -G RDI_BYTES=64 -I rtl/include --top bkd_replay_prop rtl/common/*.v rtl/arb/*.v rtl/retx/*.v formal/replay/bkd_replay_prop.sv
r128t:  read_slang -D BKD_THROTTLE -G RDI_BYTES=128 -I rtl/include --top bkd_replay_prop rtl/common/*.v rtl/arb/*.v rtl/retx/*.v formal/replay/bkd_replay_prop.sv
r256t:  read_slang -D BKD_THROTTLE -G RDI_BYTES=256 -I rtl/include --top bkd_replay_prop rtl/common/*.v rtl/arb/*.v rtl/retx/*.v formal/replay/bkd_replay_prop.sv
r512:   read_slang -G RDI_BYTES=512 -I rtl/include --top bkd_replay_prop rtl/common/*.v rtl/arb/*.v rtl/retx/*.v formal/replay/bkd_replay_prop.sv
r512t:  read_slang -D BKD_THROTTLE -G RDI_BYTES=512 -I rtl/include --top bkd_replay_prop rtl/common/*.v rtl/arb/*.v rtl/retx/*.v formal/replay/bkd_replay_prop.sv
r64f:   read_slang -D BKD_F2 -G RDI_BYTES=64 -I rtl/include --top bkd_replay_prop rtl/common/*.v rtl/arb/*.v rtl/retx/*.v rtl/txfmt/*.v rtl/txpack/*.v formal/replay/bkd_replay_prop.sv
r128f:  read_slang -D BKD_F2 -G RDI_BYTES=128 -I rtl/include --top bkd_replay_prop rtl/common/*.v rtl/arb/*.v rtl/retx/*.v rtl/txfmt/*.v rtl/txpack/*.v formal/replay/bkd_replay_prop.sv
r256f:  read_slang -D BKD_F2 -G RDI_BYTES=256 -I rtl/include --top bkd_replay_prop rtl/common/*.v rtl/arb/*.v rtl/retx/*.v rtl/txfmt/*.v rtl/txpack/*.v formal/replay/bkd_replay_prop.sv
r64ft:  read_slang -D BKD_F2 -D BKD_THROTTLE -G RDI_BYTES=64 -I rtl/include --top bkd_replay_prop rtl/common/*.v rtl/arb/*.v rtl/retx/*.v rtl/txfmt/*.v rtl/txpack/*.v formal/replay/bkd_replay_prop.sv
r128ft: read_slang -D BKD_F2 -D BKD_THROTTLE -G RDI_BYTES=128 -I rtl/include --top bkd_replay_prop rtl/common/*.v rtl/arb/*.v rtl/retx/*.v rtl/txfmt/*.v rtl/txpack/*.v formal/replay/bkd_replay_prop.sv
prep -flatten -top bkd_replay_prop
setundef -undriven -anyseq

[files]
rtl                              rtl
formal/replay/bkd_replay_prop.sv formal/replay/bkd_replay_prop.sv
